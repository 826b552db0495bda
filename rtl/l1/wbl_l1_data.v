`include "wbl_defs.vh"

module wbl_l1_data (
    input wire clk,
    input wire rst_n,

    // commit stage access of one way
    input wire                      rd_en,
    input wire                      wr_en,
    input wire [               1:0] way,
    input wire [               6:0] set,
    input wire [               3:0] wr_sectors,
    input wire [`WBL_LINE_BITS-1:0] wr_data,

    // selected line, two cycles after the read
    output reg [`WBL_LINE_BITS-1:0] line_data
);

  localparam SECTOR_BITS = 256;
  localparam BANKS = 2;

  wire [SECTOR_BITS-1:0] bank_rdata[0:4*BANKS-1];

  reg                    read_reg;
  reg                    bank_reg;

  genvar s, b;

  // ram (sector, bank) holds that sector of ways 2*bank and 2*bank+1
  generate
    for (s = 0; s < 4; s = s + 1) begin : g_sector
      for (b = 0; b < BANKS; b = b + 1) begin : g_bank
        wire bank_hit = (way[1] == b);
        wire ram_write = wr_en && bank_hit && wr_sectors[s];

        wbl_ram_sp #(
            .DEPTH(256),
            .WIDTH(SECTOR_BITS)
        ) u_data_ram (
            .clk  (clk),
            .en   ((rd_en && bank_hit) || ram_write),
            .we   (ram_write),
            .addr ({set, way[0]}),
            .wdata(wr_data[s*SECTOR_BITS+:SECTOR_BITS]),
            .rdata(bank_rdata[s*BANKS+b])
        );
      end
    end
  endgenerate

  // read select
  always @(posedge clk) begin
    if (!rst_n) begin
      read_reg <= 1'b0;
      bank_reg <= 1'b0;
    end else begin
      read_reg <= rd_en;
      if (rd_en) begin
        bank_reg <= way[1];
      end
    end
  end

  always @(posedge clk) begin
    if (read_reg) begin
      line_data <= {
        bank_reg ? bank_rdata[7] : bank_rdata[6],
        bank_reg ? bank_rdata[5] : bank_rdata[4],
        bank_reg ? bank_rdata[3] : bank_rdata[2],
        bank_reg ? bank_rdata[1] : bank_rdata[0]
      };
    end
  end

endmodule
