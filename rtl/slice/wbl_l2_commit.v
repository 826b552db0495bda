`include "wbl_defs.vh"
`include "wbl_l2_fields.vh"

module wbl_l2_commit (
    input wire                                   clk,
    input wire                                   rst_n,
    input wire                                   maint_op,
    output wire                                  m_maint_result_valid,
    output wire [                    `L2R_W-1:0] m_maint_result,

    // slot at commit
    input wire [          `L2H_W-1:0] s4_header,
    input wire [ `WBL_LINE_BYTES-1:0] s4_be,
    input wire [                 3:0] s4_be_sectors,
    input wire [                 3:0] s4_full_sectors,
    input wire [  `WBL_LINE_BITS-1:0] s4_data,
    input wire                        s4_stale,
    input wire                        s4_mshr_stale,
    input wire                        s4_present,
    input wire [                 3:0] s4_way,
    input wire [          `L2E_W-1:0] s4_entry,
    input wire                        s4_victim_ok,
    input wire [                 3:0] s4_victim_way,
    input wire [          `L2E_W-1:0] s4_victim_entry,
    input wire                        s4_mshr_hit,
    input wire [       `L2M_ID_W-1:0] s4_mshr_id,
    input wire                        s4_tag_cache_hit,
    input wire                        s4_tag_cache_pending,
    input wire                        s4_tag_cache_alloc_ok,
    input wire [`WBL_LINE_ATAG_W-1:0] s4_tag_cache_tags,
    input wire                        s4_sys,
    input wire [     `WBL_MODE_W-1:0] s4_mode,
    input wire                        s4_tag_cache_stale,
    input wire                        s4_tag_cache_same,

    // live mshr state
    output wire [       `L2M_ID_W-1:0] query_id,
    input  wire                        query_valid,
    input  wire [   `WBL_TENANT_W-1:0] query_tenant,
    input  wire                        query_tag_only,
    input  wire                        query_stale,
    input  wire                        query_done,
    input  wire                        query_error,
    input  wire                        query_park_ok,
    input  wire                        query_installed,
    input  wire                        query_has_amo,
    input  wire [                 2:0] query_count,
    input  wire                        query_alloc,
    input  wire [                 3:0] query_way,
    input  wire [                 3:0] query_fetched,
    input  wire                        query_waiting_tags,
    input  wire [`WBL_LINE_ATAG_W-1:0] query_atags,
    input  wire [                28:0] query_entry,
    input  wire [          `L2T_W-1:0] query_head,
    output wire [   `WBL_TENANT_W-1:0] alloc_tenant,
    input  wire                        alloc_ok,
    input  wire [       `L2M_ID_W-1:0] alloc_id,
    input  wire                        free_now,
    input  wire [   `WBL_TENANT_W-1:0] free_tenant,
    input  wire                        free_soon,
    input  wire [   `WBL_TENANT_W-1:0] free_soon_tenant,
    input  wire                        tag_done_event,
    input  wire [ `WBL_NUM_TENANT-1:0] tag_ready_wake,

    // host probe
    input  wire probe_block,
    input  wire probe_release,
    output wire m_probe_acted,
    output wire m_probe_line_wait,

    // mshr actions
    output wire                        mshr_alloc_valid,
    output wire                        mshr_alloc_way_valid,
    output wire [                 3:0] mshr_alloc_way,
    output wire                        mshr_alloc_tag_only,
    output wire [                 1:0] mshr_alloc_tag_state,
    output wire [                 1:0] mshr_alloc_halves,
    output wire [                 3:0] mshr_alloc_fetched,
    output wire [                28:0] mshr_alloc_entry,
    output wire                        mshr_alloc_sys,
    output wire                        mshr_alloc_target_valid,
    output wire [          `L2T_W-1:0] mshr_target,
    output wire                        mshr_park_valid,
    output wire                        mshr_tag_try,
    output wire                        mshr_rearm_valid,
    output wire [                 1:0] mshr_rearm_tag_state,
    output wire                        mshr_free_valid,
    output wire                        mshr_install_valid,
    output wire                        mshr_install_ok,
    output wire                        mshr_install_written,
    output wire [`WBL_LINE_ATAG_W-1:0] mshr_install_atags,
    output wire                        mshr_pop_valid,
    output wire                        mshr_end_valid,
    output wire                        mshr_entry_valid,
    output wire [                28:0] mshr_entry,

    // broadcast to younger slots
    output wire                         broadcast_valid,
    output wire [`WBL_LOCAL_LINE_W-1:0] broadcast_local,
    output wire                         broadcast_alloc,
    output wire [        `L2M_ID_W-1:0] broadcast_alloc_id,
    output wire                         front_squash_valid,
    output wire [    `WBL_TENANT_W-1:0] front_squash_tenant,

    // tag ram write and replacement
    output wire                     tag_write_valid,
    output wire [              7:0] tag_write_set,
    output wire [             15:0] tag_write_ways,
    output wire [       `L2E_W-1:0] tag_write_entry,
    output wire                     touch_valid,
    output wire [              7:0] touch_set,
    output wire [              3:0] touch_way,

    // ingress feedback
    output wire                       m_commit_valid,
    output wire [  `WBL_TENANT_W-1:0] m_commit_tenant,
    output wire [                1:0] m_commit_flits,
    output wire                       m_squash_valid,
    output wire [  `WBL_TENANT_W-1:0] m_squash_tenant,
    output wire [                4:0] m_squash_slot,
    output wire [`WBL_NUM_TENANT-1:0] m_wake,

    // egress, write-back buffer, tag cache
    input  wire [  `WBL_NUM_TENANT-1:0] egress_space_ok,
    output wire                         m_reserve_valid,
    output wire [    `WBL_TENANT_W-1:0] m_reserve_tenant,
    output wire [                  1:0] m_reserve_flits,
    input  wire [  `WBL_NUM_TENANT-1:0] wbb_space_ok,
    output wire                         m_wbb_reserve_valid,
    output wire [    `WBL_TENANT_W-1:0] m_wbb_reserve_tenant,
    input  wire [  `WBL_NUM_TENANT-1:0] release_ready,
    input  wire [  `WBL_NUM_TENANT-1:0] release_wake,
    output wire [  `WBL_NUM_TENANT-1:0] m_through_busy,
    input  wire [  `WBL_NUM_TENANT-1:0] epoch,
    input  wire [  `WBL_NUM_TENANT-1:0] walk_busy,
    input  wire                         walk_clear_valid,
    input  wire [                 15:0] walk_clear_ways,
    output wire                         m_flip_valid,
    input  wire [      `WBL_NUM_SM-1:0] marker_room,
    input  wire                         marker_ready,
    output wire                         m_marker_park,
    output wire                         m_marker_answer,
    output wire                         m_tag_update_valid,
    output wire [`WBL_LOCAL_LINE_W-1:0] m_tag_update_local,
    output wire [                  3:0] m_tag_update_sectors,
    output wire [      `WBL_ATAG_W-1:0] m_tag_update_tag,
    output wire                         m_tag_alloc_valid,
    output wire [`WBL_LOCAL_LINE_W-1:0] m_tag_alloc_local,
    output wire [    `WBL_TENANT_W-1:0] m_tag_alloc_tenant,
    output wire [        `L2M_ID_W-1:0] m_tag_alloc_id,

    // events
    output wire [`WBL_NUM_TENANT-1:0] hit_event,
    output wire [`WBL_NUM_TENANT-1:0] miss_event,

    // slot to data stages
    output reg [                  7:0] s5_set,
    output reg [                  3:0] s5_way,
    output reg [                  3:0] s5_rd_mask,
    output reg [                  3:0] s5_wr_mask,
    output reg [                  3:0] s5_s6_write_mask,
    output reg [                  3:0] s5_pipe_mask,
    output reg [  `WBL_LINE_BYTES-1:0] s5_be,
    output reg [   `WBL_LINE_BITS-1:0] s5_data,
    output reg                         s5_wbb_valid,
    output reg                         s5_wbb_victim,
    output reg [`WBL_LOCAL_LINE_W-1:0] s5_wbb_local,
    output reg [                  3:0] s5_wbb_mask,
    output reg                         s5_wbb_sys,
    output reg [    `WBL_TENANT_W-1:0] s5_wbb_tenant,
    output reg                         s5_rsp_valid,
    output reg [    `WBL_TENANT_W-1:0] s5_rsp_tenant,
    output reg [        `WBL_SM_W-1:0] s5_rsp_dst,
    output reg [       `WBL_RID_W-1:0] s5_rsp_rid,
    output reg [    `WBL_STATUS_W-1:0] s5_rsp_status,
    output reg [                  3:0] s5_rsp_sectors,
    output reg [ `WBL_LINE_ATAG_W-1:0] s5_rsp_atags,
    output reg [                  1:0] s5_rsp_fault_sector,
    output reg [      `WBL_ATAG_W-1:0] s5_rsp_fault_atag,
    output reg                         s5_rsp_async,
    output reg                         s5_amo_valid,
    output wire [      `WBL_AMO_W-1:0] s5_amo_op,
    output wire                        s5_amo_wide,
    output wire [                 4:0] s5_amo_word,
    output wire [                63:0] s5_amo_operand,
    output wire [                63:0] s5_amo_compare,
    output reg                         s5_amo_ram,
    output reg                         s5_amo_wbb,
    output reg                         s5_amo_fill
);

  localparam TN = `WBL_NUM_TENANT;
  localparam WW = `L2W_W;

  // slot fields
  wire [`L2K_W-1:0] kind = s4_header[`L2H_KIND_LSB+:`L2K_W];
  wire [2:0] tenant = s4_header[`L2H_TENANT_LSB+:3];
  wire [`WBL_LOCAL_LINE_W-1:0] local_line = s4_header[`L2H_LINE_LSB+3+:`WBL_LOCAL_LINE_W];
  wire [7:0] set = local_line[7:0];
  wire [3:0] sect = s4_header[`L2H_SECT_LSB+:4];
  wire [2:0] op = s4_header[`L2H_OP_LSB+:3];
  wire is_pick = (kind == `L2K_PICK);
  wire is_maint = (kind == `L2K_MAINT);
  wire is_drain = (kind == `L2K_INSTALL) || (kind == `L2K_ANSWER) || (kind == `L2K_TALLOC);

  // tag line path
  wire tag_event;
  // A tag line that completed after this lookup is taken as present, and the install checks again.
  // A refused tag line leaves its mshr waiting for an allocation slot of its own.
  wire tag_refused = !s4_tag_cache_hit && !s4_tag_cache_pending && !s4_tag_cache_alloc_ok &&
      !s4_tag_cache_same;
  wire [1:0] tag_path = tag_refused ? `L2TS_WAIT :
                        (!s4_tag_cache_pending && s4_tag_cache_alloc_ok && !s4_tag_cache_same) ? `L2TS_OWN :
                        tag_event ? `L2TS_OK : `L2TS_FOREIGN;

  // atomic operands and the write-around hold
  wire around_busy;
  wire around_done;
  wire slot_ok;
  wire [`L2A_W-1:0] slot_free;
  wire slot_write;
  wire slot_release;
  wire slot_sys;
  wire [TN-1:0] through_busy;
  wire amo_through;
  assign m_through_busy = through_busy;
  wire head_amo;

  // pick, maintenance and probe decision
  wire commit;
  wire squash;
  wire [WW-1:0] reason;
  wire hit;
  wire miss;
  wire flip;
  wire [1:0] pick_flits;
  wire pick_rsp_valid;
  wire [`WBL_STATUS_W-1:0] pick_rsp_status;
  wire [3:0] pick_rsp_sectors;
  wire [`WBL_LINE_ATAG_W-1:0] pick_rsp_atags;
  wire [1:0] pick_rsp_fault_sector;
  wire [`WBL_ATAG_W-1:0] pick_rsp_fault_atag;
  wire pick_rsp_async;
  wire pick_amo_valid;
  wire pick_amo_ram;
  wire pick_amo_wbb;
  wire wbb_valid;
  wire wbb_victim;
  wire [`WBL_LOCAL_LINE_W-1:0] wbb_local;
  wire [3:0] wbb_mask;
  wire pick_wbb_sys;
  wire [2:0] wbb_tenant;
  wire [3:0] pick_read_mask;
  wire [3:0] s6_write_mask;
  wire [3:0] pick_data_way;
  wire pick_tag_write;
  wire [3:0] pick_tag_write_way;
  wire [`L2E_W-1:0] pick_tag_write_entry;
  wire tag_update;
  wire pick_tag_alloc;
  wire [`L2M_ID_W-1:0] pick_tag_alloc_id;
  wire pick_rearm_valid;

  // install and answer decision
  wire [1:0] drain_flits;
  wire drain_rsp_valid;
  wire [`WBL_TENANT_W-1:0] rsp_tenant;
  wire [`WBL_SM_W-1:0] rsp_dst;
  wire [`WBL_RID_W-1:0] rsp_rid;
  wire [`WBL_STATUS_W-1:0] drain_rsp_status;
  wire [3:0] drain_rsp_sectors;
  wire [`WBL_LINE_ATAG_W-1:0] drain_rsp_atags;
  wire [1:0] drain_rsp_fault_sector;
  wire [`WBL_ATAG_W-1:0] drain_rsp_fault_atag;
  wire drain_amo_valid;
  wire drain_amo_ram;
  wire drain_amo_wbb;
  wire amo_fill;
  wire drain_wbb_sys;
  wire [3:0] drain_read_mask;
  wire [3:0] write_mask;
  wire [3:0] pipe_mask;
  wire [3:0] drain_data_way;
  wire drain_tag_write;
  wire [3:0] drain_tag_write_way;
  wire [`L2E_W-1:0] drain_tag_write_entry;
  wire drain_tag_alloc;
  wire [`L2M_ID_W-1:0] drain_tag_alloc_id;
  wire drain_rearm_valid;

  // the mode was selected for the slot's tenant in s3, so every tenant's copy carries it
  wbl_l2_commit_pick u_pick (
      .cfg_check_mode         ({TN{s4_mode}}),
      .maint_op               (maint_op),
      .s4_header              (s4_header),
      .s4_be_sectors          (s4_be_sectors),
      .s4_full_sectors        (s4_full_sectors),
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
      .s4_tag_cache_tags      (s4_tag_cache_tags),
      .s4_sys                 (s4_sys),
      .s4_tag_cache_stale     (s4_tag_cache_stale),
      .tag_path               (tag_path),
      .query_valid            (query_valid),
      .query_tenant           (query_tenant),
      .query_tag_only         (query_tag_only),
      .query_done             (query_done),
      .query_error            (query_error),
      .query_park_ok          (query_park_ok),
      .query_installed        (query_installed),
      .query_has_amo          (query_has_amo),
      .query_alloc            (query_alloc),
      .alloc_ok               (alloc_ok),
      .alloc_id               (alloc_id),
      .probe_block            (probe_block),
      .around_busy            (around_busy),
      .egress_space_ok        (egress_space_ok),
      .wbb_space_ok           (wbb_space_ok),
      .release_ready          (release_ready),
      .epoch                  (epoch),
      .walk_busy              (walk_busy),
      .through_busy           (through_busy),
      .marker_room            (marker_room),
      .marker_ready           (marker_ready),
      .slot_ok                (slot_ok),
      .slot_free              (slot_free),
      .commit                 (commit),
      .squash                 (squash),
      .reason                 (reason),
      .hit                    (hit),
      .miss                   (miss),
      .flip                   (flip),
      .marker_park            (m_marker_park),
      .marker_answer          (m_marker_answer),
      .maint_result           (m_maint_result),
      .probe_acted            (m_probe_acted),
      .probe_line_wait        (m_probe_line_wait),
      .amo_through            (amo_through),
      .reserve_flits          (pick_flits),
      .rsp_valid              (pick_rsp_valid),
      .rsp_status             (pick_rsp_status),
      .rsp_sectors            (pick_rsp_sectors),
      .rsp_atags              (pick_rsp_atags),
      .rsp_fault_sector       (pick_rsp_fault_sector),
      .rsp_fault_atag         (pick_rsp_fault_atag),
      .rsp_async              (pick_rsp_async),
      .amo_valid              (pick_amo_valid),
      .amo_ram                (pick_amo_ram),
      .amo_wbb                (pick_amo_wbb),
      .wbb_valid              (wbb_valid),
      .wbb_victim             (wbb_victim),
      .wbb_local              (wbb_local),
      .wbb_mask               (wbb_mask),
      .wbb_sys                (pick_wbb_sys),
      .wbb_tenant             (wbb_tenant),
      .read_mask              (pick_read_mask),
      .s6_write_mask          (s6_write_mask),
      .data_way               (pick_data_way),
      .tag_write              (pick_tag_write),
      .tag_write_way          (pick_tag_write_way),
      .tag_write_entry        (pick_tag_write_entry),
      .touch_valid            (touch_valid),
      .touch_way              (touch_way),
      .tag_update             (tag_update),
      .tag_alloc              (pick_tag_alloc),
      .tag_alloc_id           (pick_tag_alloc_id),
      .mshr_alloc_valid       (mshr_alloc_valid),
      .mshr_alloc_way_valid   (mshr_alloc_way_valid),
      .mshr_alloc_way         (mshr_alloc_way),
      .mshr_alloc_tag_only    (mshr_alloc_tag_only),
      .mshr_alloc_tag_state   (mshr_alloc_tag_state),
      .mshr_alloc_halves      (mshr_alloc_halves),
      .mshr_alloc_fetched     (mshr_alloc_fetched),
      .mshr_alloc_target_valid(mshr_alloc_target_valid),
      .mshr_target            (mshr_target),
      .mshr_park_valid        (mshr_park_valid),
      .mshr_rearm_valid       (pick_rearm_valid),
      .mshr_free_valid        (mshr_free_valid)
  );

  wbl_l2_commit_drain u_drain (
      .s4_header           (s4_header),
      .s4_way              (s4_way),
      .s4_entry            (s4_entry),
      .s4_mshr_id          (s4_mshr_id),
      .s4_tag_cache_hit    (s4_tag_cache_hit),
      .s4_tag_cache_tags   (s4_tag_cache_tags),
      .tag_path            (tag_path),
      .tag_refused         (tag_refused),
      .query_stale         (query_stale),
      .query_error         (query_error),
      .query_has_amo       (query_has_amo),
      .query_count         (query_count),
      .query_alloc         (query_alloc),
      .query_way           (query_way),
      .query_fetched       (query_fetched),
      .query_waiting_tags  (query_waiting_tags),
      .query_atags         (query_atags),
      .query_entry         (query_entry),
      .query_head          (query_head),
      .alloc_id            (alloc_id),
      .slot_sys            (slot_sys),
      .egress_space_ok     (egress_space_ok),
      .wbb_space_ok        (wbb_space_ok),
      .reserve_flits       (drain_flits),
      .rsp_valid           (drain_rsp_valid),
      .rsp_tenant          (rsp_tenant),
      .rsp_dst             (rsp_dst),
      .rsp_rid             (rsp_rid),
      .rsp_status          (drain_rsp_status),
      .rsp_sectors         (drain_rsp_sectors),
      .rsp_atags           (drain_rsp_atags),
      .rsp_fault_sector    (drain_rsp_fault_sector),
      .rsp_fault_atag      (drain_rsp_fault_atag),
      .amo_valid           (drain_amo_valid),
      .amo_ram             (drain_amo_ram),
      .amo_wbb             (drain_amo_wbb),
      .amo_fill            (amo_fill),
      .wbb_sys             (drain_wbb_sys),
      .read_mask           (drain_read_mask),
      .write_mask          (write_mask),
      .pipe_mask           (pipe_mask),
      .data_way            (drain_data_way),
      .head_amo            (head_amo),
      .tag_write           (drain_tag_write),
      .tag_write_way       (drain_tag_write_way),
      .tag_write_entry     (drain_tag_write_entry),
      .tag_alloc           (drain_tag_alloc),
      .tag_alloc_id        (drain_tag_alloc_id),
      .mshr_rearm_valid    (drain_rearm_valid),
      .mshr_rearm_tag_state(mshr_rearm_tag_state),
      .mshr_install_valid  (mshr_install_valid),
      .mshr_install_ok     (mshr_install_ok),
      .mshr_install_written(mshr_install_written),
      .mshr_pop_valid      (mshr_pop_valid),
      .mshr_entry_valid    (mshr_entry_valid),
      .mshr_entry          (mshr_entry)
  );

  // merged decision
  // every valid of the two halves is low outside its own slot kinds, so valids are ored
  wire rsp = pick_rsp_valid || drain_rsp_valid;
  wire [`WBL_STATUS_W-1:0] rsp_status = is_drain ? drain_rsp_status : pick_rsp_status;
  wire [3:0] rsp_sectors = is_drain ? drain_rsp_sectors : pick_rsp_sectors;
  wire [`WBL_LINE_ATAG_W-1:0] rsp_atags = is_drain ? drain_rsp_atags : pick_rsp_atags;
  wire [1:0] rsp_fault_sector = is_drain ? drain_rsp_fault_sector : pick_rsp_fault_sector;
  wire [`WBL_ATAG_W-1:0] rsp_fault_atag = is_drain ? drain_rsp_fault_atag : pick_rsp_fault_atag;
  // drained answers are loads and atomics, which are never performed with a fault
  wire rsp_async = !is_drain && pick_rsp_async;
  wire amo = pick_amo_valid || drain_amo_valid;
  wire amo_ram = pick_amo_ram || drain_amo_ram;
  wire amo_wbb = pick_amo_wbb || drain_amo_wbb;
  wire wbb_sys = is_drain ? drain_wbb_sys : pick_wbb_sys;
  wire [3:0] read_mask = pick_read_mask | drain_read_mask;
  wire [3:0] data_way = is_drain ? drain_data_way : pick_data_way;
  wire tag_write = pick_tag_write || drain_tag_write;
  wire [3:0] tag_write_way = is_drain ? drain_tag_write_way : pick_tag_write_way;
  wire tag_alloc = pick_tag_alloc || drain_tag_alloc;
  wire [`L2M_ID_W-1:0] tag_alloc_id = is_drain ? drain_tag_alloc_id : pick_tag_alloc_id;
  wire [1:0] reserve_flits = (rsp && (rsp_status == `WBL_ST_OKAY) && (rsp_sectors == 4'd0)) ? 2'd1 :
                             is_drain ? drain_flits : pick_flits;
  assign tag_write_entry = is_drain ? drain_tag_write_entry : pick_tag_write_entry;
  assign mshr_rearm_valid = pick_rearm_valid || drain_rearm_valid;
  assign mshr_tag_try = tag_event;
  assign query_id = s4_mshr_id;
  assign alloc_tenant = tenant;

  // mshr and tag side effects
  wire line_now = free_now || slot_release || around_done || probe_release;
  assign mshr_end_valid = is_drain;
  assign slot_write = (op == `WBL_OP_ATOMIC) && is_pick && (mshr_alloc_target_valid || mshr_park_valid);
  assign slot_release = mshr_pop_valid && head_amo;
  assign mshr_alloc_entry = tag_write_entry[`L2E_EPOCH:`L2E_OWNER_LSB];
  assign mshr_alloc_sys = s4_sys;
  assign mshr_install_atags = s4_tag_cache_tags;
  assign m_flip_valid = flip;

  // a walk step clears every old way of its set in one write
  assign tag_write_valid = tag_write || walk_clear_valid;
  assign tag_write_ways = walk_clear_valid ? walk_clear_ways : (16'd1 << tag_write_way);

  assign broadcast_valid = tag_write_valid || mshr_alloc_valid;
  assign broadcast_local = local_line;
  assign broadcast_alloc = mshr_alloc_valid;
  assign broadcast_alloc_id = alloc_id;
  assign front_squash_valid = squash;
  assign front_squash_tenant = tenant;
  assign tag_write_set = set;
  assign m_maint_result_valid = is_maint;
  assign touch_set = set;

  assign m_commit_valid = commit;
  assign m_commit_tenant = tenant;
  assign m_commit_flits = s4_header[`L2H_FLITS_LSB+:2];
  assign m_squash_valid = squash;
  assign m_squash_tenant = tenant;
  assign m_squash_slot = s4_header[`L2H_PSLOT_LSB+:5];

  assign m_reserve_valid = rsp || amo;
  assign m_reserve_tenant = rsp_tenant;
  assign m_reserve_flits = reserve_flits;
  assign m_wbb_reserve_valid = wbb_valid || amo_wbb;
  assign m_wbb_reserve_tenant = wbb_tenant;
  assign m_tag_update_valid = tag_update;
  assign m_tag_update_local = local_line;
  assign m_tag_update_sectors = sect;
  assign m_tag_update_tag = s4_header[`L2H_PTAG_LSB+:4];
  assign m_tag_alloc_valid = tag_alloc;
  assign m_tag_alloc_local = local_line;
  assign m_tag_alloc_tenant = is_pick ? tenant : query_tenant;
  assign m_tag_alloc_id = tag_alloc_id;

  // counter events leave from flops, a cycle after the commit
  wire [TN-1:0] tenant_bit = {{(TN - 1) {1'b0}}, 1'b1} << tenant;
  reg [TN-1:0] hit_event_reg;
  reg [TN-1:0] miss_event_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hit_event_reg  <= {TN{1'b0}};
      miss_event_reg <= {TN{1'b0}};
    end else begin
      hit_event_reg  <= tenant_bit & {TN{hit}};
      miss_event_reg <= tenant_bit & {TN{miss && is_pick && (op == `WBL_OP_LOAD)}};
    end
  end

  assign hit_event  = hit_event_reg;
  assign miss_event = miss_event_reg;

  wbl_l2_commit_amo u_amo (
      .clk           (clk),
      .rst_n         (rst_n),
      .s4_header     (s4_header),
      .s4_be         (s4_be),
      .s4_operands   (s4_data[127:0]),
      .s4_sys        (s4_sys),
      .slot_ok       (slot_ok),
      .slot_free     (slot_free),
      .slot_write    (slot_write),
      .slot_through  (amo_through),
      .slot_head     (query_head[`L2T_SLOT_LSB+:`L2A_W]),
      .slot_sys      (slot_sys),
      .slot_release  (slot_release),
      .through_busy  (through_busy),
      .around_start  (amo && amo_fill),
      .around_busy   (around_busy),
      .around_done   (around_done),
      .s5_amo_op     (s5_amo_op),
      .s5_amo_wide   (s5_amo_wide),
      .s5_amo_word   (s5_amo_word),
      .s5_amo_operand(s5_amo_operand),
      .s5_amo_compare(s5_amo_compare)
  );

  wbl_l2_wake u_wake (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_squash_valid  (squash),
      .s_squash_tenant (tenant),
      .s_squash_reason (reason),
      .line_now        (line_now),
      .free_now        (free_now),
      .free_tenant     (free_tenant),
      .free_soon       (free_soon),
      .free_soon_tenant(free_soon_tenant),
      .tag_done_event  (tag_done_event),
      .tag_ready_wake  (tag_ready_wake),
      .wbb_space_ok    (wbb_space_ok),
      .egress_space_ok (egress_space_ok),
      .release_wake    (release_wake),
      .through_busy    (through_busy),
      .walk_busy       (walk_busy),
      .tag_event       (tag_event),
      .m_wake          (m_wake)
  );

  // slot to data stages
  always @(posedge clk) begin
    if (!rst_n) begin
      s5_rd_mask       <= 4'd0;
      s5_wr_mask       <= 4'd0;
      s5_s6_write_mask <= 4'd0;
      s5_wbb_valid     <= 1'b0;
      s5_rsp_valid     <= 1'b0;
      s5_amo_valid     <= 1'b0;
      s5_amo_ram       <= 1'b0;
      s5_amo_wbb       <= 1'b0;
    end else begin
      s5_rd_mask       <= read_mask;
      s5_wr_mask       <= write_mask;
      s5_s6_write_mask <= s6_write_mask;
      s5_wbb_valid     <= wbb_valid;
      s5_rsp_valid     <= rsp;
      s5_amo_valid     <= amo;
      s5_amo_ram       <= amo && amo_ram;
      s5_amo_wbb       <= amo && amo_wbb;
    end
  end

  always @(posedge clk) begin
    s5_set <= set;
    s5_way <= data_way;
    s5_pipe_mask <= pipe_mask;
    s5_be <= s4_be;
    s5_data <= s4_data;
    s5_wbb_victim <= wbb_victim;
    s5_wbb_local <= wbb_local;
    s5_wbb_mask <= wbb_mask;
    s5_wbb_sys <= wbb_sys;
    s5_wbb_tenant <= wbb_tenant;
    s5_rsp_tenant <= rsp_tenant;
    s5_rsp_dst <= rsp_dst;
    s5_rsp_rid <= rsp_rid;
    s5_rsp_status <= rsp_status;
    s5_rsp_sectors <= rsp_sectors;
    s5_rsp_atags <= rsp_atags;
    s5_rsp_fault_sector <= rsp_fault_sector;
    s5_rsp_fault_atag <= rsp_fault_atag;
    s5_rsp_async <= rsp_async;
    s5_amo_fill <= amo_fill;
  end

endmodule
