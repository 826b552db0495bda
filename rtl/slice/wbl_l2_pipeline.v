`include "wbl_defs.vh"
`include "wbl_l2_fields.vh"

module wbl_l2_pipeline (
    input  wire clk,
    input  wire rst_n,
    output wire ready,

    input wire [                `WBL_SLICE_W-1:0] cfg_slice_index,
    input wire [ `WBL_NUM_TENANT*`WBL_MODE_W-1:0] cfg_check_mode,
    input wire [ `WBL_NUM_TENANT*`WBL_LINE_W-1:0] cfg_sys_base,
    input wire [ `WBL_NUM_TENANT*`WBL_LINE_W-1:0] cfg_sys_limit,
    input wire [`WBL_NUM_TENANT*`WBL_WAYS_L2-1:0] cfg_way_mask,
    input wire [`WBL_NUM_TENANT*`WBL_QUOTA_W-1:0] cfg_quota,

    // ingress
    input  wire                       s_pick_valid,
    output wire                       s_pick_ready,
    input  wire                       s_pick_walk,
    input  wire                       s_pick_maint,
    input  wire [                2:0] s_pick_tenant,
    input  wire [                4:0] s_pick_slot,
    input  wire [                1:0] s_pick_flits,
    input  wire [               74:0] s_pick_header,
    input  wire [`WBL_LINE_BYTES-1:0] s_pick_be,
    input  wire [ `WBL_LINE_BITS-1:0] s_pick_data,
    input  wire                       s_arrive_valid,
    input  wire [                2:0] s_arrive_tenant,
    output wire                       m_commit_valid,
    output wire [                2:0] m_commit_tenant,
    output wire [                1:0] m_commit_flits,
    output wire                       m_squash_valid,
    output wire [                2:0] m_squash_tenant,
    output wire [                4:0] m_squash_slot,
    output wire [`WBL_NUM_TENANT-1:0] m_wake,
    output wire                       m_charge_valid,
    output wire [                2:0] m_charge_tenant,

    // maintenance walk
    input  wire                        maint_op,
    input  wire [`WBL_MAINT_SEL_W-1:0] maint_select,
    input  wire [                 2:0] maint_tenant,
    input  wire [     `WBL_LINE_W-1:0] maint_base,
    input  wire [     `WBL_LINE_W-1:0] maint_limit,
    input  wire [                 7:0] maint_set,
    input  wire                        maint_active,
    input  wire                        maint_hold,
    output wire                        maint_result_valid,
    output wire [          `L2R_W-1:0] maint_result,
    output wire [ `WBL_NUM_TENANT-1:0] m_walk_request,
    output wire [ `WBL_NUM_TENANT-1:0] m_walk_again,

    // egress
    input  wire [`WBL_NUM_TENANT-1:0] egress_space_ok,
    output wire                       m_reserve_valid,
    output wire [                2:0] m_reserve_tenant,
    output wire [                1:0] m_reserve_flits,
    output wire                       m_push_valid,
    output wire [                2:0] m_push_tenant,
    output wire                       m_push_two,
    output wire [`WBL_RSP_FLIT_W-1:0] m_push_flit0,
    output wire [`WBL_RSP_FLIT_W-1:0] m_push_flit1,

    // tag cache
    output wire                         m_tag_lookup_valid,
    output wire [`WBL_LOCAL_LINE_W-1:0] m_tag_lookup_local,
    output wire [                  2:0] m_tag_lookup_tenant,
    input  wire                         s_tag_lookup_hit,
    input  wire                         s_tag_lookup_pending,
    input  wire                         s_tag_lookup_alloc_ok,
    input  wire [                 15:0] s_tag_lookup_tags,
    input  wire [  `WBL_NUM_TENANT-1:0] s_tag_lookup_wake,
    output wire                         m_tag_update_valid,
    output wire [`WBL_LOCAL_LINE_W-1:0] m_tag_update_local,
    output wire [                  3:0] m_tag_update_sectors,
    output wire [                  3:0] m_tag_update_tag,
    output wire                         m_tag_alloc_valid,
    output wire [`WBL_LOCAL_LINE_W-1:0] m_tag_alloc_local,
    output wire [                  2:0] m_tag_alloc_tenant,
    output wire [        `L2M_ID_W-1:0] m_tag_alloc_id,
    input  wire                         s_tag_fill_valid,
    input  wire [        `L2M_ID_W-1:0] s_tag_fill_id,
    input  wire                         s_tag_fill_error,

    // write-back buffer
    input  wire [  `WBL_NUM_TENANT-1:0] wbb_space_ok,
    output wire                         m_wbb_reserve_valid,
    output wire [                  2:0] m_wbb_reserve_tenant,
    output wire                         m_wbb_push_valid,
    output wire [                  2:0] m_wbb_push_tenant,
    output wire [`WBL_LOCAL_LINE_W-1:0] m_wbb_push_local,
    output wire [   `WBL_LINE_BITS-1:0] m_wbb_push_data,
    output wire [  `WBL_LINE_BYTES-1:0] m_wbb_push_strb,
    output wire                         m_wbb_push_sys,

    // line reads and fills
    input  wire [  `WBL_NUM_TENANT-1:0] rd_space_ok,
    output wire                         m_rd_valid,
    input  wire                         m_rd_ready,
    output wire [        `L2M_ID_W-1:0] m_rd_id,
    output wire [`WBL_LOCAL_LINE_W-1:0] m_rd_local,
    output wire [                  1:0] m_rd_halves,
    output wire [                  2:0] m_rd_tenant,
    input  wire                         s_fill_valid,
    output wire                         s_fill_ready,
    input  wire [        `L2M_ID_W-1:0] s_fill_id,
    input  wire                         s_fill_half,
    input  wire                         s_fill_last,
    input  wire                         s_fill_error,
    input  wire [   `WBL_HALF_BITS-1:0] s_fill_data,

    // system scope
    input wire [`WBL_NUM_TENANT*8-1:0] sys_accepted_sequence,
    input wire [`WBL_NUM_TENANT*8-1:0] sys_done_sequence,

    // status
    output wire [`WBL_NUM_TENANT-1:0] tenant_busy,
    output wire [`WBL_NUM_TENANT-1:0] hit_event,
    output wire [`WBL_NUM_TENANT-1:0] miss_event,

    // host probe
    input  wire                         s_probe_valid,
    output wire                         s_probe_ready,
    input  wire [  `WBL_PROBE_ID_W-1:0] s_probe_id,
    input  wire [`WBL_LOCAL_LINE_W-1:0] s_probe_local,
    output wire                         m_probe_done_valid,
    input  wire                         m_probe_done_ready,
    output wire [  `WBL_PROBE_ID_W-1:0] m_probe_done_id,
    output wire [                  1:0] m_probe_done_status,
    output wire [`WBL_LOCAL_LINE_W-1:0] m_probe_check_local,
    input  wire                         s_probe_check_busy,
    input  wire                         s_error_valid,
    input  wire [`WBL_LOCAL_LINE_W-1:0] s_error_local
);

  localparam NUM_TENANT = `WBL_NUM_TENANT;
  localparam LOCAL_LINE_W = `WBL_LOCAL_LINE_W;
  localparam MSHR_ID_W = `L2M_ID_W;
  localparam RAM_GROUPS = 16;

  // host probe
  wire                                 probe_slot_valid;
  wire [             LOCAL_LINE_W-1:0] probe_slot_local;
  wire [                 `L2P_W-1:0] probe_slot_index;
  wire                                 probe_slot_take;
  wire                                 probe_acted;
  wire                                 probe_line_wait;
  wire                                 probe_block;
  wire                                 probe_release;
  wire [             LOCAL_LINE_W-1:0] lookup_local;

  // system scope
  wire [               NUM_TENANT-1:0] release_ready;
  wire [               NUM_TENANT-1:0] release_wake;
  wire [               NUM_TENANT-1:0] through_busy;
  wire                                 wbb_push_amo;
  wire                                 flip_valid;
  wire [               NUM_TENANT-1:0] epoch;
  wire [               NUM_TENANT-1:0] walk_busy;

  // maintenance walk
  wire [             NUM_TENANT*8-1:0] walk_set;
  wire                                 walk_hold_valid;
  wire [                          7:0] walk_hold_set;
  wire                                 walk_take;
  wire [                         15:0] s4_old_ways;
  wire                                 clear_valid;
  wire [                         15:0] clear_ways;

  // tag ram
  wire                                 tag_rd_en;
  wire [                          7:0] tag_rd_set;
  wire [      `WBL_WAYS_L2*`L2E_W-1:0] tag_rd_entries;
  wire                                 tag_wr_en;
  wire [                          7:0] tag_wr_set;
  wire [                         15:0] tag_wr_ways;
  wire [                   `L2E_W-1:0] tag_wr_entry;
  wire [                          7:0] plru_set;
  wire [                         14:0] plru_bits;
  wire                                 touch_valid;
  wire [                          7:0] touch_set;
  wire [                          3:0] touch_way;

  // mshr
  wire                                 lookup_valid;
  wire                                 match_hit;
  wire [                MSHR_ID_W-1:0] match_id;
  wire [                MSHR_ID_W-1:0] query_id;
  wire                                 query_valid;
  wire [                          2:0] query_tenant;
  wire                                 query_tag_only;
  wire                                 query_stale;
  wire                                 query_done;
  wire                                 query_error;
  wire                                 query_park_ok;
  wire                                 query_installed;
  wire                                 query_has_amo;
  wire [                          2:0] query_count;
  wire                                 query_alloc;
  wire [                          3:0] query_way;
  wire [                          3:0] query_fetched;
  wire                                 query_waiting_tags;
  wire [                         15:0] query_atags;
  wire [                   `L2T_W-1:0] query_head;
  wire [                          2:0] alloc_tenant;
  wire                                 alloc_ok;
  wire [                MSHR_ID_W-1:0] alloc_id;
  wire                                 mshr_alloc_valid;
  wire                                 mshr_alloc_way_valid;
  wire [                          3:0] mshr_alloc_way;
  wire                                 mshr_alloc_tag_only;
  wire [                          1:0] mshr_alloc_tag_state;
  wire [                          1:0] mshr_alloc_halves;
  wire [                          3:0] mshr_alloc_fetched;
  wire [                         28:0] mshr_alloc_entry;
  wire                                 mshr_alloc_sys;
  wire [                         28:0] query_entry;
  wire                                 mshr_alloc_target_valid;
  wire [                   `L2T_W-1:0] mshr_target;
  wire                                 mshr_park_valid;
  wire                                 mshr_tag_try;
  wire                                 mshr_rearm_valid;
  wire [                          1:0] mshr_rearm_tag_state;
  wire                                 mshr_free_valid;
  wire                                 mshr_install_valid;
  wire                                 mshr_install_ok;
  wire                                 mshr_install_written;
  wire [                         15:0] mshr_install_atags;
  wire                                 mshr_pop_valid;
  wire                                 mshr_end_valid;
  wire                                 mshr_entry_valid;
  wire [                         28:0] mshr_entry;
  wire                                 free_now;
  wire [             LOCAL_LINE_W-1:0] free_local;
  wire [                          2:0] free_tenant;
  wire                                 free_soon;
  wire [                          2:0] free_soon_tenant;
  wire                                 drain_valid;
  wire [                   `L2K_W-1:0] drain_kind;
  wire                                 drain_amo;
  wire [                MSHR_ID_W-1:0] drain_id;
  wire [                          2:0] drain_tenant;
  wire [             LOCAL_LINE_W-1:0] drain_local;
  wire                                 drain_with_data;
  wire [           `WBL_LINE_BITS-1:0] drain_data;
  wire                                 drain_take;
  wire                                 tag_done_event;
  wire [          `WBL_NUM_TENANT-1:0] tag_ready_wake;

  // commit broadcast and tag writes
  wire                                 broadcast_valid;
  wire [             LOCAL_LINE_W-1:0] broadcast_local;
  wire                                 broadcast_alloc;
  wire [                MSHR_ID_W-1:0] broadcast_alloc_id;
  wire                                 front_squash_valid;
  wire [                          2:0] front_squash_tenant;
  wire                                 tag_write_valid;
  wire [                          7:0] tag_write_set;
  wire [                         15:0] tag_write_ways;
  wire [                   `L2E_W-1:0] tag_write_entry;

  // slot at commit
  wire [                   `L2H_W-1:0] s4_header;
  wire [          `WBL_LINE_BYTES-1:0] s4_be;
  wire [           `WBL_LINE_BITS-1:0] s4_data;
  wire                                 s4_stale;
  wire                                 s4_mshr_stale;
  wire                                 s4_present;
  wire [                          3:0] s4_way;
  wire [                   `L2E_W-1:0] s4_entry;
  wire                                 s4_victim_ok;
  wire [                          3:0] s4_victim_way;
  wire [                   `L2E_W-1:0] s4_victim_entry;
  wire                                 s4_mshr_hit;
  wire [                MSHR_ID_W-1:0] s4_mshr_id;
  wire [                MSHR_ID_W-1:0] s4_mshr_id_early;
  wire                                 s4_mshr_id_alloc;
  wire                                 s4_tag_cache_hit;
  wire                                 s4_tag_cache_pending;
  wire                                 s4_tag_cache_alloc_ok;
  wire [                         15:0] s4_tag_cache_tags;
  wire                                 s4_sys;
  wire [                  `WBL_MODE_W-1:0] s4_mode;
  wire [                                3:0] s4_be_sectors;
  wire [                                3:0] s4_full_sectors;
  wire                                 s4_tag_cache_stale;
  wire                                 s4_tag_cache_same;

  // slot after commit
  wire [                          7:0] s5_set;
  wire [                          3:0] s5_way;
  wire [                          3:0] s5_rd_mask;
  wire [                          3:0] s5_wr_mask;
  wire [                          3:0] s5_s6_write_mask;
  wire [                          3:0] s5_pipe_mask;
  wire [          `WBL_LINE_BYTES-1:0] s5_be;
  wire [           `WBL_LINE_BITS-1:0] s5_data;
  wire                                 s5_wbb_valid;
  wire                                 s5_wbb_victim;
  wire [             LOCAL_LINE_W-1:0] s5_wbb_local;
  wire [                          3:0] s5_wbb_mask;
  wire                                 s5_wbb_sys;
  wire [                          2:0] s5_wbb_tenant;
  wire                                 s5_rsp_valid;
  wire [                          2:0] s5_rsp_tenant;
  wire [                          3:0] s5_rsp_dst;
  wire [                          6:0] s5_rsp_rid;
  wire [                          1:0] s5_rsp_status;
  wire [                          3:0] s5_rsp_sectors;
  wire [                         15:0] s5_rsp_atags;
  wire [                          1:0] s5_rsp_fault_sector;
  wire [                          3:0] s5_rsp_fault_atag;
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
  wire [     RAM_GROUPS*8-1:0] ram_addr;
  wire [           `WBL_LINE_BITS-1:0] ram_wdata;
  wire [                          3:0] ram_rd_way;
  wire [           `WBL_LINE_BITS-1:0] ram_rdata;

  wbl_l2_tags u_tags (
      .clk        (clk),
      .rst_n      (rst_n),
      .ready      (ready),
      .rd_en      (tag_rd_en),
      .rd_set     (tag_rd_set),
      .rd_entries (tag_rd_entries),
      .wr_en      (tag_wr_en),
      .wr_set     (tag_wr_set),
      .wr_ways    (tag_wr_ways),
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
      .ready          (ready),
      .cfg_way_mask   (cfg_way_mask),
      .cfg_sys_base   (cfg_sys_base),
      .cfg_sys_limit  (cfg_sys_limit),
      .cfg_check_mode (cfg_check_mode),
      .s_pick_valid   (s_pick_valid),
      .s_pick_ready   (s_pick_ready),
      .s_pick_tenant  (s_pick_tenant),
      .s_pick_walk    (s_pick_walk),
      .s_pick_slot    (s_pick_slot),
      .s_pick_flits   (s_pick_flits),
      .s_pick_hdr     (s_pick_header),
      .s_pick_be      (s_pick_be),
      .s_pick_data    (s_pick_data),
      .s_pick_maint   (s_pick_maint),
      .m_charge_valid (m_charge_valid),
      .m_charge_tenant(m_charge_tenant),
      .slice_id       (cfg_slice_index),
      .maint_set      (maint_set),
      .maint_active   (maint_active),
      .maint_select   (maint_select),
      .maint_tenant   (maint_tenant),
      .maint_base     (maint_base),
      .maint_limit    (maint_limit),
      .maint_hold     (maint_hold),
      .walk_hold_valid(walk_hold_valid),
      .walk_hold_set  (walk_hold_set),
      .epoch          (epoch),
      .walk_set       (walk_set),
      .m_walk_take    (walk_take),
      .b_flip         (flip_valid),
      .d_valid        (drain_valid),
      .d_kind         (drain_kind),
      .d_amo          (drain_amo),
      .d_id           (drain_id),
      .d_tenant       (drain_tenant),
      .d_local        (drain_local),
      .d_with_data    (drain_with_data),
      .d_data         (drain_data),
      .d_take         (drain_take),
      .p_valid        (probe_slot_valid),
      .p_local        (probe_slot_local),
      .p_index        (probe_slot_index),
      .p_take         (probe_slot_take),
      .b_valid        (broadcast_valid),
      .b_local        (broadcast_local),
      .b_alloc        (broadcast_alloc),
      .b_alloc_id     (broadcast_alloc_id),
      .b_free         (free_now),
      .b_free_local   (free_local),
      .b_tca          (m_tag_alloc_valid),
      .b_tcu          (m_tag_update_valid),
      .sq_valid       (front_squash_valid),
      .sq_tenant      (front_squash_tenant),
      .tw_valid       (tag_write_valid),
      .tw_set         (tag_write_set),
      .tw_ways        (tag_write_ways),
      .tw_entry       (tag_write_entry),
      .tag_rd_en      (tag_rd_en),
      .tag_rd_set     (tag_rd_set),
      .tag_rd_entries (tag_rd_entries),
      .tag_wr_en      (tag_wr_en),
      .tag_wr_set     (tag_wr_set),
      .tag_wr_ways    (tag_wr_ways),
      .tag_wr_entry   (tag_wr_entry),
      .plru_set       (plru_set),
      .plru_bits      (plru_bits),
      .lookup_valid   (lookup_valid),
      .lookup_local   (lookup_local),
      .match_hit      (match_hit),
      .match_id       (match_id),
      .m_tcl_valid    (m_tag_lookup_valid),
      .m_tcl_local    (m_tag_lookup_local),
      .m_tcl_tenant   (m_tag_lookup_tenant),
      .s_tcl_hit      (s_tag_lookup_hit),
      .s_tcl_pending  (s_tag_lookup_pending),
      .s_tcl_alloc_ok (s_tag_lookup_alloc_ok),
      .s_tcl_tags     (s_tag_lookup_tags),
      .s4_hdr         (s4_header),
      .s4_be          (s4_be),
      .s4_be_sectors  (s4_be_sectors),
      .s4_full_sectors(s4_full_sectors),
      .s4_data        (s4_data),
      .s4_stale       (s4_stale),
      .s4_mstale      (s4_mshr_stale),
      .s4_present     (s4_present),
      .s4_way         (s4_way),
      .s4_entry       (s4_entry),
      .s4_vok         (s4_victim_ok),
      .s4_vway        (s4_victim_way),
      .s4_ventry      (s4_victim_entry),
      .s4_mhit        (s4_mshr_hit),
      .s4_mid         (s4_mshr_id),
      .s4_mid_early   (s4_mshr_id_early),
      .s4_mid_alloc   (s4_mshr_id_alloc),
      .s4_tc_hit      (s4_tag_cache_hit),
      .s4_tc_pend     (s4_tag_cache_pending),
      .s4_tc_alloc_ok (s4_tag_cache_alloc_ok),
      .s4_tc_tags     (s4_tag_cache_tags),
      .s4_sys         (s4_sys),
      .s4_mode        (s4_mode),
      .s4_tc_stale    (s4_tag_cache_stale),
      .s4_tc_same     (s4_tag_cache_same),
      .s4_old_ways    (s4_old_ways)
  );

  // quotas change only at an apply, so the mshr takes them from a register
  reg [`WBL_NUM_TENANT*`WBL_QUOTA_W-1:0] cfg_quota_reg;

  always @(posedge clk) begin
    cfg_quota_reg <= cfg_quota;
  end

  wbl_l2_mshr u_mshr (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_quota        (cfg_quota_reg),
      .lookup_valid     (lookup_valid),
      .lookup_local     (lookup_local),
      .match_hit        (match_hit),
      .match_id         (match_id),
      .q_id             (query_id),
      .q_next_id        (s4_mshr_id_early),
      .q_next_alloc     (s4_mshr_id_alloc),
      .q_valid          (query_valid),
      .q_tenant         (query_tenant),
      .q_tag_only       (query_tag_only),
      .q_stale          (query_stale),
      .q_done           (query_done),
      .q_error          (query_error),
      .q_park_ok        (query_park_ok),
      .q_installed      (query_installed),
      .q_has_amo        (query_has_amo),
      .q_count          (query_count),
      .q_alloc          (query_alloc),
      .q_way            (query_way),
      .q_fetched        (query_fetched),
      .q_waiting_tags   (query_waiting_tags),
      .q_atags          (query_atags),
      .q_entry          (query_entry),
      .q_head           (query_head),
      .a_tenant         (alloc_tenant),
      .a_ok             (alloc_ok),
      .a_id             (alloc_id),
      .c_alloc_valid    (mshr_alloc_valid),
      .c_alloc_local    (broadcast_local),
      .c_alloc_way_valid(mshr_alloc_way_valid),
      .c_alloc_way      (mshr_alloc_way),
      .c_alloc_tag_only (mshr_alloc_tag_only),
      .c_alloc_tstate   (mshr_alloc_tag_state),
      .c_alloc_halves   (mshr_alloc_halves),
      .c_alloc_fetched  (mshr_alloc_fetched),
      .c_alloc_entry    (mshr_alloc_entry),
      .c_alloc_sys      (mshr_alloc_sys),
      .c_alloc_tgt_valid(mshr_alloc_target_valid),
      .c_alloc_tgt      (mshr_target),
      .c_park_valid     (mshr_park_valid),
      .c_park_id        (query_id),
      .c_park_tgt       (mshr_target),
      .c_tag_try        (mshr_tag_try),
      .c_rearm_valid    (mshr_rearm_valid),
      .c_rearm_id       (query_id),
      .c_rearm_tstate   (mshr_rearm_tag_state),
      .c_free_valid     (mshr_free_valid),
      .c_free_id        (query_id),
      .c_inst_valid     (mshr_install_valid),
      .c_inst_id        (query_id),
      .c_inst_ok        (mshr_install_ok),
      .c_inst_written   (mshr_install_written),
      .c_inst_atags     (mshr_install_atags),
      .c_pop_valid      (mshr_pop_valid),
      .c_pop_id         (query_id),
      .c_end_valid      (mshr_end_valid),
      .c_end_id         (query_id),
      .c_entry_valid    (mshr_entry_valid),
      .c_entry_id       (query_id),
      .c_entry          (mshr_entry),
      .s_flip_valid     (flip_valid),
      .s_flip_tenant    (s4_header[`L2H_TENANT_LSB+:`WBL_TENANT_W]),
      .free_now         (free_now),
      .free_local       (free_local),
      .free_tenant      (free_tenant),
      .free_soon        (free_soon),
      .free_soon_tenant (free_soon_tenant),
      .egress_space_ok  (egress_space_ok),
      .wbb_space_ok     (wbb_space_ok),
      .d_valid          (drain_valid),
      .d_kind           (drain_kind),
      .d_amo            (drain_amo),
      .d_id             (drain_id),
      .d_tenant         (drain_tenant),
      .d_local          (drain_local),
      .d_with_data      (drain_with_data),
      .d_data           (drain_data),
      .d_take           (drain_take),
      .m_rd_valid       (m_rd_valid),
      .m_rd_ready       (m_rd_ready),
      .m_rd_id          (m_rd_id),
      .m_rd_local       (m_rd_local),
      .m_rd_halves      (m_rd_halves),
      .m_rd_tenant      (m_rd_tenant),
      .rd_space_ok      (rd_space_ok),
      .s_fill_valid     (s_fill_valid),
      .s_fill_ready     (s_fill_ready),
      .s_fill_id        (s_fill_id),
      .s_fill_half      (s_fill_half),
      .s_fill_last      (s_fill_last),
      .s_fill_error     (s_fill_error),
      .s_fill_data      (s_fill_data),
      .s_tcf_valid      (s_tag_fill_valid),
      .s_tcf_id         (s_tag_fill_id),
      .s_tcf_error      (s_tag_fill_error),
      .s_tcl_wake       (s_tag_lookup_wake),
      .tenant_busy      (tenant_busy),
      .tag_done_event   (tag_done_event),
      .tag_ready_wake   (tag_ready_wake)
  );

  wbl_l2_commit u_commit (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .maint_op               (maint_op),
      .m_maint_result_valid   (maint_result_valid),
      .m_maint_result         (maint_result),
      .s4_header              (s4_header),
      .s4_be                  (s4_be),
      .s4_be_sectors          (s4_be_sectors),
      .s4_full_sectors        (s4_full_sectors),
      .s4_data                (s4_data),
      .s4_stale               (s4_stale),
      .s4_mshr_stale          (s4_mshr_stale),
      .s4_present             (s4_present),
      .s4_way                 (s4_way),
      .s4_entry               (s4_entry),
      .s4_victim_ok           (s4_victim_ok),
      .s4_victim_way          (s4_victim_way),
      .s4_victim_entry        (s4_victim_entry),
      .s4_mshr_hit            (s4_mshr_hit),
      .s4_mshr_id             (s4_mshr_id),
      .s4_tag_cache_hit       (s4_tag_cache_hit),
      .s4_tag_cache_pending   (s4_tag_cache_pending),
      .s4_tag_cache_alloc_ok  (s4_tag_cache_alloc_ok),
      .s4_tag_cache_tags      (s4_tag_cache_tags),
      .s4_sys                 (s4_sys),
      .s4_mode                (s4_mode),
      .s4_tag_cache_stale     (s4_tag_cache_stale),
      .s4_tag_cache_same      (s4_tag_cache_same),
      .query_id               (query_id),
      .query_valid            (query_valid),
      .query_tenant           (query_tenant),
      .query_tag_only         (query_tag_only),
      .query_stale            (query_stale),
      .query_done             (query_done),
      .query_error            (query_error),
      .query_park_ok          (query_park_ok),
      .query_installed        (query_installed),
      .query_has_amo          (query_has_amo),
      .query_count            (query_count),
      .query_alloc            (query_alloc),
      .query_way              (query_way),
      .query_fetched          (query_fetched),
      .query_waiting_tags     (query_waiting_tags),
      .query_atags            (query_atags),
      .query_entry            (query_entry),
      .query_head             (query_head),
      .alloc_tenant           (alloc_tenant),
      .alloc_ok               (alloc_ok),
      .alloc_id               (alloc_id),
      .free_now               (free_now),
      .free_tenant            (free_tenant),
      .free_soon              (free_soon),
      .free_soon_tenant       (free_soon_tenant),
      .tag_done_event         (tag_done_event),
      .tag_lookup_wake        (s_tag_lookup_wake | tag_ready_wake),
      .probe_block            (probe_block),
      .probe_release          (probe_release),
      .m_probe_acted          (probe_acted),
      .m_probe_line_wait      (probe_line_wait),
      .mshr_alloc_valid       (mshr_alloc_valid),
      .mshr_alloc_way_valid   (mshr_alloc_way_valid),
      .mshr_alloc_way         (mshr_alloc_way),
      .mshr_alloc_tag_only    (mshr_alloc_tag_only),
      .mshr_alloc_tag_state   (mshr_alloc_tag_state),
      .mshr_alloc_halves      (mshr_alloc_halves),
      .mshr_alloc_fetched     (mshr_alloc_fetched),
      .mshr_alloc_entry       (mshr_alloc_entry),
      .mshr_alloc_sys         (mshr_alloc_sys),
      .mshr_alloc_target_valid(mshr_alloc_target_valid),
      .mshr_target            (mshr_target),
      .mshr_park_valid        (mshr_park_valid),
      .mshr_tag_try           (mshr_tag_try),
      .mshr_rearm_valid       (mshr_rearm_valid),
      .mshr_rearm_tag_state   (mshr_rearm_tag_state),
      .mshr_free_valid        (mshr_free_valid),
      .mshr_install_valid     (mshr_install_valid),
      .mshr_install_ok        (mshr_install_ok),
      .mshr_install_written   (mshr_install_written),
      .mshr_install_atags     (mshr_install_atags),
      .mshr_pop_valid         (mshr_pop_valid),
      .mshr_end_valid         (mshr_end_valid),
      .mshr_entry_valid       (mshr_entry_valid),
      .mshr_entry             (mshr_entry),
      .broadcast_valid        (broadcast_valid),
      .broadcast_local        (broadcast_local),
      .broadcast_alloc        (broadcast_alloc),
      .broadcast_alloc_id     (broadcast_alloc_id),
      .front_squash_valid     (front_squash_valid),
      .front_squash_tenant    (front_squash_tenant),
      .tag_write_valid        (tag_write_valid),
      .tag_write_set          (tag_write_set),
      .tag_write_ways         (tag_write_ways),
      .tag_write_entry        (tag_write_entry),
      .touch_valid            (touch_valid),
      .touch_set              (touch_set),
      .touch_way              (touch_way),
      .m_commit_valid         (m_commit_valid),
      .m_commit_tenant        (m_commit_tenant),
      .m_commit_flits         (m_commit_flits),
      .m_squash_valid         (m_squash_valid),
      .m_squash_tenant        (m_squash_tenant),
      .m_squash_slot          (m_squash_slot),
      .m_wake                 (m_wake),
      .egress_space_ok        (egress_space_ok),
      .m_reserve_valid        (m_reserve_valid),
      .m_reserve_tenant       (m_reserve_tenant),
      .m_reserve_flits        (m_reserve_flits),
      .wbb_space_ok           (wbb_space_ok),
      .m_wbb_reserve_valid    (m_wbb_reserve_valid),
      .m_wbb_reserve_tenant   (m_wbb_reserve_tenant),
      .release_ready          (release_ready),
      .release_wake           (release_wake),
      .m_through_busy         (through_busy),
      .epoch                  (epoch),
      .walk_busy              (walk_busy),
      .walk_clear_valid       (clear_valid),
      .walk_clear_ways        (clear_ways),
      .m_flip_valid           (flip_valid),
      .m_tag_update_valid     (m_tag_update_valid),
      .m_tag_update_local     (m_tag_update_local),
      .m_tag_update_sectors   (m_tag_update_sectors),
      .m_tag_update_tag       (m_tag_update_tag),
      .m_tag_alloc_valid      (m_tag_alloc_valid),
      .m_tag_alloc_local      (m_tag_alloc_local),
      .m_tag_alloc_tenant     (m_tag_alloc_tenant),
      .m_tag_alloc_id         (m_tag_alloc_id),
      .hit_event              (hit_event),
      .miss_event             (miss_event),
      .s5_set                 (s5_set),
      .s5_way                 (s5_way),
      .s5_rd_mask             (s5_rd_mask),
      .s5_wr_mask             (s5_wr_mask),
      .s5_s6_write_mask       (s5_s6_write_mask),
      .s5_pipe_mask           (s5_pipe_mask),
      .s5_be                  (s5_be),
      .s5_data                (s5_data),
      .s5_wbb_valid           (s5_wbb_valid),
      .s5_wbb_victim          (s5_wbb_victim),
      .s5_wbb_local           (s5_wbb_local),
      .s5_wbb_mask            (s5_wbb_mask),
      .s5_wbb_sys             (s5_wbb_sys),
      .s5_wbb_tenant          (s5_wbb_tenant),
      .s5_rsp_valid           (s5_rsp_valid),
      .s5_rsp_tenant          (s5_rsp_tenant),
      .s5_rsp_dst             (s5_rsp_dst),
      .s5_rsp_rid             (s5_rsp_rid),
      .s5_rsp_status          (s5_rsp_status),
      .s5_rsp_sectors         (s5_rsp_sectors),
      .s5_rsp_atags           (s5_rsp_atags),
      .s5_rsp_fault_sector    (s5_rsp_fault_sector),
      .s5_rsp_fault_atag      (s5_rsp_fault_atag),
      .s5_amo_valid           (s5_amo_valid),
      .s5_amo_op              (s5_amo_op),
      .s5_amo_wide            (s5_amo_wide),
      .s5_amo_word            (s5_amo_word),
      .s5_amo_operand         (s5_amo_operand),
      .s5_amo_compare         (s5_amo_compare),
      .s5_amo_ram             (s5_amo_ram),
      .s5_amo_wbb             (s5_amo_wbb),
      .s5_amo_fill            (s5_amo_fill)
  );

  wbl_l2_sys u_sys (
      .clk               (clk),
      .rst_n             (rst_n),
      .s4_kind           (s4_header[`L2H_KIND_LSB+:`L2K_W]),
      .s4_tenant         (s4_header[`L2H_TENANT_LSB+:`WBL_TENANT_W]),
      .s4_op             (s4_header[`L2H_OP_LSB+:`WBL_OP_W]),
      .s4_sem            (s4_header[`L2H_SEM_LSB+:`WBL_SEM_W]),
      .s4_scope          (s4_header[`L2H_SCOPE_LSB+:`WBL_SCOPE_W]),
      .s4_set            (s4_header[`L2H_LINE_LSB+3+:8]),
      .s4_stale          (s4_stale),
      .s4_old_ways       (s4_old_ways),
      .s_commit_valid    (m_commit_valid),
      .s_squash_valid    (m_squash_valid),
      .sys_accepted_seq  (sys_accepted_sequence),
      .sys_done_seq      (sys_done_sequence),
      .s5_wbb_valid      (s5_wbb_valid),
      .s5_wbb_sys        (s5_wbb_sys),
      .s5_wbb_tenant     (s5_wbb_tenant),
      .s5_amo_wbb        (s5_amo_wbb),
      .s5_amo_tenant     (s5_rsp_tenant),
      .s6_wbb_valid      (m_wbb_push_valid),
      .s6_wbb_amo        (wbb_push_amo),
      .s6_wbb_sys        (m_wbb_push_sys),
      .s6_wbb_tenant     (m_wbb_push_tenant),
      .release_ready     (release_ready),
      .release_wake      (release_wake),
      .through_busy      (through_busy),
      .s_flip_valid      (flip_valid),
      .epoch             (epoch),
      .walk_busy         (walk_busy),
      .walk_request      (m_walk_request),
      .walk_again        (m_walk_again),
      .walk_set          (walk_set),
      .s_walk_take       (walk_take),
      .s_walk_take_tenant(s_pick_tenant),
      .m_clear_valid     (clear_valid),
      .m_clear_ways      (clear_ways),
      .m_hold_valid      (walk_hold_valid),
      .m_hold_set        (walk_hold_set)
  );

  wbl_l2_resp #(
      .RAM_GROUPS(RAM_GROUPS)
  ) u_resp (
      .clk              (clk),
      .rst_n            (rst_n),
      .s5_set           (s5_set),
      .s5_way           (s5_way),
      .s5_rd_mask       (s5_rd_mask),
      .s5_wr_mask       (s5_wr_mask),
      .s5_w6_mask       (s5_s6_write_mask),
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
      .s5_rsp_sect      (s5_rsp_sectors),
      .s5_rsp_atags     (s5_rsp_atags),
      .s5_rsp_fsect     (s5_rsp_fault_sector),
      .s5_rsp_fatag     (s5_rsp_fault_atag),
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
      .m_wbb_push_valid (m_wbb_push_valid),
      .m_wbb_push_tenant(m_wbb_push_tenant),
      .m_wbb_push_local (m_wbb_push_local),
      .m_wbb_push_data  (m_wbb_push_data),
      .m_wbb_push_strb  (m_wbb_push_strb),
      .m_wbb_push_sys   (m_wbb_push_sys),
      .m_wbb_push_amo   (wbb_push_amo),
      .m_push_valid     (m_push_valid),
      .m_push_tenant    (m_push_tenant),
      .m_push_two       (m_push_two),
      .m_push_flit0     (m_push_flit0),
      .m_push_flit1     (m_push_flit1)
  );

  wbl_l2_data #(
      .RAM_GROUPS(RAM_GROUPS)
  ) u_data (
      .clk   (clk),
      .en    (ram_en),
      .we    (ram_we),
      .addr  (ram_addr),
      .wdata (ram_wdata),
      .rd_way(ram_rd_way),
      .rdata (ram_rdata)
  );

  wbl_slice_probe u_probe (
      .clk                (clk),
      .rst_n              (rst_n),
      .ready              (ready),
      .s_probe_valid      (s_probe_valid),
      .s_probe_ready      (s_probe_ready),
      .s_probe_id         (s_probe_id),
      .s_probe_local      (s_probe_local),
      .m_probe_done_valid (m_probe_done_valid),
      .m_probe_done_ready (m_probe_done_ready),
      .m_probe_done_id    (m_probe_done_id),
      .m_probe_done_status(m_probe_done_status),
      .m_slot_valid       (probe_slot_valid),
      .m_slot_local       (probe_slot_local),
      .m_slot_index       (probe_slot_index),
      .s_slot_take        (probe_slot_take),
      .s_arrive_valid     (s_arrive_valid),
      .s_arrive_tenant    (s_arrive_tenant),
      .s_commit_valid     (m_commit_valid),
      .s_commit_tenant    (m_commit_tenant),
      .s_commit_flits     (m_commit_flits),
      .s4_kind            (s4_header[`L2H_KIND_LSB+:`L2K_W]),
      .s4_tenant          (s4_header[`L2H_TENANT_LSB+:`WBL_TENANT_W]),
      .s4_index           (s4_header[`L2H_RID_LSB+:`L2P_W]),
      .s4_local           (s4_header[`L2H_LINE_LSB+3+:LOCAL_LINE_W]),
      .s_acted            (probe_acted),
      .s_line_wait        (probe_line_wait),
      .m_block            (probe_block),
      .m_release          (probe_release),
      .s_free_valid       (free_now),
      .s_free_local       (free_local),
      .m_check_local      (m_probe_check_local),
      .s_check_busy       (s_probe_check_busy),
      .s_error_valid      (s_error_valid),
      .s_error_local      (s_error_local)
  );

endmodule
