`include "wbl_defs.vh"
`include "wbl_l2_fields.vh"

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
    output wire [    `WBL_NUM_SM-1:0] m_egress_multiple,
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

    // host probe
    input  wire                         s_probe_valid,
    output wire                         s_probe_ready,
    input  wire [  `WBL_PROBE_ID_W-1:0] s_probe_id,
    input  wire [`WBL_LOCAL_LINE_W-1:0] s_probe_local,
    output wire                         m_probe_done_valid,
    input  wire                         m_probe_done_ready,
    output wire [  `WBL_PROBE_ID_W-1:0] m_probe_done_id,
    output wire [                  1:0] m_probe_done_status
);

  localparam NUM_TENANT = `WBL_NUM_TENANT;
  localparam LOCAL_LINE_W = `WBL_LOCAL_LINE_W;
  localparam MSHR_ID_W = `L2M_ID_W;

  // ingress pick
  wire                        pick_valid;
  wire                        pick_ready;
  wire                        pick_walk;
  wire                        pick_maint;
  wire [                 2:0] pick_tenant;
  wire [                 4:0] pick_slot;
  wire [                 1:0] pick_flits;
  wire [                74:0] pick_header;
  wire [ `WBL_LINE_BYTES-1:0] pick_be;
  wire [  `WBL_LINE_BITS-1:0] pick_data;
  wire                        commit_valid;
  wire [                 2:0] commit_tenant;
  wire [                 1:0] commit_flits;
  wire                        squash_valid;
  wire [                 2:0] squash_tenant;
  wire [                 4:0] squash_slot;
  wire [      NUM_TENANT-1:0] wake;
  wire                        charge_valid;
  wire [                 2:0] charge_tenant;

  // egress
  wire [      NUM_TENANT-1:0] egress_space_ok;
  wire                        reserve_valid;
  wire [                 2:0] reserve_tenant;
  wire [                 1:0] reserve_flits;
  wire                        push_valid;
  wire [                 2:0] push_tenant;
  wire                        push_two;
  wire [ `WBL_RSP_FLIT_W-1:0] push_flit0;
  wire [ `WBL_RSP_FLIT_W-1:0] push_flit1;

  // memory side
  wire                        tag_lookup_valid;
  wire [    LOCAL_LINE_W-1:0] tag_lookup_local;
  wire [                 2:0] tag_lookup_tenant;
  wire                        tag_lookup_hit;
  wire                        tag_lookup_pending;
  wire                        tag_lookup_alloc_ok;
  wire [                15:0] tag_lookup_tags;
  wire [      NUM_TENANT-1:0] tag_lookup_wake;
  wire [      NUM_TENANT-1:0] tag_lookup_room;
  wire                        tag_update_valid;
  wire [    LOCAL_LINE_W-1:0] tag_update_local;
  wire [                 3:0] tag_update_sectors;
  wire [                 3:0] tag_update_tag;
  wire                        tag_alloc_valid;
  wire [    LOCAL_LINE_W-1:0] tag_alloc_local;
  wire [                 2:0] tag_alloc_tenant;
  wire [       MSHR_ID_W-1:0] tag_alloc_id;
  wire                        tag_fill_valid;
  wire [       MSHR_ID_W-1:0] tag_fill_id;
  wire                        tag_fill_error;
  wire [      NUM_TENANT-1:0] wbb_space_ok;
  wire                        wbb_reserve_valid;
  wire [                 2:0] wbb_reserve_tenant;
  wire                        wbb_push_valid;
  wire [                 2:0] wbb_push_tenant;
  wire [    LOCAL_LINE_W-1:0] wbb_push_local;
  wire [  `WBL_LINE_BITS-1:0] wbb_push_data;
  wire [ `WBL_LINE_BYTES-1:0] wbb_push_strb;
  wire                        wbb_push_sys;
  wire                        rd_valid;
  wire                        rd_ready;
  wire [       MSHR_ID_W-1:0] rd_id;
  wire [    LOCAL_LINE_W-1:0] rd_local;
  wire [                 1:0] rd_halves;
  wire [                 2:0] rd_tenant;
  wire                        fill_valid;
  wire                        fill_ready;
  wire [       MSHR_ID_W-1:0] fill_id;
  wire                        fill_half;
  wire                        fill_last;
  wire                        fill_error;
  wire [  `WBL_HALF_BITS-1:0] fill_data;
  wire [    NUM_TENANT*8-1:0] sys_accepted_sequence;
  wire [    NUM_TENANT*8-1:0] sys_done_sequence;
  wire [      NUM_TENANT-1:0] rd_space_ok;

  // maintenance walk
  wire                        maint_req;
  wire                        maint_grant;
  wire [                 7:0] maint_set;
  wire                        maint_active;
  wire                        maint_hold;
  wire                        tag_clean_start;
  wire                        tag_clean_range;
  wire [                24:0] tag_clean_first;
  wire [                24:0] tag_clean_last;
  wire                        tag_clean_done;
  wire                        maint_op;
  wire [`WBL_MAINT_SEL_W-1:0] maint_select;
  wire [                 2:0] maint_tenant;
  wire [     `WBL_LINE_W-1:0] maint_base;
  wire [     `WBL_LINE_W-1:0] maint_limit;
  wire                        maint_result_valid;
  wire [          `L2R_W-1:0] maint_result;
  wire                        mark_writes;
  wire                        marked_busy;
  wire [      NUM_TENANT-1:0] walk_request;
  wire [      NUM_TENANT-1:0] walk_again;

  // status
  wire                        tag_ready;
  wire [      NUM_TENANT-1:0] writes_busy;
  wire [      NUM_TENANT-1:0] mshr_busy;

  assign ready = tag_ready;

  wbl_slice_ingress u_ingress (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_flit_valid    (s_req_flit_valid),
      .s_flit          (s_req_flit),
      .m_credit_valid  (m_req_credit_valid),
      .m_credit_tenant (m_req_credit_tenant),
      .m_credit_count  (m_req_credit_count),
      .cfg_weight      (cfg_weight),
      .m_pick_valid    (pick_valid),
      .m_pick_ready    (pick_ready),
      .m_pick_walk     (pick_walk),
      .m_pick_tenant   (pick_tenant),
      .m_pick_slot     (pick_slot),
      .m_pick_flits    (pick_flits),
      .m_pick_hdr      (pick_header),
      .m_pick_be       (pick_be),
      .m_pick_data     (pick_data),
      .s_commit_valid  (commit_valid),
      .s_commit_tenant (commit_tenant),
      .s_commit_flits  (commit_flits),
      .s_squash_valid  (squash_valid),
      .s_squash_tenant (squash_tenant),
      .s_squash_slot   (squash_slot),
      .s_wake          (wake),
      .s_charge_valid  (charge_valid),
      .s_charge_tenant (charge_tenant),
      .s_walk_request  (walk_request),
      .s_walk_again    (walk_again),
      .cfg_maint_weight(cfg_maint_weight),
      .s_maint_req     (maint_req),
      .m_maint_grant   (maint_grant),
      .m_pick_maint    (pick_maint)
  );

  wbl_slice_maint u_maint (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_cmd_start      (s_maint_start),
      .s_cmd_op         (s_maint_op),
      .s_cmd_select     (s_maint_select),
      .s_cmd_tenant     (s_maint_tenant),
      .s_cmd_base       (s_maint_base),
      .s_cmd_limit      (s_maint_limit),
      .m_done           (m_maint_done),
      .op               (maint_op),
      .select           (maint_select),
      .tenant           (maint_tenant),
      .base             (maint_base),
      .limit            (maint_limit),
      .m_walk_req       (maint_req),
      .s_walk_grant     (maint_grant),
      .m_walk_set       (maint_set),
      .m_walk_active    (maint_active),
      .m_hold           (maint_hold),
      .s_result_valid   (maint_result_valid),
      .s_result         (maint_result),
      .m_tag_clean_start(tag_clean_start),
      .m_tag_clean_range(tag_clean_range),
      .m_tag_clean_first(tag_clean_first),
      .m_tag_clean_last (tag_clean_last),
      .s_tag_clean_done (tag_clean_done),
      .m_mark_writes    (mark_writes),
      .s_marked_busy    (marked_busy)
  );

  wire [LOCAL_LINE_W-1:0] probe_check_local;
  wire                    probe_check_busy;

  wbl_l2_pipeline u_pipeline (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ready                (tag_ready),
      .cfg_slice_index      (cfg_slice_index),
      .cfg_check_mode       (cfg_check_mode),
      .cfg_sys_base         (cfg_sys_base),
      .cfg_sys_limit        (cfg_sys_limit),
      .cfg_way_mask         (cfg_way_mask),
      .cfg_quota            (cfg_quota),
      .s_pick_valid         (pick_valid),
      .s_pick_ready         (pick_ready),
      .s_pick_walk          (pick_walk),
      .s_pick_maint         (pick_maint),
      .s_pick_tenant        (pick_tenant),
      .s_pick_slot          (pick_slot),
      .s_pick_flits         (pick_flits),
      .s_pick_header        (pick_header),
      .s_pick_be            (pick_be),
      .s_pick_data          (pick_data),
      .s_arrive_valid       (s_req_flit_valid),
      .s_arrive_tenant      (s_req_flit[`WBL_RQ_TENANT_MSB:`WBL_RQ_TENANT_LSB]),
      .m_commit_valid       (commit_valid),
      .m_commit_tenant      (commit_tenant),
      .m_commit_flits       (commit_flits),
      .m_squash_valid       (squash_valid),
      .m_squash_tenant      (squash_tenant),
      .m_squash_slot        (squash_slot),
      .m_wake               (wake),
      .m_charge_valid       (charge_valid),
      .m_charge_tenant      (charge_tenant),
      .maint_op             (maint_op),
      .maint_select         (maint_select),
      .maint_tenant         (maint_tenant),
      .maint_base           (maint_base),
      .maint_limit          (maint_limit),
      .maint_set            (maint_set),
      .maint_active         (maint_active),
      .maint_hold           (maint_hold),
      .maint_result_valid   (maint_result_valid),
      .maint_result         (maint_result),
      .m_walk_request       (walk_request),
      .m_walk_again         (walk_again),
      .egress_space_ok      (egress_space_ok),
      .m_reserve_valid      (reserve_valid),
      .m_reserve_tenant     (reserve_tenant),
      .m_reserve_flits      (reserve_flits),
      .m_push_valid         (push_valid),
      .m_push_tenant        (push_tenant),
      .m_push_two           (push_two),
      .m_push_flit0         (push_flit0),
      .m_push_flit1         (push_flit1),
      .m_tag_lookup_valid   (tag_lookup_valid),
      .m_tag_lookup_local   (tag_lookup_local),
      .m_tag_lookup_tenant  (tag_lookup_tenant),
      .s_tag_lookup_hit     (tag_lookup_hit),
      .s_tag_lookup_pending (tag_lookup_pending),
      .s_tag_lookup_alloc_ok(tag_lookup_alloc_ok),
      .s_tag_lookup_tags    (tag_lookup_tags),
      .s_tag_lookup_wake    (tag_lookup_wake),
      .s_tag_lookup_room    (tag_lookup_room),
      .m_tag_update_valid   (tag_update_valid),
      .m_tag_update_local   (tag_update_local),
      .m_tag_update_sectors (tag_update_sectors),
      .m_tag_update_tag     (tag_update_tag),
      .m_tag_alloc_valid    (tag_alloc_valid),
      .m_tag_alloc_local    (tag_alloc_local),
      .m_tag_alloc_tenant   (tag_alloc_tenant),
      .m_tag_alloc_id       (tag_alloc_id),
      .s_tag_fill_valid     (tag_fill_valid),
      .s_tag_fill_id        (tag_fill_id),
      .s_tag_fill_error     (tag_fill_error),
      .wbb_space_ok         (wbb_space_ok),
      .m_wbb_reserve_valid  (wbb_reserve_valid),
      .m_wbb_reserve_tenant (wbb_reserve_tenant),
      .m_wbb_push_valid     (wbb_push_valid),
      .m_wbb_push_tenant    (wbb_push_tenant),
      .m_wbb_push_local     (wbb_push_local),
      .m_wbb_push_data      (wbb_push_data),
      .m_wbb_push_strb      (wbb_push_strb),
      .m_wbb_push_sys       (wbb_push_sys),
      .s_probe_valid        (s_probe_valid),
      .s_probe_ready        (s_probe_ready),
      .s_probe_id           (s_probe_id),
      .s_probe_local        (s_probe_local),
      .m_probe_done_valid   (m_probe_done_valid),
      .m_probe_done_ready   (m_probe_done_ready),
      .m_probe_done_id      (m_probe_done_id),
      .m_probe_done_status  (m_probe_done_status),
      .m_probe_check_local  (probe_check_local),
      .s_probe_check_busy   (probe_check_busy),
      .s_error_valid        (m_error_valid),
      .s_error_local        (m_error_addr[`WBL_AXI_ADDR_W-1:7]),
      .rd_space_ok          (rd_space_ok),
      .m_rd_valid           (rd_valid),
      .m_rd_ready           (rd_ready),
      .m_rd_id              (rd_id),
      .m_rd_local           (rd_local),
      .m_rd_halves          (rd_halves),
      .m_rd_tenant          (rd_tenant),
      .s_fill_valid         (fill_valid),
      .s_fill_ready         (fill_ready),
      .s_fill_id            (fill_id),
      .s_fill_half          (fill_half),
      .s_fill_last          (fill_last),
      .s_fill_error         (fill_error),
      .s_fill_data          (fill_data),
      .sys_accepted_sequence(sys_accepted_sequence),
      .sys_done_sequence    (sys_done_sequence),
      .tenant_busy          (mshr_busy),
      .hit_event            (hit_event),
      .miss_event           (miss_event)
  );

  // status outputs the slice does not use are left open
  /* verilator lint_off PINCONNECTEMPTY */
  wbl_slice_egress u_egress (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_weight      (cfg_weight),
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
      .m_multiple      (m_egress_multiple),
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
      .s_tcl_valid         (tag_lookup_valid),
      .s_tcl_local         (tag_lookup_local),
      .s_tcl_tenant        (tag_lookup_tenant),
      .m_tcl_hit           (tag_lookup_hit),
      .m_tcl_pending       (tag_lookup_pending),
      .m_tcl_alloc_ok      (tag_lookup_alloc_ok),
      .m_tcl_tags          (tag_lookup_tags),
      .m_tcl_wake          (tag_lookup_wake),
      .m_tcl_room          (tag_lookup_room),
      .s_tcu_valid         (tag_update_valid),
      .s_tcu_local         (tag_update_local),
      .s_tcu_sectors       (tag_update_sectors),
      .s_tcu_tag           (tag_update_tag),
      .s_tca_valid         (tag_alloc_valid),
      .s_tca_local         (tag_alloc_local),
      .s_tca_tenant        (tag_alloc_tenant),
      .s_tca_id            (tag_alloc_id),
      .m_tcf_valid         (tag_fill_valid),
      .m_tcf_id            (tag_fill_id),
      .m_tcf_error         (tag_fill_error),
      .s_tag_clean_start   (tag_clean_start),
      .s_tag_clean_range   (tag_clean_range),
      .s_tag_clean_first   (tag_clean_first),
      .s_tag_clean_last    (tag_clean_last),
      .m_tag_clean_done    (tag_clean_done),
      .s_wt_check_local    (probe_check_local),
      .m_wt_busy           (probe_check_busy),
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
      .sys_accepted_seq    (sys_accepted_sequence),
      .sys_done_seq        (sys_done_sequence),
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
  reg [4:0] held_reg[0:NUM_TENANT-1];
  wire [2:0] flit_tenant = s_req_flit[`WBL_RQ_TENANT_LSB+:3];
  genvar t;
  generate
    for (t = 0; t < NUM_TENANT; t = t + 1) begin : g_idle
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


endmodule
