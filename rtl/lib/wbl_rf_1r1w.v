module wbl_rf_1r1w #(
    parameter DEPTH  = 8,
    parameter WIDTH  = 64,
    parameter GROUPS = 1
) (
    input  wire                     clk,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data,
    input  wire [       GROUPS-1:0] wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data
);

  // A read of the row written in the same cycle returns the old contents, in the macro as in
  // the flops. Callers that need the new contents forward them.
  localparam GROUP_W = WIDTH / GROUPS;

  // bit mask of the enabled write groups
  wire [WIDTH-1:0] wr_mask;

  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_mask
      assign wr_mask[g*GROUP_W+:GROUP_W] = {GROUP_W{wr_en[g]}};
    end
  endgenerate

`ifdef WBL_ASAP7_MACROS
  localparam ADDR_W = $clog2(DEPTH);
  localparam FLOP_LIMIT = 4096;
  localparam USE_MACRO = (DEPTH * WIDTH > FLOP_LIMIT);
  localparam MACRO_DEPTH = (DEPTH > 64) ? 128 : 64;
  localparam MACRO_WIDTH = 64;
  localparam MACRO_ADDR_W = (DEPTH > 64) ? 7 : 6;
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam PAD_W = COLUMNS * MACRO_WIDTH - WIDTH;
`else
  localparam USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO) begin : g_macro
`ifdef WBL_ASAP7_MACROS
      wire [COLUMNS*MACRO_WIDTH-1:0] wr_data_pad;
      // the bit mask is read only by columns that straddle two write groups
      /* verilator lint_off UNUSEDSIGNAL */
      wire [COLUMNS*MACRO_WIDTH-1:0] wr_mask_pad;
      /* verilator lint_on UNUSEDSIGNAL */
      // padding columns are never written or read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [COLUMNS*MACRO_WIDTH-1:0] rd_data_pad;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [       MACRO_ADDR_W-1:0] macro_rd_addr;
      wire [       MACRO_ADDR_W-1:0] macro_wr_addr;

      // one macro deep, columns side by side
      if (DEPTH > MACRO_DEPTH) begin : g_too_deep
        initial $fatal(1, "wbl_rf_1r1w holds at most %0d rows", MACRO_DEPTH);
      end

      if (PAD_W > 0) begin : g_pad
        assign wr_data_pad = {{PAD_W{1'b0}}, wr_data};
        assign wr_mask_pad = {{PAD_W{1'b0}}, wr_mask};
      end else begin : g_nopad
        assign wr_data_pad = wr_data;
        assign wr_mask_pad = wr_mask;
      end

      if (ADDR_W < MACRO_ADDR_W) begin : g_short
        assign macro_rd_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
        assign macro_wr_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
      end else begin : g_exact
        assign macro_rd_addr = rd_addr;
        assign macro_wr_addr = wr_addr;
      end

      // Where every column lies inside one write group, the group's enable goes to the
      // column's write enable alone and the bit mask is tied high, so that an enable drives
      // one pin per macro instead of 65.
      genvar c;
      for (c = 0; c < COLUMNS; c = c + 1) begin : g_col
        wire                   column_wen;
        wire [MACRO_WIDTH-1:0] column_mask;

        if (GROUP_W % MACRO_WIDTH == 0) begin : g_whole
          assign column_wen  = wr_en[(c*MACRO_WIDTH)/GROUP_W];
          assign column_mask = {MACRO_WIDTH{1'b1}};
        end else begin : g_part
          assign column_wen  = |wr_mask_pad[c*MACRO_WIDTH+:MACRO_WIDTH];
          assign column_mask = wr_mask_pad[c*MACRO_WIDTH+:MACRO_WIDTH];
        end

        if (MACRO_DEPTH == 128) begin : g_128
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (rd_en),
              .raddr_in (macro_rd_addr),
              .rdata_out(rd_data_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (column_wen),
              .waddr_in (macro_wr_addr),
              .wdata_in (wr_data_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (column_mask)
          );
        end else begin : g_64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (rd_en),
              .raddr_in (macro_rd_addr),
              .rdata_out(rd_data_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (column_wen),
              .waddr_in (macro_wr_addr),
              .wdata_in (wr_data_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (column_mask)
          );
        end
      end

      assign rd_data = rd_data_pad[WIDTH-1:0];
`endif
    end else begin : g_flop
      reg [WIDTH-1:0] mem         [0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (|wr_en) begin
          mem[wr_addr] <= (mem[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
        end
        if (rd_en) begin
          rd_data_reg <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;
    end
  endgenerate

endmodule
