module wbl_ram_sp #(
    parameter DEPTH = 64,
    parameter WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

`ifdef WBL_ASAP7_MACROS
  localparam ADDR_W = $clog2(DEPTH);
  localparam FLOP_LIMIT = 4096;
  localparam USE_MACRO = (DEPTH * WIDTH > FLOP_LIMIT);

  // macro choice: 0 64x256, 1 256x256, 2 256x32, 3 2048x39
  localparam KIND = (DEPTH <= 64) ? 0 : (WIDTH >= 128) ? 1 : (DEPTH <= 256) ? 2 : 3;
  localparam MACRO_DEPTH = (KIND == 0) ? 64 : (KIND == 3) ? 2048 : 256;
  localparam MACRO_WIDTH = (KIND == 2) ? 32 : (KIND == 3) ? 39 : 256;
  localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam PAD_W = COLUMNS * MACRO_WIDTH - WIDTH;
  localparam BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
`else
  localparam USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO) begin : g_macro
`ifdef WBL_ASAP7_MACROS
      wire [COLUMNS*MACRO_WIDTH-1:0] wdata_pad;
      wire [       MACRO_ADDR_W-1:0] macro_addr;
      // bank is constant zero when there is one bank
      /* verilator lint_off UNUSEDSIGNAL */
      wire [             BANK_W-1:0] bank;
      /* verilator lint_on UNUSEDSIGNAL */
      // padding columns are written with zeros and never read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [COLUMNS*MACRO_WIDTH-1:0] bank_rdata [0:BANKS-1];
      /* verilator lint_on UNUSEDSIGNAL */

      if (PAD_W > 0) begin : g_pad
        assign wdata_pad = {{PAD_W{1'b0}}, wdata};
      end else begin : g_nopad
        assign wdata_pad = wdata;
      end

      if (BANKS > 1) begin : g_banked
        assign macro_addr = addr[MACRO_ADDR_W-1:0];
        assign bank       = addr[ADDR_W-1:MACRO_ADDR_W];
      end else if (ADDR_W < MACRO_ADDR_W) begin : g_short
        assign macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
        assign bank       = 1'b0;
      end else begin : g_exact
        assign macro_addr = addr;
        assign bank       = 1'b0;
      end

      genvar b, c;
      for (b = 0; b < BANKS; b = b + 1) begin : g_bank
        wire bank_en = en && (bank == b);
        for (c = 0; c < COLUMNS; c = c + 1) begin : g_col
          if (KIND == 0) begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (bank_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (bank_rdata[b][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else if (KIND == 1) begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (bank_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (bank_rdata[b][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else if (KIND == 2) begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (bank_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (bank_rdata[b][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (bank_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (bank_rdata[b][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        end
      end

      // the bank register only changes on a read, so rdata holds between reads
      if (BANKS > 1) begin : g_mux
        reg [BANK_W-1:0] bank_reg;

        always @(posedge clk) begin
          if (en && !we) begin
            bank_reg <= bank;
          end
        end

        assign rdata = bank_rdata[bank_reg][WIDTH-1:0];
      end else begin : g_single
        assign rdata = bank_rdata[0][WIDTH-1:0];
      end
`endif
    end else begin : g_flop
      reg [WIDTH-1:0] mem       [0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata_reg <= mem[addr];
          end
        end
      end

      assign rdata = rdata_reg;
    end
  endgenerate

endmodule
