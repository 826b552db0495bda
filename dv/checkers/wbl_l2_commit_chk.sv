`include "wbl_defs.vh"
`include "wbl_l2_fields.vh"

module wbl_l2_commit_chk (
    input wire       clk,
    input wire       rst_n,
    input wire [3:0] kind,
    input wire [2:0] tenant,
    input wire       commit,
    input wire       squash,
    input wire [7:0] reason,
    input wire       m_reserve_valid,
    input wire [2:0] m_reserve_tenant,
    input wire [1:0] m_reserve_flits,
    input wire [7:0] egress_space_ok,
    input wire       m_wbb_reserve_valid,
    input wire [2:0] m_wbb_reserve_tenant,
    input wire [7:0] wbb_space_ok,
    input wire       m_probe_acted,
    input wire       m_probe_line_wait,
    input wire       mshr_alloc_valid,
    input wire       mshr_park_valid,
    input wire       mshr_pop_valid,
    input wire       mshr_install_valid,
    input wire       tag_write_valid,
    input wire [2:0] tag_write_owner,
    input wire       s4_present,
    input wire       query_alloc,
    input wire       m_tag_alloc_valid,
    input wire       m_tag_update_valid,
    input wire       s4_tag_cache_hit,
    input wire       m_commit_valid,
    input wire [1:0] m_commit_flits,
    input wire [4:0] pick_slot,
    input wire       s5_amo_wbb,
    input wire [2:0] s5_wbb_tenant,
    input wire [2:0] s5_rsp_tenant,
    input wire       s5_rsp_valid,
    input wire [1:0] s5_rsp_status,
    input wire       s5_rsp_async
);

  localparam [2:0] PICK = 3'd1;
  localparam [2:0] INSTALL = 3'd2;
  localparam [2:0] ANSWER = 3'd3;
  localparam [3:0] TALLOC = 4'd9;

  // commit is the only place that changes state
  a_commit_or_squash :
  assert property (@(posedge clk) disable iff (!rst_n) !(commit && squash))
  else $error("request both committed and squashed");

  a_pick_only :
  assert property (@(posedge clk) disable iff (!rst_n) (commit || squash) |-> kind == PICK)
  else $error("commit feedback for a slot that is not a pick");

  a_squash_reason :
  assert property (@(posedge clk) disable iff (!rst_n) squash |-> $onehot(reason))
  else $error("squash without exactly one wait reason");

  // a store that needs its tag line squashes with the allocation of a tag-only mshr
  a_squash_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      squash && !mshr_alloc_valid |-> !m_reserve_valid && !m_wbb_reserve_valid && !mshr_park_valid && !tag_write_valid && !m_tag_update_valid)
  else $error("squashed request changed state");

  a_squash_fetch_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      squash && mshr_alloc_valid |-> !m_reserve_valid && !mshr_park_valid && !m_tag_update_valid)
  else $error("squashed fetch reserved or parked");

  // reservations only with space
  a_egress_space :
  assert property (@(posedge clk) disable iff (!rst_n) m_reserve_valid |-> egress_space_ok[m_reserve_tenant])
  else $error("egress reserved without space for tenant %0d", m_reserve_tenant);

  a_egress_flits :
  assert property (@(posedge clk) disable iff (!rst_n) m_reserve_valid |-> m_reserve_flits inside {2'd1, 2'd2})
  else $error("egress reservation of %0d flits", m_reserve_flits);

  // a maintenance slot (kind 7) reserves for the line it flushes without committing a request
  a_wbb_space :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_wbb_reserve_valid |-> (commit || mshr_alloc_valid || mshr_pop_valid || m_probe_acted || kind == 4'd7) &&
          wbb_space_ok[m_wbb_reserve_tenant])
  else $error("write-back entry reserved without space");

  // a probe changes state only when it acts, and never while its line has a data mshr
  a_probe_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      kind == 4'd8 && !m_probe_acted |-> !tag_write_valid && !m_wbb_reserve_valid)
  else $error("probe changed state without acting");

  a_probe_after_mshr :
  assert property (@(posedge clk) disable iff (!rst_n) m_probe_line_wait |-> !m_probe_acted)
  else $error("probe acted on a line with a data mshr");

  a_tcu_present :
  assert property (@(posedge clk) disable iff (!rst_n) m_tag_update_valid |-> s4_tag_cache_hit)
  else $error("tag update to a tag line that is not present");

  // The owner of a tag entry is taken from the line's presence ahead of the decision, so only an
  // allocation on the victim writes a line that is not present, and the mshr's copy of the entry
  // reaches the tag RAM only through an mshr with a way.
  a_victim_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_write_valid && kind == PICK && !s4_present |-> tag_write_owner == tenant)
  else $error("tag entry of tenant %0d written with owner %0d", tenant, tag_write_owner);

  a_drain_write_way :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_write_valid && (kind == INSTALL || kind == ANSWER) |-> query_alloc)
  else $error("mshr without a way wrote its entry to the tag RAM");

  // mshr allocations and tag-line fetches only on a decided pick or an install
  a_alloc_decided :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_alloc_valid |-> kind == PICK && (commit || squash))
  else $error("mshr allocated by a slot without a decision");

  a_install_kind :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_install_valid |-> kind == INSTALL)
  else $error("install action from a slot of kind %0d", kind);

  a_tca_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tag_alloc_valid |-> mshr_alloc_valid || mshr_install_valid || (kind == PICK && squash) || kind == TALLOC)
  else $error("tag-line allocation without an mshr to fetch it for");

  // A channel's requests commit in the order of their flit positions, whatever squashes and
  // replays came between, so a later request of a line never commits ahead of an earlier one.
  localparam int DEPTH = `WBL_CHANNEL_FLITS;

  logic [4:0] oldest[8];

  function automatic logic [4:0] advance(input logic [4:0] pos, input logic [1:0] step);
    int index = int'(pos[3:0]) + int'(step);
    return (index >= DEPTH) ? {!pos[4], 4'(index - DEPTH)} : {pos[4], 4'(index)};
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < 8; t++) oldest[t] <= 5'd0;
    end else if (m_commit_valid) begin
      oldest[tenant] <= advance(oldest[tenant], m_commit_flits);
    end
  end

  a_commit_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) m_commit_valid |-> pick_slot == oldest[tenant])
  else $error("tenant %0d committed slot %0d ahead of slot %0d", tenant, pick_slot, oldest[tenant]);

  a_drain_effects :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_pop_valid |-> m_reserve_valid)
  else $error("target answered without an egress reservation");

  // the write-back entry of an atomic result is reserved for the tenant that the atomic unit pushes it under
  a_amo_wbb_tenant :
  assert property (@(posedge clk) disable iff (!rst_n) s5_amo_wbb |-> s5_wbb_tenant == s5_rsp_tenant)
  else $error("atomic result reserved for tenant %0d and pushed for tenant %0d", s5_wbb_tenant, s5_rsp_tenant);

  // a performed fault is still answered TAG_FAULT, so the l1 can record it
  a_async_fault :
  assert property (@(posedge clk) disable iff (!rst_n)
    (s5_rsp_valid && s5_rsp_async) |-> (s5_rsp_status == `WBL_ST_TAG_FAULT))
  else $error("answer marked async with status %0d", s5_rsp_status);

  // The reset value of tag_recent_reg in the wake unit is proved not to matter only while no slot
  // reaches commit in the first cycles out of reset (dv/formal/wake_reset_tag.sby), so simulation
  // checks it as well.
  localparam int TAG_QUIET = 4;
  int since_reset;

  always @(posedge clk) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < TAG_QUIET) since_reset <= since_reset + 1;
  end

  a_empty_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) (since_reset < TAG_QUIET) |-> kind == 4'd0)
  else $error("commit: slot of kind %0d %0d cycles after reset", kind, since_reset);

