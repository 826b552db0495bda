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
  localparam SETS = 256;
  localparam WAYS = `WBL_WAYS_L2;
  localparam NODES = WAYS - 1;

  reg  [      8:0] walk_reg;
  reg  [NODES-1:0] plru_reg    [0:SETS-1];
  reg              rd_bank_reg;
  wire             walking;

  // reset walk
  assign walking = !walk_reg[8];
  assign ready   = !walking;

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_reg <= 9'd0;
    end else if (walking) begin
      walk_reg <= walk_reg + 9'd1;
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
      wire [`L2E_W-1:0] bank_rdata[0:1];

      for (b = 0; b < 2; b = b + 1) begin : g_bank
        wire bank_we = walking ? (walk_reg[0] == b) : (wr_en && wr_ways[w] && (wr_set[0] == b));

        wbl_rf_1r1w #(
            .DEPTH (SETS / 2),
            .WIDTH (ENTRY_BITS),
            .GROUPS(1)
        ) u_ram (
            .clk    (clk),
            .rd_en  (rd_en && !walking && (rd_set[0] == b)),
            .rd_addr(rd_set[7:1]),
            .rd_data(bank_rdata[b]),
            .wr_en  (bank_we),
            .wr_addr(walking ? walk_reg[7:1] : wr_set[7:1]),
            .wr_data(walking ? {ENTRY_BITS{1'b0}} : wr_entry)
        );
      end

      assign rd_entries[w*ENTRY_BITS+:ENTRY_BITS] = bank_rdata[rd_bank_reg];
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
