`include "wbl_defs.vh"
`include "wbl_l2_fields.vh"

module wbl_l2_back (
    input wire clk,
    input wire rst_n,

    // ingress
    input  wire [                2:0] s_pick_tenant,
    output wire                       m_commit_valid,
    output wire [                2:0] m_commit_tenant,
    output wire [                1:0] m_commit_flits,
    output wire                       m_squash_valid,
    output wire [                2:0] m_squash_tenant,
    output wire [                4:0] m_squash_slot,
    output wire [`WBL_NUM_TENANT-1:0] m_wake,

    // maintenance walk
    input  wire                       maint_op,
    output wire                       maint_result_valid,
    output wire [         `L2R_W-1:0] maint_result,
    output wire [`WBL_NUM_TENANT-1:0] m_walk_request,
    output wire [`WBL_NUM_TENANT-1:0] m_walk_again,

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
    output wire                         m_tag_update_valid,
    output wire [`WBL_LOCAL_LINE_W-1:0] m_tag_update_local,
    output wire [                  3:0] m_tag_update_sectors,
    output wire [                  3:0] m_tag_update_tag,
    output wire                         m_tag_alloc_valid,
    output wire [`WBL_LOCAL_LINE_W-1:0] m_tag_alloc_local,
    output wire [                  2:0] m_tag_alloc_tenant,
    output wire [        `L2M_ID_W-1:0] m_tag_alloc_id,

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

    // system scope
    input wire [`WBL_NUM_TENANT*8-1:0] sys_accepted_sequence,
    input wire [`WBL_NUM_TENANT*8-1:0] sys_done_sequence,

    // status
    output wire [`WBL_NUM_TENANT-1:0] hit_event,
    output wire [`WBL_NUM_TENANT-1:0] miss_event,

    // host probe
    output wire probe_acted,
    output wire probe_line_wait,
    input  wire probe_block,
    input  wire probe_release,

    // system epoch
    output wire                       flip_valid,
    output wire [`WBL_NUM_TENANT-1:0] epoch,

    // parked system-acquire markers
    output wire                         marker_offer_valid,
    output wire [                  4:0] marker_offer_index,
    output wire [                  2:0] marker_offer_tenant,
    output wire [       `WBL_RID_W-1:0] marker_offer_rid,
    input  wire                         marker_offer_take,
    output wire [  `WBL_NUM_TENANT-1:0] marker_busy,

    // system walk
    output wire [`WBL_NUM_TENANT*8-1:0] walk_set,
    output wire                         walk_hold_valid,
    output wire [                  7:0] walk_hold_set,
    input  wire                         walk_take,
    input  wire [                 15:0] s4_old_ways,

    // tag ram
    output wire       touch_valid,
    output wire [7:0] touch_set,
    output wire [3:0] touch_way,

    // mshr
    output wire [      `L2M_ID_W-1:0] query_id,
    input  wire                       query_valid,
    input  wire [                2:0] query_tenant,
    input  wire                       query_tag_only,
    input  wire                       query_stale,
    input  wire                       query_done,
    input  wire                       query_error,
    input  wire                       query_park_ok,
    input  wire                       query_installed,
    input  wire                       query_has_amo,
    input  wire [                2:0] query_count,
    input  wire                       query_alloc,
    input  wire [                3:0] query_way,
    input  wire [                3:0] query_fetched,
    input  wire                       query_waiting_tags,
    input  wire [               15:0] query_atags,
    input  wire [         `L2T_W-1:0] query_head,
    output wire [                2:0] alloc_tenant,
    input  wire                       alloc_ok,
    input  wire [      `L2M_ID_W-1:0] alloc_id,
    output wire                       mshr_alloc_valid,
    output wire                       mshr_alloc_way_valid,
    output wire [                3:0] mshr_alloc_way,
    output wire                       mshr_alloc_tag_only,
    output wire [                1:0] mshr_alloc_tag_state,
    output wire [                1:0] mshr_alloc_halves,
    output wire [                3:0] mshr_alloc_fetched,
    output wire [               28:0] mshr_alloc_entry,
    output wire                       mshr_alloc_sys,
    input  wire [               28:0] query_entry,
    output wire                       mshr_alloc_target_valid,
    output wire [         `L2T_W-1:0] mshr_target,
    output wire                       mshr_park_valid,
    output wire                       mshr_tag_try,
    output wire                       mshr_rearm_valid,
    output wire [                1:0] mshr_rearm_tag_state,
    output wire                       mshr_free_valid,
    output wire                       mshr_install_valid,
    output wire                       mshr_install_ok,
    output wire                       mshr_install_written,
    output wire [               15:0] mshr_install_atags,
    output wire                       mshr_pop_valid,
    output wire                       mshr_end_valid,
    output wire                       mshr_entry_valid,
    output wire [               28:0] mshr_entry,
    input  wire                       free_now,
    input  wire [                2:0] free_tenant,
    input  wire                       free_soon,
    input  wire [                2:0] free_soon_tenant,
    input  wire                       tag_done_event,
    input  wire [`WBL_NUM_TENANT-1:0] tag_ready_wake,

    // commit broadcast and tag writes
    output wire                         broadcast_valid,
    output wire [`WBL_LOCAL_LINE_W-1:0] broadcast_local,
    output wire                         broadcast_alloc,
    output wire [        `L2M_ID_W-1:0] broadcast_alloc_id,
    output wire                         front_squash_valid,
    output wire [                  2:0] front_squash_tenant,
    output wire                         tag_write_valid,
    output wire [                  7:0] tag_write_set,
    output wire [                 15:0] tag_write_ways,
    output wire [           `L2E_W-1:0] tag_write_entry,

    // slot at commit
    input wire [         `L2H_W-1:0] s4_header,
    input wire [`WBL_LINE_BYTES-1:0] s4_be,
    input wire [ `WBL_LINE_BITS-1:0] s4_data,
    input wire                       s4_stale,
    input wire                       s4_mshr_stale,
    input wire                       s4_present,
    input wire [                3:0] s4_way,
    input wire [         `L2E_W-1:0] s4_entry,
    input wire                       s4_victim_ok,
    input wire [                3:0] s4_victim_way,
    input wire [         `L2E_W-1:0] s4_victim_entry,
    input wire                       s4_mshr_hit,
    input wire [      `L2M_ID_W-1:0] s4_mshr_id,
    input wire                       s4_tag_cache_hit,
    input wire                       s4_tag_cache_pending,
    input wire                       s4_tag_cache_alloc_ok,
    input wire [               15:0] s4_tag_cache_tags,
    input wire                       s4_sys,
    input wire [    `WBL_MODE_W-1:0] s4_mode,
    input wire [                3:0] s4_be_sectors,
    input wire [                3:0] s4_full_sectors,
    input wire                       s4_tag_cache_stale,
    input wire                       s4_tag_cache_same
);

  localparam NUM_TENANT = `WBL_NUM_TENANT;
  localparam LOCAL_LINE_W = `WBL_LOCAL_LINE_W;
  localparam RAM_GROUPS = 16;

  // system scope
  wire [               NUM_TENANT-1:0] release_ready;
  wire [               NUM_TENANT-1:0] release_wake;
  wire [               NUM_TENANT-1:0] through_busy;
  wire                                 wbb_push_amo;
  wire [               NUM_TENANT-1:0] walk_busy;
  wire [              `WBL_NUM_SM-1:0] marker_room;
  wire                                 marker_ready;
  wire                                 marker_park;
  wire                                 marker_answer;

  // maintenance walk
  wire                                 clear_valid;
  wire [                         15:0] clear_ways;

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
  wire                                 s5_rsp_async;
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
  wire [             RAM_GROUPS*8-1:0] ram_addr;
  wire [           `WBL_LINE_BITS-1:0] ram_wdata;
  wire [                          3:0] ram_rd_way;
  wire [           `WBL_LINE_BITS-1:0] ram_rdata;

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
      .tag_ready_wake         (tag_ready_wake),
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
      .marker_room            (marker_room),
      .marker_ready           (marker_ready),
      .m_marker_park          (marker_park),
      .m_marker_answer        (marker_answer),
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
      .s5_rsp_async           (s5_rsp_async),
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

  wbl_l2_sys_markers u_markers (
      .clk            (clk),
      .rst_n          (rst_n),
      .s4_kind        (s4_header[`L2H_KIND_LSB+:`L2K_W]),
      .s4_tenant      (s4_header[`L2H_TENANT_LSB+:`WBL_TENANT_W]),
      .s4_src         (s4_header[`L2H_SRC_LSB+:`WBL_SM_W]),
      .s4_rid         (s4_header[`L2H_RID_LSB+:`WBL_RID_W]),
      .s4_index       (s4_header[`L2H_PSLOT_LSB+:5]),
      .s_park_valid   (marker_park),
      .s_answer_valid (marker_answer),
      .s_flip_valid   (flip_valid),
      .walk_busy      (walk_busy),
      .egress_space_ok(egress_space_ok),
      .m_room         (marker_room),
      .m_ready        (marker_ready),
      .m_busy         (marker_busy),
      .m_offer_valid  (marker_offer_valid),
      .m_offer_index  (marker_offer_index),
      .m_offer_tenant (marker_offer_tenant),
      .m_offer_rid    (marker_offer_rid),
      .s_offer_take   (marker_offer_take)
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
      .s5_rsp_async     (s5_rsp_async),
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

endmodule
