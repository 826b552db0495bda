module wbl_slice_probe_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       ready,
    input wire       s_probe_valid,
    input wire       s_probe_ready,
    input wire       m_probe_done_valid,
    input wire       m_probe_done_ready,
    input wire [7:0] m_probe_done_id,
    input wire [1:0] m_probe_done_status,
    input wire       m_slot_valid,
    input wire [1:0] m_slot_index,
    input wire       s_slot_take,
    input wire [3:0] s4_kind,
    input wire [1:0] s4_index,
    input wire [3:0] clear,
    input wire       s_acted,
    input wire       s_line_wait,
    input wire       m_release,
    input wire [2:0] state_0,
    input wire [2:0] state_1,
    input wire [2:0] state_2,
    input wire [2:0] state_3,
    input wire       s_check_busy
);

  localparam [3:0] PROBE = 4'd8;
  localparam [2:0] ST_ISSUE = 3'd1;
  localparam [2:0] ST_FLIGHT = 3'd2;
  localparam [2:0] ST_DRAIN = 3'd4;

  wbl_handshake_chk #(
      .WIDTH(10)
  ) u_done_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_probe_done_valid),
      .ready(m_probe_done_ready),
      .data ({m_probe_done_id, m_probe_done_status})
  );

  // probes accepted, answered and in the pipeline
  int accepted;
  int answered;
  int in_flight;
  always @(posedge clk) begin
    if (!rst_n) begin
      accepted  <= 0;
      answered  <= 0;
      in_flight <= 0;
    end else begin
      accepted  <= accepted + int'(s_probe_valid && s_probe_ready);
      answered  <= answered + int'(m_probe_done_valid && m_probe_done_ready);
      in_flight <= in_flight + int'(s_slot_take) - int'(s4_kind == PROBE);
    end
  end

  a_entries :
  assert property (@(posedge clk) disable iff (!rst_n) accepted - answered >= 0 && accepted - answered <= 4)
  else $error("probe entries out of balance (%0d accepted, %0d answered)", accepted, answered);

  a_slots :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight >= 0 && in_flight <= 5)
  else $error("probe slots out of balance (%0d)", in_flight);

  a_quiet_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n) !ready |-> !s_probe_ready && !m_slot_valid)
  else $error("probe engine active during the reset walk");

  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) s_slot_take |-> m_slot_valid)
  else $error("probe slot taken without an offer");

  // the registered offer names an entry that may issue, and stays until taken
  wire [2:0] offered_state = (m_slot_index == 2'd0) ? state_0 : (m_slot_index == 2'd1) ? state_1 :
                             (m_slot_index == 2'd2) ? state_2 : state_3;

  a_offer_issues :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_slot_valid |-> offered_state == ST_ISSUE && clear[m_slot_index])
  else $error("probe offer of entry %0d, which is not ready to issue", m_slot_index);

  a_offer_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_slot_valid && !s_slot_take |=> m_slot_valid && $stable(m_slot_index))
  else $error("probe offer withdrawn before it was taken");

  a_outcome_at_commit :
  assert property (@(posedge clk) disable iff (!rst_n) (s_acted || s_line_wait) |-> s4_kind == PROBE)
  else $error("probe outcome without a probe at commit");

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) !(s_acted && s_line_wait))
  else $error("probe both acted and waits");

  a_commit_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      s4_kind == PROBE |-> (state_0 == ST_FLIGHT || state_1 == ST_FLIGHT || state_2 == ST_FLIGHT ||
                            state_3 == ST_FLIGHT))
  else $error("probe at commit with no entry in flight");

  // every request that reached the slice before the probe has committed when the probe acts
  a_acts_after_earlier :
  assert property (@(posedge clk) disable iff (!rst_n) s_acted |-> clear[s4_index])
  else $error("probe %0d acted with earlier requests uncommitted", s4_index);

  a_release_from_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_release |-> (state_0 == ST_DRAIN || state_1 == ST_DRAIN || state_2 == ST_DRAIN ||
                     state_3 == ST_DRAIN))
  else $error("probe released with no entry draining");

  cp_probe_waits_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_check_busy && (state_0 == ST_DRAIN || state_1 == ST_DRAIN || state_2 == ST_DRAIN ||
                       state_3 == ST_DRAIN));

endmodule

bind wbl_slice_probe wbl_slice_probe_chk u_wbl_slice_probe_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .ready              (ready),
    .s_probe_valid      (s_probe_valid),
    .s_probe_ready      (s_probe_ready),
    .m_probe_done_valid (m_probe_done_valid),
    .m_probe_done_ready (m_probe_done_ready),
    .m_probe_done_id    (m_probe_done_id),
    .m_probe_done_status(m_probe_done_status),
    .m_slot_valid       (m_slot_valid),
    .m_slot_index       (m_slot_index),
    .s_slot_take        (s_slot_take),
    .s4_kind            (s4_kind),
    .s4_index           (s4_index),
    .clear              (clear),
    .s_acted            (s_acted),
    .s_line_wait        (s_line_wait),
    .m_release          (m_release),
    .state_0            (state_reg[0]),
    .state_1            (state_reg[1]),
    .state_2            (state_reg[2]),
    .state_3            (state_reg[3]),
    .s_check_busy       (s_check_busy)
);
