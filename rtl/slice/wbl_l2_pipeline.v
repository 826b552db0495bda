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
    input  wire [  `WBL_NUM_TENANT-1:0] s_tag_lookup_room,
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

  // host probe
  wire                       probe_slot_valid;
  wire [   LOCAL_LINE_W-1:0] probe_slot_local;
  wire [         `L2P_W-1:0] probe_slot_index;
  wire                       probe_slot_take;
  wire                       probe_acted;
  wire                       probe_line_wait;
  wire                       probe_block;
  wire                       probe_release;

  // system scope
  wire                       flip_valid;
  wire [     NUM_TENANT-1:0] epoch;

  // parked system-acquire markers
  wire                       marker_offer_valid;
  wire [                4:0] marker_offer_index;
  wire [                2:0] marker_offer_tenant;
  wire [     `WBL_RID_W-1:0] marker_offer_rid;
  wire                       marker_offer_take;
  wire [     NUM_TENANT-1:0] marker_busy;
  wire [     NUM_TENANT-1:0] mshr_busy;

  // maintenance walk
  wire [   NUM_TENANT*8-1:0] walk_set;
  wire                       walk_hold_valid;
  wire [                7:0] walk_hold_set;
  wire                       walk_take;
  wire [               15:0] s4_old_ways;

  // tag ram
  wire                       touch_valid;
  wire [                7:0] touch_set;
  wire [                3:0] touch_way;

  // mshr
  wire [      MSHR_ID_W-1:0] query_id;
  wire                       query_valid;
  wire [                2:0] query_tenant;
  wire                       query_tag_only;
  wire                       query_stale;
  wire                       query_done;
  wire                       query_error;
  wire                       query_park_ok;
  wire                       query_installed;
  wire                       query_has_amo;
  wire [                2:0] query_count;
  wire                       query_alloc;
  wire [                3:0] query_way;
  wire [                3:0] query_fetched;
  wire                       query_waiting_tags;
  wire [               15:0] query_atags;
  wire [         `L2T_W-1:0] query_head;
  wire [                2:0] alloc_tenant;
  wire                       alloc_ok;
  wire [      MSHR_ID_W-1:0] alloc_id;
  wire                       mshr_alloc_valid;
  wire                       mshr_alloc_way_valid;
  wire [                3:0] mshr_alloc_way;
  wire                       mshr_alloc_tag_only;
  wire [                1:0] mshr_alloc_tag_state;
  wire [                1:0] mshr_alloc_halves;
  wire [                3:0] mshr_alloc_fetched;
  wire [               28:0] mshr_alloc_entry;
  wire                       mshr_alloc_sys;
  wire [               28:0] query_entry;
  wire                       mshr_alloc_target_valid;
  wire [         `L2T_W-1:0] mshr_target;
  wire                       mshr_park_valid;
  wire                       mshr_tag_try;
  wire                       mshr_rearm_valid;
  wire [                1:0] mshr_rearm_tag_state;
  wire                       mshr_free_valid;
  wire                       mshr_install_valid;
  wire                       mshr_install_ok;
  wire                       mshr_install_written;
  wire [               15:0] mshr_install_atags;
  wire                       mshr_pop_valid;
  wire                       mshr_end_valid;
  wire                       mshr_entry_valid;
  wire [               28:0] mshr_entry;
  wire                       free_now;
  wire [   LOCAL_LINE_W-1:0] free_local;
  wire [                2:0] free_tenant;
  wire                       free_soon;
  wire [                2:0] free_soon_tenant;
  wire                       tag_done_event;
  wire [`WBL_NUM_TENANT-1:0] tag_ready_wake;

  // commit broadcast and tag writes
  wire                       broadcast_valid;
  wire [   LOCAL_LINE_W-1:0] broadcast_local;
  wire                       broadcast_alloc;
  wire [      MSHR_ID_W-1:0] broadcast_alloc_id;
  wire                       front_squash_valid;
  wire [                2:0] front_squash_tenant;
  wire                       tag_write_valid;
  wire [                7:0] tag_write_set;
  wire [               15:0] tag_write_ways;
  wire [         `L2E_W-1:0] tag_write_entry;

  // slot at commit
  wire [         `L2H_W-1:0] s4_header;
  wire [`WBL_LINE_BYTES-1:0] s4_be;
  wire [ `WBL_LINE_BITS-1:0] s4_data;
  wire                       s4_stale;
  wire                       s4_mshr_stale;
  wire                       s4_present;
  wire [                3:0] s4_way;
  wire [         `L2E_W-1:0] s4_entry;
  wire                       s4_victim_ok;
  wire [                3:0] s4_victim_way;
  wire [         `L2E_W-1:0] s4_victim_entry;
  wire                       s4_mshr_hit;
  wire [      MSHR_ID_W-1:0] s4_mshr_id;
  wire                       s4_tag_cache_hit;
  wire                       s4_tag_cache_pending;
  wire                       s4_tag_cache_alloc_ok;
  wire [               15:0] s4_tag_cache_tags;
  wire                       s4_sys;
  wire [    `WBL_MODE_W-1:0] s4_mode;
  wire [                3:0] s4_be_sectors;
  wire [                3:0] s4_full_sectors;
  wire                       s4_tag_cache_stale;
  wire                       s4_tag_cache_same;

  wbl_l2_lookup u_lookup (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ready                  (ready),
      .cfg_slice_index        (cfg_slice_index),
      .cfg_check_mode         (cfg_check_mode),
      .cfg_sys_base           (cfg_sys_base),
      .cfg_sys_limit          (cfg_sys_limit),
      .cfg_way_mask           (cfg_way_mask),
      .cfg_quota              (cfg_quota),
      .s_pick_valid           (s_pick_valid),
      .s_pick_ready           (s_pick_ready),
      .s_pick_walk            (s_pick_walk),
      .s_pick_maint           (s_pick_maint),
      .s_pick_tenant          (s_pick_tenant),
      .s_pick_slot            (s_pick_slot),
      .s_pick_flits           (s_pick_flits),
      .s_pick_header          (s_pick_header),
      .s_pick_be              (s_pick_be),
      .s_pick_data            (s_pick_data),
      .m_charge_valid         (m_charge_valid),
      .m_charge_tenant        (m_charge_tenant),
      .maint_select           (maint_select),
      .maint_tenant           (maint_tenant),
      .maint_base             (maint_base),
      .maint_limit            (maint_limit),
      .maint_set              (maint_set),
      .maint_active           (maint_active),
      .maint_hold             (maint_hold),
      .egress_space_ok        (egress_space_ok),
      .m_tag_lookup_valid     (m_tag_lookup_valid),
      .m_tag_lookup_local     (m_tag_lookup_local),
      .m_tag_lookup_tenant    (m_tag_lookup_tenant),
      .s_tag_lookup_hit       (s_tag_lookup_hit),
      .s_tag_lookup_pending   (s_tag_lookup_pending),
      .s_tag_lookup_alloc_ok  (s_tag_lookup_alloc_ok),
      .s_tag_lookup_tags      (s_tag_lookup_tags),
      .s_tag_lookup_wake      (s_tag_lookup_wake),
      .s_tag_lookup_room      (s_tag_lookup_room),
      .m_tag_update_valid     (m_tag_update_valid),
      .m_tag_alloc_valid      (m_tag_alloc_valid),
      .s_tag_fill_valid       (s_tag_fill_valid),
      .s_tag_fill_id          (s_tag_fill_id),
      .s_tag_fill_error       (s_tag_fill_error),
      .wbb_space_ok           (wbb_space_ok),
      .rd_space_ok            (rd_space_ok),
      .m_rd_valid             (m_rd_valid),
      .m_rd_ready             (m_rd_ready),
      .m_rd_id                (m_rd_id),
      .m_rd_local             (m_rd_local),
      .m_rd_halves            (m_rd_halves),
      .m_rd_tenant            (m_rd_tenant),
      .s_fill_valid           (s_fill_valid),
      .s_fill_ready           (s_fill_ready),
      .s_fill_id              (s_fill_id),
      .s_fill_half            (s_fill_half),
      .s_fill_last            (s_fill_last),
      .s_fill_error           (s_fill_error),
      .s_fill_data            (s_fill_data),
      .tenant_busy            (mshr_busy),
      .probe_slot_valid       (probe_slot_valid),
      .probe_slot_local       (probe_slot_local),
      .probe_slot_index       (probe_slot_index),
      .probe_slot_take        (probe_slot_take),
      .marker_slot_valid      (marker_offer_valid),
      .marker_slot_index      (marker_offer_index),
      .marker_slot_tenant     (marker_offer_tenant),
      .marker_slot_rid        (marker_offer_rid),
      .marker_slot_take       (marker_offer_take),
      .flip_valid             (flip_valid),
      .epoch                  (epoch),
      .walk_set               (walk_set),
      .walk_hold_valid        (walk_hold_valid),
      .walk_hold_set          (walk_hold_set),
      .walk_take              (walk_take),
      .s4_old_ways            (s4_old_ways),
      .touch_valid            (touch_valid),
      .touch_set              (touch_set),
      .touch_way              (touch_way),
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
      .query_head             (query_head),
      .alloc_tenant           (alloc_tenant),
      .alloc_ok               (alloc_ok),
      .alloc_id               (alloc_id),
      .mshr_alloc_valid       (mshr_alloc_valid),
      .mshr_alloc_way_valid   (mshr_alloc_way_valid),
      .mshr_alloc_way         (mshr_alloc_way),
      .mshr_alloc_tag_only    (mshr_alloc_tag_only),
      .mshr_alloc_tag_state   (mshr_alloc_tag_state),
      .mshr_alloc_halves      (mshr_alloc_halves),
      .mshr_alloc_fetched     (mshr_alloc_fetched),
      .mshr_alloc_entry       (mshr_alloc_entry),
      .mshr_alloc_sys         (mshr_alloc_sys),
      .query_entry            (query_entry),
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
      .free_now               (free_now),
      .free_local             (free_local),
      .free_tenant            (free_tenant),
      .free_soon              (free_soon),
      .free_soon_tenant       (free_soon_tenant),
      .tag_done_event         (tag_done_event),
      .tag_ready_wake         (tag_ready_wake),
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
      .s4_header              (s4_header),
      .s4_be                  (s4_be),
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
      .s4_be_sectors          (s4_be_sectors),
      .s4_full_sectors        (s4_full_sectors),
      .s4_tag_cache_stale     (s4_tag_cache_stale),
      .s4_tag_cache_same      (s4_tag_cache_same)
  );

  // a parked marker keeps its tenant busy
  assign tenant_busy = mshr_busy | marker_busy;

  wbl_l2_back u_back (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .s_pick_tenant          (s_pick_tenant),
      .m_commit_valid         (m_commit_valid),
      .m_commit_tenant        (m_commit_tenant),
      .m_commit_flits         (m_commit_flits),
      .m_squash_valid         (m_squash_valid),
      .m_squash_tenant        (m_squash_tenant),
      .m_squash_slot          (m_squash_slot),
      .m_wake                 (m_wake),
      .maint_op               (maint_op),
      .maint_result_valid     (maint_result_valid),
      .maint_result           (maint_result),
      .m_walk_request         (m_walk_request),
      .m_walk_again           (m_walk_again),
      .egress_space_ok        (egress_space_ok),
      .m_reserve_valid        (m_reserve_valid),
      .m_reserve_tenant       (m_reserve_tenant),
      .m_reserve_flits        (m_reserve_flits),
      .m_push_valid           (m_push_valid),
      .m_push_tenant          (m_push_tenant),
      .m_push_two             (m_push_two),
      .m_push_flit0           (m_push_flit0),
      .m_push_flit1           (m_push_flit1),
      .m_tag_update_valid     (m_tag_update_valid),
      .m_tag_update_local     (m_tag_update_local),
      .m_tag_update_sectors   (m_tag_update_sectors),
      .m_tag_update_tag       (m_tag_update_tag),
      .m_tag_alloc_valid      (m_tag_alloc_valid),
      .m_tag_alloc_local      (m_tag_alloc_local),
      .m_tag_alloc_tenant     (m_tag_alloc_tenant),
      .m_tag_alloc_id         (m_tag_alloc_id),
      .wbb_space_ok           (wbb_space_ok),
      .m_wbb_reserve_valid    (m_wbb_reserve_valid),
      .m_wbb_reserve_tenant   (m_wbb_reserve_tenant),
      .m_wbb_push_valid       (m_wbb_push_valid),
      .m_wbb_push_tenant      (m_wbb_push_tenant),
      .m_wbb_push_local       (m_wbb_push_local),
      .m_wbb_push_data        (m_wbb_push_data),
      .m_wbb_push_strb        (m_wbb_push_strb),
      .m_wbb_push_sys         (m_wbb_push_sys),
      .sys_accepted_sequence  (sys_accepted_sequence),
      .sys_done_sequence      (sys_done_sequence),
      .hit_event              (hit_event),
      .miss_event             (miss_event),
      .probe_acted            (probe_acted),
      .probe_line_wait        (probe_line_wait),
      .probe_block            (probe_block),
      .probe_release          (probe_release),
      .flip_valid             (flip_valid),
      .marker_offer_valid     (marker_offer_valid),
      .marker_offer_index     (marker_offer_index),
      .marker_offer_tenant    (marker_offer_tenant),
      .marker_offer_rid       (marker_offer_rid),
      .marker_offer_take      (marker_offer_take),
      .marker_busy            (marker_busy),
      .epoch                  (epoch),
      .walk_set               (walk_set),
      .walk_hold_valid        (walk_hold_valid),
      .walk_hold_set          (walk_hold_set),
      .walk_take              (walk_take),
      .s4_old_ways            (s4_old_ways),
      .touch_valid            (touch_valid),
      .touch_set              (touch_set),
      .touch_way              (touch_way),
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
      .query_head             (query_head),
      .alloc_tenant           (alloc_tenant),
      .alloc_ok               (alloc_ok),
      .alloc_id               (alloc_id),
      .mshr_alloc_valid       (mshr_alloc_valid),
      .mshr_alloc_way_valid   (mshr_alloc_way_valid),
      .mshr_alloc_way         (mshr_alloc_way),
      .mshr_alloc_tag_only    (mshr_alloc_tag_only),
      .mshr_alloc_tag_state   (mshr_alloc_tag_state),
      .mshr_alloc_halves      (mshr_alloc_halves),
      .mshr_alloc_fetched     (mshr_alloc_fetched),
      .mshr_alloc_entry       (mshr_alloc_entry),
      .mshr_alloc_sys         (mshr_alloc_sys),
      .query_entry            (query_entry),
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
      .free_now               (free_now),
      .free_tenant            (free_tenant),
      .free_soon              (free_soon),
      .free_soon_tenant       (free_soon_tenant),
      .tag_done_event         (tag_done_event),
      .tag_ready_wake         (tag_ready_wake),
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
      .s4_header              (s4_header),
      .s4_be                  (s4_be),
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
      .s4_be_sectors          (s4_be_sectors),
      .s4_full_sectors        (s4_full_sectors),
      .s4_tag_cache_stale     (s4_tag_cache_stale),
      .s4_tag_cache_same      (s4_tag_cache_same)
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
