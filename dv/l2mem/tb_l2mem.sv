`timescale 1ns / 1ps
`include "wbl_axi_mem_ports.svh"

module tb_l2mem;

  localparam int TENANTS = 8;
  localparam real CLOCK_GHZ = 0.575;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #0.87 clk = ~clk;

  // dut ports
  logic [  36:0] cfg_tag_base;
  logic [  55:0] cfg_quota;
  logic          s_tcl_valid;
  logic [  29:0] s_tcl_local;
  logic [   2:0] s_tcl_tenant;
  logic          m_tcl_hit;
  logic          m_tcl_pending;
  logic          m_tcl_alloc_ok;
  logic [  15:0] m_tcl_tags;
  logic [   7:0] m_tcl_wake;
  logic          s_tcu_valid;
  logic [  29:0] s_tcu_local;
  logic [   3:0] s_tcu_sectors;
  logic [   3:0] s_tcu_tag;
  logic          s_tca_valid;
  logic [  29:0] s_tca_local;
  logic [   2:0] s_tca_tenant;
  logic [   6:0] s_tca_id;
  logic          m_tcf_valid;
  logic [   6:0] m_tcf_id;
  logic          m_tcf_error;
  logic [  29:0] s_wt_check_local;
  logic          s_tag_clean_start = 1'b0;
  logic          s_tag_clean_range = 1'b0;
  logic [  24:0] s_tag_clean_first = '0;
  logic [  24:0] s_tag_clean_last = '0;
  logic          m_tag_clean_done;
  logic          m_wt_busy;
  logic [   7:0] m_wbb_space_ok;
  logic          s_wbb_reserve_valid;
  logic [   2:0] s_wbb_reserve_tenant;
  logic          s_wbb_push_valid;
  logic [   2:0] s_wbb_push_tenant;
  logic [  29:0] s_wbb_push_local;
  logic [1023:0] s_wbb_push_data;
  logic [ 127:0] s_wbb_push_strb;
  logic          s_wbb_push_sys;
  logic          s_rd_valid;
  logic          s_rd_ready;
  logic [   6:0] s_rd_id;
  logic [  29:0] s_rd_local;
  logic [   1:0] s_rd_halves;
  logic [   2:0] s_rd_tenant;
  logic [   7:0] m_rd_space_ok;
  logic          m_fill_valid;
  logic          m_fill_ready;
  logic [   6:0] m_fill_id;
  logic          m_fill_half;
  logic          m_fill_last;
  logic          m_fill_error;
  logic [ 511:0] m_fill_data;
  logic [   7:0] m_tenant_busy;
  logic          m_error_valid;
  logic [  36:0] m_error_addr;
  logic [  63:0] sys_accepted_seq;
  logic [  63:0] sys_done_seq;
  logic [  31:0] tc_lookups;
  logic [  31:0] tc_hits;

  logic          awvalid;
  logic          awready;
  logic [   7:0] awid;
  logic [  36:0] awaddr;
  logic [   7:0] awlen;
  logic [   2:0] awsize;
  logic [   1:0] awburst;
  logic [   3:0] awcache;
  logic [   2:0] awprot;
  logic          wvalid;
  logic          wready;
  logic [ 511:0] wdata;
  logic [  63:0] wstrb;
  logic          wlast;
  logic          bvalid;
  logic          bready;
  logic [   7:0] bid;
  logic [   1:0] bresp;
  logic          arvalid;
  logic          arready;
  logic [   7:0] arid;
  logic [  36:0] araddr;
  logic [   7:0] arlen;
  logic [   2:0] arsize;
  logic [   1:0] arburst;
  logic [   3:0] arcache;
  logic [   2:0] arprot;
  logic          rvalid;
  logic          rready;
  logic [   7:0] rid;
  logic [ 511:0] rdata;
  logic [   1:0] rresp;
  logic          rlast;

  wbl_l2_mem dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_tag_base        (cfg_tag_base),
      .cfg_quota           (cfg_quota),
      .s_tcl_valid         (s_tcl_valid),
      .s_tcl_local         (s_tcl_local),
      .s_tcl_tenant        (s_tcl_tenant),
      .m_tcl_hit           (m_tcl_hit),
      .m_tcl_pending       (m_tcl_pending),
      .m_tcl_alloc_ok      (m_tcl_alloc_ok),
      .m_tcl_tags          (m_tcl_tags),
      .m_tcl_wake          (m_tcl_wake),
      .s_tcu_valid         (s_tcu_valid),
      .s_tcu_local         (s_tcu_local),
      .s_tcu_sectors       (s_tcu_sectors),
      .s_tcu_tag           (s_tcu_tag),
      .s_tca_valid         (s_tca_valid),
      .s_tca_local         (s_tca_local),
      .s_tca_tenant        (s_tca_tenant),
      .s_tca_id            (s_tca_id),
      .m_tcf_valid         (m_tcf_valid),
      .m_tcf_id            (m_tcf_id),
      .m_tcf_error         (m_tcf_error),
      .s_tag_clean_start   (s_tag_clean_start),
      .s_tag_clean_range   (s_tag_clean_range),
      .s_tag_clean_first   (s_tag_clean_first),
      .s_tag_clean_last    (s_tag_clean_last),
      .m_tag_clean_done    (m_tag_clean_done),
      .s_wt_check_local    (s_wt_check_local),
      .m_wt_busy           (m_wt_busy),
      .m_wbb_space_ok      (m_wbb_space_ok),
      .s_wbb_reserve_valid (s_wbb_reserve_valid),
      .s_wbb_reserve_tenant(s_wbb_reserve_tenant),
      .s_wbb_push_valid    (s_wbb_push_valid),
      .s_wbb_push_tenant   (s_wbb_push_tenant),
      .s_wbb_push_local    (s_wbb_push_local),
      .s_wbb_push_data     (s_wbb_push_data),
      .s_wbb_push_strb     (s_wbb_push_strb),
      .s_wbb_push_sys      (s_wbb_push_sys),
      .s_rd_valid          (s_rd_valid),
      .s_rd_ready          (s_rd_ready),
      .s_rd_id             (s_rd_id),
      .s_rd_local          (s_rd_local),
      .s_rd_halves         (s_rd_halves),
      .s_rd_tenant         (s_rd_tenant),
      .m_rd_space_ok       (m_rd_space_ok),
      .m_fill_valid        (m_fill_valid),
      .m_fill_ready        (m_fill_ready),
      .m_fill_id           (m_fill_id),
      .m_fill_half         (m_fill_half),
      .m_fill_last         (m_fill_last),
      .m_fill_error        (m_fill_error),
      .m_fill_data         (m_fill_data),
      .m_tenant_busy       (m_tenant_busy),
      .s_mark_writes       (1'b0),
      .m_marked_busy       (),
      .m_error_valid       (m_error_valid),
      .m_error_addr        (m_error_addr),
      .sys_accepted_seq    (sys_accepted_seq),
      .sys_done_seq        (sys_done_seq),
      .tc_lookups          (tc_lookups),
      .tc_hits             (tc_hits),
      .m_axi_awvalid       (awvalid),
      .m_axi_awready       (awready),
      .m_axi_awid          (awid),
      .m_axi_awaddr        (awaddr),
      .m_axi_awlen         (awlen),
      .m_axi_awsize        (awsize),
      .m_axi_awburst       (awburst),
      .m_axi_awcache       (awcache),
      .m_axi_awprot        (awprot),
      .m_axi_wvalid        (wvalid),
      .m_axi_wready        (wready),
      .m_axi_wdata         (wdata),
      .m_axi_wstrb         (wstrb),
      .m_axi_wlast         (wlast),
      .m_axi_bvalid        (bvalid),
      .m_axi_bready        (bready),
      .m_axi_bid           (bid),
      .m_axi_bresp         (bresp),
      .m_axi_arvalid       (arvalid),
      .m_axi_arready       (arready),
      .m_axi_arid          (arid),
      .m_axi_araddr        (araddr),
      .m_axi_arlen         (arlen),
      .m_axi_arsize        (arsize),
      .m_axi_arburst       (arburst),
      .m_axi_arcache       (arcache),
      .m_axi_arprot        (arprot),
      .m_axi_rvalid        (rvalid),
      .m_axi_rready        (rready),
      .m_axi_rid           (rid),
      .m_axi_rdata         (rdata),
      .m_axi_rresp         (rresp),
      .m_axi_rlast         (rlast)
  );

  wbl_axi_mem #(
      .MAX_LEN(1)
  ) u_mem (
      `WBL_AXI_MEM_PORTS()
  );

  `include "l2mem_env.svh"
  `include "l2mem_tests.svh"

endmodule
