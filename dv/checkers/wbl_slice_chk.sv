module wbl_slice_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        ready,
    input wire        pick_valid,
    input wire        pick_ready,
    input wire        reserve_valid,
    input wire [ 2:0] reserve_tenant,
    input wire [ 1:0] reserve_flits,
    input wire        push_valid,
    input wire [ 2:0] push_tenant,
    input wire        push_two,
    input wire        wbb_reserve_valid,
    input wire [ 2:0] wbb_reserve_tenant,
    input wire        wbb_push_valid,
    input wire [ 2:0] wbb_push_tenant,
    input wire        m_egress_flit_valid,
    input wire        s_probe_ready,
    input wire        m_probe_done_valid
);

  // every push consumes earlier reservations of its tenant
  int egress_held[8];
  int wbb_held[8];
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < 8; t++) begin
        egress_held[t] <= 0;
        wbb_held[t] <= 0;
      end
    end else begin
      for (int t = 0; t < 8; t++) begin
        egress_held[t] <= egress_held[t] + ((reserve_valid && int'(reserve_tenant) == t) ? int'(reserve_flits) : 0) -
            ((push_valid && int'(push_tenant) == t) ? (push_two ? 2 : 1) : 0);
        wbb_held[t] <= wbb_held[t] + ((wbb_reserve_valid && int'(wbb_reserve_tenant) == t) ? 1 : 0) -
            ((wbb_push_valid && int'(wbb_push_tenant) == t) ? 1 : 0);
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < 8; g = g + 1) begin : g_tenant
      a_egress_balance :
      assert property (@(posedge clk) disable iff (!rst_n) egress_held[g] >= 0 && egress_held[g] <= 8)
      else $error("tenant %0d egress reservations out of balance (%0d)", g, egress_held[g]);

      a_wbb_balance :
      assert property (@(posedge clk) disable iff (!rst_n) wbb_held[g] >= 0 && wbb_held[g] <= 4)
      else $error("tenant %0d write-back reservations out of balance (%0d)", g, wbb_held[g]);
    end
  endgenerate

  a_quiet_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n) !ready |-> !pick_ready && !m_egress_flit_valid)
  else $error("slice active during its reset walk");

  a_probe_quiet_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n) !ready |-> !s_probe_ready && !m_probe_done_valid)
  else $error("probe port active during the reset walk");

  a_pick_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({pick_valid, pick_ready}))
  else $error("unknown pick handshake");

endmodule

bind wbl_slice wbl_slice_chk u_wbl_slice_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .ready              (ready),
    .pick_valid         (pick_valid),
    .pick_ready         (pick_ready),
    .reserve_valid      (reserve_valid),
    .reserve_tenant     (reserve_tenant),
    .reserve_flits      (reserve_flits),
    .push_valid         (push_valid),
    .push_tenant        (push_tenant),
    .push_two           (push_two),
    .wbb_reserve_valid  (wbb_reserve_valid),
    .wbb_reserve_tenant (wbb_reserve_tenant),
    .wbb_push_valid     (wbb_push_valid),
    .wbb_push_tenant    (wbb_push_tenant),
    .m_egress_flit_valid(m_egress_flit_valid),
    .s_probe_ready      (s_probe_ready),
    .m_probe_done_valid (m_probe_done_valid)
);
