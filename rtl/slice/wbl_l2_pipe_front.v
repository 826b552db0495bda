`include "wbl_defs.vh"
`include "wbl_l2_fields.vh"

// warp and flit-position header fields are not used by the pipeline
/* verilator lint_off UNUSEDSIGNAL */
module wbl_l2_pipe_front (
    input wire                                    clk,
    input wire                                    rst_n,
    input wire                                    ready,
    input wire [`WBL_NUM_TENANT*`WBL_WAYS_L2-1:0] cfg_way_mask,
    input wire [ `WBL_NUM_TENANT*`WBL_LINE_W-1:0] cfg_sys_base,
    input wire [ `WBL_NUM_TENANT*`WBL_LINE_W-1:0] cfg_sys_limit,
    input wire [ `WBL_NUM_TENANT*`WBL_MODE_W-1:0] cfg_check_mode,

    // ingress pick
    input  wire                       s_pick_valid,
    output wire                       s_pick_ready,
    input  wire [  `WBL_TENANT_W-1:0] s_pick_tenant,
    input  wire                       s_pick_walk,
    input  wire [                4:0] s_pick_slot,
    input  wire [                1:0] s_pick_flits,
    input  wire [               74:0] s_pick_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`WBL_LINE_BYTES-1:0] s_pick_be,
    input  wire [ `WBL_LINE_BITS-1:0] s_pick_data,
    input  wire                       s_pick_maint,
    output wire                       m_charge_valid,
    output wire [  `WBL_TENANT_W-1:0] m_charge_tenant,

    // maintenance walk
    input wire [     `WBL_SLICE_W-1:0] slice_id,
    input wire [                  7:0] maint_set,
    input wire                         maint_active,
    input wire [`WBL_MAINT_SEL_W-1:0] maint_select,
    input wire [   `WBL_TENANT_W-1:0] maint_tenant,
    input wire [     `WBL_LINE_W-1:0] maint_base,
    input wire [     `WBL_LINE_W-1:0] maint_limit,
    input wire                        maint_hold,
    input wire                        walk_hold_valid,
    input wire [                 7:0] walk_hold_set,

    // system epochs and walk steps
    input  wire [  `WBL_NUM_TENANT-1:0] epoch,
    input  wire [`WBL_NUM_TENANT*8-1:0] walk_set,
    output wire                         m_walk_take,
    input  wire                         b_flip,

    // drain slots from the mshrs
    input  wire                         d_valid,
    input  wire [           `L2K_W-1:0] d_kind,
    input  wire                         d_amo,
    input  wire [        `L2M_ID_W-1:0] d_id,
    input  wire [    `WBL_TENANT_W-1:0] d_tenant,
    input  wire [`WBL_LOCAL_LINE_W-1:0] d_local,
    input  wire                         d_with_data,
    input  wire [   `WBL_LINE_BITS-1:0] d_data,
    output wire                         d_take,

    // host probe slots
    input  wire                         p_valid,
    input  wire [`WBL_LOCAL_LINE_W-1:0] p_local,
    input  wire [           `L2P_W-1:0] p_index,
    output wire                         p_take,

    // answer slots of parked system-acquire markers
    input  wire                     a_valid,
    input  wire [              4:0] a_index,
    input  wire [`WBL_TENANT_W-1:0] a_tenant,
    input  wire [   `WBL_RID_W-1:0] a_rid,
    output wire                     a_take,

    // commit broadcast
    input wire                         b_valid,
    input wire [`WBL_LOCAL_LINE_W-1:0] b_local,
    input wire                         b_alloc,
    input wire [        `L2M_ID_W-1:0] b_alloc_id,
    input wire                         b_free,
    input wire [`WBL_LOCAL_LINE_W-1:0] b_free_local,
    input wire                         b_tca,
    input wire                         b_tcu,
    input wire                         sq_valid,
    input wire [    `WBL_TENANT_W-1:0] sq_tenant,

    // tag writes from commit
    input wire                     tw_valid,
    input wire [              7:0] tw_set,
    input wire [             15:0] tw_ways,
    input wire [       `L2E_W-1:0] tw_entry,

    // tag ram
    output wire                           tag_rd_en,
    output wire [                    7:0] tag_rd_set,
    input  wire [`WBL_WAYS_L2*`L2E_W-1:0] tag_rd_entries,
    output wire                           tag_wr_en,
    output wire [                    7:0] tag_wr_set,
    output wire [                   15:0] tag_wr_ways,
    output wire [               `L2E_W-1:0] tag_wr_entry,
    output wire [                    7:0] plru_set,
    input  wire [                   14:0] plru_bits,

    // mshr match
    output wire                         lookup_valid,
    output wire [`WBL_LOCAL_LINE_W-1:0] lookup_local,
    input  wire                         match_hit,
    input  wire [        `L2M_ID_W-1:0] match_id,

    // tag cache lookup
    output wire                         m_tcl_valid,
    output wire [`WBL_LOCAL_LINE_W-1:0] m_tcl_local,
    output wire [    `WBL_TENANT_W-1:0] m_tcl_tenant,
    input  wire                         s_tcl_hit,
    input  wire                         s_tcl_pending,
    input  wire                         s_tcl_alloc_ok,
    input  wire [ `WBL_LINE_ATAG_W-1:0] s_tcl_tags,

    // slot at commit
    output reg [          `L2H_W-1:0] s4_hdr,
    output reg [ `WBL_LINE_BYTES-1:0] s4_be,
    output reg [                 3:0] s4_be_sectors,
    output reg [                 3:0] s4_full_sectors,
    output reg [  `WBL_LINE_BITS-1:0] s4_data,
    output reg                        s4_stale,
    output reg                        s4_mstale,
    output reg                        s4_present,
    output reg [                 3:0] s4_way,
    output reg [          `L2E_W-1:0] s4_entry,
    output reg                        s4_vok,
    output reg [                 3:0] s4_vway,
    output reg [          `L2E_W-1:0] s4_ventry,
    output reg                        s4_mhit,
    output reg [       `L2M_ID_W-1:0] s4_mid,
    output wire [      `L2M_ID_W-1:0] s4_mid_early,
    output wire                       s4_mid_alloc,
    output reg                        s4_tc_hit,
    output reg                        s4_tc_pend,
    output reg                        s4_tc_alloc_ok,
    output reg [`WBL_LINE_ATAG_W-1:0] s4_tc_tags,
    output reg                        s4_sys,
    output reg [       `WBL_MODE_W-1:0] s4_mode,
    output reg                        s4_tc_stale,
    output reg                        s4_tc_same,
    output reg [                15:0] s4_old_ways
);

  `include "wbl_functions.vh"

  localparam WAYS = `WBL_WAYS_L2;
  localparam EW = `L2E_W;
  localparam HW = `L2H_W;
  localparam HDR_SHIFT = 576;
  localparam [2:0] AMO_GAP = 3'd5;

  // stage registers
  reg [HW-1:0] s1_hdr;
  reg [`WBL_LINE_BYTES-1:0] s1_be;
  reg [`WBL_LINE_BITS-1:0] s1_data;
  reg [HW-1:0] s2_hdr;
  reg [`WBL_LINE_BYTES-1:0] s2_be;
  reg [`WBL_LINE_BITS-1:0] s2_data;
  reg s2_stale;
  reg s2_mstale;
  reg s2_byp;
  reg [`L2M_ID_W-1:0] s2_byp_id;
  reg s2_sys;
  reg [HW-1:0] s3_hdr;
  reg [`WBL_LINE_BYTES-1:0] s3_be;
  reg [`WBL_LINE_BITS-1:0] s3_data;
  reg s3_stale;
  reg s3_mstale;
  reg s3_mhit;
  reg [`L2M_ID_W-1:0] s3_mid;
  reg s3_sys;
  reg [WAYS-1:0] s3_match;
  reg [WAYS-1:0] s3_cand;
  reg [WAYS-1:0] s3_inval;
  reg [WAYS*EW-1:0] s3_entries;
  reg s3_tc_hit;
  reg s3_tc_stale;
  reg s3_tc_same;
  reg s3_tc_pend;
  reg s3_tc_alloc_ok;
  reg [WAYS-1:0] s3_msel;
  reg [WAYS-1:0] s3_mpend;
  reg [WAYS-1:0] s3_old_ways;

  // header fields by stage
  wire [`L2K_W-1:0] s1_kind = s1_hdr[`L2H_KIND_LSB+:`L2K_W];
  wire [`L2K_W-1:0] s2_kind = s2_hdr[`L2H_KIND_LSB+:`L2K_W];
  wire [`L2K_W-1:0] s3_kind = s3_hdr[`L2H_KIND_LSB+:`L2K_W];
  wire [2:0] s1_tenant = s1_hdr[`L2H_TENANT_LSB+:3];
  wire [2:0] s2_tenant = s2_hdr[`L2H_TENANT_LSB+:3];
  wire [2:0] s3_tenant = s3_hdr[`L2H_TENANT_LSB+:3];
  wire [`WBL_LINE_W-1:0] s1_line = s1_hdr[`L2H_LINE_LSB+:`WBL_LINE_W];
  wire [`WBL_LOCAL_LINE_W-1:0] s1_local = s1_line[`WBL_LINE_W-1:3];
  wire [`WBL_LOCAL_LINE_W-1:0] s2_local = s2_hdr[`L2H_LINE_LSB+3+:`WBL_LOCAL_LINE_W];
  wire [`WBL_LOCAL_LINE_W-1:0] s3_local = s3_hdr[`L2H_LINE_LSB+3+:`WBL_LOCAL_LINE_W];

  wire s1_reader = (s1_kind == `L2K_PICK) || (s1_kind == `L2K_WALK) || (s1_kind == `L2K_MAINT) ||
                   (s1_kind == `L2K_PROBE);

  genvar bk;

  // byte enables per sector, for the commit decision
  generate
    for (bk = 0; bk < 4; bk = bk + 1) begin : g_be_sector
      always @(posedge clk) begin
        s4_be_sectors[bk]   <= |s3_be[32*bk+:32];
        s4_full_sectors[bk] <= &s3_be[32*bk+:32];
      end
    end
  endgenerate

  // tag ram write port
  // A commit's write lands in the ram a cycle later. The slot in s1 meanwhile reads the old entry,
  // so s2 takes the entries of the last two writes from these registers instead of the ram.
  reg wr_valid_reg;
  reg [7:0] wr_set_reg;
  reg [WAYS-1:0] wr_ways_reg;
  reg [EW-1:0] wr_entry_reg;
  reg prev_valid_reg;
  reg [7:0] prev_set_reg;
  reg [WAYS-1:0] prev_ways_reg;
  reg [EW-1:0] prev_entry_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_valid_reg   <= 1'b0;
      prev_valid_reg <= 1'b0;
    end else begin
      wr_valid_reg   <= tw_valid;
      prev_valid_reg <= wr_valid_reg;
    end
  end

  always @(posedge clk) begin
    wr_set_reg <= tw_set;
    wr_ways_reg <= tw_ways;
    wr_entry_reg <= tw_entry;
    prev_set_reg <= wr_set_reg;
    prev_ways_reg <= wr_ways_reg;
    prev_entry_reg <= wr_entry_reg;
  end

  assign tag_wr_en = wr_valid_reg;
  assign tag_wr_set = wr_set_reg;
  assign tag_wr_ways = wr_ways_reg;
  assign tag_wr_entry = wr_entry_reg;

  // s0 select
  reg after_line_reg;
  reg hold_reg;
  reg [2:0] amo_gap_reg;
  reg [2:0] last_tenant_reg;
  // Data slots wait one slot after a store, and five after an atomic, which writes its sector back
  // five cycles after reading it, so the next data slot reads the new value. hold_reg covers both.
  wire sel_bubble = ready && hold_reg;
  wire sel_drain = ready && !hold_reg && d_valid;
  wire sel_probe = ready && !hold_reg && !d_valid && p_valid;
  wire sel_marker = ready && !hold_reg && !d_valid && !p_valid && a_valid;
  // the egress writes one flit per cycle beside its read, so a load of both halves is not followed
  // by another pick and the hit stream matches the egress rate without squashes
  wire pick_ok = ready && !hold_reg && !after_line_reg && !d_valid && !p_valid && !a_valid;
  wire line_gap = ready && !hold_reg && after_line_reg && !d_valid && !p_valid && !a_valid;
  wire pick_fire = pick_ok && s_pick_valid;
  wire pick_request = pick_fire && !s_pick_walk && !s_pick_maint;
  wire maint_fire = pick_fire && s_pick_maint;
  wire [2:0] pick_op = s_pick_hdr[`WBL_RQ_OP_LSB-HDR_SHIFT+:3];
  wire [3:0] pick_sect = s_pick_hdr[`WBL_RQ_SECT_LSB-HDR_SHIFT+:4];
  wire store_next = pick_request && (pick_op == `WBL_OP_STORE);
  wire amo_start = (pick_request && (pick_op == `WBL_OP_ATOMIC)) || (sel_drain && d_amo);

  assign s_pick_ready = pick_ok;
  assign m_walk_take = pick_fire && s_pick_walk;
  assign d_take = sel_drain;
  assign p_take = sel_probe;
  assign a_take = sel_marker;
  assign m_charge_valid = sel_bubble || sel_drain || line_gap || sel_marker;
  assign m_charge_tenant = (sel_bubble || line_gap) ? last_tenant_reg : sel_marker ? a_tenant : d_tenant;

  reg [HW-1:0] s0_hdr;
  always @(*) begin
    s0_hdr = {HW{1'b0}};
    if (sel_bubble) begin
      s0_hdr[`L2H_KIND_LSB+:`L2K_W] = `L2K_BUBBLE;
      s0_hdr[`L2H_TENANT_LSB+:3] = last_tenant_reg;
    end else if (sel_drain) begin
      s0_hdr[`L2H_KIND_LSB+:`L2K_W] = d_kind;
      s0_hdr[`L2H_TENANT_LSB+:3] = d_tenant;
      s0_hdr[`L2H_LINE_LSB+3+:`WBL_LOCAL_LINE_W] = d_local;
      s0_hdr[`L2H_MID_LSB+:`L2M_ID_W] = d_id;
      s0_hdr[`L2H_FILLDATA] = d_with_data;
    end else if (sel_probe) begin
      s0_hdr[`L2H_KIND_LSB+:`L2K_W] = `L2K_PROBE;
      s0_hdr[`L2H_LINE_LSB+3+:`WBL_LOCAL_LINE_W] = p_local;
      s0_hdr[`L2H_RID_LSB+:`L2P_W] = p_index;
    end else if (sel_marker) begin
      s0_hdr[`L2H_KIND_LSB+:`L2K_W] = `L2K_MARKER;
      s0_hdr[`L2H_TENANT_LSB+:3] = a_tenant;
      s0_hdr[`L2H_PSLOT_LSB+:5] = a_index;
      s0_hdr[`L2H_SRC_LSB+:4] = a_index[4:1];
      s0_hdr[`L2H_RID_LSB+:7] = a_rid;
    end else if (maint_fire) begin
      s0_hdr[`L2H_KIND_LSB+:`L2K_W] = `L2K_MAINT;
      s0_hdr[`L2H_LINE_LSB+3+:8] = maint_set;
    end else if (m_walk_take) begin
      s0_hdr[`L2H_KIND_LSB+:`L2K_W] = `L2K_WALK;
      s0_hdr[`L2H_TENANT_LSB+:3] = s_pick_tenant;
      s0_hdr[`L2H_LINE_LSB+3+:8] = walk_set[s_pick_tenant*8+:8];
    end else if (pick_fire) begin
      s0_hdr[`L2H_KIND_LSB+:`L2K_W] = `L2K_PICK;
      s0_hdr[`L2H_TENANT_LSB+:3] = s_pick_tenant;
      s0_hdr[`L2H_PSLOT_LSB+:5] = s_pick_slot;
      s0_hdr[`L2H_FLITS_LSB+:2] = s_pick_flits;
      s0_hdr[`L2H_SRC_LSB+:4] = s_pick_hdr[`WBL_RQ_SRC_LSB-HDR_SHIFT+:4];
      s0_hdr[`L2H_RID_LSB+:7] = s_pick_hdr[`WBL_RQ_RID_LSB-HDR_SHIFT+:7];
      s0_hdr[`L2H_OP_LSB+:3] = pick_op;
      s0_hdr[`L2H_SEM_LSB+:2] = s_pick_hdr[`WBL_RQ_SEM_LSB-HDR_SHIFT+:2];
      s0_hdr[`L2H_SCOPE_LSB+:2] = s_pick_hdr[`WBL_RQ_SCOPE_LSB-HDR_SHIFT+:2];
      s0_hdr[`L2H_LINE_LSB+:`WBL_LINE_W] = s_pick_hdr[`WBL_RQ_LINE_LSB-HDR_SHIFT+:`WBL_LINE_W];
      s0_hdr[`L2H_SECT_LSB+:4] = s_pick_hdr[`WBL_RQ_SECT_LSB-HDR_SHIFT+:4];
      s0_hdr[`L2H_PTAG_LSB+:4] = s_pick_hdr[`WBL_RQ_PTAG_LSB-HDR_SHIFT+:4];
      s0_hdr[`L2H_AMO_LSB+:`WBL_AMO_W] = s_pick_hdr[`WBL_RQ_AMO_LSB-HDR_SHIFT+:`WBL_AMO_W];
      s0_hdr[`L2H_AMOW] = s_pick_hdr[`WBL_RQ_AMOW-HDR_SHIFT];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      after_line_reg  <= 1'b0;
      amo_gap_reg     <= 3'd0;
      hold_reg        <= 1'b0;
    end else begin
      after_line_reg  <= pick_request && (pick_op == `WBL_OP_LOAD) && (|pick_sect[1:0]) && (|pick_sect[3:2]);
      hold_reg        <= store_next || amo_start || (amo_gap_reg > 3'd1);
      if (amo_start) begin
        amo_gap_reg <= AMO_GAP;
      end else if (amo_gap_reg != 3'd0) begin
        amo_gap_reg <= amo_gap_reg - 3'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (pick_fire && !s_pick_maint) begin
      last_tenant_reg <= s_pick_tenant;
    end
  end

  // s1: tag read, mshr match, tag cache lookup, window compare
  assign tag_rd_en = s1_reader;
  assign tag_rd_set = s1_local[7:0];
  assign lookup_valid = (s1_kind == `L2K_PICK) || (s1_kind == `L2K_PROBE);
  assign lookup_local = s1_local;
  assign m_tcl_valid = (s1_kind == `L2K_PICK) || (s1_kind == `L2K_INSTALL) || (s1_kind == `L2K_TALLOC);
  assign m_tcl_local = s1_local;
  assign m_tcl_tenant = s1_tenant;

  wire [`WBL_LINE_W-1:0] s1_base = cfg_sys_base[s1_tenant*`WBL_LINE_W+:`WBL_LINE_W];
  wire [`WBL_LINE_W-1:0] s1_limit = cfg_sys_limit[s1_tenant*`WBL_LINE_W+:`WBL_LINE_W];
  wire s1_in_window = (s1_line >= s1_base) && (s1_line <= s1_limit);

  // squash and broadcast effects on younger slots
  // tag-cache commits that the lookups of s2 and s3 did not see
  wire s2_tcmark = b_tca || (b_tcu && (b_local[`WBL_LOCAL_LINE_W-1:5] == s2_local[`WBL_LOCAL_LINE_W-1:5]));
  wire s2_tcsame = b_tca && (b_local[`WBL_LOCAL_LINE_W-1:5] == s2_local[`WBL_LOCAL_LINE_W-1:5]);
  wire s3_tcsame = b_tca && (b_local[`WBL_LOCAL_LINE_W-1:5] == s3_local[`WBL_LOCAL_LINE_W-1:5]);
  wire s3_tcmark = b_tca || (b_tcu && (b_local[`WBL_LOCAL_LINE_W-1:5] == s3_local[`WBL_LOCAL_LINE_W-1:5]));

  // The ingress offers a pick of the squashed tenant in the squash cycle from the old read
  // position, so the slot that entered in that cycle is killed in s1 from the registered squash.
  reg sq_valid_reg;
  reg [2:0] sq_tenant_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sq_valid_reg  <= 1'b0;
      sq_tenant_reg <= 3'd0;
    end else begin
      sq_valid_reg  <= sq_valid;
      sq_tenant_reg <= sq_tenant;
    end
  end

  wire s1_kill = (s1_kind == `L2K_PICK) &&
      ((sq_valid && (s1_tenant == sq_tenant)) || (sq_valid_reg && (s1_tenant == sq_tenant_reg)));
  wire s2_kill = sq_valid && (s2_kind == `L2K_PICK) && (s2_tenant == sq_tenant);
  wire s3_kill = sq_valid && (s3_kind == `L2K_PICK) && (s3_tenant == sq_tenant);
  wire s1_balloc = b_valid && b_alloc && (b_local == s1_local);
  wire s2_balloc = b_valid && b_alloc && (b_local == s2_local);
  wire s3_balloc = b_valid && b_alloc && (b_local == s3_local);
  wire s1_bfree = b_free && (b_free_local == s1_local);
  wire s2_bfree = b_free && (b_free_local == s2_local);
  wire s3_bfree = b_free && (b_free_local == s3_local);

  // s2: a request in the set under the maintenance walk takes no new way when the command selects
  // its line, so the walk meets no new pending way there and leaves the set in bounded time
  wire [`WBL_LINE_W-1:0] s2_rline = wbl_line_of(slice_id, s2_local);
  reg s2_mblock;
  always @(*) begin
    s2_mblock = maint_active && (s2_local[7:0] == maint_set);
    case (maint_select)
      `WBL_MAINT_SEL_TENANT: s2_mblock = s2_mblock && (s2_tenant == maint_tenant);
      `WBL_MAINT_SEL_RANGE:
      s2_mblock = s2_mblock && (s2_rline >= maint_base) && (s2_rline <= maint_limit);
      default: ;
    endcase
  end

  // s2: entries with the writes that reached the ram in the s1 and s2 cycles, newer last
  reg [WAYS*EW-1:0] s2_entries;
  integer f;
  always @(*) begin
    s2_entries = tag_rd_entries;
    for (f = 0; f < WAYS; f = f + 1) begin
      if (prev_valid_reg && prev_ways_reg[f] && (prev_set_reg == s2_local[7:0])) begin
        s2_entries[f*EW+:EW] = prev_entry_reg;
      end
      if (wr_valid_reg && wr_ways_reg[f] && (wr_set_reg == s2_local[7:0])) begin
        s2_entries[f*EW+:EW] = wr_entry_reg;
      end
    end
  end

  // s2: way compare and victim candidates
  wire [`L2E_TAG_W-1:0] s2_ltag = s2_local[`WBL_LOCAL_LINE_W-1:8];
  reg [WAYS-1:0] s2_match;
  reg [WAYS-1:0] s2_cand;
  reg [WAYS-1:0] s2_inval;
  reg [WAYS-1:0] s2_old;
  reg [WAYS-1:0] s2_old_ways;
  integer w;
  integer v;
  always @(*) begin
    for (w = 0; w < WAYS; w = w + 1) begin
      // A system line installed before its owner's last epoch flip is invalid. One that another
      // tenant has written since stays, so its data is never dropped.
      s2_old[w] = (|s2_entries[w*EW+`L2E_VALID_LSB+:4]) && !s2_entries[w*EW+`L2E_PEND] &&
                  s2_entries[w*EW+`L2E_SYS] &&
                  !(|(s2_entries[w*EW+`L2E_DIRTY_LSB+:4] & s2_entries[w*EW+`L2E_VALID_LSB+:4])) &&
                  (s2_entries[w*EW+`L2E_EPOCH] != epoch[s2_entries[w*EW+`L2E_OWNER_LSB+:3]]);
      s2_old_ways[w] = s2_old[w] && (s2_entries[w*EW+`L2E_OWNER_LSB+:3] == s2_tenant);
      s2_match[w] = (|s2_entries[w*EW+`L2E_VALID_LSB+:4] || s2_entries[w*EW+`L2E_PEND]) &&
                    !s2_old[w] && (s2_entries[w*EW+`L2E_TAG_LSB+:`L2E_TAG_W] == s2_ltag);
      s2_inval[w] = (!(|s2_entries[w*EW+`L2E_VALID_LSB+:4]) && !s2_entries[w*EW+`L2E_PEND]) ||
                    s2_old[w];
      s2_cand[w] = cfg_way_mask[s2_tenant*WAYS+w] && !s2_entries[w*EW+`L2E_PEND] && !s2_mblock &&
                   (s2_inval[w] ||
                    (s2_entries[w*EW+`L2E_OWNER_LSB+:3] == s2_tenant) ||
                    !cfg_way_mask[s2_entries[w*EW+`L2E_OWNER_LSB+:3]*WAYS+w]);
    end
  end

  // s2: lines chosen by the maintenance command
  reg [WAYS-1:0] s2_msel;
  reg [WAYS-1:0] s2_mpend;
  reg [`WBL_LINE_W-1:0] s2_mline;
  integer m;
  always @(*) begin
    s2_mline = {`WBL_LINE_W{1'b0}};
    for (m = 0; m < WAYS; m = m + 1) begin
      s2_mline[`WBL_LINE_W-1:3] = {s2_entries[m*EW+`L2E_TAG_LSB+:`L2E_TAG_W], s2_local[7:0]};
      s2_mline[2:0] = slice_id ^ s2_mline[5:3] ^ s2_mline[8:6] ^ s2_mline[11:9] ^ s2_mline[14:12];
      s2_mpend[m] = s2_entries[m*EW+`L2E_PEND];
      s2_msel[m] = !s2_inval[m];
      case (maint_select)
        `WBL_MAINT_SEL_TENANT:
        s2_msel[m] = s2_msel[m] && (s2_entries[m*EW+`L2E_OWNER_LSB+:3] == maint_tenant);
        `WBL_MAINT_SEL_RANGE: s2_msel[m] = s2_msel[m] && (s2_mline >= maint_base) && (s2_mline <= maint_limit);
        default: ;
      endcase
    end
  end

  // s3: hit way, victim choice
  reg [3:0] s3_hway;
  reg [3:0] s3_iway;
  reg [3:0] s3_mway;
  reg [3:0] s3_mfree;
  always @(*) begin
    s3_hway = 4'd0;
    s3_iway = 4'd0;
    s3_mway = 4'd0;
    s3_mfree = 4'd0;
    for (v = WAYS - 1; v >= 0; v = v - 1) begin
      if (s3_msel[v]) begin
        s3_mway = v[3:0];
      end
      if (s3_msel[v] && !s3_mpend[v]) begin
        s3_mfree = v[3:0];
      end
      if (s3_match[v]) begin
        s3_hway = v[3:0];
      end
      if (s3_cand[v] && s3_inval[v]) begin
        s3_iway = v[3:0];
      end
    end
  end

  assign plru_set = s3_local[7:0];
  wire [15:0] c16 = s3_cand;
  wire dir0 = plru_bits[0] ? (|c16[15:8]) : !(|c16[7:0]);
  wire [7:0] c8 = dir0 ? c16[15:8] : c16[7:0];
  wire [3:0] n1 = 4'd1 + {3'd0, dir0};
  wire dir1 = plru_bits[n1] ? (|c8[7:4]) : !(|c8[3:0]);
  wire [3:0] c4 = dir1 ? c8[7:4] : c8[3:0];
  wire [3:0] n2 = 4'd3 + {2'd0, dir0, dir1};
  wire dir2 = plru_bits[n2] ? (|c4[3:2]) : !(|c4[1:0]);
  wire [1:0] c2 = dir2 ? c4[3:2] : c4[1:0];
  wire [3:0] n3 = 4'd7 + {1'd0, dir0, dir1, dir2};
  wire dir3 = plru_bits[n3] ? c2[1] : !c2[0];
  wire [3:0] s3_lru_way = {dir0, dir1, dir2, dir3};
  wire [3:0] s3_vway = (|(s3_cand & s3_inval)) ? s3_iway : s3_lru_way;
  wire s3_maint = (s3_kind == `L2K_MAINT);

  // a pick in a set that a walk holds is squashed as stale, so it writes no tags there
  wire s3_held = (s3_kind == `L2K_PICK) &&
      ((maint_hold && (s3_local[7:0] == maint_set)) ||
       (walk_hold_valid && (s3_local[7:0] == walk_hold_set)));

  // next mshr index, ahead of the allocation broadcast, for the head select
  wire s3_looks_up = (s3_kind == `L2K_PICK) || (s3_kind == `L2K_PROBE);
  assign s4_mid_early = s3_looks_up ? s3_mid : s3_hdr[`L2H_MID_LSB+:`L2M_ID_W];
  assign s4_mid_alloc = s3_looks_up && s3_balloc;
  // a pending line is left until its mshr completes, so the walk works on the others first
  wire [3:0] s3_mpick = (|(s3_msel & ~s3_mpend)) ? s3_mfree : s3_mway;
  wire [3:0] s3_way = s3_maint ? s3_mpick : s3_hway;

  // s3: writes committed after the s2 entries were taken, the registered one from the s2 cycle
  // and the one of this cycle's commit. The slot is replayed only when a write changes a way it
  // uses or puts its line into another way of the set.
  wire [`L2E_TAG_W-1:0] s3_ltag = s3_local[`WBL_LOCAL_LINE_W-1:8];
  wire [WAYS-1:0] s3_hit_ways = (|s3_match) ? (16'd1 << s3_hway) : 16'd0;
  wire [WAYS-1:0] s3_victim_ways = (|s3_cand) ? (16'd1 << s3_vway) : 16'd0;
  wire [WAYS-1:0] s3_watch = s3_maint ? (16'd1 << s3_mpick) :
                             (s3_kind == `L2K_WALK) ? s3_old_ways : (s3_hit_ways | s3_victim_ways);
  wire s3_reads = (s3_kind == `L2K_PICK) || (s3_kind == `L2K_WALK) || s3_maint || (s3_kind == `L2K_PROBE);
  // Walk and maintenance slots carry a set and no tag, so only lookups compare lines.
  wire wr_same_line = s3_looks_up && ((|wr_entry_reg[`L2E_VALID_LSB+:4]) || wr_entry_reg[`L2E_PEND]) &&
                      (wr_entry_reg[`L2E_TAG_LSB+:`L2E_TAG_W] == s3_ltag);
  wire tw_same_line = s3_looks_up && ((|tw_entry[`L2E_VALID_LSB+:4]) || tw_entry[`L2E_PEND]) &&
                      (tw_entry[`L2E_TAG_LSB+:`L2E_TAG_W] == s3_ltag);
  wire s3_wr_hazard = wr_valid_reg && (wr_set_reg == s3_local[7:0]) &&
                      ((|(wr_ways_reg & s3_watch)) || wr_same_line);
  wire s3_tw_hazard = tw_valid && (tw_set == s3_local[7:0]) && ((|(tw_ways & s3_watch)) || tw_same_line);
  wire s3_hazard = s3_reads && (s3_wr_hazard || s3_tw_hazard);

  // check mode of the tenant that the slot carries into s4
  wire [2:0] s3_owner = s3_entries[s3_mpick*EW+`L2E_OWNER_LSB+:3];
  wire [2:0] s4_tenant_next = s3_maint ? s3_owner : s3_tenant;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_hdr <= {HW{1'b0}};
      s2_hdr <= {HW{1'b0}};
      s3_hdr <= {HW{1'b0}};
      s4_hdr <= {HW{1'b0}};
      s2_stale <= 1'b0;
      s2_mstale <= 1'b0;
      s2_byp <= 1'b0;
      s3_stale <= 1'b0;
      s3_mstale <= 1'b0;
      s3_mhit <= 1'b0;
      s4_stale <= 1'b0;
      s4_mstale <= 1'b0;
      s4_mhit <= 1'b0;
    end else begin
      s1_hdr <= s0_hdr;

      s2_hdr <= s1_hdr;
      if (s1_kill) begin
        s2_hdr[`L2H_KIND_LSB+:`L2K_W] <= `L2K_NONE;
      end
      s2_stale <= b_flip;
      s2_mstale <= s1_bfree;
      s2_byp <= s1_balloc;

      s3_hdr <= s2_hdr;
      if (s2_kill) begin
        s3_hdr[`L2H_KIND_LSB+:`L2K_W] <= `L2K_NONE;
      end
      s3_stale <= s2_stale || b_flip;
      s3_mstale <= s2_mstale || s2_bfree;
      s3_mhit <= match_hit || s2_byp || s2_balloc;

      s4_hdr <= s3_hdr;
      if (s3_kill) begin
        s4_hdr[`L2H_KIND_LSB+:`L2K_W] <= `L2K_NONE;
      end
      // a maintenance slot takes the owner and address of the way it works on
      if (s3_maint) begin
        s4_hdr[`L2H_TENANT_LSB+:3] <= s3_owner;
        s4_hdr[`L2H_LINE_LSB+3+:`WBL_LOCAL_LINE_W] <= {
          s3_entries[s3_mpick*EW+`L2E_TAG_LSB+:`L2E_TAG_W], s3_local[7:0]
        };
      end
      s4_stale  <= s3_stale || s3_hazard || b_flip || s3_held;
      s4_mstale <= s3_mstale || s3_bfree;
      s4_mhit   <= s3_mhit || s3_balloc;
    end
  end

  always @(posedge clk) begin
    s1_be <= s_pick_be;
    s1_data <= sel_drain ? d_data : s_pick_data;
    s2_be <= s1_be;
    s2_data <= s1_data;
    s2_byp_id <= b_alloc_id;
    s2_sys <= s1_in_window;
    s3_be <= s2_be;
    s3_data <= s2_data;
    s3_mid <= s2_balloc ? b_alloc_id : (s2_byp ? s2_byp_id : match_id);
    s3_sys <= s2_sys;
    s3_match <= s2_match;
    s3_cand <= s2_cand;
    s3_inval <= s2_inval;
    s3_msel <= s2_msel;
    s3_mpend <= s2_mpend;
    s3_old_ways <= s2_old_ways;
    s3_entries <= s2_entries;
    s3_tc_hit <= s_tcl_hit;
    s3_tc_pend <= s_tcl_pending;
    s3_tc_alloc_ok <= s_tcl_alloc_ok;
    s4_be <= s3_be;
    s4_data <= s3_data;
    s4_mid <= s4_mid_alloc ? b_alloc_id : s4_mid_early;
    s4_sys <= s3_sys;
    s4_mode <= cfg_check_mode[s4_tenant_next*`WBL_MODE_W+:`WBL_MODE_W];
    s4_tc_stale <= s3_tc_stale || s3_tcmark;
    s3_tc_stale <= s2_tcmark;
    s3_tc_same <= s2_tcsame;
    s4_tc_same <= s3_tc_same || s3_tcsame;
    s4_present <= s3_maint ? (|s3_msel) : (|s3_match);
    s4_way <= s3_way;
    s4_entry <= s3_entries[s3_way*EW+:EW];
    s4_vok <= |s3_cand;
    s4_vway <= s3_vway;
    s4_ventry <= s3_entries[s3_vway*EW+:EW];
    s4_tc_hit <= s3_tc_hit;
    s4_tc_pend <= s3_tc_pend;
    s4_tc_alloc_ok <= s3_tc_alloc_ok;
    s4_tc_tags <= s_tcl_tags;
    s4_old_ways <= s3_old_ways;
  end

endmodule
