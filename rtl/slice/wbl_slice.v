`include "wbl_defs.vh"
`include "wbl_l2_fields.vh"

// the slice index and the probe inputs are kept for the top-level port map; probes are not served yet
/* verilator lint_off UNUSEDSIGNAL */
module wbl_slice (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire [`WBL_SLICE_W-1:0] cfg_slice_index,
    output wire                    ready,

    // request crossbar
    input  wire                       s_req_flit_valid,
    input  wire [`WBL_REQ_FLIT_W-1:0] s_req_flit,
    output wire                       m_req_credit_valid,
    output wire [  `WBL_TENANT_W-1:0] m_req_credit_tenant,
    output wire [                1:0] m_req_credit_count,

    // response crossbar
    output wire [    `WBL_NUM_SM-1:0] m_egress_nonempty,
    input  wire                       s_egress_grant_valid,
    input  wire [      `WBL_SM_W-1:0] s_egress_grant_dst,
    output wire                       m_egress_flit_valid,
    output wire [`WBL_RSP_FLIT_W-1:0] m_egress_flit,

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
    input  wire                       m_axi_rlast,

    // configuration
    input wire [              `WBL_AXI_ADDR_W-1:0] cfg_tag_base,
    input wire [  `WBL_NUM_TENANT*`WBL_MODE_W-1:0] cfg_check_mode,
    input wire [  `WBL_NUM_TENANT*`WBL_LINE_W-1:0] cfg_sys_base,
    input wire [  `WBL_NUM_TENANT*`WBL_LINE_W-1:0] cfg_sys_limit,
    input wire [ `WBL_NUM_TENANT*`WBL_WAYS_L2-1:0] cfg_way_mask,
    input wire [`WBL_NUM_TENANT*`WBL_WEIGHT_W-1:0] cfg_weight,
    input wire [ `WBL_NUM_TENANT*`WBL_QUOTA_W-1:0] cfg_quota,
    input wire [                `WBL_WEIGHT_W-1:0] cfg_maint_weight,

    // maintenance command
    input  wire                        s_maint_start,
    input  wire                        s_maint_op,
    input  wire [`WBL_MAINT_SEL_W-1:0] s_maint_select,
    input  wire [   `WBL_TENANT_W-1:0] s_maint_tenant,
    input  wire [     `WBL_LINE_W-1:0] s_maint_base,
    input  wire [     `WBL_LINE_W-1:0] s_maint_limit,
    output wire                        m_maint_done,

    // status
    output wire [`WBL_NUM_TENANT-1:0] tenant_idle,
    output wire [`WBL_NUM_TENANT-1:0] hit_event,
    output wire [`WBL_NUM_TENANT-1:0] miss_event,
    output wire                       m_error_valid,
    output wire [`WBL_AXI_ADDR_W-1:0] m_error_addr,

    // host probe, not built
    input  wire                         s_probe_valid,
    output wire                         s_probe_ready,
    input  wire [  `WBL_PROBE_ID_W-1:0] s_probe_id,
    input  wire [`WBL_LOCAL_LINE_W-1:0] s_probe_local,
    output wire                         m_probe_done_valid,
    output wire [  `WBL_PROBE_ID_W-1:0] m_probe_done_id,
    output wire [                  1:0] m_probe_done_status
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam TN = `WBL_NUM_TENANT;
  localparam LLW = `WBL_LOCAL_LINE_W;
  localparam IDW = `L2M_ID_W;

  // ingress pick
  wire                                 pick_valid;
  wire                                 pick_ready;
  wire                                 pick_walk;
  wire                                 pick_maint;
  wire [                          2:0] pick_tenant;
  wire [                          4:0] pick_slot;
  wire [                          1:0] pick_flits;
  wire [                         74:0] pick_hdr;
  wire [          `WBL_LINE_BYTES-1:0] pick_be;
  wire [           `WBL_LINE_BITS-1:0] pick_data;
  wire                                 commit_valid;
  wire [                          2:0] commit_tenant;
  wire [                          1:0] commit_flits;
  wire                                 squash_valid;
  wire [                          2:0] squash_tenant;
  wire [                          4:0] squash_slot;
  wire [                       TN-1:0] wake;
  wire                                 charge_valid;
  wire [                          2:0] charge_tenant;

  // egress
  wire [                       TN-1:0] egress_space_ok;
  wire                                 reserve_valid;
  wire [                          2:0] reserve_tenant;
  wire [                          1:0] reserve_flits;
  wire                                 push_valid;
  wire [                          2:0] push_tenant;
  wire                                 push_two;
  wire [          `WBL_RSP_FLIT_W-1:0] push_flit0;
  wire [          `WBL_RSP_FLIT_W-1:0] push_flit1;

  // memory side
  wire                                 tcl_valid;
  wire [                      LLW-1:0] tcl_local;
  wire [                          2:0] tcl_tenant;
  wire                                 tcl_hit;
  wire                                 tcl_pending;
  wire                                 tcl_alloc_ok;
  wire [                         15:0] tcl_tags;
  wire [                       TN-1:0] tcl_wake;
  wire                                 tcu_valid;
  wire [                      LLW-1:0] tcu_local;
  wire [                          3:0] tcu_sectors;
  wire [                          3:0] tcu_tag;
  wire                                 tca_valid;
  wire [                      LLW-1:0] tca_local;
  wire [                          2:0] tca_tenant;
  wire [                      IDW-1:0] tca_id;
  wire                                 tcf_valid;
  wire [                      IDW-1:0] tcf_id;
  wire                                 tcf_error;
  wire [                       TN-1:0] wbb_space_ok;
  wire                                 wbb_reserve_valid;
  wire [                          2:0] wbb_reserve_tenant;
  wire                                 wbb_push_valid;
  wire [                          2:0] wbb_push_tenant;
  wire [                      LLW-1:0] wbb_push_local;
  wire [           `WBL_LINE_BITS-1:0] wbb_push_data;
  wire [          `WBL_LINE_BYTES-1:0] wbb_push_strb;
  wire                                 wbb_push_sys;
  wire                                 rd_valid;
  wire                                 rd_ready;
  wire [                      IDW-1:0] rd_id;
  wire [                      LLW-1:0] rd_local;
  wire [                          1:0] rd_halves;
  wire [                          2:0] rd_tenant;
  wire                                 fill_valid;
  wire                                 fill_ready;
  wire [                      IDW-1:0] fill_id;
  wire                                 fill_half;
  wire                                 fill_last;
  wire                                 fill_error;
  wire [           `WBL_HALF_BITS-1:0] fill_data;
  wire [                       TN-1:0] writes_busy;
  wire [                     TN*8-1:0] sys_accepted_seq;
  wire [                     TN*8-1:0] sys_done_seq;

  // system scope
  wire [                       TN-1:0] release_ready;
  wire [                       TN-1:0] release_wake;
  wire                                 flip_valid;
  wire [                       TN-1:0] epoch;
  wire [                       TN-1:0] walk_busy;

  // maintenance walk
  wire                                 maint_req;
  wire                                 maint_grant;
  wire [                          7:0] maint_set;
  wire                                 maint_op;
  wire [         `WBL_MAINT_SEL_W-1:0] maint_select;
  wire [                          2:0] maint_tenant;
  wire [              `WBL_LINE_W-1:0] maint_base;
  wire [              `WBL_LINE_W-1:0] maint_limit;
  wire                                 maint_result_valid;
  wire [                   `L2R_W-1:0] maint_result;
  wire                                 mark_writes;
  wire                                 marked_busy;
  wire [                       TN-1:0] walk_request;
  wire [                     TN*8-1:0] walk_set;
  wire                                 walk_take;
  wire [                         15:0] s4_old_ways;
  wire                                 clear_valid;
  wire [                         15:0] clear_ways;

  // tag ram
  wire                                 tag_ready;
  wire                                 tag_rd_en;
  wire [                          7:0] tag_rd_set;
  wire [      `WBL_WAYS_L2*`L2E_W-1:0] tag_rd_entries;
  wire [                          1:0] tag_wr_en;
  wire [                         13:0] tag_wr_index;
  wire [                         31:0] tag_wr_way;
  wire [                 2*`L2E_W-1:0] tag_wr_entry;
  wire [                          7:0] plru_set;
  wire [                         14:0] plru_bits;
  wire                                 touch_valid;
  wire [                          7:0] touch_set;
  wire [                          3:0] touch_way;

  // mshr
  wire                                 lookup_valid;
  wire [                      LLW-1:0] lookup_local;
  wire                                 match_hit;
  wire [                      IDW-1:0] match_id;
  wire [                      IDW-1:0] q_id;
  wire                                 q_valid;
  wire [                          2:0] q_tenant;
  wire                                 q_tag_only;
  wire                                 q_stale;
  wire                                 q_done;
  wire                                 q_error;
  wire                                 q_park_ok;
  wire                                 q_installed;
  wire                                 q_has_amo;
  wire [                          2:0] q_count;
  wire                                 q_alloc;
  wire [                          3:0] q_way;
  wire [                          3:0] q_fetched;
  wire                                 q_waiting_tags;
  wire [                         15:0] q_atags;
  wire [                   `L2T_W-1:0] q_head;
  wire [                          2:0] a_tenant;
  wire                                 a_ok;
  wire [                      IDW-1:0] a_id;
  wire                                 c_alloc_valid;
  wire                                 c_alloc_way_valid;
  wire [                          3:0] c_alloc_way;
  wire                                 c_alloc_tag_only;
  wire [                          1:0] c_alloc_tstate;
  wire [                          1:0] c_alloc_halves;
  wire [                          3:0] c_alloc_fetched;
  wire [                         28:0] c_alloc_entry;
  wire                                 c_alloc_sys;
  wire [                         28:0] q_entry;
  wire                                 c_alloc_tgt_valid;
  wire [                   `L2T_W-1:0] c_tgt;
  wire                                 c_park_valid;
  wire                                 c_rearm_valid;
  wire [                          1:0] c_rearm_tstate;
  wire                                 c_free_valid;
  wire                                 c_inst_valid;
  wire                                 c_inst_ok;
  wire                                 c_inst_written;
  wire [                         15:0] c_inst_atags;
  wire                                 c_pop_valid;
  wire                                 c_end_valid;
  wire                                 c_entry_valid;
  wire [                         28:0] c_entry;
  wire                                 free_now;
  wire [                      LLW-1:0] free_local;
  wire [                          2:0] free_tenant;
  wire                                 free_soon;
  wire [                          2:0] free_soon_tenant;
  wire [                       TN-1:0] rd_space_ok;
  wire                                 d_valid;
  wire [                   `L2K_W-1:0] d_kind;
  wire                                 d_amo;
  wire [                      IDW-1:0] d_id;
  wire [                          2:0] d_tenant;
  wire [                      LLW-1:0] d_local;
  wire                                 d_with_data;
  wire [           `WBL_LINE_BITS-1:0] d_data;
  wire                                 d_take;
  wire [                       TN-1:0] mshr_busy;
  wire                                 tag_done_event;

  // commit broadcast and tag writes
  wire                                 b_valid;
  wire [                      LLW-1:0] b_local;
  wire                                 b_tag;
  wire                                 b_alloc;
  wire [                      IDW-1:0] b_alloc_id;
  wire                                 sq_valid;
  wire [                          2:0] sq_tenant;
  wire                                 tw_valid;
  wire [                          7:0] tw_set;
  wire [                         15:0] tw_ways;
  wire [                   `L2E_W-1:0] tw_entry;
  wire [                          2:0] tw_tenant;

  // slot at commit
  wire [                   `L2H_W-1:0] s4_hdr;
  wire [          `WBL_LINE_BYTES-1:0] s4_be;
  wire [           `WBL_LINE_BITS-1:0] s4_data;
  wire                                 s4_stale;
  wire                                 s4_mstale;
  wire                                 s4_present;
  wire [                          3:0] s4_way;
  wire [                   `L2E_W-1:0] s4_entry;
  wire                                 s4_vok;
  wire [                          3:0] s4_vway;
  wire [                   `L2E_W-1:0] s4_ventry;
  wire                                 s4_mhit;
  wire [                      IDW-1:0] s4_mid;
  wire                                 s4_tc_hit;
  wire                                 s4_tc_pend;
  wire                                 s4_tc_alloc_ok;
  wire [                         15:0] s4_tc_tags;
  wire                                 s4_sys;
  wire                                 s4_tc_stale;
  wire                                 s4_tc_same;

  // slot after commit
  wire [                          7:0] s5_set;
  wire [                          3:0] s5_way;
  wire [                          3:0] s5_rd_mask;
  wire [                          3:0] s5_wr_mask;
  wire [                          3:0] s5_w6_mask;
  wire [                          3:0] s5_pipe_mask;
  wire [          `WBL_LINE_BYTES-1:0] s5_be;
  wire [           `WBL_LINE_BITS-1:0] s5_data;
  wire                                 s5_wbb_valid;
  wire                                 s5_wbb_victim;
  wire [                      LLW-1:0] s5_wbb_local;
  wire [                          3:0] s5_wbb_mask;
  wire                                 s5_wbb_sys;
  wire [                          2:0] s5_wbb_tenant;
  wire                                 s5_rsp_valid;
  wire [                          2:0] s5_rsp_tenant;
  wire [                          3:0] s5_rsp_dst;
  wire [                          6:0] s5_rsp_rid;
  wire [                          1:0] s5_rsp_status;
  wire [                          3:0] s5_rsp_sect;
  wire [                         15:0] s5_rsp_atags;
  wire [                          1:0] s5_rsp_fsect;
  wire [                          3:0] s5_rsp_fatag;
  wire                                 s5_amo_valid;
  wire [               `WBL_AMO_W-1:0] s5_amo_op;
  wire                                 s5_amo_wide;
  wire [                          4:0] s5_amo_word;
  wire [                         63:0] s5_amo_operand;
  wire [                         63:0] s5_amo_compare;
  wire                                 s5_amo_ram;
  wire                                 s5_amo_wbb;
  wire                                 s5_amo_fill;

  // data rams
  wire [`WBL_SECTORS*`WBL_WAYS_L2-1:0] ram_en;
  wire [`WBL_SECTORS*`WBL_WAYS_L2-1:0] ram_we;
  wire [                          7:0] ram_addr;
  wire [           `WBL_LINE_BITS-1:0] ram_wdata;
  wire [                          3:0] ram_rd_way;
  wire [           `WBL_LINE_BITS-1:0] ram_rdata;

  assign ready = tag_ready;

  wbl_slice_ingress u_ingress (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_flit_valid   (s_req_flit_valid),
      .s_flit         (s_req_flit),
      .m_credit_valid (m_req_credit_valid),
      .m_credit_tenant(m_req_credit_tenant),
      .m_credit_count (m_req_credit_count),
      .cfg_weight     (cfg_weight),
      .m_pick_valid   (pick_valid),
      .m_pick_ready   (pick_ready),
      .m_pick_walk    (pick_walk),
      .m_pick_tenant  (pick_tenant),
      .m_pick_slot    (pick_slot),
      .m_pick_flits   (pick_flits),
      .m_pick_hdr     (pick_hdr),
      .m_pick_be      (pick_be),
      .m_pick_data    (pick_data),
      .s_commit_valid (commit_valid),
      .s_commit_tenant(commit_tenant),
      .s_commit_flits (commit_flits),
      .s_squash_valid (squash_valid),
      .s_squash_tenant(squash_tenant),
      .s_squash_slot  (squash_slot),
      .s_wake         (wake),
      .s_charge_valid (charge_valid),
      .s_charge_tenant(charge_tenant),
      .s_walk_request (walk_request),
      .cfg_maint_weight(cfg_maint_weight),
      .s_maint_req    (maint_req),
      .m_maint_grant  (maint_grant),
      .m_pick_maint   (pick_maint)
  );

  wbl_slice_maint u_maint (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_cmd_start   (s_maint_start),
      .s_cmd_op      (s_maint_op),
      .s_cmd_select  (s_maint_select),
      .s_cmd_tenant  (s_maint_tenant),
      .s_cmd_base    (s_maint_base),
      .s_cmd_limit   (s_maint_limit),
      .m_done        (m_maint_done),
      .op            (maint_op),
      .select        (maint_select),
      .tenant        (maint_tenant),
      .base          (maint_base),
      .limit         (maint_limit),
      .m_walk_req    (maint_req),
      .s_walk_grant  (maint_grant),
      .m_walk_set    (maint_set),
      .s_result_valid(maint_result_valid),
      .s_result      (maint_result),
      .m_mark_writes (mark_writes),
      .s_marked_busy (marked_busy)
  );

  wbl_l2_tags u_tags (
      .clk        (clk),
      .rst_n      (rst_n),
      .ready      (tag_ready),
      .rd_en      (tag_rd_en),
      .rd_set     (tag_rd_set),
      .rd_entries (tag_rd_entries),
      .wr_en      (tag_wr_en),
      .wr_index   (tag_wr_index),
      .wr_way     (tag_wr_way),
      .wr_entry   (tag_wr_entry),
      .plru_set   (plru_set),
      .plru_bits  (plru_bits),
      .touch_valid(touch_valid),
      .touch_set  (touch_set),
      .touch_way  (touch_way)
  );

  wbl_l2_pipe_front u_front (
      .clk            (clk),
      .rst_n          (rst_n),
      .ready          (tag_ready),
      .cfg_way_mask   (cfg_way_mask),
      .cfg_sys_base   (cfg_sys_base),
      .cfg_sys_limit  (cfg_sys_limit),
      .s_pick_valid   (pick_valid),
      .s_pick_ready   (pick_ready),
      .s_pick_tenant  (pick_tenant),
      .s_pick_walk    (pick_walk),
      .s_pick_slot    (pick_slot),
      .s_pick_flits   (pick_flits),
      .s_pick_hdr     (pick_hdr),
      .s_pick_be      (pick_be),
      .s_pick_data    (pick_data),
      .s_pick_maint   (pick_maint),
      .m_charge_valid (charge_valid),
      .m_charge_tenant(charge_tenant),
      .slice_id       (cfg_slice_index),
      .maint_set      (maint_set),
      .maint_select   (maint_select),
      .maint_tenant   (maint_tenant),
      .maint_base     (maint_base),
      .maint_limit    (maint_limit),
      .epoch          (epoch),
      .walk_set       (walk_set),
      .m_walk_take    (walk_take),
      .b_flip         (flip_valid),
      .d_valid        (d_valid),
      .d_kind         (d_kind),
      .d_amo          (d_amo),
      .d_id           (d_id),
      .d_tenant       (d_tenant),
      .d_local        (d_local),
      .d_with_data    (d_with_data),
      .d_data         (d_data),
      .d_take         (d_take),
      .b_valid        (b_valid),
      .b_local        (b_local),
      .b_tag          (b_tag),
      .b_alloc        (b_alloc),
      .b_alloc_id     (b_alloc_id),
      .b_free         (free_now),
      .b_free_local   (free_local),
      .b_tca          (tca_valid),
      .b_tcu          (tcu_valid),
      .sq_valid       (sq_valid),
      .sq_tenant      (sq_tenant),
      .tw_valid       (tw_valid),
      .tw_set         (tw_set),
      .tw_ways        (tw_ways),
      .tw_entry       (tw_entry),
      .tw_tenant      (tw_tenant),
      .tag_rd_en      (tag_rd_en),
      .tag_rd_set     (tag_rd_set),
      .tag_rd_entries (tag_rd_entries),
      .tag_wr_en      (tag_wr_en),
      .tag_wr_index   (tag_wr_index),
      .tag_wr_way     (tag_wr_way),
      .tag_wr_entry   (tag_wr_entry),
      .plru_set       (plru_set),
      .plru_bits      (plru_bits),
      .lookup_valid   (lookup_valid),
      .lookup_local   (lookup_local),
      .match_hit      (match_hit),
      .match_id       (match_id),
      .m_tcl_valid    (tcl_valid),
      .m_tcl_local    (tcl_local),
      .m_tcl_tenant   (tcl_tenant),
      .s_tcl_hit      (tcl_hit),
      .s_tcl_pending  (tcl_pending),
      .s_tcl_alloc_ok (tcl_alloc_ok),
      .s_tcl_tags     (tcl_tags),
      .s4_hdr         (s4_hdr),
      .s4_be          (s4_be),
      .s4_data        (s4_data),
      .s4_stale       (s4_stale),
      .s4_mstale      (s4_mstale),
      .s4_present     (s4_present),
      .s4_way         (s4_way),
      .s4_entry       (s4_entry),
      .s4_vok         (s4_vok),
      .s4_vway        (s4_vway),
      .s4_ventry      (s4_ventry),
      .s4_mhit        (s4_mhit),
      .s4_mid         (s4_mid),
      .s4_tc_hit      (s4_tc_hit),
      .s4_tc_pend     (s4_tc_pend),
      .s4_tc_alloc_ok (s4_tc_alloc_ok),
      .s4_tc_tags     (s4_tc_tags),
      .s4_sys         (s4_sys),
      .s4_tc_stale    (s4_tc_stale),
      .s4_tc_same     (s4_tc_same),
      .s4_old_ways    (s4_old_ways)
  );

  wbl_l2_mshr u_mshr (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_quota        (cfg_quota),
      .lookup_valid     (lookup_valid),
      .lookup_local     (lookup_local),
      .match_hit        (match_hit),
      .match_id         (match_id),
      .q_id             (q_id),
      .q_valid          (q_valid),
      .q_tenant         (q_tenant),
      .q_tag_only       (q_tag_only),
      .q_stale          (q_stale),
      .q_done           (q_done),
      .q_error          (q_error),
      .q_park_ok        (q_park_ok),
      .q_installed      (q_installed),
      .q_has_amo        (q_has_amo),
      .q_count          (q_count),
      .q_alloc          (q_alloc),
      .q_way            (q_way),
      .q_fetched        (q_fetched),
      .q_waiting_tags   (q_waiting_tags),
      .q_atags          (q_atags),
      .q_entry          (q_entry),
      .q_head           (q_head),
      .a_tenant         (a_tenant),
      .a_ok             (a_ok),
      .a_id             (a_id),
      .c_alloc_valid    (c_alloc_valid),
      .c_alloc_local    (b_local),
      .c_alloc_way_valid(c_alloc_way_valid),
      .c_alloc_way      (c_alloc_way),
      .c_alloc_tag_only (c_alloc_tag_only),
      .c_alloc_tstate   (c_alloc_tstate),
      .c_alloc_halves   (c_alloc_halves),
      .c_alloc_fetched  (c_alloc_fetched),
      .c_alloc_entry    (c_alloc_entry),
      .c_alloc_sys      (c_alloc_sys),
      .c_alloc_tgt_valid(c_alloc_tgt_valid),
      .c_alloc_tgt      (c_tgt),
      .c_park_valid     (c_park_valid),
      .c_park_id        (q_id),
      .c_park_tgt       (c_tgt),
      .c_rearm_valid    (c_rearm_valid),
      .c_rearm_id       (q_id),
      .c_rearm_tstate   (c_rearm_tstate),
      .c_free_valid     (c_free_valid),
      .c_free_id        (q_id),
      .c_inst_valid     (c_inst_valid),
      .c_inst_id        (q_id),
      .c_inst_ok        (c_inst_ok),
      .c_inst_written   (c_inst_written),
      .c_inst_atags     (c_inst_atags),
      .c_pop_valid      (c_pop_valid),
      .c_pop_id         (q_id),
      .c_end_valid      (c_end_valid),
      .c_end_id         (q_id),
      .c_entry_valid    (c_entry_valid),
      .c_entry_id       (q_id),
      .c_entry          (c_entry),
      .s_flip_valid     (flip_valid),
      .s_flip_tenant    (s4_hdr[`L2H_TENANT_LSB+:`WBL_TENANT_W]),
      .free_now         (free_now),
      .free_local       (free_local),
      .free_tenant      (free_tenant),
      .free_soon        (free_soon),
      .free_soon_tenant (free_soon_tenant),
      .egress_space_ok  (egress_space_ok),
      .wbb_space_ok     (wbb_space_ok),
      .d_valid          (d_valid),
      .d_kind           (d_kind),
      .d_amo            (d_amo),
      .d_id             (d_id),
      .d_tenant         (d_tenant),
      .d_local          (d_local),
      .d_with_data      (d_with_data),
      .d_data           (d_data),
      .d_take           (d_take),
      .m_rd_valid       (rd_valid),
      .m_rd_ready       (rd_ready),
      .m_rd_id          (rd_id),
      .m_rd_local       (rd_local),
      .m_rd_halves      (rd_halves),
      .m_rd_tenant      (rd_tenant),
      .rd_space_ok      (rd_space_ok),
      .s_fill_valid     (fill_valid),
      .s_fill_ready     (fill_ready),
      .s_fill_id        (fill_id),
      .s_fill_half      (fill_half),
      .s_fill_last      (fill_last),
      .s_fill_error     (fill_error),
      .s_fill_data      (fill_data),
      .s_tcf_valid      (tcf_valid),
      .s_tcf_id         (tcf_id),
      .s_tcf_error      (tcf_error),
      .s_tcl_wake_any   (|tcl_wake),
      .tenant_busy      (mshr_busy),
      .tag_done_event   (tag_done_event)
  );

  wbl_l2_commit u_commit (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_check_mode      (cfg_check_mode),
      .maint_op            (maint_op),
      .m_maint_result_valid(maint_result_valid),
      .m_maint_result      (maint_result),
      .s4_hdr              (s4_hdr),
      .s4_be               (s4_be),
      .s4_data             (s4_data),
      .s4_stale            (s4_stale),
      .s4_mstale           (s4_mstale),
      .s4_present          (s4_present),
      .s4_way              (s4_way),
      .s4_entry            (s4_entry),
      .s4_vok              (s4_vok),
      .s4_vway             (s4_vway),
      .s4_ventry           (s4_ventry),
      .s4_mhit             (s4_mhit),
      .s4_mid              (s4_mid),
      .s4_tc_hit           (s4_tc_hit),
      .s4_tc_pend          (s4_tc_pend),
      .s4_tc_alloc_ok      (s4_tc_alloc_ok),
      .s4_tc_tags          (s4_tc_tags),
      .s4_sys              (s4_sys),
      .s4_tc_stale         (s4_tc_stale),
      .s4_tc_same          (s4_tc_same),
      .mshr_id             (q_id),
      .mshr_valid          (q_valid),
      .mshr_tenant         (q_tenant),
      .mshr_tag_only       (q_tag_only),
      .mshr_stale          (q_stale),
      .mshr_done           (q_done),
      .mshr_error          (q_error),
      .mshr_park_ok        (q_park_ok),
      .mshr_installed      (q_installed),
      .mshr_has_amo        (q_has_amo),
      .mshr_count          (q_count),
      .mshr_alloc          (q_alloc),
      .mshr_way            (q_way),
      .mshr_fetched        (q_fetched),
      .mshr_waiting_tags   (q_waiting_tags),
      .mshr_atags          (q_atags),
      .mshr_entry          (q_entry),
      .mshr_head           (q_head),
      .a_tenant            (a_tenant),
      .a_ok                (a_ok),
      .a_id                (a_id),
      .free_now            (free_now),
      .free_tenant         (free_tenant),
      .free_soon           (free_soon),
      .free_soon_tenant    (free_soon_tenant),
      .tag_done_event      (tag_done_event),
      .tcl_wake            (tcl_wake),
      .c_alloc_valid       (c_alloc_valid),
      .c_alloc_way_valid   (c_alloc_way_valid),
      .c_alloc_way         (c_alloc_way),
      .c_alloc_tag_only    (c_alloc_tag_only),
      .c_alloc_tstate      (c_alloc_tstate),
      .c_alloc_halves      (c_alloc_halves),
      .c_alloc_fetched     (c_alloc_fetched),
      .c_alloc_entry       (c_alloc_entry),
      .c_alloc_sys         (c_alloc_sys),
      .c_alloc_tgt_valid   (c_alloc_tgt_valid),
      .c_tgt               (c_tgt),
      .c_park_valid        (c_park_valid),
      .c_rearm_valid       (c_rearm_valid),
      .c_rearm_tstate      (c_rearm_tstate),
      .c_free_valid        (c_free_valid),
      .c_inst_valid        (c_inst_valid),
      .c_inst_ok           (c_inst_ok),
      .c_inst_written      (c_inst_written),
      .c_inst_atags        (c_inst_atags),
      .c_pop_valid         (c_pop_valid),
      .c_end_valid         (c_end_valid),
      .c_entry_valid       (c_entry_valid),
      .c_entry             (c_entry),
      .b_valid             (b_valid),
      .b_local             (b_local),
      .b_tag               (b_tag),
      .b_alloc             (b_alloc),
      .b_alloc_id          (b_alloc_id),
      .sq_valid            (sq_valid),
      .sq_tenant           (sq_tenant),
      .tw_valid            (tw_valid),
      .tw_set              (tw_set),
      .tw_ways             (tw_ways),
      .tw_entry            (tw_entry),
      .tw_tenant           (tw_tenant),
      .touch_valid         (touch_valid),
      .touch_set           (touch_set),
      .touch_way           (touch_way),
      .m_commit_valid      (commit_valid),
      .m_commit_tenant     (commit_tenant),
      .m_commit_flits      (commit_flits),
      .m_squash_valid      (squash_valid),
      .m_squash_tenant     (squash_tenant),
      .m_squash_slot       (squash_slot),
      .m_wake              (wake),
      .egress_space_ok     (egress_space_ok),
      .m_reserve_valid     (reserve_valid),
      .m_reserve_tenant    (reserve_tenant),
      .m_reserve_flits     (reserve_flits),
      .wbb_space_ok        (wbb_space_ok),
      .m_wbb_reserve_valid (wbb_reserve_valid),
      .m_wbb_reserve_tenant(wbb_reserve_tenant),
      .release_ready       (release_ready),
      .release_wake        (release_wake),
      .epoch               (epoch),
      .walk_busy           (walk_busy),
      .walk_clear_valid    (clear_valid),
      .walk_clear_ways     (clear_ways),
      .m_flip_valid        (flip_valid),
      .m_tcu_valid         (tcu_valid),
      .m_tcu_local         (tcu_local),
      .m_tcu_sectors       (tcu_sectors),
      .m_tcu_tag           (tcu_tag),
      .m_tca_valid         (tca_valid),
      .m_tca_local         (tca_local),
      .m_tca_tenant        (tca_tenant),
      .m_tca_id            (tca_id),
      .hit_event           (hit_event),
      .miss_event          (miss_event),
      .s5_set              (s5_set),
      .s5_way              (s5_way),
      .s5_rd_mask          (s5_rd_mask),
      .s5_wr_mask          (s5_wr_mask),
      .s5_w6_mask          (s5_w6_mask),
      .s5_pipe_mask        (s5_pipe_mask),
      .s5_be               (s5_be),
      .s5_data             (s5_data),
      .s5_wbb_valid        (s5_wbb_valid),
      .s5_wbb_victim       (s5_wbb_victim),
      .s5_wbb_local        (s5_wbb_local),
      .s5_wbb_mask         (s5_wbb_mask),
      .s5_wbb_sys          (s5_wbb_sys),
      .s5_wbb_tenant       (s5_wbb_tenant),
      .s5_rsp_valid        (s5_rsp_valid),
      .s5_rsp_tenant       (s5_rsp_tenant),
      .s5_rsp_dst          (s5_rsp_dst),
      .s5_rsp_rid          (s5_rsp_rid),
      .s5_rsp_status       (s5_rsp_status),
      .s5_rsp_sect         (s5_rsp_sect),
      .s5_rsp_atags        (s5_rsp_atags),
      .s5_rsp_fsect        (s5_rsp_fsect),
      .s5_rsp_fatag        (s5_rsp_fatag),
      .s5_amo_valid        (s5_amo_valid),
      .s5_amo_op           (s5_amo_op),
      .s5_amo_wide         (s5_amo_wide),
      .s5_amo_word         (s5_amo_word),
      .s5_amo_operand      (s5_amo_operand),
      .s5_amo_compare      (s5_amo_compare),
      .s5_amo_ram          (s5_amo_ram),
      .s5_amo_wbb          (s5_amo_wbb),
      .s5_amo_fill         (s5_amo_fill)
  );

  wbl_l2_sys u_sys (
      .clk               (clk),
      .rst_n             (rst_n),
      .s4_kind           (s4_hdr[`L2H_KIND_LSB+:`L2K_W]),
      .s4_tenant         (s4_hdr[`L2H_TENANT_LSB+:`WBL_TENANT_W]),
      .s4_op             (s4_hdr[`L2H_OP_LSB+:`WBL_OP_W]),
      .s4_sem            (s4_hdr[`L2H_SEM_LSB+:`WBL_SEM_W]),
      .s4_scope          (s4_hdr[`L2H_SCOPE_LSB+:`WBL_SCOPE_W]),
      .s4_set            (s4_hdr[`L2H_LINE_LSB+3+:8]),
      .s4_stale          (s4_stale),
      .s4_old_ways       (s4_old_ways),
      .s_commit_valid    (commit_valid),
      .s_squash_valid    (squash_valid),
      .sys_accepted_seq  (sys_accepted_seq),
      .sys_done_seq      (sys_done_seq),
      .s5_wbb_valid      (s5_wbb_valid),
      .s5_wbb_sys        (s5_wbb_sys),
      .s5_wbb_tenant     (s5_wbb_tenant),
      .s6_wbb_valid      (wbb_push_valid),
      .s6_wbb_sys        (wbb_push_sys),
      .s6_wbb_tenant     (wbb_push_tenant),
      .release_ready     (release_ready),
      .release_wake      (release_wake),
      .s_flip_valid      (flip_valid),
      .epoch             (epoch),
      .walk_busy         (walk_busy),
      .walk_request      (walk_request),
      .walk_set          (walk_set),
      .s_walk_take       (walk_take),
      .s_walk_take_tenant(pick_tenant),
      .m_clear_valid     (clear_valid),
      .m_clear_ways      (clear_ways)
  );

  wbl_l2_resp u_resp (
      .clk              (clk),
      .rst_n            (rst_n),
      .s5_set           (s5_set),
      .s5_way           (s5_way),
      .s5_rd_mask       (s5_rd_mask),
      .s5_wr_mask       (s5_wr_mask),
      .s5_w6_mask       (s5_w6_mask),
      .s5_pipe_mask     (s5_pipe_mask),
      .s5_be            (s5_be),
      .s5_data          (s5_data),
      .s5_wbb_valid     (s5_wbb_valid),
      .s5_wbb_victim    (s5_wbb_victim),
      .s5_wbb_local     (s5_wbb_local),
      .s5_wbb_mask      (s5_wbb_mask),
      .s5_wbb_sys       (s5_wbb_sys),
      .s5_wbb_tenant    (s5_wbb_tenant),
      .s5_rsp_valid     (s5_rsp_valid),
      .s5_rsp_tenant    (s5_rsp_tenant),
      .s5_rsp_dst       (s5_rsp_dst),
      .s5_rsp_rid       (s5_rsp_rid),
      .s5_rsp_status    (s5_rsp_status),
      .s5_rsp_sect      (s5_rsp_sect),
      .s5_rsp_atags     (s5_rsp_atags),
      .s5_rsp_fsect     (s5_rsp_fsect),
      .s5_rsp_fatag     (s5_rsp_fatag),
      .s5_amo_valid     (s5_amo_valid),
      .s5_amo_op        (s5_amo_op),
      .s5_amo_wide      (s5_amo_wide),
      .s5_amo_word      (s5_amo_word),
      .s5_amo_operand   (s5_amo_operand),
      .s5_amo_compare   (s5_amo_compare),
      .s5_amo_ram       (s5_amo_ram),
      .s5_amo_wbb       (s5_amo_wbb),
      .s5_amo_fill      (s5_amo_fill),
      .ram_en           (ram_en),
      .ram_we           (ram_we),
      .ram_addr         (ram_addr),
      .ram_wdata        (ram_wdata),
      .ram_rd_way       (ram_rd_way),
      .ram_rdata        (ram_rdata),
      .m_wbb_push_valid (wbb_push_valid),
      .m_wbb_push_tenant(wbb_push_tenant),
      .m_wbb_push_local (wbb_push_local),
      .m_wbb_push_data  (wbb_push_data),
      .m_wbb_push_strb  (wbb_push_strb),
      .m_wbb_push_sys   (wbb_push_sys),
      .m_push_valid     (push_valid),
      .m_push_tenant    (push_tenant),
      .m_push_two       (push_two),
      .m_push_flit0     (push_flit0),
      .m_push_flit1     (push_flit1)
  );

  wbl_l2_data u_data (
      .clk   (clk),
      .en    (ram_en),
      .we    (ram_we),
      .addr  (ram_addr),
      .wdata (ram_wdata),
      .rd_way(ram_rd_way),
      .rdata (ram_rdata)
  );

  // status outputs the slice does not use are left open
  /* verilator lint_off PINCONNECTEMPTY */
  wbl_slice_egress u_egress (
      .clk             (clk),
      .rst_n           (rst_n),
      .space_ok        (egress_space_ok),
      .s_reserve_valid (reserve_valid),
      .s_reserve_tenant(reserve_tenant),
      .s_reserve_flits (reserve_flits),
      .s_push_valid    (push_valid),
      .s_push_tenant   (push_tenant),
      .s_push_two      (push_two),
      .s_push_flit0    (push_flit0),
      .s_push_flit1    (push_flit1),
      .m_space_freed   (),
      .m_nonempty      (m_egress_nonempty),
      .s_grant_valid   (s_egress_grant_valid),
      .s_grant_dst     (s_egress_grant_dst),
      .m_flit_valid    (m_egress_flit_valid),
      .m_flit          (m_egress_flit)
  );

  wbl_l2_mem u_mem (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_tag_base        (cfg_tag_base),
      .cfg_quota           (cfg_quota),
      .s_tcl_valid         (tcl_valid),
      .s_tcl_local         (tcl_local),
      .s_tcl_tenant        (tcl_tenant),
      .m_tcl_hit           (tcl_hit),
      .m_tcl_pending       (tcl_pending),
      .m_tcl_alloc_ok      (tcl_alloc_ok),
      .m_tcl_tags          (tcl_tags),
      .m_tcl_wake          (tcl_wake),
      .s_tcu_valid         (tcu_valid),
      .s_tcu_local         (tcu_local),
      .s_tcu_sectors       (tcu_sectors),
      .s_tcu_tag           (tcu_tag),
      .s_tca_valid         (tca_valid),
      .s_tca_local         (tca_local),
      .s_tca_tenant        (tca_tenant),
      .s_tca_id            (tca_id),
      .m_tcf_valid         (tcf_valid),
      .m_tcf_id            (tcf_id),
      .m_tcf_error         (tcf_error),
      .s_wt_check_local    (lookup_local),
      .m_wt_busy           (),
      .m_wbb_space_ok      (wbb_space_ok),
      .s_wbb_reserve_valid (wbb_reserve_valid),
      .s_wbb_reserve_tenant(wbb_reserve_tenant),
      .s_wbb_push_valid    (wbb_push_valid),
      .s_wbb_push_tenant   (wbb_push_tenant),
      .s_wbb_push_local    (wbb_push_local),
      .s_wbb_push_data     (wbb_push_data),
      .s_wbb_push_strb     (wbb_push_strb),
      .s_wbb_push_sys      (wbb_push_sys),
      .s_rd_valid          (rd_valid),
      .s_rd_ready          (rd_ready),
      .s_rd_id             (rd_id),
      .s_rd_local          (rd_local),
      .s_rd_halves         (rd_halves),
      .s_rd_tenant         (rd_tenant),
      .m_rd_space_ok       (rd_space_ok),
      .m_fill_valid        (fill_valid),
      .m_fill_ready        (fill_ready),
      .m_fill_id           (fill_id),
      .m_fill_half         (fill_half),
      .m_fill_last         (fill_last),
      .m_fill_error        (fill_error),
      .m_fill_data         (fill_data),
      .m_tenant_busy       (writes_busy),
      .s_mark_writes       (mark_writes),
      .m_marked_busy       (marked_busy),
      .m_error_valid       (m_error_valid),
      .m_error_addr        (m_error_addr),
      .sys_accepted_seq    (sys_accepted_seq),
      .sys_done_seq        (sys_done_seq),
      .tc_lookups          (),
      .tc_hits             (),
      .m_axi_awvalid       (m_axi_awvalid),
      .m_axi_awready       (m_axi_awready),
      .m_axi_awid          (m_axi_awid),
      .m_axi_awaddr        (m_axi_awaddr),
      .m_axi_awlen         (m_axi_awlen),
      .m_axi_awsize        (m_axi_awsize),
      .m_axi_awburst       (m_axi_awburst),
      .m_axi_awcache       (m_axi_awcache),
      .m_axi_awprot        (m_axi_awprot),
      .m_axi_wvalid        (m_axi_wvalid),
      .m_axi_wready        (m_axi_wready),
      .m_axi_wdata         (m_axi_wdata),
      .m_axi_wstrb         (m_axi_wstrb),
      .m_axi_wlast         (m_axi_wlast),
      .m_axi_bvalid        (m_axi_bvalid),
      .m_axi_bready        (m_axi_bready),
      .m_axi_bid           (m_axi_bid),
      .m_axi_bresp         (m_axi_bresp),
      .m_axi_arvalid       (m_axi_arvalid),
      .m_axi_arready       (m_axi_arready),
      .m_axi_arid          (m_axi_arid),
      .m_axi_araddr        (m_axi_araddr),
      .m_axi_arlen         (m_axi_arlen),
      .m_axi_arsize        (m_axi_arsize),
      .m_axi_arburst       (m_axi_arburst),
      .m_axi_arcache       (m_axi_arcache),
      .m_axi_arprot        (m_axi_arprot),
      .m_axi_rvalid        (m_axi_rvalid),
      .m_axi_rready        (m_axi_rready),
      .m_axi_rid           (m_axi_rid),
      .m_axi_rdata         (m_axi_rdata),
      .m_axi_rresp         (m_axi_rresp),
      .m_axi_rlast         (m_axi_rlast)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // requests held in the slice per tenant, from flit arrival to commit
  reg [4:0] held_reg[0:TN-1];
  wire [2:0] flit_tenant = s_req_flit[`WBL_RQ_TENANT_LSB+:3];
  genvar t;
  generate
    for (t = 0; t < TN; t = t + 1) begin : g_idle
      wire arrive = s_req_flit_valid && (flit_tenant == t);
      wire leave = commit_valid && (commit_tenant == t);
      always @(posedge clk) begin
        if (!rst_n) begin
          held_reg[t] <= 5'd0;
        end else begin
          held_reg[t] <= held_reg[t] + {4'd0, arrive} - (leave ? {3'd0, commit_flits} : 5'd0);
        end
      end
      assign tenant_idle[t] = (held_reg[t] == 5'd0) && !mshr_busy[t] && !writes_busy[t];
    end
  endgenerate

  // host probes are not served yet
  assign s_probe_ready = 1'b0;
  assign m_probe_done_valid = 1'b0;
  assign m_probe_done_id = {`WBL_PROBE_ID_W{1'b0}};
  assign m_probe_done_status = 2'd0;

endmodule
