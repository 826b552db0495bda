`include "wbl_defs.vh"

module wbl_l1_hit_stage #(
    parameter ENT_W = 5
) (
    input wire clk,
    input wire rst_n,

    input wire                        s_load,
    input wire                        s_rsp,
    input wire                        s_copy,
    input wire [       `WBL_ID_W-1:0] s_id,
    input wire [     `WBL_WARP_W-1:0] s_warp,
    input wire [   `WBL_STATUS_W-1:0] s_status,
    input wire [                 3:0] s_sectors,
    input wire [`WBL_LINE_ATAG_W-1:0] s_atags,
    input wire [     `WBL_ADDR_W-1:0] s_fault_addr,
    input wire [    `WBL_SCOPE_W-1:0] s_fault_scope,
    input wire [     `WBL_ATAG_W-1:0] s_fault_ptag,
    input wire [     `WBL_ATAG_W-1:0] s_fault_atag,
    input wire [           ENT_W-1:0] s_copy_entry,
    input wire [                 3:0] s_copy_sectors,
    input wire [`WBL_LINE_ATAG_W-1:0] s_copy_atags,

    output reg                         m_rsp,
    output reg                         m_copy,
    output reg  [       `WBL_ID_W-1:0] m_id,
    output reg  [     `WBL_WARP_W-1:0] m_warp,
    output reg  [   `WBL_STATUS_W-1:0] m_status,
    output reg  [                 3:0] m_sectors,
    output reg  [`WBL_LINE_ATAG_W-1:0] m_atags,
    output reg  [     `WBL_ADDR_W-1:0] m_fault_addr,
    output reg  [    `WBL_SCOPE_W-1:0] m_fault_scope,
    output reg  [     `WBL_ATAG_W-1:0] m_fault_ptag,
    output reg  [     `WBL_ATAG_W-1:0] m_fault_atag,
    output reg  [           ENT_W-1:0] m_copy_entry,
    output reg  [                 3:0] m_copy_sectors,
    output reg  [`WBL_LINE_ATAG_W-1:0] m_copy_atags
);

  always @(posedge clk) begin
    if (!rst_n) begin
      m_rsp  <= 1'b0;
      m_copy <= 1'b0;
    end else begin
      m_rsp  <= s_rsp;
      m_copy <= s_copy;
    end
  end

  always @(posedge clk) begin
    if (s_load) begin
      m_id           <= s_id;
      m_warp         <= s_warp;
      m_status       <= s_status;
      m_sectors      <= s_sectors;
      m_atags        <= s_atags;
      m_fault_addr   <= s_fault_addr;
      m_fault_scope  <= s_fault_scope;
      m_fault_ptag   <= s_fault_ptag;
      m_fault_atag   <= s_fault_atag;
      m_copy_entry   <= s_copy_entry;
      m_copy_sectors <= s_copy_sectors;
      m_copy_atags   <= s_copy_atags;
    end
  end

endmodule
