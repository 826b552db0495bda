`include "wbl_defs.vh"

module wbl_l2_mem (
    input wire clk,
    input wire rst_n,

    input wire [             `WBL_AXI_ADDR_W-1:0] cfg_tag_base,
    input wire [`WBL_NUM_TENANT*`WBL_QUOTA_W-1:0] cfg_quota,

    // tag cache lookup
    input  wire                         s_tcl_valid,
    input  wire [`WBL_LOCAL_LINE_W-1:0] s_tcl_local,
    input  wire [    `WBL_TENANT_W-1:0] s_tcl_tenant,
    output wire                         m_tcl_hit,
    output wire                         m_tcl_pending,
    output wire                         m_tcl_alloc_ok,
    output wire [ `WBL_LINE_ATAG_W-1:0] m_tcl_tags,
    output wire [  `WBL_NUM_TENANT-1:0] m_tcl_wake,
    output wire [  `WBL_NUM_TENANT-1:0] m_tcl_room,

    // tag cache commit actions
    input  wire                         s_tcu_valid,
    input  wire [`WBL_LOCAL_LINE_W-1:0] s_tcu_local,
    input  wire [     `WBL_SECTORS-1:0] s_tcu_sectors,
    input  wire [      `WBL_ATAG_W-1:0] s_tcu_tag,
    input  wire                         s_tca_valid,
    input  wire [`WBL_LOCAL_LINE_W-1:0] s_tca_local,
    input  wire [    `WBL_TENANT_W-1:0] s_tca_tenant,
    input  wire [       `WBL_RID_W-1:0] s_tca_id,
    output wire                         m_tcf_valid,
    output wire [       `WBL_RID_W-1:0] m_tcf_id,
    output wire                         m_tcf_error,

    // write-back of dirty tag lines for a flush
    input  wire        s_tag_clean_start,
    input  wire        s_tag_clean_range,
    input  wire [24:0] s_tag_clean_first,
    input  wire [24:0] s_tag_clean_last,
    output wire        m_tag_clean_done,

    // write tracking check
    input  wire [`WBL_LOCAL_LINE_W-1:0] s_wt_check_local,
    output wire                         m_wt_busy,

    // write-back buffer
    output wire [  `WBL_NUM_TENANT-1:0] m_wbb_space_ok,
    input  wire                         s_wbb_reserve_valid,
    input  wire [    `WBL_TENANT_W-1:0] s_wbb_reserve_tenant,
    input  wire                         s_wbb_push_valid,
    input  wire [    `WBL_TENANT_W-1:0] s_wbb_push_tenant,
    input  wire [`WBL_LOCAL_LINE_W-1:0] s_wbb_push_local,
    input  wire [   `WBL_LINE_BITS-1:0] s_wbb_push_data,
    input  wire [  `WBL_LINE_BYTES-1:0] s_wbb_push_strb,
    input  wire                         s_wbb_push_sys,

    // line reads for mshrs
    input  wire                         s_rd_valid,
    output wire                         s_rd_ready,
    input  wire [       `WBL_RID_W-1:0] s_rd_id,
    input  wire [`WBL_LOCAL_LINE_W-1:0] s_rd_local,
    input  wire [                  1:0] s_rd_halves,
    input  wire [    `WBL_TENANT_W-1:0] s_rd_tenant,
    output wire [  `WBL_NUM_TENANT-1:0] m_rd_space_ok,
    output wire                         m_fill_valid,
    input  wire                         m_fill_ready,
    output wire [       `WBL_RID_W-1:0] m_fill_id,
    output wire                         m_fill_half,
    output wire                         m_fill_last,
    output wire                         m_fill_error,
    output wire [  `WBL_AXI_DATA_W-1:0] m_fill_data,

    // status and counters
    output wire [  `WBL_NUM_TENANT-1:0] m_tenant_busy,
    input  wire                         s_mark_writes,
    output wire                         m_marked_busy,
    output wire                         m_error_valid,
    output wire [  `WBL_AXI_ADDR_W-1:0] m_error_addr,
    output wire [`WBL_NUM_TENANT*8-1:0] sys_accepted_seq,
    output wire [`WBL_NUM_TENANT*8-1:0] sys_done_seq,
    output wire [                 31:0] tc_lookups,
    output wire [                 31:0] tc_hits,

    // axi4 manager
    output wire                       m_axi_awvalid,
    input  wire                       m_axi_awready,
    output wire [  `WBL_AXI_ID_W-1:0] m_axi_awid,
    output wire [`WBL_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [                7:0] m_axi_awlen,
    output wire [                2:0] m_axi_awsize,
    output wire [                1:0] m_axi_awburst,
    output wire [                3:0] m_axi_awcache,
    output wire [                2:0] m_axi_awprot,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,
    output wire [`WBL_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`WBL_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    input  wire                       m_axi_bvalid,
    output wire                       m_axi_bready,
    input  wire [  `WBL_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                1:0] m_axi_bresp,
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    output wire [  `WBL_AXI_ID_W-1:0] m_axi_arid,
    output wire [`WBL_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [                7:0] m_axi_arlen,
    output wire [                2:0] m_axi_arsize,
    output wire [                1:0] m_axi_arburst,
    output wire [                3:0] m_axi_arcache,
    output wire [                2:0] m_axi_arprot,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,
    input  wire [  `WBL_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`WBL_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    input  wire                       m_axi_rlast
);

  // 64 B beats, incrementing bursts, normal non-cacheable bufferable memory
  localparam [2:0] AXI_SIZE = 3'd6;
  localparam [1:0] AXI_INCR = 2'b01;
  localparam [3:0] AXI_CACHE = 4'b0011;
  localparam [2:0] AXI_PROT = 3'b000;

  assign m_axi_awsize  = AXI_SIZE;
  assign m_axi_awburst = AXI_INCR;
  assign m_axi_awcache = AXI_CACHE;
  assign m_axi_awprot  = AXI_PROT;
  assign m_axi_arsize  = AXI_SIZE;
  assign m_axi_arburst = AXI_INCR;
  assign m_axi_arcache = AXI_CACHE;
  assign m_axi_arprot  = AXI_PROT;

  // tag cache to memory side
  wire                         trd_valid;
  wire                         trd_ready;
  wire [                  6:0] trd_line;
  wire [  `WBL_AXI_ADDR_W-1:0] trd_addr;
  wire                         tfill_valid;
  wire                         tfill_ready;
  wire [                  6:0] tfill_line;
  wire                         tfill_error;
  wire [  `WBL_AXI_DATA_W-1:0] tfill_data;
  wire                         tag_wb_valid;
  wire                         tag_wb_ready;
  wire [`WBL_LOCAL_LINE_W-1:0] tag_wb_local;
  wire [   `WBL_LINE_BITS-1:0] tag_wb_data;
  wire [  `WBL_LINE_BYTES-1:0] tag_wb_strb;
  wire [                  4:0] tag_wb_pool;
  wire [                  2:0] tag_wb_track_free;
  wire [  `WBL_NUM_TENANT-1:0] tag_wb_slot_free;
  wire [`WBL_LOCAL_LINE_W-1:0] gate_local;
  wire                         gate_busy;

  wbl_tag_cache u_tag_cache (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_tag_base   (cfg_tag_base),
      .s_tcl_valid    (s_tcl_valid),
      .s_tcl_local    (s_tcl_local),
      .s_tcl_tenant   (s_tcl_tenant),
      .m_tcl_hit      (m_tcl_hit),
      .m_tcl_pending  (m_tcl_pending),
      .m_tcl_alloc_ok (m_tcl_alloc_ok),
      .m_tcl_tags     (m_tcl_tags),
      .m_tcl_wake     (m_tcl_wake),
      .m_tcl_room     (m_tcl_room),
      .s_tcu_valid    (s_tcu_valid),
      .s_tcu_local    (s_tcu_local),
      .s_tcu_sectors  (s_tcu_sectors),
      .s_tcu_tag      (s_tcu_tag),
      .s_tca_valid    (s_tca_valid),
      .s_tca_local    (s_tca_local),
      .s_tca_tenant   (s_tca_tenant),
      .s_tca_id       (s_tca_id),
      .m_tcf_valid    (m_tcf_valid),
      .m_tcf_id       (m_tcf_id),
      .m_tcf_error    (m_tcf_error),
      .m_trd_valid    (trd_valid),
      .m_trd_ready    (trd_ready),
      .m_trd_line     (trd_line),
      .m_trd_addr     (trd_addr),
      .s_tfill_valid  (tfill_valid),
      .s_tfill_ready  (tfill_ready),
      .s_tfill_line   (tfill_line),
      .s_tfill_error  (tfill_error),
      .s_tfill_data   (tfill_data),
      .m_wb_valid     (tag_wb_valid),
      .m_wb_ready     (tag_wb_ready),
      .m_wb_pool      (tag_wb_pool),
      .s_wb_track_free(tag_wb_track_free),
      .s_wb_slot_free (tag_wb_slot_free),
      .m_wb_local     (tag_wb_local),
      .m_wb_data      (tag_wb_data),
      .m_wb_strb      (tag_wb_strb),
      .s_clean_start  (s_tag_clean_start),
      .s_clean_range  (s_tag_clean_range),
      .s_clean_first  (s_tag_clean_first),
      .s_clean_last   (s_tag_clean_last),
      .m_clean_done   (m_tag_clean_done),
      .tc_lookups     (tc_lookups),
      .tc_hits        (tc_hits)
  );

  wbl_wbb u_wbb (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_quota       (cfg_quota),
      .m_space_ok      (m_wbb_space_ok),
      .s_reserve_valid (s_wbb_reserve_valid),
      .s_reserve_tenant(s_wbb_reserve_tenant),
      .s_push_valid    (s_wbb_push_valid),
      .s_push_tenant   (s_wbb_push_tenant),
      .s_push_local    (s_wbb_push_local),
      .s_push_data     (s_wbb_push_data),
      .s_push_strb     (s_wbb_push_strb),
      .s_push_sys      (s_wbb_push_sys),
      .s_tag_push_valid(tag_wb_valid),
      .s_tag_push_ready(tag_wb_ready),
      .s_tag_push_pool (tag_wb_pool),
      .s_tag_push_local(tag_wb_local),
      .s_tag_push_data (tag_wb_data),
      .s_tag_push_strb (tag_wb_strb),
      .m_tag_track_free(tag_wb_track_free),
      .m_tag_slot_free (tag_wb_slot_free),
      .s_check_local   (s_wt_check_local),
      .m_check_busy    (m_wt_busy),
      .s_gate_local    (gate_local),
      .m_gate_busy     (gate_busy),
      .m_tenant_busy   (m_tenant_busy),
      .s_mark          (s_mark_writes),
      .m_marked_busy   (m_marked_busy),
      .sys_accepted_seq(sys_accepted_seq),
      .sys_done_seq    (sys_done_seq),
      .m_error_valid   (m_error_valid),
      .m_error_addr    (m_error_addr),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp)
  );

  wbl_axi_mgr u_axi_mgr (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_rd_valid   (s_rd_valid),
      .s_rd_ready   (s_rd_ready),
      .s_rd_id      (s_rd_id),
      .s_rd_local   (s_rd_local),
      .s_rd_halves  (s_rd_halves),
      .s_rd_tenant  (s_rd_tenant),
      .m_rd_space_ok(m_rd_space_ok),
      .s_trd_valid  (trd_valid),
      .s_trd_ready  (trd_ready),
      .s_trd_line   (trd_line),
      .s_trd_addr   (trd_addr),
      .m_gate_local (gate_local),
      .s_gate_busy  (gate_busy),
      .m_fill_valid (m_fill_valid),
      .m_fill_ready (m_fill_ready),
      .m_fill_id    (m_fill_id),
      .m_fill_half  (m_fill_half),
      .m_fill_last  (m_fill_last),
      .m_fill_error (m_fill_error),
      .m_fill_data  (m_fill_data),
      .m_tfill_valid(tfill_valid),
      .m_tfill_ready(tfill_ready),
      .m_tfill_line (tfill_line),
      .m_tfill_error(tfill_error),
      .m_tfill_data (tfill_data),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast)
  );

endmodule