endmodule

bind wbl_l2_commit wbl_l2_commit_chk u_wbl_l2_commit_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .kind                (kind),
    .tenant              (tenant),
    .commit              (commit),
    .squash              (squash),
    .reason              (reason),
    .m_reserve_valid     (m_reserve_valid),
    .m_reserve_tenant    (m_reserve_tenant),
    .m_reserve_flits     (m_reserve_flits),
    .egress_space_ok     (egress_space_ok),
    .m_wbb_reserve_valid (m_wbb_reserve_valid),
    .m_wbb_reserve_tenant(m_wbb_reserve_tenant),
    .wbb_space_ok        (wbb_space_ok),
    .m_probe_acted       (m_probe_acted),
    .m_probe_line_wait   (m_probe_line_wait),
    .mshr_alloc_valid    (mshr_alloc_valid),
    .mshr_park_valid     (mshr_park_valid),
    .mshr_pop_valid      (mshr_pop_valid),
    .mshr_install_valid  (mshr_install_valid),
    .tag_write_valid     (tag_write_valid),
    .tag_write_owner     (tag_write_entry[`L2E_OWNER_LSB+:3]),
    .s4_present          (s4_present),
    .query_alloc         (query_alloc),
    .m_tag_alloc_valid   (m_tag_alloc_valid),
    .m_tag_update_valid  (m_tag_update_valid),
    .s4_tag_cache_hit    (s4_tag_cache_hit),
    .m_commit_valid      (m_commit_valid),
    .m_commit_flits      (m_commit_flits),
    .pick_slot           (m_squash_slot),
    .s5_amo_wbb          (s5_amo_wbb),
    .s5_wbb_tenant       (s5_wbb_tenant),
    .s5_rsp_tenant       (s5_rsp_tenant),
    .s5_rsp_valid        (s5_rsp_valid),
    .s5_rsp_status       (s5_rsp_status),
    .s5_rsp_async        (s5_rsp_async)
);
