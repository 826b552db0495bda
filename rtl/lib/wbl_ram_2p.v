module wbl_ram_2p #(
    parameter DEPTH = 128,
    parameter WIDTH = 64
) (
    input  wire                     clk,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data
);

  // A read and a write of one address in the same cycle return the old contents. The new
  // contents are read from the next cycle on.

`ifdef WBL_ASAP7_MACROS
  localparam FLOP_LIMIT = 4096;
  localparam USE_MACRO = (DEPTH * WIDTH > FLOP_LIMIT);
  localparam MACRO_WIDTH = 64;
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam PAD_W = COLUMNS * MACRO_WIDTH - WIDTH;
  localparam ADDR_W = $clog2(DEPTH);
`else
  localparam USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO) begin : g_macro
`ifdef WBL_ASAP7_MACROS
      // DEPTH is at most 128, one regfile deep; wider arrays take more columns
      wire [COLUMNS*MACRO_WIDTH-1:0] wr_data_pad;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [COLUMNS*MACRO_WIDTH-1:0] rd_data_pad;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [                    6:0] rd_macro_addr;
      wire [                    6:0] wr_macro_addr;

      if (PAD_W > 0) begin : g_pad
        assign wr_data_pad = {{PAD_W{1'b0}}, wr_data};
      end else begin : g_nopad
        assign wr_data_pad = wr_data;
      end

      if (ADDR_W < 7) begin : g_short
        assign rd_macro_addr = {{(7 - ADDR_W) {1'b0}}, rd_addr};
        assign wr_macro_addr = {{(7 - ADDR_W) {1'b0}}, wr_addr};
      end else begin : g_exact
        assign rd_macro_addr = rd_addr;
        assign wr_macro_addr = wr_addr;
      end

      genvar c;
      for (c = 0; c < COLUMNS; c = c + 1) begin : g_col
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (rd_en),
            .raddr_in (rd_macro_addr),
            .rdata_out(rd_data_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk     (clk),
            .wen_in   (wr_en),
            .waddr_in (wr_macro_addr),
            .wdata_in (wr_data_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end

      assign rd_data = rd_data_pad[WIDTH-1:0];
`endif
    end else begin : g_flop
      reg [WIDTH-1:0] mem         [0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_reg <= mem[rd_addr];
        end
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end

      assign rd_data = rd_data_reg;
    end
  endgenerate

endmodule
