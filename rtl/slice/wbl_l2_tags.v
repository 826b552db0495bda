`include "wbl_defs.vh"
`include "wbl_l2_fields.vh"

module wbl_l2_tags (
    input  wire                           clk,
    input  wire                           rst_n,
    output wire                           ready,
    input  wire                           rd_en,
    input  wire [                    7:0] rd_set,
    output wire [`WBL_WAYS_L2*`L2E_W-1:0] rd_entries,
    input  wire [                    1:0] wr_en,
    input  wire [                   13:0] wr_index,
    input  wire [                   31:0] wr_way,
    input  wire [           2*`L2E_W-1:0] wr_entry,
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

  // each way is split into even and odd sets, so each bank takes one write beside a read of the other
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
        wire bank_we = walking || (wr_en[b] && wr_way[WAYS*b+w]);
        wire bank_rd = rd_en && (rd_set[0] == b);
        wire [6:0] bank_addr = walking ? walk_reg[7:1] : (bank_we ? wr_index[7*b+:7] : rd_set[7:1]);

        wbl_ram_sp #(
            .DEPTH(SETS / 2),
            .WIDTH(ENTRY_BITS)
        ) u_ram (
            .clk  (clk),
            .en   (bank_we || bank_rd),
            .we   (bank_we),
            .addr (bank_addr),
            .wdata(walking ? {ENTRY_BITS{1'b0}} : wr_entry[ENTRY_BITS*b+:ENTRY_BITS]),
            .rdata(bank_rdata[b])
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
