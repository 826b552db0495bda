`include "wbl_defs.vh"

module wbl_l2_data #(
    parameter RAM_GROUPS = 16
) (
    input  wire                                 clk,
    input  wire [`WBL_SECTORS*`WBL_WAYS_L2-1:0] en,
    input  wire [`WBL_SECTORS*`WBL_WAYS_L2-1:0] we,
    input  wire [     RAM_GROUPS*8-1:0] addr,
    input  wire [           `WBL_LINE_BITS-1:0] wdata,
    input  wire [                          3:0] rd_way,
    output wire [           `WBL_LINE_BITS-1:0] rdata
);

  localparam SECTOR_BITS = 256;
  localparam WAYS = `WBL_WAYS_L2;
  localparam GROUP_RAMS = `WBL_SECTORS * WAYS / RAM_GROUPS;

  wire [SECTOR_BITS-1:0] ram_rdata[0:`WBL_SECTORS*WAYS-1];

  // ram (sector, way) at index sector * 16 + way
  genvar s, w;
  generate
    for (s = 0; s < `WBL_SECTORS; s = s + 1) begin : g_sector
      for (w = 0; w < WAYS; w = w + 1) begin : g_way
        wbl_ram_sp #(
            .DEPTH(256),
            .WIDTH(SECTOR_BITS)
        ) u_ram (
            .clk  (clk),
            .en   (en[s*WAYS+w]),
            .we   (we[s*WAYS+w]),
            .addr (addr[((s*WAYS+w)/GROUP_RAMS)*8+:8]),
            .wdata(wdata[s*SECTOR_BITS+:SECTOR_BITS]),
            .rdata(ram_rdata[s*WAYS+w])
        );
      end
      assign rdata[s*SECTOR_BITS+:SECTOR_BITS] = ram_rdata[s*WAYS+rd_way];
    end
  endgenerate

endmodule
