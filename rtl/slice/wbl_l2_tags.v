`include "wbl_defs.vh"
`include "wbl_l2_fields.vh"

module wbl_l2_tags (
    input  wire                           clk,
    input  wire                           rst_n,
    output wire                           ready,
    input  wire                           rd_en,
    input  wire [                    7:0] rd_set,
    output wire [`WBL_WAYS_L2*`L2E_W-1:0] rd_entries,
    input  wire                           wr_en,
    input  wire [                    7:0] wr_set,
    input  wire [                   15:0] wr_ways,
    input  wire [             `L2E_W-1:0] wr_entry,
    input  wire [                    7:0] plru_set,
    output wire [                   14:0] plru_bits,
    input  wire                           touch_valid,
    input  wire [                    7:0] touch_set,
    input  wire [                    3:0] touch_way
);

  localparam ENTRY_BITS = `L2E_W;
  // A row is padded to the 64 bits of the macro, so that its one write group spans the whole
  // column and a write enable drives the macro's enable pin alone, with the bit mask tied high.
  localparam ROW_BITS = 64;
  localparam SETS = 256;
  localparam WAYS = `WBL_WAYS_L2;
  localparam NODES = WAYS - 1;

  reg  [       8:0] walk_reg;
  reg  [ NODES-1:0] plru_reg      [0:SETS-1];
  reg               rd_bank_reg;
  wire              walking;
  wire [       8:0] walk_next;
  wire [2*WAYS-1:0] bank_walking;
  wire [2*WAYS-1:0] bank_clearing;

  // reset walk
  assign walking = !walk_reg[8];
  assign ready = !walking;

  assign walk_next = walking ? walk_reg + 9'd1 : walk_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_reg <= 9'd0;
    end else begin
      walk_reg <= walk_next;
    end
  end

  // Each way is split into even and odd sets of 128 words, so a bank fits one register file. Every
  // bank takes a write beside a read in each cycle, and a read of the word being written returns
  // the old entry.
  always @(posedge clk) begin
    if (rd_en) begin
      rd_bank_reg <= rd_set[0];
    end
  end

  genvar w, b;
  generate
    for (w = 0; w < WAYS; w = w + 1) begin : g_way
      // the padding bits of a row are written as zeros and never read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ROW_BITS-1:0] bank_rdata[0:1];
      /* verilator lint_on UNUSEDSIGNAL */

      for (b = 0; b < 2; b = b + 1) begin : g_bank
        reg                 walking_reg;
        reg                 clear_reg;
        wire                bank_we;
        wire [ROW_BITS-1:0] bank_wdata;

        // Every bank keeps its own copy of the walk state, loaded from the next count, so that
        // its write enable comes from a flop beside the macro. The copies are kept apart in
        // synthesis, which would otherwise merge them into one flop for all banks.
        (* keep *)
        always @(posedge clk) begin
          if (!rst_n) begin
            walking_reg <= 1'b1;
            clear_reg   <= (b == 0);
          end else begin
            walking_reg <= !walk_next[8];
            clear_reg   <= !walk_next[8] && (walk_next[0] == b);
          end
        end

        assign bank_walking[w*2+b] = walking_reg;
        assign bank_clearing[w*2+b] = clear_reg;
        assign bank_we = bank_walking[w*2+b] ? bank_clearing[w*2+b] :
            (wr_en && wr_ways[w] && (wr_set[0] == b));
        assign bank_wdata = bank_walking[w*2+b] ? {ROW_BITS{1'b0}} :
            {{(ROW_BITS - ENTRY_BITS) {1'b0}}, wr_entry};

        wbl_rf_1r1w #(
            .DEPTH (SETS / 2),
            .WIDTH (ROW_BITS),
            .GROUPS(1)
        ) u_ram (
            .clk    (clk),
            .rd_en  (rd_en && !bank_walking[w*2+b] && (rd_set[0] == b)),
            .rd_addr(rd_set[7:1]),
            .rd_data(bank_rdata[b]),
            .wr_en  (bank_we),
            .wr_addr(bank_walking[w*2+b] ? walk_reg[7:1] : wr_set[7:1]),
            .wr_data(bank_wdata)
        );
      end

      assign rd_entries[w*ENTRY_BITS+:ENTRY_BITS] = bank_rdata[rd_bank_reg][ENTRY_BITS-1:0];
    end
  endgenerate

  // tree pseudo-lru
  assign plru_bits = plru_reg[plru_set];

  // each node points away from the touched half
  wire [3:0] node1 = 4'd1 + {3'd0, touch_way[3]};
  wire [3:0] node2 = 4'd3 + {2'd0, touch_way[3:2]};
  wire [3:0] node3 = 4'd7 + {1'd0, touch_way[3:1]};

  integer s;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (s = 0; s < SETS; s = s + 1) begin
        plru_reg[s] <= {NODES{1'b0}};
      end
    end else if (touch_valid) begin
      plru_reg[touch_set][0] <= !touch_way[3];
      plru_reg[touch_set][node1] <= !touch_way[2];
      plru_reg[touch_set][node2] <= !touch_way[1];
      plru_reg[touch_set][node3] <= !touch_way[0];
    end
  end

endmodule
