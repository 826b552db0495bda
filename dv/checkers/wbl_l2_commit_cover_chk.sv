`include "wbl_defs.vh"
`include "wbl_l2_fields.vh"

module wbl_l2_commit_cover_chk (
    input wire                                   clk,
    input wire                                   rst_n,
    input wire [                     `L2H_W-1:0] s4_header,
    input wire [`WBL_NUM_TENANT*`WBL_MODE_W-1:0] cfg_check_mode,
    input wire                                   commit,
    input wire                                   squash,
    input wire [                     `L2W_W-1:0] reason,
    input wire [            `WBL_NUM_TENANT-1:0] m_wake,
    input wire [            `WBL_NUM_TENANT-1:0] walk_busy,
    input wire                                   s4_stale,
    input wire                                   s4_present,
    input wire                                   s4_victim_ok,
    input wire                                   s4_tag_cache_hit,
    input wire                                   s4_mshr_hit,
    input wire                                   query_valid,
    input wire                                   query_stale,
    input wire                                   query_tag_only,
    input wire                                   query_waiting_tags,
    input wire                                   query_error,
    input wire                                   query_has_amo,
    input wire [                            2:0] query_count,
    input wire                                   mshr_alloc_valid,
    input wire                                   mshr_alloc_way_valid,
    input wire                                   mshr_park_valid,
    input wire                                   m_probe_line_wait,
    input wire                                   load_hit,
    input wire [                            3:0] amo_mismatch,
    input wire [                            3:0] entry_written,
    input wire                                   amo_fill
);

  localparam RECENT = 4;

  wire [`L2K_W-1:0] kind = s4_header[`L2H_KIND_LSB+:`L2K_W];
  wire [`WBL_TENANT_W-1:0] tenant = s4_header[`L2H_TENANT_LSB+:`WBL_TENANT_W];
  wire [`WBL_OP_W-1:0] op = s4_header[`L2H_OP_LSB+:`WBL_OP_W];
  wire [`WBL_SEM_W-1:0] sem = s4_header[`L2H_SEM_LSB+:`WBL_SEM_W];
  wire [`WBL_SCOPE_W-1:0] scope = s4_header[`L2H_SCOPE_LSB+:`WBL_SCOPE_W];
  wire [3:0] sect = s4_header[`L2H_SECT_LSB+:4];
  wire [`WBL_AMO_W-1:0] amo = s4_header[`L2H_AMO_LSB+:`WBL_AMO_W];
  wire [`WBL_LOCAL_LINE_W-1:0] line = s4_header[`L2H_LINE_LSB+3+:`WBL_LOCAL_LINE_W];
  wire [`WBL_MODE_W-1:0] mode = cfg_check_mode[tenant*`WBL_MODE_W+:`WBL_MODE_W];
  wire pick = (kind == `L2K_PICK);
  wire atomic = pick && (op == `WBL_OP_ATOMIC);
  wire acquire_load = pick && (op == `WBL_OP_LOAD) && (sem == `WBL_SEM_ACQUIRE) &&
      (scope != `WBL_SCOPE_CTA);
  wire tag_store = pick && (op == `WBL_OP_TAG_STORE);

  // recent commits of a line, for the races below
  logic [`WBL_LOCAL_LINE_W-1:0] tag_store_line;
  logic [3:0] tag_store_sect;
  int tag_store_age;
  logic [`WBL_LOCAL_LINE_W-1:0] install_line;
  int install_age;

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_store_age <= RECENT + 1;
      install_age   <= RECENT + 1;
    end else begin
      if (commit && tag_store) begin
        tag_store_line <= line;
        tag_store_sect <= sect;
        tag_store_age  <= 0;
      end else if (tag_store_age <= RECENT) begin
        tag_store_age <= tag_store_age + 1;
      end
      if (kind == `L2K_INSTALL) begin
        install_line <= line;
        install_age  <= 0;
      end else if (install_age <= RECENT) begin
        install_age <= install_age + 1;
      end
    end
  end

  // squash reasons
  cp_squash_now :
  cover property (@(posedge clk) disable iff (!rst_n) squash && reason[`L2W_NOW]);
  cp_squash_egress :
  cover property (@(posedge clk) disable iff (!rst_n) squash && reason[`L2W_EGRESS]);
  cp_squash_wbb :
  cover property (@(posedge clk) disable iff (!rst_n) squash && reason[`L2W_WBB]);
  cp_squash_mshr :
  cover property (@(posedge clk) disable iff (!rst_n) squash && reason[`L2W_MSHR]);
  cp_squash_line :
  cover property (@(posedge clk) disable iff (!rst_n) squash && reason[`L2W_LINE]);
  cp_squash_tag :
  cover property (@(posedge clk) disable iff (!rst_n) squash && reason[`L2W_TAG]);
  cp_squash_writes :
  cover property (@(posedge clk) disable iff (!rst_n) squash && reason[`L2W_WRITES]);
  // an l1 runs one marker round per engine, so its two parking entries always have room
  a_marker_room :
  assert property (@(posedge clk) disable iff (!rst_n) !(squash && reason[`L2W_WALK]))
  else $error("system-acquire marker found no parking entry of its sm");

  // slice pipeline
  cp_squash_and_wake :
  cover property (@(posedge clk) disable iff (!rst_n) squash && m_wake[tenant]);
  cp_stale_pick_replayed :
  cover property (@(posedge clk) disable iff (!rst_n) pick && s4_stale && squash);
  cp_install_meets_younger_pick :
  cover property (@(posedge clk) disable iff (!rst_n)
      pick && (install_age <= RECENT) && (install_age > 0) && (line == install_line));

  // mshrs
  cp_targets_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      pick && s4_mshr_hit && query_valid && (query_count == `L2M_TGT_N));
  cp_miss_without_way :
  cover property (@(posedge clk) disable iff (!rst_n) commit && mshr_alloc_valid && !mshr_alloc_way_valid);
  cp_set_all_owned :
  cover property (@(posedge clk) disable iff (!rst_n) pick && !s4_present && !s4_victim_ok);
  cp_stale_mshr_parked :
  cover property (@(posedge clk) disable iff (!rst_n)
      pick && s4_mshr_hit && query_valid && query_stale && (query_count != 3'd0));
  cp_wait_on_stale_mshr :
  cover property (@(posedge clk) disable iff (!rst_n) squash && s4_mshr_hit && query_valid && query_stale);
  cp_tag_only_waits :
  cover property (@(posedge clk) disable iff (!rst_n)
      pick && s4_mshr_hit && query_valid && query_tag_only && query_waiting_tags);
  cp_read_error_parked :
  cover property (@(posedge clk) disable iff (!rst_n)
      (kind == `L2K_ANSWER) && query_error && query_has_amo && (query_count >= 3'd2));

  // atomics
  cp_atomic_behind_load :
  cover property (@(posedge clk) disable iff (!rst_n)
      atomic && mshr_park_valid && query_valid && !query_has_amo && (query_count != 3'd0));
  cp_load_behind_atomic :
  cover property (@(posedge clk) disable iff (!rst_n)
      pick && (op == `WBL_OP_LOAD) && mshr_park_valid && query_has_amo);
  cp_atomic_fill_around :
  cover property (@(posedge clk) disable iff (!rst_n) (kind == `L2K_ANSWER) && amo_fill);
  cp_atomic_mismatch_sync :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit && atomic && (amo_mismatch != 4'd0) && (mode == `WBL_MODE_SYNC));
  cp_atomic_mismatch_async :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit && atomic && (amo_mismatch != 4'd0) && (mode == `WBL_MODE_ASYNC));
  cp_atomic_mismatch_off :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit && atomic && (amo_mismatch != 4'd0) && (mode == `WBL_MODE_OFF));
  cp_cas_mismatch_async :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit && atomic && (amo == `WBL_AMO_CAS) && (amo_mismatch != 4'd0) &&
      (mode == `WBL_MODE_ASYNC));

  // tags
  cp_tag_store_meets_acquire :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit && acquire_load && (tag_store_age <= RECENT) && (line == tag_store_line) &&
      ((sect & tag_store_sect) != 4'd0));
  cp_hit_meets_tag_cache_miss :
  cover property (@(posedge clk) disable iff (!rst_n) commit && load_hit && !s4_tag_cache_hit);

  // scope
  wire marker = pick && (op == `WBL_OP_MARKER);

  cp_sys_acquire_during_walk :
  cover property (@(posedge clk) disable iff (!rst_n)
      pick && (sem == `WBL_SEM_ACQUIRE) && (scope == `WBL_SCOPE_SYS) && walk_busy[tenant]);
  cp_sys_marker_parks :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit && marker && (sem == `WBL_SEM_ACQUIRE) && (scope == `WBL_SCOPE_SYS) &&
      walk_busy[tenant]);
  cp_sys_release_waits_writes :
  cover property (@(posedge clk) disable iff (!rst_n)
      squash && marker && (sem == `WBL_SEM_RELEASE) && (scope == `WBL_SCOPE_SYS) &&
      reason[`L2W_WRITES]);
  // a GPU-scope release is ordered at the slice and never waits for write responses
  a_gpu_release_no_write_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(squash && marker && (sem == `WBL_SEM_RELEASE) && (scope == `WBL_SCOPE_GPU) &&
        reason[`L2W_WRITES]));

  // probes
  cp_probe_fill_pending :
  cover property (@(posedge clk) disable iff (!rst_n) (kind == `L2K_PROBE) && m_probe_line_wait);
  cp_probe_dirty_line :
  cover property (@(posedge clk) disable iff (!rst_n)
      (kind == `L2K_PROBE) && s4_present && (entry_written != 4'd0));

endmodule

bind wbl_l2_commit wbl_l2_commit_cover_chk u_wbl_l2_commit_cover_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s4_header           (s4_header),
    .cfg_check_mode      ({`WBL_NUM_TENANT{s4_mode}}),
    .commit              (commit),
    .squash              (squash),
    .reason              (reason),
    .m_wake              (m_wake),
    .walk_busy           (walk_busy),
    .s4_stale            (s4_stale),
    .s4_present          (s4_present),
    .s4_victim_ok        (s4_victim_ok),
    .s4_tag_cache_hit    (s4_tag_cache_hit),
    .s4_mshr_hit         (s4_mshr_hit),
    .query_valid         (query_valid),
    .query_stale         (query_stale),
    .query_tag_only      (query_tag_only),
    .query_waiting_tags  (query_waiting_tags),
    .query_error         (query_error),
    .query_has_amo       (query_has_amo),
    .query_count         (query_count),
    .mshr_alloc_valid    (mshr_alloc_valid),
    .mshr_alloc_way_valid(mshr_alloc_way_valid),
    .mshr_park_valid     (mshr_park_valid),
    .m_probe_line_wait   (m_probe_line_wait),
    .load_hit            (u_pick.load_hit),
    .amo_mismatch        (u_pick.amo_mismatch),
    .entry_written       (u_pick.entry_written),
    .amo_fill            (amo_fill)
);
