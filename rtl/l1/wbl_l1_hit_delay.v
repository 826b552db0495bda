`include "wbl_defs.vh"

module wbl_l1_hit_delay #(
    parameter ENT_W = 5
) (
    input wire clk,
    input wire rst_n,

    // p3 results
    input wire                        go,
    input wire                        rsp,
    input wire                        copy,
    input wire [       `WBL_ID_W-1:0] id,
    input wire [     `WBL_WARP_W-1:0] warp,
    input wire [   `WBL_STATUS_W-1:0] status,
    input wire [                 3:0] sectors,
    input wire [`WBL_LINE_ATAG_W-1:0] atags,
    input wire [     `WBL_ADDR_W-1:0] fault_addr,
    input wire [    `WBL_SCOPE_W-1:0] fault_scope,
    input wire [     `WBL_ATAG_W-1:0] fault_ptag,
    input wire [     `WBL_ATAG_W-1:0] fault_atag,
    input wire [           ENT_W-1:0] copy_entry,
    input wire [                 3:0] copy_sectors,
    input wire [`WBL_LINE_ATAG_W-1:0] copy_atags,

    output wire busy,

    // p5 response and partial-hit copy
    output wire                        p5_rsp_valid,
    output wire [       `WBL_ID_W-1:0] p5_id,
    output wire [     `WBL_WARP_W-1:0] p5_warp,
    output wire [   `WBL_STATUS_W-1:0] p5_status,
    output wire [                 3:0] p5_sectors,
    output wire [`WBL_LINE_ATAG_W-1:0] p5_atags,
    output wire [     `WBL_ADDR_W-1:0] p5_fault_addr,
    output wire [    `WBL_SCOPE_W-1:0] p5_fault_scope,
    output wire [     `WBL_ATAG_W-1:0] p5_fault_ptag,
    output wire [     `WBL_ATAG_W-1:0] p5_fault_atag,
    output wire                        p5_copy_valid,
    output wire [           ENT_W-1:0] p5_copy_entry,
    output wire [                 3:0] p5_copy_sectors,
    output wire [`WBL_LINE_ATAG_W-1:0] p5_copy_atags
);

  localparam ATAG_W = `WBL_LINE_ATAG_W;

  reg                     p4_rsp_reg;
  reg [    `WBL_ID_W-1:0] p4_id_reg;
  reg [  `WBL_WARP_W-1:0] p4_warp_reg;
  reg [`WBL_STATUS_W-1:0] p4_status_reg;
  reg [              3:0] p4_sectors_reg;
  reg [       ATAG_W-1:0] p4_atags_reg;
  reg [  `WBL_ADDR_W-1:0] p4_fault_addr_reg;
  reg [ `WBL_SCOPE_W-1:0] p4_fault_scope_reg;
  reg [  `WBL_ATAG_W-1:0] p4_fault_ptag_reg;
  reg [  `WBL_ATAG_W-1:0] p4_fault_atag_reg;
  reg                     p4_copy_reg;
  reg [        ENT_W-1:0] p4_copy_entry_reg;
  reg [              3:0] p4_copy_sectors_reg;
  reg [       ATAG_W-1:0] p4_copy_atags_reg;

  reg                     p5_rsp_reg;
  reg [    `WBL_ID_W-1:0] p5_id_reg;
  reg [  `WBL_WARP_W-1:0] p5_warp_reg;
  reg [`WBL_STATUS_W-1:0] p5_status_reg;
  reg [              3:0] p5_sectors_reg;
  reg [       ATAG_W-1:0] p5_atags_reg;
  reg [  `WBL_ADDR_W-1:0] p5_fault_addr_reg;
  reg [ `WBL_SCOPE_W-1:0] p5_fault_scope_reg;
  reg [  `WBL_ATAG_W-1:0] p5_fault_ptag_reg;
  reg [  `WBL_ATAG_W-1:0] p5_fault_atag_reg;
  reg                     p5_copy_reg;
  reg [        ENT_W-1:0] p5_copy_entry_reg;
  reg [              3:0] p5_copy_sectors_reg;
  reg [       ATAG_W-1:0] p5_copy_atags_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p4_rsp_reg  <= 1'b0;
      p4_copy_reg <= 1'b0;
      p5_rsp_reg  <= 1'b0;
      p5_copy_reg <= 1'b0;
    end else begin
      p4_rsp_reg  <= rsp;
      p4_copy_reg <= copy;
      p5_rsp_reg  <= p4_rsp_reg;
      p5_copy_reg <= p4_copy_reg;
    end
  end

  always @(posedge clk) begin
    if (go) begin
      p4_id_reg           <= id;
      p4_warp_reg         <= warp;
      p4_status_reg       <= status;
      p4_sectors_reg      <= sectors;
      p4_atags_reg        <= atags;
      p4_fault_addr_reg   <= fault_addr;
      p4_fault_scope_reg  <= fault_scope;
      p4_fault_ptag_reg   <= fault_ptag;
      p4_fault_atag_reg   <= fault_atag;
      p4_copy_entry_reg   <= copy_entry;
      p4_copy_sectors_reg <= copy_sectors;
      p4_copy_atags_reg   <= copy_atags;
    end
    p5_id_reg           <= p4_id_reg;
    p5_warp_reg         <= p4_warp_reg;
    p5_status_reg       <= p4_status_reg;
    p5_sectors_reg      <= p4_sectors_reg;
    p5_atags_reg        <= p4_atags_reg;
    p5_fault_addr_reg   <= p4_fault_addr_reg;
    p5_fault_scope_reg  <= p4_fault_scope_reg;
    p5_fault_ptag_reg   <= p4_fault_ptag_reg;
    p5_fault_atag_reg   <= p4_fault_atag_reg;
    p5_copy_entry_reg   <= p4_copy_entry_reg;
    p5_copy_sectors_reg <= p4_copy_sectors_reg;
    p5_copy_atags_reg   <= p4_copy_atags_reg;
  end

  assign p5_rsp_valid = p5_rsp_reg;
  assign p5_id = p5_id_reg;
  assign p5_warp = p5_warp_reg;
  assign p5_status = p5_status_reg;
  assign p5_sectors = p5_sectors_reg;
  assign p5_atags = p5_atags_reg;
  assign p5_fault_addr = p5_fault_addr_reg;
  assign p5_fault_scope = p5_fault_scope_reg;
  assign p5_fault_ptag = p5_fault_ptag_reg;
  assign p5_fault_atag = p5_fault_atag_reg;
  assign p5_copy_valid = p5_copy_reg;
  assign p5_copy_entry = p5_copy_entry_reg;
  assign p5_copy_sectors = p5_copy_sectors_reg;
  assign p5_copy_atags = p5_copy_atags_reg;

  assign busy = p4_rsp_reg || p4_copy_reg || p5_rsp_reg || p5_copy_reg;

endmodule
