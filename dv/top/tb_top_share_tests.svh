  localparam logic [29:0] SHARE_REGION = REGION + 30'h180_0000;
  localparam int SHARE_LINES = 1024;
  localparam int SHARE_QUEUE = 4;
  localparam int SHARE_LEAD = 1000;
  localparam real SHARE_TOLERANCE = 0.05;
  localparam real SHARE_RATE_FLOOR = 0.85;
  localparam real SHARE_BACKLOG_FLOOR = 0.5;
  localparam int SHARE_PAIR_WINDOW = 8192;
  localparam int SHARE_EIGHT_WINDOW = 16384;

  // A full-line load costs 16 at the slice input, its pick and the charged slot after it, and
  // one pick is taken every second cycle. The weight-1 tenant beside weight 255 therefore gets
  // one load in every 16 refills, 1/256 of the loads, and 16,384 cycles hold 32 of them at the
  // full rate and 27 at the 0.85 floor.
  localparam int SHARE_WIDE_WINDOW = 16384;

  // Between two picks of the weight-1 tenant lie 16 refills, and one more when it was not
  // eligible at its turn. Beside a weight of 255 the slice input passes at most sixteen quanta
  // of debt through a refill, so a pick taken in debt does not lengthen that. The weight-255
  // tenant starts a round with at most one quantum, and 34 picks of two slots cover it with
  // the charges of two picks not yet applied. An answer can trail its pick by up to the 32
  // flits of the egress.
  localparam int SHARE_WIDE_GAP = 17 * 34 * 2 + 32;

  // Two tenants on one slice, eight sms each, over 32 warm lines of their own, with single-sector
  // GPU acquire loads or relaxed whole-line stores (see the pair tests below)
  localparam int PAIR_NONE = 0;
  localparam int PAIR_LOADS = 1;
  localparam int PAIR_STORES = 2;
  localparam int PAIR_LINES = 32;
  localparam int PAIR_WINDOW = 4096;

  int share_pair_kind = PAIR_NONE;
  int pair_first = 1;
  int pair_second = 2;

  int share_slice = 0;
  int share_tenant_of[NSM];
  int share_weight_of[NUM_TENANT];
  bit share_feed_on = 0;
  bit share_window_on = 0;
  longint share_cycles;
  longint share_bytes[NUM_TENANT];
  longint share_answers[NUM_TENANT];
  longint share_stalled[NUM_TENANT];
  int share_gap_tenant = -1;
  longint share_gap_last;
  longint share_gap_worst;
  longint share_gap_worst_end;
  longint share_gap_start;
  int share_gap_over;

  initial begin
    foreach (share_tenant_of[s]) share_tenant_of[s] = 0;
    foreach (share_weight_of[t]) share_weight_of[t] = 0;
  end

  // held-back ports and the answers of the watched tenant, inside the window
  always @(posedge clk) begin
    if (rst_n && share_window_on) begin
      for (int s = 0; s < NSM; s++) begin
        if (sm_req_valid[s] && !sm_req_ready[s]) share_stalled[share_tenant_of[s]]++;
        if (sm_rsp_valid[s] && share_tenant_of[s] == share_gap_tenant) begin
          if (cycle - share_gap_last > SHARE_WIDE_GAP) share_gap_over++;
          if (cycle - share_gap_last > share_gap_worst) begin
            share_gap_worst = cycle - share_gap_last;
            share_gap_worst_end = cycle - share_gap_start;
          end
          share_gap_last = cycle;
        end
      end
    end
  end

  function automatic logic [32:0] share_line(input int k);
    return stim.ln(share_slice, SHARE_REGION + 30'(k));
  endfunction

  function automatic int share_sms(input int t);
    int n;
    n = 0;
    for (int s = 0; s < NSM; s++) if (share_tenant_of[s] == t) n++;
    return n;
  endfunction

  function automatic int share_weight_sum();
    int sum;
    sum = 0;
    for (int t = 0; t < NUM_TENANT; t++) sum += share_weight_of[t];
    return sum;
  endfunction

  // the WEIGHT of every tenant given one, through the shadow registers and an apply
  task automatic share_apply_weights();
    logic [7:0] applied;
    applied = '0;
    for (int t = 0; t < NUM_TENANT; t++) begin
      if (share_weight_of[t] > 0) begin
        apb_write(treg(t, TREG_SHADOW_WEIGHT), 32'(share_weight_of[t]));
        applied[t] = 1'b1;
      end
    end
    apply_tenants(applied);
    for (int t = 0; t < NUM_TENANT; t++)
      if (applied[t])
        expect_reg(treg(t, TREG_WEIGHT), 32'(share_weight_of[t]), $sformatf("WEIGHT[%0d] after the apply", t));
  endtask

  // every line of the stream warm in one slice and absent from every l1
  task automatic share_setup(input int slice);
    share_slice = slice;
    share_apply_weights();
    for (int k = 0; k < SHARE_LINES; k++)
      push(k % NSM, stim.rq_load(share_tenant_of[k % NSM], k % 48, share_line(k)));
    wait_idle();
    for (int s = 0; s < NSM; s++) push(s, stim.rq_fence(share_tenant_of[s], 0, SEM_ACQUIRE, SCOPE_GPU));
    wait_idle();
  endtask

  // Each sm walks all lines in turn from an offset of its own. An l1 set then sees eight lines
  // in turn over its four ways, so no load hits the l1.
  task automatic share_feed();
    int next[NSM];
    foreach (next[s]) next[s] = 0;
    while (share_feed_on) begin
      for (int s = 0; s < NSM; s++) begin
        while (agents[s].queued < SHARE_QUEUE) begin
          push(s, stim.rq_load(share_tenant_of[s], next[s] % 48,
                               share_line((next[s] + s * 67) % SHARE_LINES)));
          next[s]++;
        end
      end
      @(posedge clk);
    end
  endtask

  // stream from every sm, then count the answers of one window by tenant
  task automatic share_run(input int window);
    longint reads0;
    longint start;
    for (int s = 0; s < NSM; s++) set_gap(s, 0);
    share_feed_on = 1;
    fork
      if (share_pair_kind == PAIR_NONE) share_feed();
      else pair_feed();
    join_none
    repeat (SHARE_LEAD) @(posedge clk);

    for (int s = 0; s < NSM; s++) begin
      agents[s].clear_stats();
      agents[s].window_min_latency = 8;
      agents[s].window_on = 1;
    end
    foreach (share_stalled[t]) share_stalled[t] = 0;
    share_gap_last = cycle;
    share_gap_start = cycle;
    share_gap_worst = 0;
    share_gap_worst_end = 0;
    share_gap_over = 0;
    reads0 = axi_reads();
    start = cycle;
    share_window_on = 1;
    repeat (window) @(posedge clk);
    share_window_on = 0;
    share_cycles = cycle - start;
    if (cycle - share_gap_last > SHARE_WIDE_GAP) share_gap_over++;
    if (cycle - share_gap_last > share_gap_worst) begin
      share_gap_worst = cycle - share_gap_last;
      share_gap_worst_end = cycle - share_gap_start;
    end

    foreach (share_bytes[t]) share_bytes[t] = 0;
    foreach (share_answers[t]) share_answers[t] = 0;
    for (int s = 0; s < NSM; s++) begin
      share_bytes[share_tenant_of[s]] += agents[s].window_bytes;
      share_answers[share_tenant_of[s]] += agents[s].window_answers;
      agents[s].window_on = 0;
    end
    if (axi_reads() != reads0)
      fail($sformatf("%0d AXI reads inside the hit window, so it measured misses", axi_reads() - reads0));
    share_feed_on = 0;
    @(posedge clk);
    for (int s = 0; s < NSM; s++) drop_queued(s);
  endtask

  // Rate of the slice, and the backlog of every streaming tenant. A port held back means its
  // l1 has every miss entry busy, which is far more loads than the slice side of one channel
  // holds, so a tenant held back in most of its sm cycles kept its channel full.
  function automatic void share_report(input string name);
    longint total;
    real rate;
    total = 0;
    for (int t = 0; t < NUM_TENANT; t++) total += share_bytes[t];
    rate = real'(total) / (64.0 * real'(share_cycles));
    for (int t = 0; t < NUM_TENANT; t++) begin
      automatic int sms = share_sms(t);
      automatic real held;
      automatic real share;
      if (share_weight_of[t] == 0) continue;
      held = real'(share_stalled[t]) / real'(sms * share_cycles);
      share = (total == 0) ? 0.0 : real'(share_bytes[t]) / real'(total);
      $display("FIGURE %s_tenant%0d_share_pct %0.2f", name, t, 100.0 * share);
      $display("INFO %s: tenant %0d, WEIGHT %0d on %0d sms, %0d loads answered, %0.1f%% expected, ports held back %0.1f%% of sm cycles",
               name, t, share_weight_of[t], sms, share_bytes[t] / 128,
               100.0 * real'(share_weight_of[t]) / real'(share_weight_sum()), 100.0 * held);
      if (held < SHARE_BACKLOG_FLOOR)
        fail($sformatf("%s: tenant %0d held back in %0.1f%% of its sm cycles, so its channel may have run dry",
                       name, t, 100.0 * held));
    end
    $display("FIGURE %s_rate_pct %0.1f", name, 100.0 * rate);
    $display("INFO %s: %0d bytes from slice %0d in %0d cycles", name, total, share_slice, share_cycles);
    if (rate < SHARE_RATE_FLOOR)
      fail($sformatf("%s: slice %0d delivered %0.1f%% of 64 B per cycle, below %0.0f%%", name, share_slice,
                     100.0 * rate, 100.0 * SHARE_RATE_FLOOR));
  endfunction

  function automatic void share_check_weights(input string name);
    share_check_counts(name, share_bytes, "the data");
  endfunction

  // every weighted tenant's part of the counts against its weight over the sum of the weights
  function automatic void share_check_counts(input string name, input longint counts[NUM_TENANT],
                                             input string what);
    longint total;
    real worst;
    total = 0;
    worst = 0.0;
    for (int t = 0; t < NUM_TENANT; t++) total += counts[t];
    for (int t = 0; t < NUM_TENANT; t++) begin
      automatic real expected;
      automatic real seen;
      automatic real error;
      if (share_weight_of[t] == 0) continue;
      expected = real'(share_weight_of[t]) / real'(share_weight_sum());
      seen = (total == 0) ? 0.0 : real'(counts[t]) / real'(total);
      error = (seen > expected ? seen - expected : expected - seen) / expected;
      if (error > worst) worst = error;
      if (error > SHARE_TOLERANCE)
        fail($sformatf("%s: tenant %0d of WEIGHT %0d received %0.2f%% of %s, expected %0.2f%% within %0.0f%% of it",
                       name, t, share_weight_of[t], 100.0 * seen, what, 100.0 * expected, 100.0 * SHARE_TOLERANCE));
    end
    $display("FIGURE %s_worst_share_error_pct %0.1f", name, 100.0 * worst);
  endfunction

  // WEIGHT 1 on ten sms against WEIGHT 3 on six, so a share by sm would give 10:6
  task automatic t_share_weight_low_pair();
    share_weight_of[3] = 1;
    share_weight_of[6] = 3;
    for (int s = 0; s < NSM; s++) share_tenant_of[s] = (s < 10) ? 3 : 6;
    share_setup(2);
    share_run(SHARE_PAIR_WINDOW);
    share_report("share_weight_low_pair");
    share_check_weights("share_weight_low_pair");
    wait_idle(2_000_000);
  endtask

  task automatic t_share_weight_low_eight();
    int weights[NUM_TENANT] = '{1, 1, 2, 2, 3, 4, 5, 7};
    for (int t = 0; t < NUM_TENANT; t++) share_weight_of[t] = weights[t];
    for (int s = 0; s < NSM; s++) share_tenant_of[s] = s / 2;
    share_setup(5);
    share_run(SHARE_EIGHT_WINDOW);
    share_report("share_weight_low_eight");
    share_check_weights("share_weight_low_eight");
    wait_idle(2_000_000);
  endtask

  // WEIGHT 1 on twelve sms against WEIGHT 255 on four. The floor on the weight-1 loads allows
  // 64 loads of the other tenant for its carried deficit and its loads in flight, and three
  // weight-1 loads for the window edges.
  task automatic t_share_weight_wide();
    longint total;
    longint low;
    longint floor_loads;
    share_weight_of[1] = 1;
    share_weight_of[4] = 255;
    for (int s = 0; s < NSM; s++) share_tenant_of[s] = (s < 12) ? 1 : 4;
    share_gap_tenant = 1;
    share_setup(7);
    share_run(SHARE_WIDE_WINDOW);
    share_report("share_weight_wide");

    total = (share_bytes[1] + share_bytes[4]) / 128;
    low = share_bytes[1] / 128;
    floor_loads = (total - 64) / 256 - 3;
    $display("FIGURE share_weight_wide_weight1_loads %0d", low);
    $display("FIGURE share_weight_wide_longest_gap_cycles %0d", share_gap_worst);
    $display("INFO share_weight_wide: %0d of %0d loads for WEIGHT 1, %0d expected, at least %0d allowed, longest gap bound %0d cycles",
             low, total, total / 256, floor_loads, SHARE_WIDE_GAP);
    $display("INFO share_weight_wide: %0d gaps above the bound, the longest ending %0d cycles into the window",
             share_gap_over, share_gap_worst_end);
    if (low < floor_loads)
      fail($sformatf("share_weight_wide: WEIGHT 1 received %0d of %0d loads, below %0d", low, total, floor_loads));
    if (share_gap_worst > SHARE_WIDE_GAP)
      fail($sformatf("share_weight_wide: WEIGHT 1 went %0d cycles without an answer, above %0d",
                     share_gap_worst, SHARE_WIDE_GAP));
    wait_idle(2_000_000);
  endtask

  // Pair tests. Tenant 1 runs on sms 0 to 7 and tenant 2 on sms 8 to 15, way masks and quotas at
  // their defaults. Each tenant has 32 lines of one slice, warm in the l2 before the stream, and
  // every sm keeps four requests queued at its port, each to a line of its tenant drawn from the
  // test's seed: single-sector GPU acquire loads, which bypass the l1 and cost one slice cycle, or
  // relaxed whole-line stores, two flits and two slice cycles. Either tenant alone is answered at
  // the slice's full rate, so with both backlogged the answers split as the weights.
  function automatic logic [32:0] pair_line(input int t);
    return share_line((t == pair_first ? 0 : PAIR_LINES) + stim.urand(PAIR_LINES));
  endfunction

  function automatic wbl_req_t pair_req(input int s, input int n);
    automatic int t = share_tenant_of[s];
    if (share_pair_kind == PAIR_STORES)
      return stim.rq_store(t, n % NUM_WARP, pair_line(t), '1, stim.random_line());
    return stim.rq_load(t, n % NUM_WARP, pair_line(t), 4'b0001 << stim.urand(4), SEM_ACQUIRE, SCOPE_GPU);
  endfunction

  task automatic pair_feed();
    int next[NSM];
    foreach (next[s]) next[s] = 0;
    while (share_feed_on) begin
      for (int s = 0; s < NSM; s++) begin
        while (agents[s].queued < SHARE_QUEUE) begin
          push(s, pair_req(s, next[s]));
          next[s]++;
        end
      end
      @(posedge clk);
    end
  endtask

  // the 64 lines warm in the l2, each loaded by an sm of the tenant that uses it
  task automatic pair_setup(input int slice, input int kind, input int w_first, input int w_second);
    share_slice = slice;
    share_pair_kind = kind;
    share_weight_of[pair_first] = w_first;
    share_weight_of[pair_second] = w_second;
    for (int s = 0; s < NSM; s++) share_tenant_of[s] = (s < NSM / 2) ? pair_first : pair_second;
    share_apply_weights();
    for (int k = 0; k < 2 * PAIR_LINES; k++) begin
      automatic int s = (k < PAIR_LINES) ? k % 8 : 8 + k % 8;
      push(s, stim.rq_load(share_tenant_of[s], k % NUM_WARP, share_line(k)));
    end
    wait_idle();
    for (int s = 0; s < NSM; s++) push(s, stim.rq_fence(share_tenant_of[s], 0, SEM_ACQUIRE, SCOPE_GPU));
    wait_idle();
  endtask

  // Shares of the answers, with the checks that the window measured what it names: the slice
  // near its full rate (one load per cycle, or one whole-line store every second cycle), both
  // tenants held back at their ports in most of their sm cycles, and no AXI read (share_run).
  function automatic void pair_report(input string name);
    longint total;
    int cost;
    real rate;
    string what;
    cost = (share_pair_kind == PAIR_STORES) ? 2 : 1;
    what = (share_pair_kind == PAIR_STORES) ? "stores" : "loads";
    total = share_answers[pair_first] + share_answers[pair_second];
    rate = real'(total * cost) / real'(share_cycles);
    for (int i = 0; i < 2; i++) begin
      automatic int t = (i == 0) ? pair_first : pair_second;
      automatic real held = real'(share_stalled[t]) / real'(share_sms(t) * share_cycles);
      automatic real share = (total == 0) ? 0.0 : real'(share_answers[t]) / real'(total);
      automatic real expected = real'(share_weight_of[t]) / real'(share_weight_sum());
      $display("FIGURE %s_tenant%0d_share_pct %0.2f", name, t, 100.0 * share);
      $display("INFO %s: tenant %0d, WEIGHT %0d on %0d sms, %0d %s answered (%0.0f per 3,000 cycles), %0.2f%% expected (%0.0f per 3,000 cycles at the full rate), ports held back %0.1f%% of sm cycles",
               name, t, share_weight_of[t], share_sms(t), share_answers[t], what,
               3000.0 * real'(share_answers[t]) / real'(share_cycles), 100.0 * expected,
               3000.0 / real'(cost) * expected, 100.0 * held);
      if (held < SHARE_BACKLOG_FLOOR)
        fail($sformatf("%s: tenant %0d held back in %0.1f%% of its sm cycles, so it may not have been backlogged",
                       name, t, 100.0 * held));
    end
    $display("FIGURE %s_rate_pct %0.1f", name, 100.0 * rate);
    $display("INFO %s: %0d %s answered by slice %0d in %0d cycles, %0.1f%% of one slice cycle each %0d",
             name, total, what, share_slice, share_cycles, 100.0 * rate, cost);
    if (rate < SHARE_RATE_FLOOR)
      fail($sformatf("%s: slice %0d answered %0.1f%% of its full rate of %s, below %0.0f%%", name, share_slice,
                     100.0 * rate, what, 100.0 * SHARE_RATE_FLOOR));
    share_check_counts(name, share_answers, what);
  endfunction

  // +pair_window=N sets the window in cycles
  task automatic t_share_pair(input string name, input int slice, input int kind, input int w_first,
                              input int w_second);
    int window;
    window = PAIR_WINDOW;
    void'($value$plusargs("pair_window=%d", window));
    pair_setup(slice, kind, w_first, w_second);
    share_run(window);
    pair_report(name);
    wait_idle(2_000_000);
  endtask

  // a pair test runs at several seeds, each line of tests.txt under its own name: the case's
  // name with a suffix _a, _b and so on
  function automatic string share_case_of(input string name);
    automatic int n = name.len();
    if (n > 2 && name[n-2] == "_" && name[n-1] >= "a" && name[n-1] <= "z") return name.substr(0, n - 3);
    return name;
  endfunction

  task automatic share_test(input string name, output bit found);
    found = 1;
    case (name)
      "share_weight_low_pair": t_share_weight_low_pair();
      "share_weight_low_eight": t_share_weight_low_eight();
      "share_weight_wide": t_share_weight_wide();
      "share_store_beside_loads": t_share_store_beside_loads(8, 1, 16);
      "share_store_beside_loads_equal": t_share_store_beside_loads(16, 16, 16);
      default: begin
        case (share_case_of(name))
          "share_pair_store_8_24": t_share_pair(name, 1, PAIR_STORES, 8, 24);
          "share_pair_store_48_16": t_share_pair(name, 4, PAIR_STORES, 48, 16);
          "share_pair_store_1_3": t_share_pair(name, 3, PAIR_STORES, 1, 3);
          "share_pair_load_1_16": t_share_pair(name, 6, PAIR_LOADS, 1, 16);
          default: found = 0;
        endcase
      end
    endcase
  endtask

  localparam logic [29:0] MIXED_REGION = REGION + 30'h190_0000;
  localparam int MIXED_SLICE = 4;
  localparam int MIXED_LINES_PER_SM = 4;
  localparam int MIXED_WINDOW = 4096;

  bit mixed_feed_on = 0;
  longint mixed_answers[NSM];
  longint mixed_input_flits[NUM_TENANT];
  longint mixed_credits[NUM_TENANT];

  // request port of the slice, for the report only
  wire mixed_flit_valid = u_dut.g_slice[MIXED_SLICE].u_slice.s_req_flit_valid;
  wire [2:0] mixed_flit_tenant =
      u_dut.g_slice[MIXED_SLICE].u_slice.s_req_flit[`WBL_RQ_TENANT_MSB:`WBL_RQ_TENANT_LSB];
  wire mixed_credit_valid = u_dut.g_slice[MIXED_SLICE].u_slice.m_req_credit_valid;
  wire [2:0] mixed_credit_tenant = u_dut.g_slice[MIXED_SLICE].u_slice.m_req_credit_tenant;
  wire [1:0] mixed_credit_count = u_dut.g_slice[MIXED_SLICE].u_slice.m_req_credit_count;

  always @(posedge clk) begin
    if (rst_n && share_window_on) begin
      for (int s = 0; s < NSM; s++) if (sm_rsp_valid[s]) mixed_answers[s]++;
      if (mixed_flit_valid) mixed_input_flits[mixed_flit_tenant]++;
      if (mixed_credit_valid) mixed_credits[mixed_credit_tenant] += mixed_credit_count;
    end
  end

  function automatic logic [32:0] mixed_line(input int s, input int k);
    return stim.ln(MIXED_SLICE, MIXED_REGION + 30'(s * MIXED_LINES_PER_SM + k % MIXED_LINES_PER_SM));
  endfunction

  // tenant 1 sends whole-line stores, the others single-sector loads that bypass the l1
  function automatic wbl_req_t mixed_request(input int s, input int n);
    int t;
    t = share_tenant_of[s];
    if (t == 1) return stim.rq_store(t, n % 48, mixed_line(s, n), '1, stim.random_line());
    return stim.rq_load(t, n % 48, mixed_line(s, n), 4'b0001 << ((n / 4) % 4), SEM_ACQUIRE, SCOPE_GPU);
  endfunction

  task automatic mixed_feed();
    int next[NSM];
    foreach (next[s]) next[s] = 0;
    while (mixed_feed_on) begin
      for (int s = 0; s < NSM; s++) begin
        while (agents[s].queued < SHARE_QUEUE) begin
          push(s, mixed_request(s, next[s]));
          next[s]++;
        end
      end
      @(posedge clk);
    end
  endtask

  // Shares are counted in flits of the slice input, two for an acknowledged store and one for
  // an answered load. Every answer of the window comes from the slice, because the stores are
  // written through and the acquire loads bypass the l1.
  task automatic t_share_store_beside_loads(input int weight1, input int weight2, input int weight3);
    longint flits[NUM_TENANT];
    longint total;
    longint reads0;
    longint start;
    longint length;
    real worst;

    share_weight_of[1] = weight1;
    share_weight_of[2] = weight2;
    share_weight_of[3] = weight3;
    for (int s = 0; s < NSM; s++) share_tenant_of[s] = (s < 6) ? 1 : (s < 11) ? 2 : 3;

    // weights
    for (int t = 1; t <= 3; t++) apb_write(treg(t, TREG_SHADOW_WEIGHT), 32'(share_weight_of[t]));
    apply_tenants(8'b0000_1110);
    for (int t = 1; t <= 3; t++)
      expect_reg(treg(t, TREG_WEIGHT), 32'(share_weight_of[t]), $sformatf("WEIGHT[%0d] after the apply", t));

    // the 64 lines warm in the l2
    for (int s = 0; s < NSM; s++)
      for (int k = 0; k < MIXED_LINES_PER_SM; k++)
        push(s, stim.rq_load(share_tenant_of[s], k, mixed_line(s, k)));
    wait_idle();

    // stream, then count one window
    for (int s = 0; s < NSM; s++) set_gap(s, 0);
    mixed_feed_on = 1;
    fork
      mixed_feed();
    join_none
    repeat (SHARE_LEAD) @(posedge clk);

    foreach (mixed_answers[s]) mixed_answers[s] = 0;
    foreach (mixed_input_flits[t]) mixed_input_flits[t] = 0;
    foreach (mixed_credits[t]) mixed_credits[t] = 0;
    foreach (share_stalled[t]) share_stalled[t] = 0;
    reads0 = axi_reads();
    start = cycle;
    share_window_on = 1;
    repeat (MIXED_WINDOW) @(posedge clk);
    share_window_on = 0;
    length = cycle - start;
    if (axi_reads() != reads0)
      fail($sformatf("%s: %0d AXI reads inside the window, so it measured misses", test_name, axi_reads() - reads0));
    mixed_feed_on = 0;
    @(posedge clk);
    for (int s = 0; s < NSM; s++) drop_queued(s);

    // shares by weight and the backlog of every tenant
    foreach (flits[t]) flits[t] = 0;
    for (int s = 0; s < NSM; s++) flits[share_tenant_of[s]] += mixed_answers[s] * ((share_tenant_of[s] == 1) ? 2 : 1);
    total = flits[1] + flits[2] + flits[3];
    worst = 0.0;
    for (int t = 1; t <= 3; t++) begin
      automatic real expected = real'(share_weight_of[t]) / real'(weight1 + weight2 + weight3);
      automatic real seen = (total == 0) ? 0.0 : real'(flits[t]) / real'(total);
      automatic real error = (seen > expected ? seen - expected : expected - seen) / expected;
      automatic real held = real'(share_stalled[t]) / real'(share_sms(t) * length);
      if (error > worst) worst = error;
      $display("FIGURE %s_tenant%0d_share_pct %0.2f", test_name, t, 100.0 * seen);
      $display("INFO %s: tenant %0d, WEIGHT %0d on %0d sms, %0d flits answered, %0.2f%% expected, ports held back %0.1f%% of sm cycles",
               test_name, t, share_weight_of[t], share_sms(t), flits[t], 100.0 * expected, 100.0 * held);
      $display("INFO %s: tenant %0d, %0d flits reached the slice input and %0d credits came back from it",
               test_name, t, mixed_input_flits[t], mixed_credits[t]);
      if (error > SHARE_TOLERANCE)
        fail($sformatf("%s: tenant %0d of WEIGHT %0d received %0.2f%% of the flits, expected %0.2f%% within %0.0f%% of it",
                       test_name, t, share_weight_of[t], 100.0 * seen, 100.0 * expected, 100.0 * SHARE_TOLERANCE));
      if (held < SHARE_BACKLOG_FLOOR)
        fail($sformatf("%s: tenant %0d held back in %0.1f%% of its sm cycles, so it may not have stayed backlogged",
                       test_name, t, 100.0 * held));
    end
    $display("FIGURE %s_worst_share_error_pct %0.1f", test_name, 100.0 * worst);
    $display("FIGURE %s_flits_per_cycle %0.3f", test_name, real'(total) / real'(length));
    wait_idle(2_000_000);
  endtask
