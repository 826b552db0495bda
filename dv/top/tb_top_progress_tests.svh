  // slice 2 holds four probes of dirty lines under slow writes and the router holds four more;
  // a probe to every other slice sent behind them is answered within the bound
  localparam int PROBE_OTHER_BOUND = 400;

  task automatic t_probe_busy_slice();
    wbl_rsp_t rsp;
    longint start;
    longint worst;
    int id;
    for (int k = 0; k < 8; k++)
      do_req(0, stim.rq_store(0, 0, stim.ln(2, REGION + 30'hFA00 + 30'(k)), '1, stim.random_line()), rsp);
    wait_idle();
    mem_set_write_delay(1500);

    start = cycle;
    for (int k = 0; k < 8; k++) probe_send(8'(100 + k), stim.ln(2, REGION + 30'hFA00 + 30'(k)), 1);
    id = 110;
    for (int sl = 0; sl < NSLICE; sl++) begin
      if (sl == 2) continue;
      probe_send(8'(id), stim.ln(sl, REGION + 30'hFA80 + 30'(sl)), 1);
      id++;
    end
    for (int k = 110; k < id; k++) probe_expect(8'(k), ST_OKAY, 3000);
    worst = 0;
    for (int k = 110; k < id; k++) begin
      if (probe_answered_at[k] - start > worst) worst = probe_answered_at[k] - start;
    end
    for (int k = 0; k < 8; k++) begin
      if (probe_answered_at[100 + k] >= 0 && probe_answered_at[100 + k] < start + 1000)
        fail($sformatf("probe %0d to the busy slice answered before its write-back", 100 + k));
    end
    $display("FIGURE probe_beside_busy_slice_cycles %0d", worst);
    if (worst > PROBE_OTHER_BOUND)
      fail($sformatf("probes to free slices answered %0d cycles after the burst, above %0d", worst,
                     PROBE_OTHER_BOUND));
    for (int k = 0; k < 8; k++) probe_expect(8'(100 + k), ST_OKAY);
    mem_set_write_delay(0);
    wait_idle();
  endtask

  // Warp 1 of SM 0 waits for the markers of a system acquire while slice 3 is saturated and
  // still walking for an earlier acquire. Warps 2 to 9 of the same SM load and store warm lines
  // of other slices, starting just before the acquire, so their fills and acknowledgments come
  // back while the acquire's answer is held. The acquire is a load in the first round and an
  // atomic in the second, which hold the fill and the acknowledgment side of the L1.
  localparam int OTHER_WARP_BOUND = 150;
  localparam int OTHER_WARP_LINES = 96;

  // offer cycle of every request of sm 0, by id, and the answers of warps 2 to 9
  bit other_on = 0;
  bit other_presenting = 0;
  longint other_offered[256];
  longint other_acquire_accepted;
  bit other_acquire_done;
  longint other_worst_load;
  longint other_worst_store;
  int other_during;
  int other_answers;
  int other_slow;

  always @(posedge clk) begin
    if (rst_n) begin
      if (sm_rsp_valid[0] && other_on && sm_rsp_warp[5:0] >= 6'd2 && sm_rsp_warp[5:0] <= 6'd9) begin
        automatic longint latency = cycle - other_offered[sm_rsp_id[7:0]];
        other_answers++;
        if (latency > OTHER_WARP_BOUND && other_slow < 8) begin
          other_slow++;
          $display("INFO warp %0d offered at %0d answered after %0d cycles", sm_rsp_warp[5:0],
                   other_offered[sm_rsp_id[7:0]] - sys_trace_start, latency);
        end
        if (sm_rsp_warp[5:0] < 6'd6 && latency > other_worst_load) other_worst_load = latency;
        if (sm_rsp_warp[5:0] >= 6'd6 && latency > other_worst_store) other_worst_store = latency;
        if (other_acquire_accepted >= 0 && !other_acquire_done &&
            cycle > other_acquire_accepted + 60)
          other_during++;
      end
      if (sm_req_valid[0] && !other_presenting) other_offered[sm_req_id[7:0]] = cycle;
      other_presenting = sm_req_valid[0] && !sm_req_ready[0];
    end
  end

  function automatic logic [32:0] other_line(input int k, input bit store);
    automatic int sl = (k % 7 < 3) ? k % 7 : k % 7 + 1;
    return stim.ln(sl, SCOPE_REGION + 30'h2400 + 30'(store ? 'h100 : 0) + 30'(k));
  endfunction

  // one warp loads (warps 2 to 5) or stores (6 to 9) until the acquire is answered
  task automatic other_warp_stream(input int w, input int first);
    wbl_rsp_t rsp;
    automatic bit store = w >= 6;
    take_rsp(0, w, rsp);
    expect_okay(rsp, $sformatf("warp %0d before the acquire", w));
    for (int k = first; k < OTHER_WARP_LINES && !other_acquire_done; k += 4) begin
      repeat (8) @(posedge clk);
      if (store) push(0, stim.rq_store(0, w, other_line(k, 1), '1, stim.random_line()));
      else push(0, stim.rq_load(0, w, other_line(k, 0)));
      take_rsp(0, w, rsp);
      expect_okay(rsp, $sformatf("warp %0d beside the acquire", w));
    end
  endtask

  // With settle set, the round waits until the walks that sm 1's acquire starts in the slices
  // that are not loaded have ended, so the markers of sm 0 wait only at the loaded slice.
  localparam int OTHER_WARP_SETTLE = 800;

  task automatic other_warps_round(input bit atomic, input bit settle);
    wbl_rsp_t rsp;
    longint offered;
    longint answered;
    string what;
    what = atomic ? "atomic" : "load";
    sys_trace_start = cycle;
    timed_req(1, stim.rq_fence(0, 0, SEM_ACQUIRE, SCOPE_SYS), rsp, offered, answered);
    expect_okay(rsp, "system acquire fence on sm 1");
    if (settle) repeat (OTHER_WARP_SETTLE) @(posedge clk);

    other_worst_load = 0;
    other_worst_store = 0;
    other_during = 0;
    other_answers = 0;
    other_slow = 0;
    other_acquire_accepted = -1;
    other_acquire_done = 0;
    other_on = 1;
    for (int w = 2; w < 10; w++) begin
      drop_warp(0, w);
      if (w >= 6) push(0, stim.rq_store(0, w, other_line(w - 6, 1), '1, stim.random_line()));
      else push(0, stim.rq_load(0, w, other_line(w - 2, 0)));
    end
    while (agents[0].queued > 0 || agents[0].presenting) @(posedge clk);

    fork
      begin
        automatic logic [32:0] line = stim.ln(1, SCOPE_REGION + 30'h2380);
        if (atomic)
          timed_req(0, stim.rq_atomic(0, 1, line, AMO_ADD, 0, 0, 64'd1, 64'd0, 4'h0, SEM_ACQUIRE,
                                      SCOPE_SYS), rsp, offered, answered);
        else
          timed_req(0, stim.rq_load(0, 1, line, 4'hf, SEM_ACQUIRE, SCOPE_SYS), rsp, offered, answered);
        other_acquire_done = 1;
        expect_okay(rsp, $sformatf("system acquire %s on sm 0", what));
        $display("INFO system acquire %s answered after %0d cycles", what, answered - offered);
      end
      begin
        while (!(sm_req_valid[0] && sm_req_ready[0] && sm_req_warp[5:0] == 6'd1)) @(posedge clk);
        other_acquire_accepted = cycle;
        $display("INFO acquire %s accepted at %0d", what, cycle - sys_trace_start);
      end
      begin
        for (int w = 2; w < 10; w++)
          fork
            automatic int warp = w;
            other_warp_stream(warp, 4 + (warp - 2) % 4);
          join_none
        wait fork;
      end
    join
    other_on = 0;
    $display("INFO acquire %s: %0d answers of warps 2 to 9, %0d while the acquire waited, worst load %0d, worst store %0d cycles",
             what, other_answers, other_during, other_worst_load, other_worst_store);
    if (other_during < 8)
      fail($sformatf("only %0d answers of other warps while the acquire %s waited", other_during, what));
    if (other_worst_load > OTHER_WARP_BOUND)
      fail($sformatf("a load of another warp took %0d cycles beside a waiting acquire %s, above %0d",
                     other_worst_load, what, OTHER_WARP_BOUND));
    if (other_worst_store > OTHER_WARP_BOUND)
      fail($sformatf("a store of another warp took %0d cycles beside a waiting acquire %s, above %0d",
                     other_worst_store, what, OTHER_WARP_BOUND));
  endtask

  task automatic other_warps_setup();
    wbl_rsp_t rsp;
    for (int k = 0; k < OTHER_WARP_LINES; k++) begin
      push(1, stim.rq_load(0, k % 48, other_line(k, 0)));
      push(1, stim.rq_load(0, (k + 24) % 48, other_line(k, 1)));
    end
    do_req(1, stim.rq_load(0, 0, stim.ln(1, SCOPE_REGION + 30'h2380)), rsp);
    wait_idle();

    aggressors_start(2, 1, 3, SCOPE_REGION + 30'h1200);
    repeat (500) @(posedge clk);
  endtask

  // other warps beside a SYS acquire whose markers wait at the loaded slice only
  task automatic t_sys_acquire_other_warps();
    longint worst;
    other_warps_setup();
    sys_trace = 1;
    other_warps_round(0, 1);
    worst = other_worst_load > other_worst_store ? other_worst_load : other_worst_store;
    other_warps_round(1, 1);
    if (other_worst_load > worst) worst = other_worst_load;
    if (other_worst_store > worst) worst = other_worst_store;
    sys_trace = 0;
    aggressors_stop();
    $display("FIGURE sys_acquire_other_warp_cycles %0d", worst);
    wait_idle();
  endtask

  // other warps behind SYS acquire markers that meet the walks of an acquire just before
  task automatic t_sys_acquire_behind_walk();
    longint worst;
    other_warps_setup();
    sys_trace = 1;
    other_warps_round(0, 0);
    worst = other_worst_load > other_worst_store ? other_worst_load : other_worst_store;
    sys_trace = 0;
    aggressors_stop();
    $display("FIGURE sys_acquire_behind_walk_cycles %0d", worst);
    wait_idle();
  endtask

  // Tag stores stream to lines held in one set of slice 0 until told to stop. One tenant streams
  // to eight lines from sms 4 to 11, or four tenants stream to three lines each from sms 4 to 15.
  // With own lines given, every tenant streams to the last of tenant 0's four lines there instead.
  localparam logic [7:0] STREAM_SET = 8'h5A;
  localparam logic [29:0] STREAM_REGION = REGION + 30'h70_0000;
  bit tag_stream_on = 0;
  longint tag_stream_count = 0;
  int stream_tenants = 1;
  int stream_lines = 8;
  int stream_sms = 8;

  function automatic logic [32:0] stream_line(input int k);
    return stim.ln(0, STREAM_REGION + 30'(k * 256) + 30'(STREAM_SET));
  endfunction

  function automatic int stream_tenant_of(input int s);
    return 1 + (s - 4) / (stream_sms / stream_tenants);
  endfunction

  int stream_target_own = 0;

  function automatic logic [32:0] stream_tenant_line(input int t, input int k);
    if (stream_target_own > 0) return stream_line(16 - 1 - k % stream_target_own);
    return stream_line((t - 1) * stream_lines + k % stream_lines);
  endfunction

  task automatic tag_stream_start(input int tenants = 1, input int own = 0);
    wbl_rsp_t rsp;
    stream_tenants = tenants;
    stream_lines = (tenants == 1) ? 8 : 3;
    stream_sms = (tenants == 1) ? 8 : 12;
    stream_target_own = 0;
    for (int t = 1; t <= tenants; t++) begin
      automatic int s = 4 + (t - 1) * (stream_sms / tenants);
      for (int k = 0; k < stream_lines; k++) begin
        do_req(s, stim.rq_load(t, 0, stream_tenant_line(t, k)), rsp);
        do_req(s, stim.rq_tag_store(t, 0, stream_tenant_line(t, k), 4'hf, 4'h1), rsp);
      end
      for (int k = 0; k < own; k++) do_req(s, stim.rq_tag_store(t, 0, stream_line(16 - 1 - k), 4'hf, 4'h1), rsp);
    end
    stream_target_own = own;
    wait_idle();
    tag_stream_on = 1;
    tag_stream_count = 0;
    fork
      begin
        int next[NSM];
        foreach (next[s]) next[s] = 0;
        while (tag_stream_on) begin
          for (int s = 4; s < 4 + stream_sms; s++) begin
            automatic int t = stream_tenant_of(s);
            while (agents[s].queued < 32) begin
              push(s, stim.rq_tag_store(t, next[s] % 48, stream_tenant_line(t, s + next[s]), 4'(1 << (next[s] % 4)),
                                        4'(next[s] % 16)));
              next[s]++;
              tag_stream_count++;
            end
          end
          @(posedge clk);
        end
      end
    join_none
  endtask

  task automatic tag_stream_stop();
    tag_stream_on = 0;
    @(posedge clk);
    for (int s = 4; s < 4 + stream_sms; s++) drop_queued(s);
  endtask

  // commit results of the maintenance walk of slice 0 at the streamed set
  int maint_stale_run = 0;
  int maint_stale_worst = 0;
  int maint_holds = 0;
  bit maint_hold_seen = 0;
  always @(posedge clk) begin
    if (rst_n && u_dut.g_slice[0].u_slice.u_maint.s_result_valid) begin
      if (u_dut.g_slice[0].u_slice.u_maint.s_result == 2'd3) begin
        maint_stale_run++;
        if (maint_stale_run > maint_stale_worst) maint_stale_worst = maint_stale_run;
      end else begin
        maint_stale_run = 0;
      end
    end
    if (rst_n && u_dut.g_slice[0].u_slice.u_maint.m_hold && !maint_hold_seen) maint_holds++;
    maint_hold_seen = u_dut.g_slice[0].u_slice.u_maint.m_hold;
  end

  // the second of two system acquires of tenant 0 waits for the walk of the first, which passes
  // the set that tenant 1 keeps writing in slice 0
  localparam int SYS_STREAM_BOUND = 6_000;

  task automatic t_sys_walk_tag_stream();
    wbl_rsp_t rsp;
    longint offered;
    longint answered;
    longint quiet_latency;
    longint latency;
    longint start;
    timed_req(0, stim.rq_fence(0, 0, SEM_ACQUIRE, SCOPE_SYS), rsp, offered, answered);
    timed_req(0, stim.rq_fence(0, 0, SEM_ACQUIRE, SCOPE_SYS), rsp, offered, answered);
    quiet_latency = answered - offered;
    $display("INFO second system acquire without the stream: %0d cycles", quiet_latency);

    tag_stream_start();
    repeat (300) @(posedge clk);
    timed_req(0, stim.rq_fence(0, 0, SEM_ACQUIRE, SCOPE_SYS), rsp, offered, answered);
    expect_okay(rsp, "first system acquire beside the stream");
    start = cycle;
    fork
      begin
        timed_req(0, stim.rq_fence(0, 0, SEM_ACQUIRE, SCOPE_SYS), rsp, offered, answered);
      end
      begin
        repeat (4 * SYS_STREAM_BOUND) @(posedge clk);
      end
    join_any
    latency = cycle - start;
    tag_stream_stop();
    wait fork;
    expect_okay(rsp, "second system acquire beside the stream");
    $display("FIGURE sys_walk_tag_stream_cycles %0d", latency);
    $display("INFO %0d tag stores streamed", tag_stream_count);
    if (latency > SYS_STREAM_BOUND)
      fail($sformatf("system acquire behind a walk beside a tag-store stream took %0d cycles, above %0d",
                     latency, SYS_STREAM_BOUND));
    wait_idle();
  endtask

  task automatic progress_test(input string name, output bit found);
    found = 1;
    case (name)
      "probe_busy_slice": t_probe_busy_slice();
      "sys_acquire_other_warps": t_sys_acquire_other_warps();
      "sys_acquire_behind_walk": t_sys_acquire_behind_walk();
      "sys_walk_tag_stream": t_sys_walk_tag_stream();
      default: found = 0;
    endcase
  endtask
