// measurement helpers
int win_start;
int win_flits[SL][TN];
int win_picks[SL][TN];
int win_charges[SL][TN];
int win_rsp[SL];
int pending_max = 0;
int rsp_idle_cycles = 0;
int rsp_lost_cycles = 0;

// slice cycles without a grant: nothing queued, or queued but not matched
always @(posedge clk) begin
  if (rst_n && rsp_on) begin
    for (int s = 0; s < SL; s++) begin
      if (eg_nonempty[s*SM+:SM] == '0) rsp_idle_cycles++;
      else if (!eg_grant_valid[s]) rsp_lost_cycles++;
    end
  end
end

for (genvar s = 0; s < SL; s++) begin : g_pend
  always @(posedge clk)
    if (rst_n && g_slice[s].u_egress.pending_count_reg > pending_max)
      pending_max = g_slice[s].u_egress.pending_count_reg;
end

task automatic window_open();
  win_start = cycle;
  for (int s = 0; s < SL; s++) begin
    win_rsp[s] = rsp_delivered[s];
    for (int t = 0; t < TN; t++) begin
      win_flits[s][t]   = xq_flits[s][t];
      win_picks[s][t]   = picks[s][t];
      win_charges[s][t] = charges[s][t];
    end
  end
endtask

task automatic window_close(output int length);
  length = cycle - win_start;
  for (int s = 0; s < SL; s++) begin
    win_rsp[s] = rsp_delivered[s] - win_rsp[s];
    for (int t = 0; t < TN; t++) begin
      win_flits[s][t]   = xq_flits[s][t] - win_flits[s][t];
      win_picks[s][t]   = picks[s][t] - win_picks[s][t];
      win_charges[s][t] = charges[s][t] - win_charges[s][t];
    end
  end
endtask

function automatic bit in_tolerance(real measured, real expected, real tolerance);
  return (measured >= expected * (1.0 - tolerance)) && (measured <= expected * (1.0 + tolerance));
endfunction

// every source on one tenant and one slice, loads only
task automatic setup_one_slice(int tenants);
  for (int i = 0; i < SM; i++) begin
    gen_rate[i]   = 100;
    gen_slice[i]  = 0;
    gen_kind[i]   = 1;
    gen_tenant[i] = i * tenants / SM;
  end
endtask

task automatic test_req_random();
  for (int s = 0; s < SL; s++) ready_rate[s] = 70;
  squash_rate = 8;
  commit_jitter = 6;
  rsp_on = 1;
  rsp_rate = 60;
  gen_on = 1;
  repeat (run_cycles) @(posedge clk);
  $display("FIGURE req_random_requests %0d", committed);
endtask

task automatic test_req_rate();
  int len;
  real rate, loop;
  setup_one_slice(1);
  commit_delay = 5;
  gen_on = 1;
  repeat (500) @(posedge clk);
  window_open();
  loop_sum   = 0;
  loop_count = 0;
  repeat (run_cycles) @(posedge clk);
  window_close(len);
  rate = real'(win_flits[0][0]) / real'(len);
  loop = real'(loop_sum) / real'(loop_count);
  $display("FIGURE req_channel_flits_per_cycle %0.3f", rate);
  $display("FIGURE req_credit_loop_cycles %0.2f", loop);
  $display("FIGURE req_channel_picks_per_cycle %0.3f", real'(win_picks[0][0]) / real'(len));
  if (loop > real'(CREDITS) + 0.01)
    fail($sformatf("credit loop %0.2f cycles is longer than the %0d credits", loop, CREDITS));
  if (rate < 0.99) fail($sformatf("one channel carried %0.3f flits per cycle, below 0.99", rate));
endtask

task automatic test_req_blocked();
  int  len;
  real rate;
  setup_one_slice(2);
  no_commit[0][0] = 1;
  commit_delay = 5;
  gen_on = 1;
  repeat (500) @(posedge clk);
  window_open();
  repeat (run_cycles) @(posedge clk);
  window_close(len);
  rate = real'(win_flits[0][1]) / real'(len);
  $display("FIGURE req_unblocked_tenant_flits_per_cycle %0.3f", rate);
  if (rate < 0.99)
    fail($sformatf("tenant 1 carried %0.3f flits per cycle beside a blocked tenant", rate));
  if (xq_flits[0][0] != CREDITS)
    fail($sformatf("blocked tenant delivered %0d flits, expected %0d", xq_flits[0][0], CREDITS));
endtask

task automatic test_xbar_drr();
  int len, w0, w1;
  real share, expected;
  w0 = 16;
  w1 = 16;
  void'($value$plusargs("w0=%d", w0));
  void'($value$plusargs("w1=%d", w1));
  cfg_weight[7:0]  = 8'(w0);
  cfg_weight[15:8] = 8'(w1);
  setup_one_slice(1);
  for (int i = 12; i < SM; i++) gen_tenant[i] = 1;
  commit_delay = 5;
  gen_on = 1;
  repeat (500) @(posedge clk);
  window_open();
  repeat (run_cycles) @(posedge clk);
  window_close(len);
  share = real'(win_flits[0][0]) / real'(win_flits[0][0] + win_flits[0][1]);
  expected = real'(w0) / real'(w0 + w1);
  $display("FIGURE xbar_drr_share_t0_w%0d_w%0d %0.3f", w0, w1, share);
  $display("FIGURE xbar_drr_output_flits_per_cycle %0.3f",
           real'(win_flits[0][0] + win_flits[0][1]) / real'(len));
  if (!in_tolerance(share, expected, 0.05))
    fail($sformatf("tenant 0 share %0.3f, expected %0.3f within 5%%", share, expected));
  if (!in_tolerance(1.0 - share, 1.0 - expected, 0.05)) fail("tenant 1 share outside 5%");
endtask

// Grants move round-robin among the positive tenants, so two tenants of equal weight that both
// keep requests queued alternate at the slice input instead of taking their quanta in turn. With
// quanta of two picks a refill can repeat a tenant at most once a round (a quarter of the picks),
// and quanta taken in turn repeat half of them, so the limit lies between.
task automatic test_drr_alternate();
  int picks;
  int repeats;
  int last;
  real fraction;
  cfg_weight[7:0]  = 8'd16;
  cfg_weight[15:8] = 8'd16;
  setup_one_slice(1);
  for (int i = 12; i < SM; i++) gen_tenant[i] = 1;
  commit_delay = 5;
  gen_on = 1;
  repeat (500) @(posedge clk);
  picks = 0;
  repeats = 0;
  last = -1;
  repeat (run_cycles) begin
    @(posedge clk);
    if (xq_valid[0]) begin
      automatic int tenant = xq_flit[`WBL_RQ_TENANT_MSB:`WBL_RQ_TENANT_LSB];
      if (tenant == last) repeats++;
      last = tenant;
      picks++;
    end
  end
  fraction = real'(repeats) / real'(picks);
  $display("FIGURE drr_alternate_repeat_fraction %0.3f", fraction);
  if (picks < run_cycles / 4) fail($sformatf("only %0d picks in %0d cycles", picks, run_cycles));
  if (fraction > 0.375)
    fail($sformatf("%0d of %0d picks repeat the tenant before them, expected them to alternate",
                   repeats, picks));
endtask

task automatic test_ingress_drr();
  int len, total;
  int weight[4] = '{8, 16, 24, 16};
  real share, expected;
  int wsum;
  string tag;
  logic signed [11:0] lowest;
  setup_one_slice(4);
  wsum = 0;
  for (int t = 0; t < 4; t++) begin
    cfg_weight[t*8+:8] = 8'(weight[t]);
    wsum += weight[t];
  end
  void'($value$plusargs("charge=%d", charge_rate));
  charge_who = 2;
  if (charge_rate == 0) ready_rate[0] = 60;
  commit_delay = 5;
  gen_on = 1;
  repeat (500) @(posedge clk);
  window_open();
  lowest = 0;
  for (int c = 0; c < run_cycles; c++) begin
    @(posedge clk);
    if ($signed(g_slice[0].u_ingress.u_drr.deficit_reg[2]) < lowest)
      lowest = g_slice[0].u_ingress.u_drr.deficit_reg[2];
  end
  window_close(len);
  tag   = (charge_rate > 0) ? "ingress_drr_charge" : "ingress_drr";
  total = 0;
  for (int t = 0; t < 4; t++) total += win_picks[0][t] + win_charges[0][t];
  for (int t = 0; t < 4; t++) begin
    share = real'(win_picks[0][t] + win_charges[0][t]) / real'(total);
    expected = real'(weight[t]) / real'(wsum);
    $display("FIGURE %s_share_t%0d_w%0d %0.3f", tag, t, weight[t], share);
    if (!in_tolerance(share, expected, 0.05))
      fail($sformatf("tenant %0d share %0.3f, expected %0.3f within 5%%", t, share, expected));
  end
  $display("FIGURE %s_busy_fraction %0.3f", tag, real'(total) / real'(len));
  if (charge_rate > 0) begin
    $display("FIGURE ingress_drr_charge_lowest_deficit_t2 %0d", lowest);
    if (lowest >= 0) fail("charges never drove tenant 2 below zero");
  end
  charge_rate = 0;
endtask

task automatic test_store_starve();
  setup_one_slice(1);
  gen_kind[0] = 2;
  ready_period = 2;
  commit_delay = 5;
  gen_on = 1;
  repeat (run_cycles) @(posedge clk);
  $display("FIGURE store_starve_stores %0d", stores_done);
  $display("FIGURE store_starve_max_wait_cycles %0d", store_wait_max);
  if (stores_done < 20) fail($sformatf("only %0d two-flit stores passed", stores_done));
  if (store_wait_max > 150) fail($sformatf("a two-flit store waited %0d cycles", store_wait_max));
endtask

// A store of SM 15 reaches the head of its channel without the two credits it needs, then SMs
// 1 to 14 offer one load each, in order, while the slice frees one credit every 12 cycles. The
// round-robin pointer stands below every one of those loads, so without the lock each of them
// would take the next credit ahead of the store.
task automatic test_store_lock();
  int period;
  int waited;
  period = 12;
  setup_one_slice(1);
  ready_period = period;
  commit_delay = 5;

  // spend the channel's credits from sm 0
  for (int k = 0; k < CREDITS; k++) generate_request(0);
  waited = 0;
  while ((l1_queue[0].size() != 0 || credit_mon[0][0] > 1) && waited < 500) begin
    @(posedge clk);
    waited++;
  end
  if (credit_mon[0][0] > 1) fail("the channel kept its credits");

  // the store, then one load from each sm above the pointer
  gen_kind[SM-1] = 2;
  generate_request(SM - 1);
  repeat (4) @(posedge clk);
  for (int i = 1; i < SM - 1; i++) begin
    generate_request(i);
    repeat (period / 2) @(posedge clk);
  end
  drain(5000);
  $display("FIGURE store_lock_wait_cycles %0d", store_wait_max);
  if (stores_done != 1) fail($sformatf("%0d stores arrived, expected 1", stores_done));
  if (store_wait_max > 4 * period)
    fail($sformatf("the store waited %0d cycles, more than four credit returns", store_wait_max));
endtask

task automatic test_rsp_rate();
  int len, sum;
  real   rate;
  string tag;
  void'($value$plusargs("two=%d", rsp_two_rate));
  void'($value$plusargs("period=%d", rsp_period));
  for (int s = 0; s < SL; s++) rsp_next[s] = cycle;
  rsp_rate = 100;
  void'($value$plusargs("rate=%d", rsp_rate));
  rsp_on = 1;
  repeat (500) @(posedge clk);
  window_open();
  repeat (run_cycles) @(posedge clk);
  window_close(len);
  sum = 0;
  for (int s = 0; s < SL; s++) sum += win_rsp[s];
  rate = real'(sum) / real'(len * SL);
  tag  = (rsp_period > 0) ? "rsp_line_every_2" : "rsp_saturated";
  $display("FIGURE %s_flits_per_cycle_per_slice %0.3f", tag, rate);
  $display("FIGURE %s_unmatched_fraction %0.3f", tag, real'(rsp_lost_cycles) / real'(cycle * SL));
  $display("FIGURE %s_empty_fraction %0.3f", tag, real'(rsp_idle_cycles) / real'(cycle * SL));
  $display("FIGURE egress_pending_max_flits %0d", pending_max);
  for (int s = 0; s < SL; s++)
    $display("slice %0d delivered %0.3f flits per cycle", s, real'(win_rsp[s]) / real'(len));
  if (rate < 0.85) fail($sformatf("slices delivered %0.3f flits per cycle, below 0.85", rate));
endtask

// Every slice has a backlog of full lines for its own L1 and no other slice sends there, so
// nothing but the allocator keeps a slice from one flit per cycle.
task automatic test_rsp_pair();
  int len;
  real rate, lowest;
  rsp_pair = 1;
  rsp_two_rate = 100;
  void'($value$plusargs("period=%d", rsp_period));
  for (int s = 0; s < SL; s++) rsp_next[s] = cycle;
  rsp_rate = 100;
  rsp_on = 1;
  repeat (500) @(posedge clk);
  window_open();
  repeat (run_cycles) @(posedge clk);
  window_close(len);
  lowest = 1.0;
  for (int s = 0; s < SL; s++) begin
    rate = real'(win_rsp[s]) / real'(len);
    $display("slice %0d delivered %0.3f flits per cycle", s, rate);
    if (rate < lowest) lowest = rate;
  end
  $display("FIGURE rsp_pair_lowest_flits_per_cycle %0.3f", lowest);
  $display("FIGURE rsp_pair_unmatched_fraction %0.3f", real'(rsp_lost_cycles) / real'(cycle * SL));
  $display("FIGURE rsp_pair_empty_fraction %0.3f", real'(rsp_idle_cycles) / real'(cycle * SL));
  $display("FIGURE egress_pending_max_flits %0d", pending_max);
  if (lowest < 0.98) fail($sformatf("a slice sent %0.3f flits per cycle to its own l1, below 0.98", lowest));
endtask

task automatic reserve_slice0(int tenant, int flits);
  force_tenant = tenant;
  force_flits  = flits;
  @(posedge clk);
  @(posedge clk);
endtask

int egress_taken;

task automatic test_egress_share();
  int taken;
  force_delay = 200;
  repeat (4) @(posedge clk);
  if (space_ok[0] !== {TN{1'b1}}) fail("space_ok not set for every tenant after reset");
  taken = 0;
  while (space_ok[0][0] && taken < 64) begin
    reserve_slice0(0, 2);
    taken += 2;
  end
  $display("FIGURE egress_tenant_capacity_flits %0d", taken);
  if (taken != EGRESS_MIN + EGRESS_SHARED)
    fail($sformatf("tenant 0 reserved %0d flits, expected %0d", taken, EGRESS_MIN + EGRESS_SHARED));
  for (int t = 1; t < TN; t++)
    if (!space_ok[0][t]) fail($sformatf("tenant %0d lost its minimum share", t));
  reserve_slice0(1, 2);
  if (space_ok[0][1]) fail("tenant 1 can still reserve with the shared pool empty");
  if (!space_ok[0][2]) fail("tenant 2 lost its minimum share");
  reserve_slice0(2, 1);
  if (space_ok[0][2]) fail("tenant 2 with one flit of its minimum left cannot fit two");
  if (!space_ok[0][3]) fail("tenant 3 lost its minimum share");
  egress_taken = taken;
endtask

task automatic test_reset_mid();
  int mark;
  for (int s = 0; s < SL; s++) ready_rate[s] = 80;
  squash_rate = 4;
  commit_jitter = 4;
  rsp_on = 1;
  rsp_rate = 70;
  gen_on = 1;
  repeat (run_cycles / 2) @(posedge clk);

  // reset under traffic, then a flit in the first cycle after it
  #0.1 rst_n = 1'b0;
  gen_on = 0;
  rsp_on = 0;
  clear_models();
  repeat (5) @(posedge clk);
  gen_slice[3] = 5;
  gen_kind[3]  = 1;
  generate_request(3);
  mark = next_serial - 1;
  @(posedge clk);
  #0.1 rst_n = 1'b1;
  if (!l1_valid[3]) fail("no flit presented in the first cycle after reset");
  if (l1_ready[3]) fail("input ready in the first cycle after reset");
  repeat (40) @(posedge clk);
  if (req_db.exists(mark)) fail("the first flit after reset was not committed");
  for (int s = 0; s < SL; s++)
    for (int t = 0; t < TN; t++)
      if (credit_mon[s][t] != CREDITS)
        fail($sformatf("slice %0d tenant %0d credits %0d after reset", s, t, credit_mon[s][t]));
  gen_slice[3] = -1;
  gen_kind[3] = 0;
  gen_on = 1;
  rsp_on = 1;
  repeat (run_cycles / 2) @(posedge clk);
endtask

// deficits start at zero, so the first refill after reset makes a tenant of weight 1 eligible
// and the round robin, which starts at tenant 0, serves it before tenant 1
task automatic test_drr_first_round();
  int first_tenant;
  cfg_weight[0+:8] = 8'd1;
  cfg_weight[8+:8] = 8'd16;
  #0.1 rst_n = 1'b0;
  gen_on = 0;
  clear_models();
  repeat (5) @(posedge clk);
  for (int i = 0; i < 2; i++) begin
    gen_slice[i]  = 0;
    gen_kind[i]   = 1;
    gen_tenant[i] = i;
    for (int k = 0; k < 3; k++) generate_request(i);
  end
  @(posedge clk);
  #0.1 rst_n = 1'b1;
  first_tenant = -1;
  for (int c = 0; c < 60 && first_tenant < 0; c++) begin
    @(posedge clk);
    if (xq_valid[0]) first_tenant = xq_flit[`WBL_RQ_TENANT_MSB:`WBL_RQ_TENANT_LSB];
  end
  $display("FIGURE drr_first_round_first_tenant %0d", first_tenant);
  if (first_tenant != 0)
    fail($sformatf("first flit after reset from tenant %0d, expected tenant 0", first_tenant));
  repeat (200) @(posedge clk);
  cfg_weight = {TN{8'd16}};
endtask

// A walker of weight 1 requests alone from the first cycle after reset. It is granted at once,
// and in every later cycle, because a requester that waits alone is served whatever its weight.
task automatic test_drr_first_refill();
  int grants;
  int first;
  int period;
  period = 8;
  maint_weight = 8'd1;
  #0.1 rst_n = 1'b0;
  gen_on = 0;
  clear_models();
  repeat (5) @(posedge clk);
  #0.1 rst_n = 1'b1;
  maint_req[0] = 1'b1;
  grants = 0;
  first  = -1;
  for (int c = 0; c < 8 * period; c++) begin
    @(negedge clk);
    if (maint_grant[0]) begin
      if (first < 0) first = c;
      grants++;
    end else begin
      fail($sformatf("walker not granted %0d cycles after its first request", c));
    end
  end
  maint_req[0] = 1'b0;
  $display("FIGURE drr_first_refill_first_grant_cycle %0d", first);
  $display("FIGURE drr_first_refill_grants_in_64_cycles %0d", grants);
  maint_weight = 8'd16;
  repeat (20) @(posedge clk);
endtask

// cycles in which the tenant arbiters of output 0 and slice 0 had an eligible requester, and
// those of them with a grant
int output_eligible = 0;
int output_granted = 0;
int ingress_eligible = 0;
int ingress_granted = 0;

always @(posedge clk) begin
  if (rst_n) begin
    if (u_req.g_output[0].u_output.u_drr.enable && (|u_req.g_output[0].u_output.u_drr.req)) begin
      output_eligible++;
      if (|u_req.g_output[0].u_output.u_drr.grant) output_granted++;
    end
    if (g_slice[0].u_ingress.u_drr.enable && (|g_slice[0].u_ingress.u_drr.req)) begin
      ingress_eligible++;
      if (|g_slice[0].u_ingress.u_drr.grant) ingress_granted++;
    end
  end
end

task automatic arbiters_clear();
  output_eligible  = 0;
  output_granted   = 0;
  ingress_eligible = 0;
  ingress_granted  = 0;
endtask

task automatic check_granted(string tag, int eligible, int granted);
  $display("FIGURE %s_granted_fraction %0.4f", tag, (eligible > 0) ? real'(granted) / real'(eligible) : 0.0);
  if (eligible == 0) fail($sformatf("%s: no cycle with an eligible requester", tag));
  else if (granted != eligible)
    fail($sformatf("%s: %0d of %0d cycles with an eligible requester had no grant", tag,
                   eligible - granted, eligible));
endtask

// shares of up to three tenants against their weights, each within 5 percent, weight 0 left out
task automatic check_shares(string tag, int count[3], int weight[3]);
  int total, wsum;
  real share, expected;
  total = 0;
  wsum  = 0;
  for (int t = 0; t < 3; t++) begin
    if (weight[t] != 0) total += count[t];
    wsum += weight[t];
  end
  for (int t = 0; t < 3; t++) begin
    if (weight[t] == 0) continue;
    share = (total > 0) ? real'(count[t]) / real'(total) : 0.0;
    expected = real'(weight[t]) / real'(wsum);
    $display("FIGURE %s_share_t%0d_w%0d %0.4f", tag, t, weight[t], share);
    if (!in_tolerance(share, expected, 0.05))
      fail($sformatf("%s: tenant %0d share %0.4f (%0d of %0d), expected %0.4f within 5%%", tag, t,
                     share, count[t], total, expected));
  end
endtask

// Tenant 0 keeps requests waiting at output 0, but its commits are held back for 400 cycles at
// a time, so it spends its credits and then waits there without them. Every tenant sends
// whole-line stores, so the single commit port catches up with the held commits soon after
// their release. With loads it stays saturated and tenant 2 runs short of credits. A flit counts
// as stalled when tenant 0 held fewer than two credits in its arbitration cycle.
task automatic test_drr_stalled_holder();
  int weight[3] = '{8, 1, 16};
  int stalled[3] = '{0, 0, 0};
  int running[3] = '{0, 0, 0};
  int stalled_cycles;
  int flits;
  int phases;
  int stall_length;
  int run_length;
  int len;
  logic [2:0] no_credit;
  real rate;
  phases = 8;
  stall_length = 400;
  run_length = 300;
  for (int t = 0; t < 3; t++) cfg_weight[t*8+:8] = 8'(weight[t]);
  setup_one_slice(3);
  for (int i = 0; i < SM; i++) gen_kind[i] = 2;
  commit_delay = 2;
  gen_on = 1;
  repeat (500) @(posedge clk);

  no_credit = '0;
  stalled_cycles = 0;
  flits = 0;
  len = 0;
  arbiters_clear();
  for (int p = 0; p < phases; p++) begin
    for (int c = 0; c < stall_length + run_length; c++) begin
      no_commit[0][0] = (c < stall_length);
      @(posedge clk);
      len++;
      no_credit = {no_credit[1:0], credit_mon[0][0] < 2};
      if (no_credit[2]) stalled_cycles++;
      if (xq_valid[0]) begin
        automatic int tenant = xq_flit[`WBL_RQ_TENANT_MSB:`WBL_RQ_TENANT_LSB];
        flits++;
        if (tenant < 3) begin
          if (no_credit[2]) stalled[tenant]++;
          else running[tenant]++;
        end
      end
    end
  end
  no_commit[0][0] = 0;

  rate = real'(flits) / real'(len);
  $display("tenant 0 without credit in %0d of %0d cycles, %0d of its flits counted as stalled",
           stalled_cycles, len, stalled[0]);
  $display("FIGURE drr_stalled_holder_output_flits_per_cycle %0.3f", rate);
  if (stalled_cycles < phases * stall_length / 2)
    fail($sformatf("tenant 0 was without credit in only %0d cycles", stalled_cycles));
  check_shares("drr_stalled_holder_stalled", '{0, stalled[1], stalled[2]}, '{0, weight[1], weight[2]});
  check_shares("drr_stalled_holder_running", running, weight);
  check_granted("drr_stalled_holder_output", output_eligible, output_granted);
  if (rate < 0.99) fail($sformatf("output 0 carried %0.3f flits per cycle, below 0.99", rate));
endtask

// Tenant 0 is put to sleep at slice 0 for 400 cycles at a time by a squash of its oldest pick,
// which leaves its channel holding flits. The pipeline takes a pick in 60 percent of cycles, so
// tenants 1 and 2 keep picks waiting at the input throughout.
task automatic test_ingress_stalled_holder();
  int weight[3] = '{8, 1, 16};
  int asleep[3] = '{0, 0, 0};
  int awake[3] = '{0, 0, 0};
  int asleep_cycles;
  int ready_cycles;
  int taken;
  int phases;
  int stall_length;
  int run_length;
  real rate;
  phases = 12;
  stall_length = 400;
  run_length = 600;
  for (int t = 0; t < 3; t++) cfg_weight[t*8+:8] = 8'(weight[t]);
  setup_one_slice(3);
  ready_rate[0] = 60;
  commit_delay = 3;
  gen_on = 1;
  repeat (500) @(posedge clk);

  asleep_cycles = 0;
  ready_cycles = 0;
  taken = 0;
  arbiters_clear();
  for (int p = 0; p < phases; p++) begin
    sleep_cycles = stall_length;
    sleep_tenant = 0;
    for (int c = 0; c < stall_length + run_length; c++) begin
      bit sleeping;
      @(posedge clk);
      sleeping = (wake_due[0][0] != 0);
      if (sleeping) asleep_cycles++;
      if (pick_ready[0]) begin
        ready_cycles++;
        if (pick_valid[0]) taken++;
      end
      if (pick_valid[0] && pick_ready[0] && !pick_maint[0] &&
          !(squash_valid[0] && squash_tenant[0] == pick_tenant[0]) && pick_tenant[0] < 3) begin
        if (sleeping) asleep[pick_tenant[0]]++;
        else awake[pick_tenant[0]]++;
      end
    end
  end

  rate = real'(taken) / real'(ready_cycles);
  $display("tenant 0 asleep in %0d cycles, %0d of its picks counted as asleep", asleep_cycles,
           asleep[0]);
  $display("FIGURE ingress_stalled_holder_picks_per_ready_cycle %0.3f", rate);
  if (asleep_cycles < phases * stall_length * 9 / 10)
    fail($sformatf("tenant 0 was asleep in only %0d cycles", asleep_cycles));
  if (asleep[0] != 0) fail("tenant 0 was picked while asleep");
  check_shares("ingress_stalled_holder_asleep", '{0, asleep[1], asleep[2]}, '{0, weight[1], weight[2]});
  check_shares("ingress_stalled_holder_awake", awake, weight);
  check_granted("ingress_stalled_holder_input", ingress_eligible, ingress_granted);
endtask

// Tenants 0 and 1, of weights 48 and 16, stream whole-line stores to slice 0, whose pipeline
// takes a pick in 40 percent of cycles, so both keep stores waiting at the input. The ready is
// random because only two ready cycles in a row make the arbiter choose in the cycle after a
// store's pick, when that store's channel is not eligible. A fixed period never does.
task automatic test_ingress_store_3to1();
  int weight[3] = '{48, 16, 0};
  int ready_cycles;
  int taken;
  int len;
  real rate;
  cfg_weight[7:0]  = 8'(weight[0]);
  cfg_weight[15:8] = 8'(weight[1]);
  setup_one_slice(2);
  for (int i = 0; i < SM; i++) gen_kind[i] = 2;
  ready_rate[0] = 40;
  commit_delay = 3;
  gen_on = 1;
  repeat (500) @(posedge clk);

  window_open();
  ready_cycles = 0;
  taken = 0;
  arbiters_clear();
  repeat (run_cycles) begin
    @(posedge clk);
    if (pick_ready[0]) begin
      ready_cycles++;
      if (pick_valid[0]) taken++;
    end
  end
  window_close(len);

  rate = real'(taken) / real'(ready_cycles);
  $display("FIGURE ingress_store_3to1_arrival_share_t0 %0.4f",
           real'(win_flits[0][0]) / real'(win_flits[0][0] + win_flits[0][1]));
  $display("FIGURE ingress_store_3to1_picks_per_ready_cycle %0.3f", rate);
  if (win_picks[0][0] + win_picks[0][1] < len / 4)
    fail($sformatf("only %0d stores picked in %0d cycles", win_picks[0][0] + win_picks[0][1], len));
  check_shares("ingress_store_3to1", '{win_picks[0][0], win_picks[0][1], 0}, weight);
  check_granted("ingress_store_3to1_input", ingress_eligible, ingress_granted);
endtask

// Tenant 0 streams whole-line stores from SMs 0 to 5, tenants 1 and 2 stream loads from SMs 6
// to 10 and 11 to 15, all to slice 0. Its pipeline is ready in every cycle except the second
// slot of a store, which it charges to the store's tenant as the slice does. Shares are taken
// in flits, two for a store pick and one for a load pick.
task automatic test_ingress_store_beside_loads();
  int weight[3] = '{8, 1, 16};
  int size[3] = '{2, 1, 1};
  int picked[3];
  int arrived[3];
  int queued[3] = '{0, 0, 0};
  int waiting[3] = '{0, 0, 0};
  int eligible[3] = '{0, 0, 0};
  int output_waiting[3] = '{0, 0, 0};
  int output_eligible_cycles[3] = '{0, 0, 0};
  int len;
  int total;
  string tag;
  void'($value$plusargs("w0=%d", weight[0]));
  void'($value$plusargs("w1=%d", weight[1]));
  void'($value$plusargs("w2=%d", weight[2]));
  for (int t = 0; t < 3; t++) cfg_weight[t*8+:8] = 8'(weight[t]);
  if (!$value$plusargs("test=%s", tag)) tag = "ingress_store_beside_loads";
  setup_one_slice(3);
  for (int i = 0; i < SM; i++) gen_kind[i] = (gen_tenant[i] == 0) ? 2 : 1;
  commit_delay = 5;
  line_gap = 1;
  gen_on = 1;
  repeat (500) @(posedge clk);

  window_open();
  arbiters_clear();
  repeat (run_cycles) begin
    @(posedge clk);
    for (int t = 0; t < 3; t++) begin
      for (int i = 0; i < SM; i++) begin
        if (gen_tenant[i] == t && l1_queue[i].size() != 0) begin
          queued[t]++;
          break;
        end
      end
      if (g_slice[0].u_ingress.u_drr.backlog[t]) waiting[t]++;
      if (g_slice[0].u_ingress.u_drr.req[t]) eligible[t]++;
      if (u_req.g_output[0].u_output.u_drr.backlog[t]) output_waiting[t]++;
      if (u_req.g_output[0].u_output.u_drr.req[t]) output_eligible_cycles[t]++;
    end
  end
  window_close(len);

  total = 0;
  for (int t = 0; t < 3; t++) begin
    picked[t] = win_picks[0][t] * size[t];
    arrived[t] = win_flits[0][t];
    total += picked[t];
  end
  for (int t = 0; t < 3; t++) begin
    $display("tenant %0d: %0d flits picked, %0d arrived; cycles of %0d queued at the l1s %0d, backlogged and eligible at output 0 %0d and %0d, at the slice input %0d and %0d",
             t, picked[t], arrived[t], len, queued[t], output_waiting[t], output_eligible_cycles[t],
             waiting[t], eligible[t]);
    $display("FIGURE %s_arrival_share_t%0d %0.4f", tag, t, real'(arrived[t]) / real'(arrived[0] + arrived[1] + arrived[2]));
    if (queued[t] < len * 99 / 100)
      fail($sformatf("tenant %0d had a request queued at its l1s in only %0d of %0d cycles", t, queued[t], len));
  end
  $display("FIGURE %s_flits_per_cycle %0.3f", tag, real'(total) / real'(len));
  check_shares(tag, picked, weight);
  check_granted({tag, "_input"}, ingress_eligible, ingress_granted);
  check_granted({tag, "_output"}, output_eligible, output_granted);
endtask

// checks after every request and response has drained
task automatic post_checks();
  if (test == "req_blocked" && credit_mon[0][0] != 0)
    fail("blocked tenant holds credits it never spent");
  if (test == "egress_share") begin
    if (freed_count[0][0] != egress_taken)
      fail($sformatf("tenant 0 freed %0d of %0d flits", freed_count[0][0], egress_taken));
    if (freed_count[0][1] != 2 || freed_count[0][2] != 1) fail("freed pulses of tenants 1 and 2");
    if (space_ok[0] !== {TN{1'b1}}) fail("space_ok not restored after the responses left");
  end
endtask

task automatic run_test();
  case (test)
    "req_random": test_req_random();
    "req_rate": test_req_rate();
    "req_blocked": test_req_blocked();
    "xbar_drr": test_xbar_drr();
    "ingress_drr": test_ingress_drr();
    "store_starve": test_store_starve();
    "store_lock": test_store_lock();
    "drr_first_round": test_drr_first_round();
    "drr_alternate": test_drr_alternate();
    "drr_first_refill": test_drr_first_refill();
    "drr_stalled_holder": test_drr_stalled_holder();
    "ingress_stalled_holder": test_ingress_stalled_holder();
    "ingress_store_3to1": test_ingress_store_3to1();
    "ingress_store_beside_loads": test_ingress_store_beside_loads();
    "rsp_rate": test_rsp_rate();
    "rsp_pair": test_rsp_pair();
    "egress_share": test_egress_share();
    "reset_mid": test_reset_mid();
    default: fail({"unknown test ", test});
  endcase
endtask
