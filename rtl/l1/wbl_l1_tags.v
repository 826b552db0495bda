`include "wbl_defs.vh"

module wbl_l1_tags #(
    parameter SET_W  = 7,
    parameter WAYS   = 4,
    parameter WORD_W = 42
) (
    input wire clk,
    input wire rst_n,

    // lookup read (request register stage)
    input  wire                   rd_en,
    input  wire [      SET_W-1:0] rd_set,
    output wire [WAYS*WORD_W-1:0] rd_word,

    // tag word of an install, written in its request register stage
    input wire              wr_en,
    input wire [ SET_W-1:0] wr_set,
    input wire [       1:0] wr_way,
    input wire [WORD_W-1:0] wr_word,

    // valid row of the set in the tag read stage, as the commit stage will find it
    input  wire [ SET_W-1:0] row_set,
    output reg  [WAYS*4-1:0] row_valid,

    // valid row and victim of the install in the request register stage
    input  wire [ SET_W-1:0] look_set,
    output wire [WAYS*4-1:0] look_valid,
    output wire [       1:0] look_victim,

    // sector invalidate by a write
    input wire             inv_valid,
    input wire [SET_W-1:0] inv_set,
    input wire [ WAYS-1:0] inv_ways,
    input wire [      3:0] inv_sectors,

    // valid row of an install, cleared when the install fails
    input wire             ins_valid,
    input wire [SET_W-1:0] ins_set,
    input wire [      1:0] ins_way,
    input wire [      3:0] ins_row,

    input wire flash
);

  localparam SETS = 1 << SET_W;

  reg [WAYS*4-1:0] valid_reg[0:SETS-1];
  reg [       1:0] rr_reg   [0:SETS-1];

  genvar w;

  // address and allocation tag arrays, one per way
  generate
    for (w = 0; w < WAYS; w = w + 1) begin : g_way
      wire way_write = wr_en && (wr_way == w);

      wbl_ram_sp #(
          .DEPTH(SETS),
          .WIDTH(WORD_W)
      ) u_tag_ram (
          .clk  (clk),
          .en   (rd_en || way_write),
          .we   (way_write),
          .addr (way_write ? wr_set : rd_set),
          .wdata(wr_word),
          .rdata(rd_word[w*WORD_W+:WORD_W])
      );
    end
  endgenerate

  // commit stage view, with this cycle's updates applied
  always @(*) begin : b_row_valid
    integer i;

    row_valid = valid_reg[row_set];
    if (inv_valid && (inv_set == row_set)) begin
      for (i = 0; i < WAYS; i = i + 1) begin
        if (inv_ways[i]) begin
          row_valid[i*4+:4] = row_valid[i*4+:4] & ~inv_sectors;
        end
      end
    end
    if (ins_valid && (ins_set == row_set)) begin
      row_valid[{ins_way, 2'b00}+:4] = ins_row;
    end
    if (flash) begin
      row_valid = {WAYS * 4{1'b0}};
    end
  end

  // install way choice
  wire [WAYS*4-1:0] look = valid_reg[look_set];
  reg  [       1:0] empty_way;
  reg               empty_any;

  always @(*) begin : b_empty_way
    integer i;

    empty_way = 2'd0;
    empty_any = 1'b0;
    for (i = WAYS - 1; i >= 0; i = i - 1) begin
      if (look[i*4+:4] == 4'b0) begin
        empty_way = i[1:0];
        empty_any = 1'b1;
      end
    end
  end

  assign look_valid  = look;
  assign look_victim = empty_any ? empty_way : rr_reg[look_set];

  // sector valid bits
  // Each set clears its own bits, because a clear through valid_reg[inv_set] is mapped as a
  // 128-way read of the set followed by a write back.
  always @(posedge clk) begin : b_valid
    integer i, j;

    if (!rst_n || flash) begin
      for (i = 0; i < SETS; i = i + 1) begin
        valid_reg[i] <= {WAYS * 4{1'b0}};
      end
    end else begin
      for (i = 0; i < SETS; i = i + 1) begin
        for (j = 0; j < WAYS; j = j + 1) begin
          if (inv_valid && (inv_set == i[SET_W-1:0]) && inv_ways[j]) begin
            valid_reg[i][j*4+:4] <= valid_reg[i][j*4+:4] & ~inv_sectors;
          end
        end
        if (ins_valid && (ins_set == i[SET_W-1:0])) begin
          valid_reg[i][{ins_way, 2'b00}+:4] <= ins_row;
        end
      end
    end
  end

  // round-robin victim pointer per set
  always @(posedge clk) begin : b_rr
    integer i;

    if (!rst_n) begin
      for (i = 0; i < SETS; i = i + 1) begin
        rr_reg[i] <= 2'd0;
      end
    end else if (ins_valid && (ins_way == rr_reg[ins_set])) begin
      rr_reg[ins_set] <= ins_way + 2'd1;
    end
  end

endmodule
