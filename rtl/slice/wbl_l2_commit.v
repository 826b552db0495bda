`include "wbl_defs.vh"
`include "wbl_l2_fields.vh"

module wbl_l2_commit (
    input wire                                   clk,
    input wire                                   rst_n,
    input wire [`WBL_NUM_TENANT*`WBL_MODE_W-1:0] cfg_check_mode,
    input wire                                   maint_op,
    output wire                                  m_maint_result_valid,
    output wire [                    `L2R_W-1:0] m_maint_result,

    // slot at commit; the header's mshr id copy and hashed line bits are not read here
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [          `L2H_W-1:0] s4_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [ `WBL_LINE_BYTES-1:0] s4_be,
    input wire [  `WBL_LINE_BITS-1:0] s4_data,
    input wire                        s4_stale,
    input wire                        s4_mstale,
    input wire                        s4_present,
    input wire [                 3:0] s4_way,
    input wire [          `L2E_W-1:0] s4_entry,
    input wire                        s4_vok,
    input wire [                 3:0] s4_vway,
    // only the victim's address tag, valid and dirty bits matter
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [          `L2E_W-1:0] s4_ventry,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                        s4_mhit,
    input wire [       `L2M_ID_W-1:0] s4_mid,
    input wire                        s4_tc_hit,
    input wire                        s4_tc_pend,
    input wire                        s4_tc_alloc_ok,
    input wire [`WBL_LINE_ATAG_W-1:0] s4_tc_tags,
    input wire                        s4_sys,
    input wire                        s4_tc_stale,
    input wire                        s4_tc_same,

    // live mshr state
    output wire [       `L2M_ID_W-1:0] mshr_id,
    input  wire                        mshr_valid,
    input  wire [   `WBL_TENANT_W-1:0] mshr_tenant,
    input  wire                        mshr_tag_only,
    input  wire                        mshr_stale,
    input  wire                        mshr_done,
    input  wire                        mshr_error,
    input  wire                        mshr_park_ok,
    input  wire                        mshr_installed,
    input  wire                        mshr_has_amo,
    input  wire [                 2:0] mshr_count,
    input  wire                        mshr_alloc,
    input  wire [                 3:0] mshr_way,
    input  wire [                 3:0] mshr_fetched,
    input  wire                        mshr_waiting_tags,
    input  wire [`WBL_LINE_ATAG_W-1:0] mshr_atags,
    input  wire [                28:0] mshr_entry,
    input  wire [          `L2T_W-1:0] mshr_head,
    output wire [   `WBL_TENANT_W-1:0] a_tenant,
    input  wire                        a_ok,
    input  wire [       `L2M_ID_W-1:0] a_id,
    input  wire                        free_now,
    input  wire [   `WBL_TENANT_W-1:0] free_tenant,
    input  wire                        free_soon,
    input  wire [   `WBL_TENANT_W-1:0] free_soon_tenant,
    input  wire                        tag_done_event,
    input  wire [ `WBL_NUM_TENANT-1:0] tcl_wake,

    // host probe
    input  wire probe_block,
    input  wire probe_release,
    output reg  m_probe_acted,
    output reg  m_probe_line_wait,

    // mshr actions
    output reg                         c_alloc_valid,
    output reg                         c_alloc_way_valid,
    output reg  [                 3:0] c_alloc_way,
    output reg                         c_alloc_tag_only,
    output reg  [                 1:0] c_alloc_tstate,
    output reg  [                 1:0] c_alloc_halves,
    output reg  [                 3:0] c_alloc_fetched,
    output wire [                28:0] c_alloc_entry,
    output wire                        c_alloc_sys,
    output reg                         c_alloc_tgt_valid,
    output wire [          `L2T_W-1:0] c_tgt,
    output reg                         c_park_valid,
    output reg                         c_rearm_valid,
    output reg  [                 1:0] c_rearm_tstate,
    output reg                         c_free_valid,
    output reg                         c_inst_valid,
    output reg                         c_inst_ok,
    output reg                         c_inst_written,
    output reg  [`WBL_LINE_ATAG_W-1:0] c_inst_atags,
    output reg                         c_pop_valid,
    output wire                        c_end_valid,
    output reg                         c_entry_valid,
    output reg  [                28:0] c_entry,

    // broadcast to younger slots
    output wire                         b_valid,
    output wire [`WBL_LOCAL_LINE_W-1:0] b_local,
    output wire                         b_tag,
    output wire                         b_alloc,
    output wire [        `L2M_ID_W-1:0] b_alloc_id,
    output wire                         sq_valid,
    output wire [    `WBL_TENANT_W-1:0] sq_tenant,

    // tag ram write and replacement
    output wire                     tw_valid,
    output wire [              7:0] tw_set,
    output wire [             15:0] tw_ways,
    output reg  [       `L2E_W-1:0] tw_entry,
    output wire [`WBL_TENANT_W-1:0] tw_tenant,
    output reg                      touch_valid,
    output wire [              7:0] touch_set,
    output reg  [              3:0] touch_way,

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
    input  wire [  `WBL_NUM_TENANT-1:0] epoch,
    input  wire [  `WBL_NUM_TENANT-1:0] walk_busy,
    input  wire                         walk_clear_valid,
    input  wire [                 15:0] walk_clear_ways,
    output wire                         m_flip_valid,
    output wire                         m_tcu_valid,
    output wire [`WBL_LOCAL_LINE_W-1:0] m_tcu_local,
    output wire [                  3:0] m_tcu_sectors,
    output wire [      `WBL_ATAG_W-1:0] m_tcu_tag,
    output wire                         m_tca_valid,
    output wire [`WBL_LOCAL_LINE_W-1:0] m_tca_local,
    output wire [    `WBL_TENANT_W-1:0] m_tca_tenant,
    output wire [        `L2M_ID_W-1:0] m_tca_id,

    // events
    output wire [`WBL_NUM_TENANT-1:0] hit_event,
    output wire [`WBL_NUM_TENANT-1:0] miss_event,

    // slot to data stages
    output reg [                  7:0] s5_set,
    output reg [                  3:0] s5_way,
    output reg [                  3:0] s5_rd_mask,
    output reg [                  3:0] s5_wr_mask,
    output reg [                  3:0] s5_w6_mask,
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
    output reg [                  3:0] s5_rsp_sect,
    output reg [ `WBL_LINE_ATAG_W-1:0] s5_rsp_atags,
    output reg [                  1:0] s5_rsp_fsect,
    output reg [      `WBL_ATAG_W-1:0] s5_rsp_fatag,
    output reg                         s5_amo_valid,
    output reg [       `WBL_AMO_W-1:0] s5_amo_op,
    output reg                         s5_amo_wide,
    output reg [                  4:0] s5_amo_word,
    output reg [                 63:0] s5_amo_operand,
    output reg [                 63:0] s5_amo_compare,
    output reg                         s5_amo_ram,
    output reg                         s5_amo_wbb,
    output reg                         s5_amo_fill
);

  localparam TN = `WBL_NUM_TENANT;
  localparam WW = `L2W_W;
  // commit of an atomic answer to its write-back push (t + 4 to t + 10)
  localparam AMO_PUSH_DELAY = 6;

  // slot fields
  wire [`L2K_W-1:0] kind = s4_hdr[`L2H_KIND_LSB+:`L2K_W];
  wire [2:0] tenant = s4_hdr[`L2H_TENANT_LSB+:3];
  wire [2:0] op = s4_hdr[`L2H_OP_LSB+:3];
  wire [1:0] sem = s4_hdr[`L2H_SEM_LSB+:2];
  wire [1:0] scope = s4_hdr[`L2H_SCOPE_LSB+:2];
  wire [3:0] sect = s4_hdr[`L2H_SECT_LSB+:4];
  wire [3:0] ptag = s4_hdr[`L2H_PTAG_LSB+:4];
  wire [`WBL_LOCAL_LINE_W-1:0] local_line = s4_hdr[`L2H_LINE_LSB+3+:`WBL_LOCAL_LINE_W];
  wire [7:0] set = local_line[7:0];
  wire [`L2E_TAG_W-1:0] ltag = local_line[`WBL_LOCAL_LINE_W-1:8];
  wire with_data = s4_hdr[`L2H_FILLDATA];
  wire [1:0] mode = cfg_check_mode[tenant*`WBL_MODE_W+:`WBL_MODE_W];
  wire chk_on = (mode != `WBL_MODE_OFF);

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
  wire [3:0] victim_valid = s4_ventry[`L2E_VALID_LSB+:4];
  wire [3:0] victim_dirty = s4_ventry[`L2E_DIRTY_LSB+:4];
  wire [`WBL_LOCAL_LINE_W-1:0] victim_local = {s4_ventry[`L2E_TAG_LSB+:`L2E_TAG_W], set};

  // byte enables per sector
  reg [3:0] be_sectors;
  reg [3:0] full_sectors;
  integer k;
  integer j;
  always @(*) begin
    for (k = 0; k < 4; k = k + 1) begin
      be_sectors[k]  = |s4_be[32*k+:32];
      full_sectors[k] = &s4_be[32*k+:32];
    end
  end

  // sectors whose allocation tag differs from a pointer tag
  function [3:0] mismatch;
    input [15:0] atags;
    input [3:0] tag;
    integer m;
    begin
      for (m = 0; m < 4; m = m + 1) begin
        mismatch[m] = (atags[4*m+:4] != tag);
      end
    end
  endfunction

  function [1:0] first_sector;
    input [3:0] mask;
    begin
      casez (mask)
        4'b???1: first_sector = 2'd0;
        4'b??10: first_sector = 2'd1;
        4'b?100: first_sector = 2'd2;
        default: first_sector = 2'd3;
      endcase
    end
  endfunction

  function [1:0] flits_of;
    input [3:0] mask;
    begin
      flits_of = {1'b0, |mask[1:0]} + {1'b0, |mask[3:2]};
    end
  endfunction

  // head target of a drain slot
  wire [3:0] head_sect = mshr_head[`L2T_SECT_LSB+:4];
  wire [2:0] head_tenant = mshr_head[`L2T_TENANT_LSB+:3];
  wire [3:0] head_ptag = mshr_head[`L2T_PTAG_LSB+:4];
  wire head_check = mshr_head[`L2T_CHK];
  wire head_amo = mshr_head[`L2T_AMO];
  wire head_wbb = mshr_head[`L2T_WBB];
  wire [`L2A_W-1:0] head_slot = mshr_head[`L2T_SLOT_LSB+:`L2A_W];

  // element of an atomic pick, from its byte enables
  reg [4:0] pick_word;
  integer e;
  always @(*) begin
    pick_word = 5'd0;
    for (e = `WBL_LINE_BYTES / 4 - 1; e >= 0; e = e - 1) begin
      if (|s4_be[4*e+:4]) begin
        pick_word = e[4:0];
      end
    end
  end

  // operands of parked atomics
  wire slot_ok;
  wire [`L2A_W-1:0] slot_free;
  wire slot_write;
  wire slot_release;
  wire [`WBL_AMO_W-1:0] slot_op;
  wire slot_wide;
  wire [4:0] slot_word;
  wire slot_sys;
  wire [63:0] slot_operand;
  wire [63:0] slot_compare;
  wire [TN-1:0] through_busy;

  // target built from the committing load
  wire acq_chk = (sem == `WBL_SEM_ACQUIRE) && (scope != `WBL_SCOPE_CTA) && chk_on;
  assign mshr_id = s4_mid;
  assign a_tenant = tenant;

  // events for the wake conditions
  wire line_now;
  wire tag_event;

  // decision
  reg commit;
  reg squash;
  reg [WW-1:0] reason;
  reg [1:0] rsv_flits;
  reg rsp;
  reg [2:0] rsp_tenant;
  reg [3:0] rsp_dst;
  reg [6:0] rsp_rid;
  reg [1:0] rsp_status;
  reg [3:0] rsp_sect;
  reg [15:0] rsp_atags;
  reg [1:0] rsp_fsect;
  reg [3:0] rsp_fatag;
  reg wbb;
  reg wbb_victim;
  reg [`WBL_LOCAL_LINE_W-1:0] wbb_local;
  reg [3:0] wbb_mask;
  reg wbb_sys;
  reg [2:0] wbb_tenant;
  reg tca;
  reg [`L2M_ID_W-1:0] tca_id;
  reg tcu;
  reg hit;
  reg miss;
  reg [3:0] rd_mask;
  reg [3:0] wr_mask;
  reg [3:0] w6_mask;
  reg [3:0] pipe_mask;
  reg [3:0] data_way;
  reg amo;
  reg amo_ram;
  reg amo_wbb;
  reg amo_fill;
  reg [`L2R_W-1:0] maint_result;
  reg flip;
  reg tag_write;
  reg [3:0] tw_way;

  // a line whose atomic result is on its way around the l2
  reg                         around_hold_reg;
  reg [                  2:0] around_count_reg;
  reg [`WBL_LOCAL_LINE_W-1:0] around_local_reg;
  wire around_busy = around_hold_reg && (around_local_reg == local_line);
  wire around_done = around_hold_reg && (around_count_reg == 3'd1);

  wire own_tonly = s4_mhit && mshr_valid && mshr_tag_only && (mshr_tenant == tenant);
  wire line_busy = s4_mhit && mshr_valid && !own_tonly;
  wire release_marker = (op == `WBL_OP_MARKER) && (sem == `WBL_SEM_RELEASE) &&
      ((scope == `WBL_SCOPE_GPU) || (scope == `WBL_SCOPE_SYS));
  wire acquire_marker = (op == `WBL_OP_MARKER) && (sem == `WBL_SEM_ACQUIRE) && (scope == `WBL_SCOPE_SYS);
  // nothing parks behind an atomic on a line without a way, because its answers come from the
  // fill buffer, which the atomic does not update
  wire load_park_ok = mshr_park_ok && !(mshr_has_amo && !mshr_alloc);
  // an allocated line stays pending until the last target of an mshr with atomics is answered, so
  // its way cannot be taken as a victim while the atomics still write it
  wire amo_park_ok = mshr_park_ok && slot_ok &&
      (mshr_alloc ? (!mshr_installed || mshr_has_amo) : !mshr_has_amo);
  // a parked atomic on a system line or without a way writes its result to memory
  wire amo_through = s4_sys || (line_busy ? !mshr_alloc : !(s4_present || s4_vok));
  assign c_tgt = {
    is_atomic ? slot_free : {`L2A_W{1'b0}},
    is_atomic && amo_through,
    is_atomic,
    ptag,
    is_atomic ? chk_on : acq_chk,
    sect,
    tenant,
    s4_hdr[`L2H_RID_LSB+:7],
    s4_hdr[`L2H_SRC_LSB+:4]
  };

  wbl_l2_amo_slots u_slots (
      .clk            (clk),
      .rst_n          (rst_n),
      .m_free_ok      (slot_ok),
      .m_free_slot    (slot_free),
      .s_write_valid  (slot_write),
      .s_write_op     (s4_hdr[`L2H_AMO_LSB+:`WBL_AMO_W]),
      .s_write_wide   (s4_hdr[`L2H_AMOW]),
      .s_write_word   (pick_word),
      .s_write_sys    (s4_sys),
      .s_write_through(amo_through),
      .s_write_tenant (tenant),
      .s_write_operand(s4_data[63:0]),
      .s_write_compare(s4_data[127:64]),
      .s_read_slot    (head_slot),
      .m_read_op      (slot_op),
      .m_read_wide    (slot_wide),
      .m_read_word    (slot_word),
      .m_read_sys     (slot_sys),
      .m_read_operand (slot_operand),
      .m_read_compare (slot_compare),
      .s_release_valid(slot_release),
      .s_release_slot (head_slot),
      .m_through_busy (through_busy)
  );

  wire sys_acq = (sem == `WBL_SEM_ACQUIRE) && (scope == `WBL_SCOPE_SYS) && s4_sys;
  wire [3:0] eff_valid = (s4_present && !sys_acq) ? entry_valid : 4'd0;
  wire load_hit = s4_present && !entry_pending && ((sect & ~eff_valid) == 4'd0);
  wire [3:0] load_mismatch = mismatch(entry_atags, ptag) & sect;
  wire [3:0] fetch = s4_present ? ~eff_valid : 4'hf;
  wire victim_writeback = s4_vok && (|victim_valid) && (|(victim_dirty & victim_valid));
  // a tag line that completed after this lookup is taken as present, and the install checks again
  wire [1:0] tag_path = (!s4_tc_pend && s4_tc_alloc_ok && !s4_tc_same) ? `L2TS_OWN :
                        tag_event ? `L2TS_OK : `L2TS_FOREIGN;
  wire tc_refused = !s4_tc_hit && !s4_tc_pend && !s4_tc_alloc_ok && !s4_tc_same;

  wire [15:0] store_atags = s4_present ? entry_atags : s4_tc_tags;
  wire store_tags_known = s4_present || s4_tc_hit;
  wire store_whole_sectors = ((be_sectors & ~full_sectors) == 4'd0);
  wire store_alloc = !s4_present && !s4_sys && store_whole_sectors && s4_vok;
  wire store_need_tags = chk_on || store_alloc;
  wire [3:0] store_mismatch = mismatch(store_atags, ptag) & be_sectors;
  wire [3:0] store_update = be_sectors & (entry_valid | full_sectors);
  wire [3:0] store_write_around = s4_present ?
      (s4_sys ? 4'd0 : (be_sectors & ~entry_valid & ~full_sectors)) :
      (store_alloc ? 4'd0 : be_sectors);
  wire store_write_through = s4_present && s4_sys;
  wire store_victim_writeback = store_alloc && victim_writeback;
  wire store_need_wbb = (|store_write_around) || store_write_through || store_victim_writeback;

  // atomics hit only on a valid sector of an allocated line
  wire amo_hit = s4_present && !entry_pending && ((sect & ~entry_valid) == 4'd0);
  wire [3:0] amo_mismatch = mismatch(store_atags, ptag) & sect;
  wire amo_fault = chk_on && store_tags_known && (|amo_mismatch);
  localparam ENTRY_DIRTY = `L2E_DIRTY_LSB - `L2E_OWNER_LSB;
  localparam ENTRY_VALID = `L2E_VALID_LSB - `L2E_OWNER_LSB;
  localparam ENTRY_ATAGS = `L2E_ATAGS_LSB - `L2E_OWNER_LSB;
  wire [28:0] amo_entry = {
    mshr_entry[28:ENTRY_DIRTY+4],
    mshr_entry[ENTRY_DIRTY+:4] | (slot_sys ? 4'd0 : head_sect),
    mshr_entry[ENTRY_DIRTY-1:0]
  };
  wire [28:0] inst_entry = {
    mshr_entry[28:ENTRY_ATAGS+16],
    s4_tc_tags,
    mshr_entry[ENTRY_VALID+4+:ENTRY_ATAGS-ENTRY_VALID-4],
    mshr_entry[ENTRY_VALID+:4] | mshr_fetched,
    mshr_entry[ENTRY_VALID-1:0]
  };
  wire amo_last = mshr_has_amo && mshr_alloc && !mshr_error && (mshr_count == 3'd1);
  // the way of a stale line is dropped after its last answer, so an atomic on it goes to memory too
  wire amo_out = head_wbb || mshr_stale;

  wire [3:0] head_mismatch = mismatch(mshr_atags, head_ptag) & head_sect;
  wire [3:0] install_mismatch = mismatch(s4_tc_tags, head_ptag) & head_sect;

  // first faulting sector and flit counts
  wire [1:0] load_fault_sector = first_sector(load_mismatch);
  wire [1:0] store_fault_sector = first_sector(store_mismatch);
  wire [1:0] amo_fault_sector = first_sector(amo_mismatch);
  wire [1:0] head_fault_sector = first_sector(head_mismatch);
  wire [1:0] install_fault_sector = first_sector(install_mismatch);
  wire [1:0] load_flits = flits_of(sect);
  wire [1:0] head_flits = flits_of(head_sect);
  wire head_space = egress_space_ok[head_tenant];
  wire space = egress_space_ok[tenant];

  always @(*) begin
    j = 0;
    commit = 1'b0;
    squash = 1'b0;
    reason = {WW{1'b0}};
    rsv_flits = 2'd1;
    rsp = 1'b0;
    rsp_tenant = tenant;
    rsp_dst = s4_hdr[`L2H_SRC_LSB+:4];
    rsp_rid = s4_hdr[`L2H_RID_LSB+:7];
    rsp_status = `WBL_ST_OKAY;
    rsp_sect = 4'd0;
    rsp_atags = 16'd0;
    rsp_fsect = 2'd0;
    rsp_fatag = 4'd0;
    amo = 1'b0;
    amo_ram = 1'b0;
    amo_wbb = 1'b0;
    amo_fill = 1'b0;
    flip = 1'b0;
    wbb = 1'b0;
    wbb_victim = 1'b0;
    wbb_local = local_line;
    wbb_mask = 4'd0;
    wbb_sys = 1'b0;
    wbb_tenant = tenant;
    m_probe_acted = 1'b0;
    m_probe_line_wait = 1'b0;
    tca = 1'b0;
    tca_id = a_id;
    tcu = 1'b0;
    hit = 1'b0;
    miss = 1'b0;
    rd_mask = 4'd0;
    wr_mask = 4'd0;
    w6_mask = 4'd0;
    pipe_mask = 4'd0;
    data_way = s4_way;
    tag_write = 1'b0;
    tw_way = s4_way;
    tw_entry = s4_entry;
    touch_valid = 1'b0;
    touch_way = s4_way;
    c_alloc_valid = 1'b0;
    c_alloc_way_valid = 1'b0;
    c_alloc_way = s4_way;
    c_alloc_tag_only = 1'b0;
    c_alloc_tstate = `L2TS_OK;
    c_alloc_halves = 2'd0;
    c_alloc_fetched = 4'd0;
    c_alloc_tgt_valid = 1'b0;
    c_park_valid = 1'b0;
    c_rearm_valid = 1'b0;
    c_rearm_tstate = tag_path;
    c_free_valid = 1'b0;
    c_inst_valid = 1'b0;
    c_inst_ok = 1'b0;
    c_inst_written = 1'b0;
    c_inst_atags = s4_tc_tags;
    c_pop_valid = 1'b0;
    c_entry_valid = 1'b0;
    c_entry = mshr_entry;
    maint_result = `L2R_CLEAN;

    if (is_maint) begin
      // one chosen way per slot; the walker reads the set again until nothing is left
      if (!s4_present) begin
        maint_result = `L2R_CLEAN;
      end else if (s4_stale || entry_pending || (maint_wb && !wbb_space_ok[tenant])) begin
        maint_result = `L2R_RETRY;
      end else begin
        maint_result = `L2R_DONE;
        tag_write = 1'b1;
        tw_entry[`L2E_VALID_LSB+:4] = 4'd0;
        tw_entry[`L2E_DIRTY_LSB+:4] = 4'd0;
        if (maint_wb) begin
          wbb = 1'b1;
          wbb_victim = 1'b1;
          wbb_mask = entry_written;
          rd_mask = entry_written;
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
        rsp = 1'b1;
        flip = acquire_marker;
        if (!release_marker && !acquire_marker) begin
          rsp_status = `WBL_ST_REQ_ERROR;
        end
      end
    end else if (is_lined && probe_block) begin
      // a host probe of the line was accepted earlier and has not finished
      squash = 1'b1;
      reason[`L2W_LINE] = 1'b1;
    end else if (is_lined && (s4_mstale || (s4_mhit && !mshr_valid))) begin
      squash = 1'b1;
      reason[`L2W_NOW] = 1'b1;
    end else if (is_lined && around_busy) begin
      // The mshr is already free, but the result only reaches the write-back buffer at t + 10.
      // A later request of the line waits for it, so it can never read or write the line first.
      squash = 1'b1;
      reason[`L2W_LINE] = 1'b1;
    end else if (is_lined && line_busy) begin
      // ordered behind the line's mshr; a system acquire never parks, so it reads memory itself
      if (is_load && load_park_ok && !sys_acq) begin
        commit = 1'b1;
        c_park_valid = 1'b1;
        miss = 1'b1;
      end else if (is_atomic && amo_park_ok) begin
        commit = 1'b1;
        c_park_valid = 1'b1;
      end else begin
        squash = 1'b1;
        reason[`L2W_LINE] = 1'b1;
      end
    end else if (is_lined && s4_stale) begin
      squash = 1'b1;
      reason[`L2W_NOW] = 1'b1;
    end else if ((is_tstore || ((is_store || is_atomic) && !s4_present)) && s4_tc_stale) begin
      squash = 1'b1;
      reason[`L2W_NOW] = 1'b1;
    end else if (is_lined && own_tonly && !mshr_done) begin
      squash = 1'b1;
      reason[`L2W_TAG] = 1'b1;
    end else if (is_lined && own_tonly && mshr_error) begin
      // the tag line could not be read
      if (!space) begin
        squash = 1'b1;
        reason[`L2W_EGRESS] = 1'b1;
      end else begin
        commit = 1'b1;
        rsp = 1'b1;
        rsp_status = `WBL_ST_BUS_ERROR;
        c_free_valid = 1'b1;
      end
    end else if (is_load) begin
      if (load_hit) begin
        if (!space) begin
          squash = 1'b1;
          reason[`L2W_EGRESS] = 1'b1;
        end else begin
          commit = 1'b1;
          hit = 1'b1;
          rsp = 1'b1;
          touch_valid = 1'b1;
          rsp_atags = entry_atags;
          if (acq_chk && (|load_mismatch)) begin
            rsp_status = `WBL_ST_TAG_FAULT;
            rsp_fsect  = load_fault_sector;
            rsp_fatag  = entry_atags[4*load_fault_sector+:4];
          end else begin
            rsv_flits = load_flits;
            rsp_sect  = sect;
            rd_mask   = sect;
          end
        end
      end else if (!a_ok) begin
        squash = 1'b1;
        reason[`L2W_MSHR] = 1'b1;
      end else if (tc_refused) begin
        squash = 1'b1;
        reason[`L2W_TAG] = 1'b1;
      end else if (!s4_present && victim_writeback && !wbb_space_ok[tenant]) begin
        squash = 1'b1;
        reason[`L2W_WBB] = 1'b1;
      end else begin
        commit = 1'b1;
        miss = 1'b1;
        c_alloc_valid = 1'b1;
        c_alloc_tgt_valid = 1'b1;
        c_alloc_fetched = fetch;
        c_alloc_halves = {|fetch[3:2], |fetch[1:0]};
        c_alloc_tstate = s4_tc_hit ? `L2TS_OK : tag_path;
        tca = !s4_tc_hit && (tag_path == `L2TS_OWN);
        if (s4_present) begin
          c_alloc_way_valid = 1'b1;
          c_alloc_way = s4_way;
          tag_write = 1'b1;
          tw_entry[`L2E_PEND] = 1'b1;
          touch_valid = 1'b1;
        end else if (s4_vok) begin
          c_alloc_way_valid = 1'b1;
          c_alloc_way = s4_vway;
          tag_write = 1'b1;
          tw_way = s4_vway;
          tw_entry = {1'b1, s4_sys && epoch[tenant], s4_sys, 16'd0, 4'd0, 4'd0, tenant, ltag};
          touch_valid = 1'b1;
          touch_way = s4_vway;
          if (victim_writeback) begin
            wbb = 1'b1;
            wbb_victim = 1'b1;
            wbb_local = victim_local;
            wbb_mask = victim_dirty & victim_valid;
            data_way = s4_vway;
            rd_mask = victim_dirty & victim_valid;
          end
        end
      end
    end else if (is_store || is_tstore) begin
      if ((is_store && store_need_tags && !store_tags_known) || (is_tstore && !s4_tc_hit)) begin
        // the tag line is fetched by a tag-only mshr and the request replays when it arrives
        if (tc_refused) begin
          squash = 1'b1;
          reason[`L2W_TAG] = 1'b1;
        end else if (own_tonly) begin
          c_rearm_valid = 1'b1;
          tca = (tag_path == `L2TS_OWN);
          tca_id = s4_mid;
          squash = 1'b1;
          reason[`L2W_TAG] = 1'b1;
        end else if (a_ok) begin
          c_alloc_valid = 1'b1;
          c_alloc_tag_only = 1'b1;
          c_alloc_tstate = tag_path;
          tca = (tag_path == `L2TS_OWN);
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
        rsp = 1'b1;
        tcu = 1'b1;
        if (s4_present) begin
          tag_write = 1'b1;
          for (j = 0; j < 4; j = j + 1) begin
            if (sect[j]) begin
              tw_entry[`L2E_ATAGS_LSB+4*j+:4] = ptag;
            end
          end
        end
      end else if (chk_on && (|store_mismatch) && (mode == `WBL_MODE_SYNC)) begin
        commit = 1'b1;
        rsp = 1'b1;
        rsp_status = `WBL_ST_TAG_FAULT;
        rsp_fsect = store_fault_sector;
        rsp_fatag = store_atags[4*store_fault_sector+:4];
      end else if (store_need_wbb && !wbb_space_ok[tenant]) begin
        squash = 1'b1;
        reason[`L2W_WBB] = 1'b1;
      end else begin
        commit = 1'b1;
        rsp = 1'b1;
        // async mode performs the store and still reports the fault to the l1
        if (chk_on && (|store_mismatch)) begin
          rsp_status = `WBL_ST_TAG_FAULT;
          rsp_fsect  = store_fault_sector;
          rsp_fatag  = store_atags[4*store_fault_sector+:4];
        end
        if (s4_present) begin
          rd_mask = store_update;
          w6_mask = store_update;
          touch_valid = 1'b1;
          tw_entry[`L2E_VALID_LSB+:4] = entry_valid | (be_sectors & full_sectors);
          tw_entry[`L2E_DIRTY_LSB+:4] = s4_sys ? entry_dirty : (entry_dirty | store_update);
          tag_write = (tw_entry[`L2E_VALID_LSB+:4] != entry_valid) ||
              (tw_entry[`L2E_DIRTY_LSB+:4] != entry_dirty);
        end else if (store_alloc) begin
          tag_write = 1'b1;
          tw_way = s4_vway;
          tw_entry = {1'b0, 1'b0, 1'b0, store_atags, be_sectors, be_sectors, tenant, ltag};
          touch_valid = 1'b1;
          touch_way = s4_vway;
          data_way = s4_vway;
          w6_mask = be_sectors;
          if (store_victim_writeback) begin
            wbb_victim = 1'b1;
            wbb_local = victim_local;
            wbb_mask = victim_dirty & victim_valid;
            rd_mask = victim_dirty & victim_valid;
          end
        end
        if (store_need_wbb) begin
          wbb = 1'b1;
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
        rsp = 1'b1;
        rsp_status = `WBL_ST_TAG_FAULT;
        rsp_fsect = amo_fault_sector;
        rsp_fatag = store_atags[4*amo_fault_sector+:4];
      end else if (amo_hit && s4_sys && !wbb_space_ok[tenant]) begin
        squash = 1'b1;
        reason[`L2W_WBB] = 1'b1;
      end else if (amo_hit) begin
        // the answer is pushed by the atomic unit, which takes this reservation
        commit = 1'b1;
        amo = 1'b1;
        amo_ram = 1'b1;
        amo_wbb = s4_sys;
        wbb_sys = s4_sys;
        rsp_atags = entry_atags;
        rd_mask = sect;
        touch_valid = 1'b1;
        tw_entry[`L2E_DIRTY_LSB+:4] = entry_dirty | (s4_sys ? 4'd0 : sect);
        tag_write = ((tw_entry[`L2E_DIRTY_LSB+:4] & sect) != (entry_dirty & sect));
      end else if (!a_ok) begin
        squash = 1'b1;
        reason[`L2W_MSHR] = 1'b1;
      end else if (!slot_ok) begin
        squash = 1'b1;
        reason[`L2W_LINE] = 1'b1;
      end else if (tc_refused) begin
        squash = 1'b1;
        reason[`L2W_TAG] = 1'b1;
      end else if (!s4_present && victim_writeback && !wbb_space_ok[tenant]) begin
        squash = 1'b1;
        reason[`L2W_WBB] = 1'b1;
      end else begin
        // a miss parks its operands on a new mshr and is performed when the fill arrives
        commit = 1'b1;
        c_alloc_valid = 1'b1;
        c_alloc_tgt_valid = 1'b1;
        c_alloc_fetched = fetch;
        c_alloc_halves = {|fetch[3:2], |fetch[1:0]};
        c_alloc_tstate = s4_tc_hit ? `L2TS_OK : tag_path;
        tca = !s4_tc_hit && (tag_path == `L2TS_OWN);
        if (s4_present) begin
          c_alloc_way_valid = 1'b1;
          tag_write = 1'b1;
          tw_entry[`L2E_PEND] = 1'b1;
          touch_valid = 1'b1;
        end else if (s4_vok) begin
          c_alloc_way_valid = 1'b1;
          c_alloc_way = s4_vway;
          tag_write = 1'b1;
          tw_way = s4_vway;
          tw_entry = {1'b1, s4_sys && epoch[tenant], s4_sys, 16'd0, 4'd0, 4'd0, tenant, ltag};
          touch_valid = 1'b1;
          touch_way = s4_vway;
          if (victim_writeback) begin
            wbb = 1'b1;
            wbb_victim = 1'b1;
            wbb_local = victim_local;
            wbb_mask = victim_dirty & victim_valid;
            data_way = s4_vway;
            rd_mask = victim_dirty & victim_valid;
          end
        end
      end
    end else if (is_probe) begin
      // a probe waits for the line's data mshr, then invalidates and writes back dirty sectors
      if (s4_mhit && mshr_valid && !mshr_tag_only && !s4_mstale) begin
        m_probe_line_wait = 1'b1;
      end else if (!s4_stale && !s4_mstale && !(s4_mhit && !mshr_valid) && !(s4_present && entry_pending) &&
                   !(s4_present && (|entry_written) && !wbb_space_ok[entry_owner])) begin
        m_probe_acted = 1'b1;
        if (s4_present) begin
          tag_write = 1'b1;
          tw_entry[`L2E_VALID_LSB+:4] = 4'd0;
          tw_entry[`L2E_DIRTY_LSB+:4] = 4'd0;
          if (|entry_written) begin
            wbb = 1'b1;
            wbb_victim = 1'b1;
            wbb_tenant = entry_owner;
            wbb_mask = entry_written;
            rd_mask = entry_written;
          end
        end
      end
    end else if (kind == `L2K_INSTALL) begin
      c_inst_valid = 1'b1;
      rsp_tenant = head_tenant;
      rsp_dst = mshr_head[`L2T_SRC_LSB+:4];
      rsp_rid = mshr_head[`L2T_RID_LSB+:7];
      data_way = mshr_way;
      tw_way = mshr_way;
      tw_entry = {1'b1, mshr_entry, ltag};
      if (mshr_error) begin
        c_inst_ok = 1'b1;
        tag_write = mshr_alloc;
        tw_entry[`L2E_PEND] = 1'b0;
        if ((mshr_count != 3'd0) && head_space) begin
          c_pop_valid = 1'b1;
          rsp = 1'b1;
          rsp_status = `WBL_ST_BUS_ERROR;
        end
      end else begin
        c_inst_written = mshr_alloc && with_data;
        wr_mask = (mshr_alloc && with_data) ? mshr_fetched : 4'd0;
        if (s4_tc_hit) begin
          c_inst_ok = 1'b1;
          tag_write = mshr_alloc && !mshr_has_amo;
          tw_entry[`L2E_PEND] = 1'b0;
          tw_entry[`L2E_VALID_LSB+:4] = mshr_entry[`L2E_VALID_LSB-22+:4] | mshr_fetched;
          tw_entry[`L2E_ATAGS_LSB+:16] = s4_tc_tags;
          c_entry_valid = mshr_has_amo;
          c_entry = inst_entry;
          if ((mshr_count != 3'd0) && head_space && !head_amo) begin
            c_pop_valid = 1'b1;
            rsp = 1'b1;
            rsp_atags = s4_tc_tags;
            if (head_check && (|install_mismatch)) begin
              rsp_status = `WBL_ST_TAG_FAULT;
              rsp_fsect  = install_fault_sector;
              rsp_fatag  = s4_tc_tags[4*install_fault_sector+:4];
            end else begin
              rsv_flits = head_flits;
              rsp_sect  = head_sect;
              pipe_mask = with_data ? mshr_fetched : 4'd0;
              rd_mask   = head_sect & ~(with_data ? mshr_fetched : 4'd0);
            end
          end
        end else if (!mshr_waiting_tags) begin
          // The tag line left the tag cache before the install. A refused lookup is retried at
          // once, because no tag fill is on its way to end a foreign wait.
          c_rearm_valid = 1'b1;
          c_rearm_tstate = tc_refused ? `L2TS_OK : tag_path;
          tca = (tag_path == `L2TS_OWN);
          tca_id = s4_mid;
        end
      end
      // a stale line keeps its pending way while its parked targets read it, then frees it
      if (mshr_stale && c_inst_ok) begin
        tag_write = mshr_alloc &&
            (mshr_error || (mshr_count == 3'd0) || ((mshr_count == 3'd1) && c_pop_valid));
        tw_entry = {`L2E_W{1'b0}};
      end
    end else if (kind == `L2K_ANSWER) begin
      rsp_tenant = head_tenant;
      rsp_dst = mshr_head[`L2T_SRC_LSB+:4];
      rsp_rid = mshr_head[`L2T_RID_LSB+:7];
      data_way = mshr_way;
      tw_way = mshr_way;
      tw_entry = {1'b0, amo_entry, ltag};
      if ((mshr_count != 3'd0) && head_space &&
          !(head_amo && amo_out && !mshr_error && !wbb_space_ok[tenant])) begin
        c_pop_valid = 1'b1;
        rsp_atags   = mshr_atags;
        if (mshr_error) begin
          rsp = 1'b1;
          rsp_status = `WBL_ST_BUS_ERROR;
        end else if (head_check && (|head_mismatch)) begin
          rsp = 1'b1;
          rsp_status = `WBL_ST_TAG_FAULT;
          rsp_fsect = head_fault_sector;
          rsp_fatag = mshr_atags[4*head_fault_sector+:4];
        end else if (head_amo) begin
          // performed on the line as installed, or on the fill data when no way was taken
          amo = 1'b1;
          amo_ram = mshr_alloc;
          amo_wbb = amo_out;
          amo_fill = !mshr_alloc;
          wbb_sys = slot_sys;
          rd_mask = mshr_alloc ? head_sect : 4'd0;
          c_entry_valid = mshr_alloc;
          c_entry = amo_entry;
        end else begin
          rsp = 1'b1;
          rsv_flits = head_flits;
          rsp_sect = head_sect;
          pipe_mask = mshr_alloc ? 4'd0 : 4'hf;
          rd_mask = mshr_alloc ? head_sect : 4'd0;
        end
        if (!(head_amo && !mshr_error && !(head_check && (|head_mismatch)))) begin
          tw_entry = {1'b0, mshr_entry, ltag};
        end
        tag_write = amo_last || (mshr_stale && mshr_alloc && !mshr_error && (mshr_count == 3'd1));
        if (mshr_stale) begin
          tw_entry = {`L2E_W{1'b0}};
        end
      end
    end else if (kind == `L2K_WALK) begin
      tw_entry = {`L2E_W{1'b0}};
    end
    if (rsp && (rsp_status == `WBL_ST_OKAY) && (rsp_sect == 4'd0)) begin
      rsv_flits = 2'd1;
    end
    if (commit && own_tonly) begin
      c_free_valid = 1'b1;
    end
  end

  // mshr and tag side effects
  assign c_end_valid = (kind == `L2K_INSTALL) || (kind == `L2K_ANSWER);
  assign slot_write = is_atomic && (c_alloc_tgt_valid || c_park_valid);
  assign slot_release = c_pop_valid && head_amo;
  assign line_now = free_now || slot_release || around_done || probe_release;
  assign c_alloc_entry = tw_entry[`L2E_EPOCH:`L2E_OWNER_LSB];
  assign c_alloc_sys = s4_sys;
  assign m_flip_valid = flip;

  // a walk step clears every old way of its set in one write
  assign tw_valid = tag_write || walk_clear_valid;
  assign tw_ways = walk_clear_valid ? walk_clear_ways : (16'd1 << tw_way);

  assign b_valid = tw_valid || c_alloc_valid;
  assign b_local = local_line;
  assign b_tag = tw_valid;
  assign b_alloc = c_alloc_valid;
  assign b_alloc_id = a_id;
  assign sq_valid = squash;
  assign sq_tenant = tenant;
  assign tw_set = set;
  assign tw_tenant = ((kind == `L2K_PICK) || (kind == `L2K_WALK) || is_maint) ? tenant :
                     (is_probe ? entry_owner : mshr_tenant);
  assign m_maint_result_valid = is_maint;
  assign m_maint_result = maint_result;
  assign touch_set = set;

  assign m_commit_valid = commit;
  assign m_commit_tenant = tenant;
  assign m_commit_flits = s4_hdr[`L2H_FLITS_LSB+:2];
  assign m_squash_valid = squash;
  assign m_squash_tenant = tenant;
  assign m_squash_slot = s4_hdr[`L2H_PSLOT_LSB+:5];

  assign m_reserve_valid = rsp || amo;
  assign m_reserve_tenant = rsp_tenant;
  assign m_reserve_flits = rsv_flits;
  assign m_wbb_reserve_valid = wbb || amo_wbb;
  assign m_wbb_reserve_tenant = wbb_tenant;
  assign m_tcu_valid = tcu;
  assign m_tcu_local = local_line;
  assign m_tcu_sectors = sect;
  assign m_tcu_tag = ptag;
  assign m_tca_valid = tca;
  assign m_tca_local = local_line;
  assign m_tca_tenant = (kind == `L2K_PICK) ? tenant : mshr_tenant;
  assign m_tca_id = tca_id;

  genvar g;
  generate
    for (g = 0; g < TN; g = g + 1) begin : g_event
      assign hit_event[g]  = hit && (tenant == g);
      assign miss_event[g] = miss && is_load && (tenant == g);
    end
  endgenerate

  // write-around hold
  always @(posedge clk) begin
    if (!rst_n) begin
      around_hold_reg  <= 1'b0;
      around_count_reg <= 3'd0;
    end else if (amo && amo_fill) begin
      around_hold_reg  <= 1'b1;
      around_count_reg <= AMO_PUSH_DELAY[2:0];
    end else if (around_hold_reg) begin
      around_hold_reg  <= !around_done;
      around_count_reg <= around_count_reg - 3'd1;
    end
  end

  always @(posedge clk) begin
    if (amo && amo_fill) begin
      around_local_reg <= local_line;
    end
  end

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
      .tcl_wake        (tcl_wake),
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
      s5_rd_mask   <= 4'd0;
      s5_wr_mask   <= 4'd0;
      s5_w6_mask   <= 4'd0;
      s5_wbb_valid <= 1'b0;
      s5_rsp_valid <= 1'b0;
      s5_amo_valid <= 1'b0;
      s5_amo_ram   <= 1'b0;
      s5_amo_wbb   <= 1'b0;
    end else begin
      s5_rd_mask   <= rd_mask;
      s5_wr_mask   <= wr_mask;
      s5_w6_mask   <= w6_mask;
      s5_wbb_valid <= wbb;
      s5_rsp_valid <= rsp;
      s5_amo_valid <= amo;
      s5_amo_ram   <= amo && amo_ram;
      s5_amo_wbb   <= amo && amo_wbb;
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
    s5_rsp_sect <= rsp_sect;
    s5_rsp_atags <= rsp_atags;
    s5_rsp_fsect <= rsp_fsect;
    s5_rsp_fatag <= rsp_fatag;
    if (is_pick) begin
      s5_amo_op <= s4_hdr[`L2H_AMO_LSB+:`WBL_AMO_W];
      s5_amo_wide <= s4_hdr[`L2H_AMOW];
      s5_amo_word <= pick_word;
      s5_amo_operand <= s4_data[63:0];
      s5_amo_compare <= s4_data[127:64];
    end else begin
      s5_amo_op <= slot_op;
      s5_amo_wide <= slot_wide;
      s5_amo_word <= slot_word;
      s5_amo_operand <= slot_operand;
      s5_amo_compare <= slot_compare;
    end
    s5_amo_fill <= amo_fill;
  end

endmodule
