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

  wire                     p4_rsp;
  wire                     p4_copy;
  wire [    `WBL_ID_W-1:0] p4_id;
  wire [  `WBL_WARP_W-1:0] p4_warp;
  wire [`WBL_STATUS_W-1:0] p4_status;
  wire [              3:0] p4_sectors;
  wire [       ATAG_W-1:0] p4_atags;
  wire [  `WBL_ADDR_W-1:0] p4_fault_addr;
  wire [ `WBL_SCOPE_W-1:0] p4_fault_scope;
  wire [  `WBL_ATAG_W-1:0] p4_fault_ptag;
  wire [  `WBL_ATAG_W-1:0] p4_fault_atag;
  wire [        ENT_W-1:0] p4_copy_entry;
  wire [              3:0] p4_copy_sectors;
  wire [       ATAG_W-1:0] p4_copy_atags;

  // p4 takes the commit stage's results only when it moves on
  wbl_l1_hit_stage #(
      .ENT_W(ENT_W)
  ) u_p4 (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_load        (go),
      .s_rsp         (rsp),
      .s_copy        (copy),
      .s_id          (id),
      .s_warp        (warp),
      .s_status      (status),
      .s_sectors     (sectors),
      .s_atags       (atags),
      .s_fault_addr  (fault_addr),
      .s_fault_scope (fault_scope),
      .s_fault_ptag  (fault_ptag),
      .s_fault_atag  (fault_atag),
      .s_copy_entry  (copy_entry),
      .s_copy_sectors(copy_sectors),
      .s_copy_atags  (copy_atags),
      .m_rsp         (p4_rsp),
      .m_copy        (p4_copy),
      .m_id          (p4_id),
      .m_warp        (p4_warp),
      .m_status      (p4_status),
      .m_sectors     (p4_sectors),
      .m_atags       (p4_atags),
      .m_fault_addr  (p4_fault_addr),
      .m_fault_scope (p4_fault_scope),
      .m_fault_ptag  (p4_fault_ptag),
      .m_fault_atag  (p4_fault_atag),
      .m_copy_entry  (p4_copy_entry),
      .m_copy_sectors(p4_copy_sectors),
      .m_copy_atags  (p4_copy_atags)
  );

  wbl_l1_hit_stage #(
      .ENT_W(ENT_W)
  ) u_p5 (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_load        (1'b1),
      .s_rsp         (p4_rsp),
      .s_copy        (p4_copy),
      .s_id          (p4_id),
      .s_warp        (p4_warp),
      .s_status      (p4_status),
      .s_sectors     (p4_sectors),
      .s_atags       (p4_atags),
      .s_fault_addr  (p4_fault_addr),
      .s_fault_scope (p4_fault_scope),
      .s_fault_ptag  (p4_fault_ptag),
      .s_fault_atag  (p4_fault_atag),
      .s_copy_entry  (p4_copy_entry),
      .s_copy_sectors(p4_copy_sectors),
      .s_copy_atags  (p4_copy_atags),
      .m_rsp         (p5_rsp_valid),
      .m_copy        (p5_copy_valid),
      .m_id          (p5_id),
      .m_warp        (p5_warp),
      .m_status      (p5_status),
      .m_sectors     (p5_sectors),
      .m_atags       (p5_atags),
      .m_fault_addr  (p5_fault_addr),
      .m_fault_scope (p5_fault_scope),
      .m_fault_ptag  (p5_fault_ptag),
      .m_fault_atag  (p5_fault_atag),
      .m_copy_entry  (p5_copy_entry),
      .m_copy_sectors(p5_copy_sectors),
      .m_copy_atags  (p5_copy_atags)
  );

  assign busy = p4_rsp || p4_copy || p5_rsp_valid || p5_copy_valid;

endmodule
