`include "wbl_defs.vh"
`include "wbl_l2_fields.vh"

module wbl_slice_maint_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       s_cmd_start,
    input wire       m_done,
    input wire       m_walk_req,
    input wire       s_walk_grant,
    input wire       s_result_valid,
    input wire       m_mark_writes,
    input wire       s_marked_busy,
    input wire [2:0] state_reg,
    input wire       outstanding_reg,
    input wire       op_reg,
    input wire       m_tag_clean_start,
    input wire       s_tag_clean_done,
    input wire [1:0] select_reg,
    input wire [1:0] s_result,
    input wire [2:0] stale_count_reg,
    input wire       hold_reg
);

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_WALK = 3'd1;
  localparam [2:0] ST_SETTLE = 3'd2;
  localparam [2:0] ST_WAIT = 3'd4;
  localparam [2:0] ST_TAGS = 3'd5;

  // Stale slots of one set in a row. Four come before the hold, and while it is held only writes
  // that are not picks, and flips, can reach the slot's way again: the installs of its sixteen
  // ways, at most four picks already past S3, a flip of each tenant and four probes.
  localparam int STALE_LIMIT = 4 + 16 + 4 + 8 + 4;
  localparam [1:0] RESULT_STALE = 2'd3;

  int stale_run;
  always @(posedge clk) begin
    if (!rst_n || state_reg != ST_WALK) begin
      stale_run <= 0;
    end else if (s_result_valid) begin
      stale_run <= (s_result == RESULT_STALE) ? stale_run + 1 : 0;
    end
  end

  a_stale_bound :
  assert property (@(posedge clk) disable iff (!rst_n) stale_run <= STALE_LIMIT)
  else $error("maint: %0d stale slots in a row at one set", stale_run);

  a_hold_at_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_reg == ST_WALK && stale_count_reg == 3'd4 |-> hold_reg)
  else $error("maint: four stale slots without a hold");

  // one walk slot at a time
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) s_walk_grant |-> m_walk_req)
  else $error("maint: walk granted without a request");

  a_result_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) s_result_valid |-> outstanding_reg)
  else $error("maint: slot result with no slot in flight");

  a_no_request_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_reg |-> !m_walk_req)
  else $error("maint: second walk slot requested");

  a_walk_only :
  assert property (@(posedge clk) disable iff (!rst_n) m_walk_req |-> state_reg == ST_WALK)
  else $error("maint: walk request outside the walk");

  // done follows the mark, and only once the marked writes have their responses
  a_done_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) m_done |-> $past(
      state_reg == ST_WAIT && !s_marked_busy
  ))
  else $error("maint: done before the marked writes completed");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) m_done |=> !m_done)
  else $error("maint: done held for two cycles");

  a_mark_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) m_mark_writes |=> !m_mark_writes)
  else $error("maint: mark held for two cycles");

  // a start is only sent to an idle walker
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) s_cmd_start |-> state_reg == ST_IDLE)
  else $error("maint: start while a command runs");

  // a flush marks its writes only after its tag-line write-backs are in the buffer
  a_tags_before_settle :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_reg == ST_TAGS && !s_tag_clean_done |=> state_reg == ST_TAGS)
  else $error("maint: tag clean left before done");

  a_clean_start_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tag_clean_start |-> state_reg == ST_TAGS && op_reg == 1'b0)
  else $error("maint: tag clean started outside a flush");

  a_settle_after_tags :
  assert property (@(posedge clk) disable iff (!rst_n) state_reg == ST_SETTLE && $past(
      state_reg
  ) != ST_SETTLE && op_reg == 1'b0 |-> $past(
      state_reg
  ) == ST_TAGS)
  else $error("maint: flush settled without its tag clean");

  // a flush of each kind meets a line it must retry
  wire flush_retry = s_result_valid && (s_result == `L2R_RETRY) && (op_reg == `WBL_MAINT_OP_FLUSH);

  cp_flush_all_pending :
  cover property (@(posedge clk) disable iff (!rst_n) flush_retry && (select_reg == `WBL_MAINT_SEL_ALL));
  cp_flush_tenant_pending :
  cover property (@(posedge clk) disable iff (!rst_n) flush_retry && (select_reg == `WBL_MAINT_SEL_TENANT));
  cp_flush_range_pending :
  cover property (@(posedge clk) disable iff (!rst_n) flush_retry && (select_reg == `WBL_MAINT_SEL_RANGE));

endmodule

bind wbl_slice_maint wbl_slice_maint_chk u_wbl_slice_maint_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_cmd_start      (s_cmd_start),
    .m_done           (m_done),
    .m_walk_req       (m_walk_req),
    .s_walk_grant     (s_walk_grant),
    .s_result_valid   (s_result_valid),
    .m_mark_writes    (m_mark_writes),
    .s_marked_busy    (s_marked_busy),
    .state_reg        (state_reg),
    .outstanding_reg  (outstanding_reg),
    .op_reg           (op_reg),
    .m_tag_clean_start(m_tag_clean_start),
    .s_tag_clean_done (s_tag_clean_done),
    .select_reg       (select_reg),
    .s_result         (s_result),
    .stale_count_reg  (stale_count_reg),
    .hold_reg         (hold_reg)
);
