`include "wbl_defs.vh"
`include "wbl_l2_fields.vh"

module wbl_l2_commit_pick (
    input wire [`WBL_NUM_TENANT*`WBL_MODE_W-1:0] cfg_check_mode,
    input wire                                   maint_op,

    // slot at commit; the header's mshr id copy and hashed line bits are not read here
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [          `L2H_W-1:0] s4_header,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [                 3:0] s4_be_sectors,
    input wire [                 3:0] s4_full_sectors,
    input wire                        s4_stale,
    input wire                        s4_mshr_stale,
    input wire                        s4_present,
    input wire [                 3:0] s4_way,
    input wire [          `L2E_W-1:0] s4_entry,
    input wire                        s4_victim_ok,
    input wire [                 3:0] s4_victim_way,
    // only the victim's address tag, valid and dirty bits matter
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [          `L2E_W-1:0] s4_victim_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                        s4_mshr_hit,
    input wire [       `L2M_ID_W-1:0] s4_mshr_id,
    input wire                        s4_tag_cache_hit,
    input wire [`WBL_LINE_ATAG_W-1:0] s4_tag_cache_tags,
    input wire                        s4_sys,
    input wire                        s4_tag_cache_stale,
    input wire [                 1:0] tag_path,

    // mshr of the line
    input wire                     query_valid,
    input wire [`WBL_TENANT_W-1:0] query_tenant,
    input wire                     query_tag_only,
    input wire                     query_done,
    input wire                     query_error,
    input wire                     query_park_ok,
    input wire                     query_installed,
    input wire                     query_has_amo,
    input wire                     query_alloc,
    input wire                     alloc_ok,
    input wire [    `L2M_ID_W-1:0] alloc_id,

    // line and tenant state
    input wire                       probe_block,
    input wire                       around_busy,
    input wire [`WBL_NUM_TENANT-1:0] egress_space_ok,
    input wire [`WBL_NUM_TENANT-1:0] wbb_space_ok,
    input wire [`WBL_NUM_TENANT-1:0] release_ready,
    input wire [`WBL_NUM_TENANT-1:0] epoch,
    input wire [`WBL_NUM_TENANT-1:0] walk_busy,
    input wire [`WBL_NUM_TENANT-1:0] through_busy,
    input wire                       slot_ok,
    input wire [        `L2A_W-1:0] slot_free,

    // decision
    output reg                          commit,
    output reg                          squash,
    output reg  [           `L2W_W-1:0] reason,
    output reg                          hit,
    output reg                          miss,
    output reg                          flip,
    output reg  [           `L2R_W-1:0] maint_result,
    output reg                          probe_acted,
    output reg                          probe_line_wait,
    output wire                         amo_through,

    // answer and write-back
    output reg  [                  1:0] reserve_flits,
    output reg                          rsp_valid,
    output reg  [    `WBL_STATUS_W-1:0] rsp_status,
    output reg  [                  3:0] rsp_sectors,
    output reg  [ `WBL_LINE_ATAG_W-1:0] rsp_atags,
    output reg  [                  1:0] rsp_fault_sector,
    output reg  [      `WBL_ATAG_W-1:0] rsp_fault_atag,
    output reg                          rsp_async,
    output reg                          amo_valid,
    output reg                          amo_ram,
    output reg                          amo_wbb,
    output reg                          wbb_valid,
    output reg                          wbb_victim,
    output reg  [`WBL_LOCAL_LINE_W-1:0] wbb_local,
    output reg  [                  3:0] wbb_mask,
    output reg                          wbb_sys,
    output reg  [    `WBL_TENANT_W-1:0] wbb_tenant,
    output reg  [                  3:0] read_mask,
    output reg  [                  3:0] s6_write_mask,
    output reg  [                  3:0] data_way,

    // tag ram and tag cache
    output reg                     tag_write,
    output reg  [             3:0] tag_write_way,
    output wire [      `L2E_W-1:0] tag_write_entry,
    output reg                     touch_valid,
    output reg  [             3:0] touch_way,
    output reg                     tag_update,
    output reg                     tag_alloc,
    output reg  [   `L2M_ID_W-1:0] tag_alloc_id,

    // mshr actions
    output reg                         mshr_alloc_valid,
    output reg                         mshr_alloc_way_valid,
    output reg  [                 3:0] mshr_alloc_way,
    output reg                         mshr_alloc_tag_only,
    output reg  [                 1:0] mshr_alloc_tag_state,
    output reg  [                 1:0] mshr_alloc_halves,
    output reg  [                 3:0] mshr_alloc_fetched,
    output reg                         mshr_alloc_target_valid,
    output wire [          `L2T_W-1:0] mshr_target,
    output reg                         mshr_park_valid,
    output reg                         mshr_rearm_valid,
    output reg                         mshr_free_valid
);

  `include "wbl_l2_sector_functions.vh"

  localparam WW = `L2W_W;

  // slot fields
  wire [`L2K_W-1:0] kind = s4_header[`L2H_KIND_LSB+:`L2K_W];
  wire [2:0] tenant = s4_header[`L2H_TENANT_LSB+:3];
  wire [2:0] op = s4_header[`L2H_OP_LSB+:3];
  wire [1:0] sem = s4_header[`L2H_SEM_LSB+:2];
  wire [1:0] scope = s4_header[`L2H_SCOPE_LSB+:2];
  wire [3:0] sect = s4_header[`L2H_SECT_LSB+:4];
  wire [3:0] ptag = s4_header[`L2H_PTAG_LSB+:4];
  wire [`WBL_LOCAL_LINE_W-1:0] local_line = s4_header[`L2H_LINE_LSB+3+:`WBL_LOCAL_LINE_W];
  wire [7:0] set = local_line[7:0];
  wire [1:0] mode = cfg_check_mode[tenant*`WBL_MODE_W+:`WBL_MODE_W];
  wire check_on = (mode != `WBL_MODE_OFF);

  wire is_pick = (kind == `L2K_PICK);
  wire is_load = is_pick && (op == `WBL_OP_LOAD);
  wire is_store = is_pick && (op == `WBL_OP_STORE);
  wire is_tstore = is_pick && (op == `WBL_OP_TAG_STORE);
  wire is_atomic = is_pick && (op == `WBL_OP_ATOMIC);
  wire is_lined = is_load || is_store || is_tstore || is_atomic;
  wire is_maint = (kind == `L2K_MAINT);
  wire is_probe = (kind == `L2K_PROBE);

  // line state
  wire [3:0] entry_valid = s4_entry[`L2E_VALID_LSB+:4];
  wire [3:0] entry_dirty = s4_entry[`L2E_DIRTY_LSB+:4];
  wire [15:0] entry_atags = s4_entry[`L2E_ATAGS_LSB+:16];
  wire [2:0] entry_owner = s4_entry[`L2E_OWNER_LSB+:3];
  wire entry_pending = s4_entry[`L2E_PEND];
  wire [3:0] entry_written = entry_dirty & entry_valid;
  wire maint_wb = (maint_op == `WBL_MAINT_OP_FLUSH) && (|entry_written);
  wire [3:0] victim_valid = s4_victim_entry[`L2E_VALID_LSB+:4];
  wire [3:0] victim_dirty = s4_victim_entry[`L2E_DIRTY_LSB+:4];
  wire [`WBL_LOCAL_LINE_W-1:0] victim_local = {s4_victim_entry[`L2E_TAG_LSB+:`L2E_TAG_W], set};

  // both tag sources are compared, and the presence only selects
  wire [3:0] entry_mismatch = tag_mismatch(entry_atags, ptag);
  wire [3:0] fetched_mismatch = tag_mismatch(s4_tag_cache_tags, ptag);

  // byte enables per sector, reduced in s3
  wire [3:0] be_sectors = s4_be_sectors;
  wire [3:0] full_sectors = s4_full_sectors;

  // line and mshr conditions
  wire acquire_check = (sem == `WBL_SEM_ACQUIRE) && (scope != `WBL_SCOPE_CTA) && check_on;
  wire own_tag_only = s4_mshr_hit && query_valid && query_tag_only && (query_tenant == tenant);
  wire line_busy = s4_mshr_hit && query_valid && !own_tag_only;
  wire release_marker = (op == `WBL_OP_MARKER) && (sem == `WBL_SEM_RELEASE) &&
      ((scope == `WBL_SCOPE_GPU) || (scope == `WBL_SCOPE_SYS));
  wire acquire_marker = (op == `WBL_OP_MARKER) && (sem == `WBL_SEM_ACQUIRE) && (scope == `WBL_SCOPE_SYS);
  // nothing parks behind an atomic on a line without a way, because its answers come from the
  // fill buffer, which the atomic does not update
  wire load_park_ok = query_park_ok && !(query_has_amo && !query_alloc);
  // an allocated line stays pending until the last target of an mshr with atomics is answered, so
  // its way cannot be taken as a victim while the atomics still write it
  wire amo_park_ok = query_park_ok && slot_ok &&
      (query_alloc ? (!query_installed || query_has_amo) : !query_has_amo);
  // a parked atomic on a system line or without a way writes its result to memory
  assign amo_through = s4_sys || (line_busy ? !query_alloc : !(s4_present || s4_victim_ok));

  // target parked on the mshr
  assign mshr_target = {
    is_atomic ? slot_free : {`L2A_W{1'b0}},
    is_atomic && amo_through,
    is_atomic,
    ptag,
    is_atomic ? check_on : acquire_check,
    sect,
    tenant,
    s4_header[`L2H_RID_LSB+:7],
    s4_header[`L2H_SRC_LSB+:4]
  };

  // loads
  wire sys_acquire = (sem == `WBL_SEM_ACQUIRE) && (scope == `WBL_SCOPE_SYS) && s4_sys;
  // Only the tenant's own clean system lines follow its epoch. Another tenant's copy of a line in
  // its window may predate its last system acquire, so only the dirty sectors of such a line are
  // served and the rest are read again. Dirty sectors are the newest data and are never refetched.
  wire own_sys_line = (entry_owner == tenant) && s4_entry[`L2E_SYS] && (entry_written == 4'd0);
  wire foreign_sys = s4_sys && !own_sys_line;
  wire foreign_mshr = s4_sys && (query_tenant != tenant);
  wire [3:0] effective_valid = !s4_present ? 4'd0 :
      (sys_acquire || foreign_sys) ? entry_written : entry_valid;
  wire load_hit = s4_present && !entry_pending && ((sect & ~effective_valid) == 4'd0);
  wire [3:0] load_mismatch = entry_mismatch & sect;
  wire [3:0] fetch = s4_present ? ~effective_valid : 4'hf;
  wire victim_writeback = s4_victim_ok && (|victim_valid) && (|(victim_dirty & victim_valid));

  // stores
  wire [15:0] store_atags = s4_present ? entry_atags : s4_tag_cache_tags;
  wire store_tags_known = s4_present || s4_tag_cache_hit;
  wire store_whole_sectors = ((be_sectors & ~full_sectors) == 4'd0);
  wire store_alloc = !s4_present && !s4_sys && store_whole_sectors && s4_victim_ok;
  wire store_need_tags = check_on || store_alloc;
  wire [3:0] store_mismatch = (s4_present ? entry_mismatch : fetched_mismatch) & be_sectors;
  wire [3:0] store_update = be_sectors & (entry_valid | full_sectors);
  wire [3:0] store_write_around = s4_present ?
      (s4_sys ? 4'd0 : (be_sectors & ~entry_valid & ~full_sectors)) :
      (store_alloc ? 4'd0 : be_sectors);
  wire store_write_through = s4_present && s4_sys;
  wire store_victim_writeback = store_alloc && victim_writeback;
  wire store_need_wbb = (|store_write_around) || store_write_through || store_victim_writeback;

  // atomics hit only on a valid sector of an allocated line
  wire [3:0] amo_valid_sectors = foreign_sys ? entry_written : entry_valid;
  wire amo_hit = s4_present && !entry_pending && ((sect & ~amo_valid_sectors) == 4'd0);
  wire [3:0] amo_mismatch = (s4_present ? entry_mismatch : fetched_mismatch) & sect;
  wire amo_fault = check_on && store_tags_known && (|amo_mismatch);

  // first faulting sector and flit counts
  wire [1:0] load_fault_sector = first_sector(load_mismatch);
  wire [1:0] store_fault_sector = first_sector(store_mismatch);
  wire [1:0] amo_fault_sector = first_sector(amo_mismatch);
  wire [1:0] load_flits = sector_flits(sect);
  wire space = egress_space_ok[tenant];

  // tag entry written by the pick, whatever the decision
  wbl_l2_commit_entry u_entry (
      .s4_header        (s4_header),
      .s4_be_sectors    (s4_be_sectors),
      .s4_full_sectors  (s4_full_sectors),
      .s4_present       (s4_present),
      .s4_entry         (s4_entry),
      .s4_tag_cache_tags(s4_tag_cache_tags),
      .s4_sys           (s4_sys),
      .amo_hit          (amo_hit),
      .epoch            (epoch),
      .m_entry          (tag_write_entry)
  );

  // new mshr for a missing load or atomic, on the present way or the victim, with its write-back
  task allocate_miss;
    begin
      mshr_alloc_valid = 1'b1;
      mshr_alloc_target_valid = 1'b1;
      mshr_alloc_fetched = fetch;
      mshr_alloc_halves = {|fetch[3:2], |fetch[1:0]};
      mshr_alloc_tag_state = s4_tag_cache_hit ? `L2TS_OK : tag_path;
      tag_alloc = !s4_tag_cache_hit && (tag_path == `L2TS_OWN);
      if (s4_present) begin
        mshr_alloc_way_valid = 1'b1;
        mshr_alloc_way = s4_way;
        tag_write = 1'b1;
        touch_valid = 1'b1;
      end else if (s4_victim_ok) begin
        mshr_alloc_way_valid = 1'b1;
        mshr_alloc_way = s4_victim_way;
        tag_write = 1'b1;
        touch_valid = 1'b1;
        touch_way = s4_victim_way;
        if (victim_writeback) begin
          wbb_valid = 1'b1;
          wbb_victim = 1'b1;
          wbb_local = victim_local;
          wbb_mask = victim_dirty & victim_valid;
          data_way = s4_victim_way;
          read_mask = victim_dirty & victim_valid;
        end
      end
    end
  endtask

  always @(*) begin
    commit = 1'b0;
    squash = 1'b0;
    reason = {WW{1'b0}};
    reserve_flits = 2'd1;
    rsp_valid = 1'b0;
    rsp_status = `WBL_ST_OKAY;
    rsp_sectors = 4'd0;
    rsp_atags = 16'd0;
    rsp_fault_sector = 2'd0;
    rsp_fault_atag = 4'd0;
    rsp_async = 1'b0;
    amo_valid = 1'b0;
    amo_ram = 1'b0;
    amo_wbb = 1'b0;
    flip = 1'b0;
    wbb_valid = 1'b0;
    wbb_victim = 1'b0;
    wbb_local = local_line;
    wbb_mask = 4'd0;
    wbb_sys = 1'b0;
    wbb_tenant = tenant;
    probe_acted = 1'b0;
    probe_line_wait = 1'b0;
    tag_alloc = 1'b0;
    tag_alloc_id = alloc_id;
    tag_update = 1'b0;
    hit = 1'b0;
    miss = 1'b0;
    read_mask = 4'd0;
    s6_write_mask = 4'd0;
    data_way = s4_way;
    tag_write = 1'b0;
    // every tag write goes to the present way, else to the victim, so the way skips the decision
    tag_write_way = s4_present ? s4_way : s4_victim_way;
    touch_valid = 1'b0;
    touch_way = s4_way;
    mshr_alloc_valid = 1'b0;
    mshr_alloc_way_valid = 1'b0;
    mshr_alloc_way = s4_way;
    mshr_alloc_tag_only = 1'b0;
    mshr_alloc_tag_state = `L2TS_OK;
    mshr_alloc_halves = 2'd0;
    mshr_alloc_fetched = 4'd0;
    mshr_alloc_target_valid = 1'b0;
    mshr_park_valid = 1'b0;
    mshr_rearm_valid = 1'b0;
    mshr_free_valid = 1'b0;
    maint_result = `L2R_CLEAN;

    if (is_maint) begin
      // one chosen way per slot; the walker reads the set again until nothing is left
      if (!s4_present) begin
        maint_result = `L2R_CLEAN;
      end else if (s4_stale || entry_pending || (maint_wb && !wbb_space_ok[tenant])) begin
        maint_result = s4_stale ? `L2R_STALE : `L2R_RETRY;
      end else begin
        maint_result = `L2R_DONE;
        tag_write = 1'b1;
        if (maint_wb) begin
          wbb_valid = 1'b1;
          wbb_victim = 1'b1;
          wbb_mask = entry_written;
          read_mask = entry_written;
        end
      end
    end else if (is_pick && !is_lined) begin
      // markers and anything else answer at once
      if (!space) begin
        squash = 1'b1;
        reason[`L2W_EGRESS] = 1'b1;
      end else if ((op == `WBL_OP_MARKER) && (sem == `WBL_SEM_RELEASE) && (scope == `WBL_SCOPE_SYS) &&
                   (!release_ready[tenant] || through_busy[tenant])) begin
        squash = 1'b1;
        reason[`L2W_WRITES] = 1'b1;
      end else if (acquire_marker && walk_busy[tenant]) begin
        // one epoch bit tells lines apart only once the walk of the last flip has cleared them
        squash = 1'b1;
        reason[`L2W_WALK] = 1'b1;
      end else begin
        commit = 1'b1;
        rsp_valid = 1'b1;
        flip = acquire_marker;
        if (!release_marker && !acquire_marker) begin
          rsp_status = `WBL_ST_REQ_ERROR;
        end
      end
    end else if (is_lined && probe_block) begin
      // a host probe of the line was accepted earlier and has not finished
      squash = 1'b1;
      reason[`L2W_LINE] = 1'b1;
    end else if (is_lined && (s4_mshr_stale || (s4_mshr_hit && !query_valid))) begin
      squash = 1'b1;
      reason[`L2W_NOW] = 1'b1;
    end else if (is_lined && around_busy) begin
      // The mshr is already free, but the result only reaches the write-back buffer at t + 10.
      // A later request of the line waits for it, so it can never read or write the line first.
      squash = 1'b1;
      reason[`L2W_LINE] = 1'b1;
    end else if (is_lined && line_busy) begin
      // ordered behind the line's mshr; a system acquire never parks, so it reads memory itself
      if (is_load && load_park_ok && !sys_acquire && !foreign_mshr) begin
        commit = 1'b1;
        mshr_park_valid = 1'b1;
        miss = 1'b1;
      end else if (is_atomic && amo_park_ok && !foreign_mshr) begin
        commit = 1'b1;
        mshr_park_valid = 1'b1;
      end else begin
        squash = 1'b1;
        reason[`L2W_LINE] = 1'b1;
      end
    end else if (is_lined && s4_stale) begin
      squash = 1'b1;
      reason[`L2W_NOW] = 1'b1;
    end else if ((is_tstore || ((is_store || is_atomic) && !s4_present)) && s4_tag_cache_stale) begin
      squash = 1'b1;
      reason[`L2W_NOW] = 1'b1;
    end else if (is_lined && own_tag_only && !query_done) begin
      squash = 1'b1;
      reason[`L2W_TAG] = 1'b1;
    end else if (is_lined && own_tag_only && query_error) begin
      // the tag line could not be read
      if (!space) begin
        squash = 1'b1;
        reason[`L2W_EGRESS] = 1'b1;
      end else begin
        commit = 1'b1;
        rsp_valid = 1'b1;
        rsp_status = `WBL_ST_BUS_ERROR;
        mshr_free_valid = 1'b1;
      end
    end else if (is_load) begin
      if (load_hit) begin
        if (!space) begin
          squash = 1'b1;
          reason[`L2W_EGRESS] = 1'b1;
        end else begin
          commit = 1'b1;
          hit = 1'b1;
          rsp_valid = 1'b1;
          touch_valid = 1'b1;
          rsp_atags = entry_atags;
          if (acquire_check && (|load_mismatch)) begin
            rsp_status = `WBL_ST_TAG_FAULT;
            rsp_fault_sector = load_fault_sector;
            rsp_fault_atag = entry_atags[4*load_fault_sector+:4];
          end else begin
            reserve_flits = load_flits;
            rsp_sectors = sect;
            read_mask = sect;
          end
        end
      end else if (!alloc_ok) begin
        squash = 1'b1;
        reason[`L2W_MSHR] = 1'b1;
      end else if (!s4_present && victim_writeback && !wbb_space_ok[tenant]) begin
        squash = 1'b1;
        reason[`L2W_WBB] = 1'b1;
      end else begin
        commit = 1'b1;
        miss = 1'b1;
        allocate_miss;
      end
    end else if (is_store || is_tstore) begin
      if ((is_store && store_need_tags && !store_tags_known) || (is_tstore && !s4_tag_cache_hit)) begin
        // The tag line is fetched by a tag-only mshr and the request replays when it arrives. A
        // refused tag line leaves the new mshr waiting for its own allocation slot.
        if (own_tag_only) begin
          mshr_rearm_valid = 1'b1;
          tag_alloc = (tag_path == `L2TS_OWN);
          tag_alloc_id = s4_mshr_id;
          squash = 1'b1;
          reason[`L2W_TAG] = 1'b1;
        end else if (alloc_ok) begin
          mshr_alloc_valid = 1'b1;
          mshr_alloc_tag_only = 1'b1;
          mshr_alloc_tag_state = tag_path;
          tag_alloc = (tag_path == `L2TS_OWN);
          squash = 1'b1;
          reason[`L2W_TAG] = 1'b1;
        end else begin
          squash = 1'b1;
          reason[`L2W_MSHR] = 1'b1;
        end
      end else if (!space) begin
        squash = 1'b1;
        reason[`L2W_EGRESS] = 1'b1;
      end else if (is_tstore) begin
        commit = 1'b1;
        rsp_valid = 1'b1;
        tag_update = 1'b1;
        tag_write = s4_present;
      end else if (check_on && (|store_mismatch) && (mode == `WBL_MODE_SYNC)) begin
        commit = 1'b1;
        rsp_valid = 1'b1;
        rsp_status = `WBL_ST_TAG_FAULT;
        rsp_fault_sector = store_fault_sector;
        rsp_fault_atag = store_atags[4*store_fault_sector+:4];
      end else if (store_need_wbb && !wbb_space_ok[tenant]) begin
        squash = 1'b1;
        reason[`L2W_WBB] = 1'b1;
      end else begin
        commit = 1'b1;
        rsp_valid = 1'b1;
        // async mode performs the store, and the answer tells the l1 so
        if (check_on && (|store_mismatch)) begin
          rsp_status = `WBL_ST_TAG_FAULT;
          rsp_fault_sector = store_fault_sector;
          rsp_fault_atag = store_atags[4*store_fault_sector+:4];
          rsp_async = 1'b1;
        end
        if (s4_present) begin
          read_mask = store_update;
          s6_write_mask = store_update;
          touch_valid = 1'b1;
          tag_write = (|(be_sectors & full_sectors & ~entry_valid)) ||
              (!s4_sys && (|(store_update & ~entry_dirty)));
        end else if (store_alloc) begin
          tag_write = 1'b1;
          touch_valid = 1'b1;
          touch_way = s4_victim_way;
          data_way = s4_victim_way;
          s6_write_mask = be_sectors;
          if (store_victim_writeback) begin
            wbb_victim = 1'b1;
            wbb_local = victim_local;
            wbb_mask = victim_dirty & victim_valid;
            read_mask = victim_dirty & victim_valid;
          end
        end
        if (store_need_wbb) begin
          wbb_valid = 1'b1;
          wbb_sys = s4_sys && !store_victim_writeback;
          if (!store_victim_writeback) begin
            wbb_mask = store_write_through ? be_sectors : store_write_around;
          end
        end
      end
    end else if (is_atomic) begin
      if ((amo_fault || amo_hit) && !space) begin
        squash = 1'b1;
        reason[`L2W_EGRESS] = 1'b1;
      end else if (amo_fault) begin
        commit = 1'b1;
        rsp_valid = 1'b1;
        rsp_status = `WBL_ST_TAG_FAULT;
        rsp_fault_sector = amo_fault_sector;
        rsp_fault_atag = store_atags[4*amo_fault_sector+:4];
      end else if (amo_hit && s4_sys && !wbb_space_ok[tenant]) begin
        squash = 1'b1;
        reason[`L2W_WBB] = 1'b1;
      end else if (amo_hit) begin
        // the answer is pushed by the atomic unit, which takes this reservation
        commit = 1'b1;
        amo_valid = 1'b1;
        amo_ram = 1'b1;
        amo_wbb = s4_sys;
        wbb_sys = s4_sys;
        rsp_atags = entry_atags;
        read_mask = sect;
        touch_valid = 1'b1;
        tag_write = !s4_sys && (|(sect & ~entry_dirty));
      end else if (!alloc_ok) begin
        squash = 1'b1;
        reason[`L2W_MSHR] = 1'b1;
      end else if (!slot_ok) begin
        squash = 1'b1;
        reason[`L2W_LINE] = 1'b1;
      end else if (!s4_present && victim_writeback && !wbb_space_ok[tenant]) begin
        squash = 1'b1;
        reason[`L2W_WBB] = 1'b1;
      end else begin
        // a miss parks its operands on a new mshr and is performed when the fill arrives
        commit = 1'b1;
        allocate_miss;
      end
    end else if (is_probe) begin
      // a probe waits for the line's data mshr, then invalidates and writes back dirty sectors
      if (s4_mshr_hit && query_valid && !query_tag_only && !s4_mshr_stale) begin
        probe_line_wait = 1'b1;
      end else if (!s4_stale && !s4_mshr_stale && !(s4_mshr_hit && !query_valid) && !(s4_present && entry_pending) &&
                   !(s4_present && (|entry_written) && !wbb_space_ok[entry_owner])) begin
        probe_acted = 1'b1;
        if (s4_present) begin
          tag_write = 1'b1;
          if (|entry_written) begin
            wbb_valid = 1'b1;
            wbb_victim = 1'b1;
            wbb_tenant = entry_owner;
            wbb_mask = entry_written;
            read_mask = entry_written;
          end
        end
      end
    end
    if (commit && own_tag_only) begin
      mshr_free_valid = 1'b1;
    end
  end

endmodule
