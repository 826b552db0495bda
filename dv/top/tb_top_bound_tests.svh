  localparam logic [29:0] BOUND_REGION = REGION + 30'hA0_0000;

  // walks of slice 0 beside a stream of tenant 1 to one set

  localparam logic [7:0] WALK_SET = 8'h3C;
  localparam logic [7:0] WALK_CONTROL_SET = 8'h7C;
  // A system walk step is stale when a request ahead of it takes one of the old ways it clears,
  // and the stores take them soon after the flip, so the walk must reach the set early. The sets
  // tried lie a few steps from the start.
  localparam int WALK_SYS_TRIES = 8;

  function automatic logic [7:0] walk_sys_set(input int k);
    logic [7:0] sets[WALK_SYS_TRIES] = '{8'd4, 8'd8, 8'd12, 8'd16, 8'd2, 8'd6, 8'd10, 8'd20};
    return sets[k];
  endfunction
  localparam int WALK_OWN = 4;
  localparam int WALK_STALE_RUN = 36;

  // A walk slot under the stream is counted at 24 cycles: four to commit, one to offer the next
  // slot, a quantum of 16 for tenant 1 and three slots of tenant 1 placed ahead of picks.
  localparam int WALK_SLOT_CYCLES = 24;

  logic [7:0] walk_set = WALK_SET;

  function automatic logic [32:0] walk_stream_line(input int k);
    return line_of(3'd0, BOUND_REGION + 30'(k * 256) + 30'(walk_set));
  endfunction

  function automatic logic [32:0] walk_own_line(input int set_index, input int k);
    return line_of(3'd0, BOUND_REGION + 30'((16 + k) * 256) +
                   30'(set_index == 0 ? WALK_SET : WALK_CONTROL_SET));
  endfunction

  // lines of tenant 0 in the next set, which its loads beside the tag stores hit
  function automatic logic [32:0] walk_load_line(input int k);
    return line_of(3'd0, BOUND_REGION + 30'((96 + k) * 256) + 30'(WALK_SET + 1));
  endfunction

  // lines of tenant 1 that its stores to the set take turns to allocate
  function automatic logic [32:0] walk_turn_line(input int k);
    return line_of(3'd0, BOUND_REGION + 30'((64 + k) * 256) + 30'(walk_set));
  endfunction

  function automatic logic [32:0] walk_sys_line(input int k);
    return line_of(3'd0, BOUND_REGION + 30'((32 + k) * 256) + 30'(walk_set));
  endfunction

  // first write-back of each own line on channel 0
  longint walk_wb_at[2][WALK_OWN];
  bit walk_wb_watch = 0;

  always @(posedge clk) begin
    if (rst_n && walk_wb_watch && axi_awvalid[0] && axi_awready[0]) begin
      for (int c = 0; c < 2; c++) begin
        for (int k = 0; k < WALK_OWN; k++) begin
          if (axi_awaddr[36:7] == local_of(walk_own_line(c, k)) && walk_wb_at[c][k] < 0)
            walk_wb_at[c][k] = cycle;
        end
      end
    end
  end

  function automatic void walk_wb_clear();
    foreach (walk_wb_at[c, k]) walk_wb_at[c][k] = -1;
  endfunction

  // cycles from the first to the last write-back of one set's own lines
  function automatic longint walk_wb_span(input int c);
    longint first;
    longint last;
    first = NEVER;
    last = 0;
    for (int k = 0; k < WALK_OWN; k++) begin
      if (walk_wb_at[c][k] < 0) begin
        fail($sformatf("own line %0d of set %0d not written back by the flush", k, c));
        return 0;
      end
      if (walk_wb_at[c][k] < first) first = walk_wb_at[c][k];
      if (walk_wb_at[c][k] > last) last = walk_wb_at[c][k];
    end
    return last - first;
  endfunction

  // rewinds of tenant 0's walk in slice 0 at one set in a row, and the holds it takes
  int sys_rewind_run = 0;
  int sys_rewind_worst = 0;
  int sys_rewinds = 0;
  int sys_holds = 0;
  logic [7:0] sys_rewind_set = 8'd0;
  bit sys_hold_seen = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.g_slice[0].u_slice.u_pipeline.u_back.u_sys.rewinding[0]) begin
        sys_rewinds++;
        if (u_dut.g_slice[0].u_slice.u_pipeline.u_back.u_sys.s4_set == sys_rewind_set) sys_rewind_run++;
        else sys_rewind_run = 1;
        sys_rewind_set = u_dut.g_slice[0].u_slice.u_pipeline.u_back.u_sys.s4_set;
        if (sys_rewind_run > sys_rewind_worst) sys_rewind_worst = sys_rewind_run;
      end else if (u_dut.g_slice[0].u_slice.u_pipeline.u_back.u_sys.walk_step &&
                   u_dut.g_slice[0].u_slice.u_pipeline.u_back.u_sys.s4_tenant == 3'd0 &&
                   !u_dut.g_slice[0].u_slice.u_pipeline.u_back.u_sys.s4_stale &&
                   u_dut.g_slice[0].u_slice.u_pipeline.u_back.u_sys.s4_set == sys_rewind_set) begin
        sys_rewind_run = 0;
      end
      if (u_dut.g_slice[0].u_slice.u_pipeline.u_back.u_sys.hold_valid_reg && !sys_hold_seen) sys_holds++;
      sys_hold_seen = u_dut.g_slice[0].u_slice.u_pipeline.u_back.u_sys.hold_valid_reg;
    end
  end

  bit walk_stream_on = 0;
  longint walk_stream_sent = 0;
  int walk_stream_sms = 8;
  int walk_stream_depth = 32;
  // tag stores go to the last walk_tag_own of tenant 0's own lines in the set, or to tenant 1's
  // lines when it is zero
  int walk_tag_own = 1;

  initial begin
    void'($value$plusargs("stream_sms=%d", walk_stream_sms));
    void'($value$plusargs("stream_depth=%d", walk_stream_depth));
    void'($value$plusargs("walk_tag_own=%d", walk_tag_own));
  end

  localparam int STREAM_LOADS = 0;
  localparam int STREAM_TAG_STORES = 1;
  localparam int STREAM_STORES = 2;
  string stream_names[3] = '{"loads", "tag_stores", "stores"};

  // Sms 4 on of tenant 1 keep requests queued: gpu acquire loads of its eight lines, which reach
  // the slice and write no tag, tag stores that change a sector's tag, or whole-sector stores to
  // 32 lines of the set in turn. Tenant 1 has twelve ways there, so every store finds its line
  // absent and allocates it with a tag write. Beside a flush the tag stores go to the lines that
  // the walk works on, since a walk slot is stale only when a write reaches its own way. Beside
  // the tag stores, sms 1 and 2 keep gpu acquire loads of tenant 0 to lines of the next set
  // queued, which fill the slots between the stores, so that a pick of the walker can follow a
  // tag store directly.
  task automatic walk_stream_start(input int kind, input bit own_tags = 0);
    walk_stream_on = 1;
    walk_stream_sent = 0;
    fork
      automatic int stream = kind;
      automatic int own = own_tags ? walk_tag_own : 0;
      begin
        int n[NSM];
        foreach (n[s]) n[s] = 0;
        while (walk_stream_on) begin
          for (int s = 1; s < 3 && own > 0; s++) begin
            while (agents[s].queued < walk_stream_depth) begin
              push(s, stim.rq_load(0, n[s] % 48, walk_load_line((s + n[s]) % 8), 4'h1, SEM_ACQUIRE,
                                   SCOPE_GPU));
              n[s]++;
            end
          end
          for (int s = 4; s < 4 + walk_stream_sms; s++) begin
            while (agents[s].queued < walk_stream_depth) begin
              automatic logic [32:0] l = walk_stream_line((s + n[s]) % 8);
              automatic logic [3:0] sector = 4'(1 << ((n[s] / 8) % 4));
              if (own > 0) l = walk_own_line(0, WALK_OWN - 1 - (s + n[s]) % own);
              case (stream)
                STREAM_TAG_STORES:
                push(s, stim.rq_tag_store(1, n[s] % 48, l, sector, 4'(n[s] + 3 * s)));
                STREAM_STORES:
                push(s, stim.rq_store(1, n[s] % 48, walk_turn_line((8 * n[s] + s) % 32),
                                      stim.sector_be(sector), stim.random_line()));
                default: push(s, stim.rq_load(1, n[s] % 48, l, sector, SEM_ACQUIRE, SCOPE_GPU));
              endcase
              n[s]++;
              walk_stream_sent++;
            end
          end
          @(posedge clk);
        end
      end
    join_none
  endtask

  task automatic walk_stream_stop();
    walk_stream_on = 0;
    @(posedge clk);
    for (int s = 4; s < 4 + walk_stream_sms; s++) drop_queued(s);
    for (int s = 1; s < 3; s++) drop_queued(s);
    wait_idle();
  endtask

  // tenant 1 holds eight lines of the set, with its tag lines of them and of tenant 0's lines
  // cached
  task automatic walk_warm_stream_lines();
    wbl_rsp_t rsp;
    for (int k = 0; k < 8; k++) begin
      do_req(4, stim.rq_load(1, 0, walk_stream_line(k)), rsp);
      do_req(4, stim.rq_tag_store(1, 0, walk_stream_line(k), 4'hf, 4'h1), rsp);
    end
    for (int k = 0; k < WALK_OWN; k++)
      do_req(4, stim.rq_tag_store(1, 0, walk_own_line(0, k), 4'hf, 4'h1), rsp);
  endtask

  task automatic walk_dirty_own();
    for (int c = 0; c < 2; c++)
      for (int k = 0; k < WALK_OWN; k++)
        push(0, stim.rq_store(0, 4 * c + k, walk_own_line(c, k), '1, stim.random_line()));
    wait_idle();
  endtask

  // A flush of tenant 0 meets four dirty lines of its own in the streamed set and four in a
  // control set that no stream writes. Every done slot is one write-back, so the spacing of the
  // write-backs in each set gives the walk slots spent per line there.
  task automatic flush_beside_stream(input string name, input int kind, output longint cycles,
                                     output longint set_span, output longint control_span,
                                     output int stale_worst);
    walk_dirty_own();
    walk_stream_start(kind, kind == STREAM_TAG_STORES);
    repeat (400) @(posedge clk);
    walk_wb_clear();
    walk_wb_watch = 1;
    maint_stale_worst = 0;
    maint_holds = 0;
    maint_run(40_000, cycles);
    walk_wb_watch = 0;
    walk_stream_stop();
    set_span = walk_wb_span(0);
    control_span = walk_wb_span(1);
    stale_worst = maint_stale_worst;
    $display("INFO %s: flush %0d cycles, set spacing %0d, control spacing %0d", name, cycles,
             set_span / (WALK_OWN - 1), control_span / (WALK_OWN - 1));
    $display("INFO %s: %0d requests streamed; slice 0 walker: longest stale run %0d, %0d holds",
             name, walk_stream_sent, maint_stale_worst, maint_holds);
  endtask

  function automatic void walk_flush_figures(input string name, input longint cycles,
                                             input longint set_span, input longint control_span);
    $display("FIGURE bound_maint_walk_%s_cycles %0d", name, cycles);
    $display("FIGURE bound_maint_walk_%s_set_spacing %0d", name, set_span / (WALK_OWN - 1));
    $display("FIGURE bound_maint_walk_%s_control_spacing %0d", name, control_span / (WALK_OWN - 1));
  endfunction

  int walk_latency = 40;

  initial void'($value$plusargs("walk_latency=%d", walk_latency));

  // every done slot at the set follows at most 36 stale slots, and the flush takes at most one
  // clean slot per set, one done slot per own line and 36 stale slots ahead of each result at the set
  function automatic void walk_flush_checks(input string name, input longint quiet_cycles,
                                            input longint cycles, input longint set_span,
                                            input longint control_span);
    longint slots;
    longint bound;
    if (set_span > (WALK_STALE_RUN + 1) * (control_span + WALK_OWN - 1))
      fail($sformatf("%s: write-backs at the streamed set %0d cycles apart, more than %0d walk slots of %0d",
                     name, set_span / (WALK_OWN - 1), WALK_STALE_RUN + 1, control_span / (WALK_OWN - 1)));
    slots = 256 + 2 * WALK_OWN + (WALK_OWN + 1) * WALK_STALE_RUN;
    bound = quiet_cycles + slots * WALK_SLOT_CYCLES;
    $display("INFO %s: flush bound %0d cycles for %0d walk slots", name, bound, slots);
    if (cycles > bound)
      fail($sformatf("%s: flush beside the stream took %0d cycles, above %0d", name, cycles, bound));
  endfunction

  task automatic t_bound_maint_walk();
    longint quiet_cycles;
    longint cycles[3];
    longint set_span[3];
    longint control_span[3];
    int stale_worst[3];
    longint try_cycles;
    longint try_set_span;
    longint try_control_span;
    int try_stale;
    int only;
    int weight_stream;
    int weight_walker;
    wbl_rsp_t rsp;
    walk_set = WALK_SET;
    mem_set_latency(0, 0, walk_latency);
    walk_warm_stream_lines();
    for (int k = 0; k < 8; k++) do_req(1, stim.rq_load(0, 0, walk_load_line(k)), rsp);
    maint_program(MAINT_FLUSH, SEL_TENANT, 0, '0, '0, 16);

    walk_dirty_own();
    walk_wb_clear();
    walk_wb_watch = 1;
    maint_run(40_000, quiet_cycles);
    walk_wb_watch = 0;
    $display("FIGURE bound_maint_walk_quiet_cycles %0d", quiet_cycles);
    $display("INFO quiet flush: set spacing %0d, control spacing %0d",
             walk_wb_span(0) / (WALK_OWN - 1), walk_wb_span(1) / (WALK_OWN - 1));

    flush_beside_stream("loads", STREAM_LOADS, cycles[0], set_span[0], control_span[0], stale_worst[0]);

    // the tag stores to the walked line are tried with the weights of stale_try_weight until the
    // walk meets four stale slots in a row, and every try keeps the bound
    stale_worst[1] = -1;
    // +stale_try=k runs one try only, and its weights can be given as plusargs
    only = -1;
    void'($value$plusargs("stale_try=%d", only));
    for (int k = 0; k < STALE_TRIES && stale_worst[1] < 4; k++) begin
      if (only >= 0 && k != only) continue;
      weight_stream = stale_try_weight(k, 0);
      weight_walker = stale_try_weight(k, 1);
      void'($value$plusargs("stale_weight_stream=%d", weight_stream));
      void'($value$plusargs("stale_weight_walker=%d", weight_walker));
      set_weight(1, weight_stream);
      maint_program(MAINT_FLUSH, SEL_TENANT, 0, '0, '0, weight_walker);
      flush_beside_stream($sformatf("tag_stores try %0d (weights %0d and %0d)", k, weight_stream,
                                    weight_walker),
                          STREAM_TAG_STORES, try_cycles, try_set_span, try_control_span, try_stale);
      walk_flush_checks("tag_stores", quiet_cycles, try_cycles, try_set_span, try_control_span);
      if (try_stale > stale_worst[1]) begin
        stale_worst[1] = try_stale;
        cycles[1] = try_cycles;
        set_span[1] = try_set_span;
        control_span[1] = try_control_span;
      end
    end
    set_weight(1, 16);
    maint_program(MAINT_FLUSH, SEL_TENANT, 0, '0, '0, 16);

    // the stores come last, since they leave the set full of tenant 1's lines
    flush_beside_stream("stores", STREAM_STORES, cycles[2], set_span[2], control_span[2], stale_worst[2]);
    foreach (cycles[k]) walk_flush_figures(stream_names[k], cycles[k], set_span[k], control_span[k]);

    if (stale_worst[1] < 4)
      fail($sformatf("at most %0d stale walk slots in a row beside the tag stores, so the walk never met a set kept stale",
                     stale_worst[1]));
    walk_flush_checks("loads", quiet_cycles, cycles[0], set_span[0], control_span[0]);
    walk_flush_checks("stores", quiet_cycles, cycles[2], set_span[2], control_span[2]);

    for (int c = 0; c < 2; c++)
      for (int k = 0; k < WALK_OWN; k++) expect_in_memory(walk_own_line(c, k), "flushed line");
    mem_set_latency(150, 400, 0);
  endtask

  // end of tenant 0's walk in slice 0 and the walk steps taken by then
  bit walk_end_watch = 0;
  bit walk_end_seen_busy = 0;
  longint walk_end_at = -1;
  longint walk_end_steps = 0;

  always @(posedge clk) begin
    if (walk_end_watch && walk_end_at < 0) begin
      if (sys_trace_walking[0]) walk_end_seen_busy = 1;
      else if (walk_end_seen_busy) begin
        walk_end_at = cycle;
        walk_end_steps = sys_walk_steps[0];
      end
    end
  end

  // two system acquires of tenant 0 back to back beside the stream; the second waits for the walk
  // of the first
  task automatic acquire_beside_stream(input string name, input int kind, output longint latency,
                                       output longint steps, input int own = WALK_OWN);
    wbl_rsp_t rsp;
    longint offered;
    longint first_answered;
    longint answered;
    for (int k = 0; k < own; k++) do_req(0, stim.rq_load(0, 1, walk_sys_line(k)), rsp);
    walk_stream_start(kind);
    repeat (400) @(posedge clk);
    while (sys_trace_walking[0]) @(posedge clk);

    foreach (sys_walk_steps[sl]) sys_walk_steps[sl] = 0;
    sys_rewind_worst = 0;
    sys_rewinds = 0;
    sys_holds = 0;
    walk_end_seen_busy = 0;
    walk_end_at = -1;
    walk_end_watch = 1;
    sys_trace = 1;
    sys_trace_start = cycle;
    timed_req(0, stim.rq_fence(0, 0, SEM_ACQUIRE, SCOPE_SYS), rsp, offered, first_answered);
    expect_okay(rsp, {name, ": first system acquire"});
    timed_req(0, stim.rq_fence(0, 0, SEM_ACQUIRE, SCOPE_SYS), rsp, offered, answered);
    expect_okay(rsp, {name, ": second system acquire"});
    latency = answered - first_answered;
    walk_stream_stop();
    sys_trace = 0;
    walk_end_watch = 0;
    if (walk_end_at < 0) begin
      fail($sformatf("%s: end of the walk in slice 0 not seen", name));
      steps = 0;
    end else begin
      steps = walk_end_steps;
    end
    $display("INFO %s: second acquire %0d cycles after the first, %0d steps", name, latency, steps);
    $display("INFO %s: %0d requests streamed, walk of slice 0 ended %0d cycles after the first acquire was answered",
             name, walk_stream_sent, walk_end_at - first_answered);
    $display("INFO %s: %0d rewinds of the walk in slice 0, at most %0d in a row at one set, %0d holds",
             name, sys_rewinds, sys_rewind_worst, sys_holds);
  endtask

  task automatic t_bound_sys_walk();
    localparam int STEPS = 256;
    longint latency[3];
    longint steps[3];
    longint try_latency;
    longint try_steps;
    longint weight_own;
    longint weight_stream;
    longint bound;
    int rewinds;
    logic [31:0] value;
    walk_set = walk_sys_set(0);
    mem_set_latency(0, 0, walk_latency);
    set_sys_window(0, BOUND_REGION + 30'(32 * 256), 8 * 256);
    walk_warm_stream_lines();
    apb_read(treg(0, TREG_WEIGHT), value);
    weight_own = longint'(value[7:0]);
    apb_read(treg(1, TREG_WEIGHT), value);
    weight_stream = longint'(value[7:0]);
    bound = (STEPS + 4 * WALK_STALE_RUN) * (weight_own + weight_stream) / weight_own +
        (weight_own + weight_stream) + 400;
    $display("INFO bound %0d cycles from weights %0d and %0d", bound, weight_own, weight_stream);

    acquire_beside_stream("loads", STREAM_LOADS, latency[0], steps[0]);
    acquire_beside_stream("tag_stores", STREAM_TAG_STORES, latency[1], steps[1]);

    // The stores are tried at the sets of walk_sys_set until one restarts the walk. A stale step
    // restarts the walk at its set, and the three steps behind it are taken again. The walk's
    // steps take tenant 0's share against tenant 1, with one round for the carried deficit and
    // 400 cycles for the marker rounds and the invalidate.
    rewinds = 0;
    steps[2] = 0;
    latency[2] = 0;
    for (int k = 0; k < WALK_SYS_TRIES && rewinds == 0; k++) begin
      walk_set = walk_sys_set(k);
      acquire_beside_stream($sformatf("stores at set %0d", walk_set), STREAM_STORES, try_latency, try_steps);
      rewinds = sys_rewinds;
      if (try_steps > STEPS + 4 * WALK_STALE_RUN)
        fail($sformatf("walk of slice 0 took %0d steps beside the stores, above %0d", try_steps,
                       STEPS + 4 * WALK_STALE_RUN));
      if (try_latency > bound)
        fail($sformatf("second system acquire beside the stores took %0d cycles, above %0d",
                       try_latency, bound));
      if (try_steps > steps[2]) steps[2] = try_steps;
      if (try_latency > latency[2]) latency[2] = try_latency;
    end
    walk_set = walk_sys_set(0);
    foreach (steps[k]) begin
      $display("FIGURE bound_sys_walk_%s_cycles %0d", stream_names[k], latency[k]);
      $display("FIGURE bound_sys_walk_%s_steps %0d", stream_names[k], steps[k]);
    end

    if (rewinds == 0 || steps[2] <= steps[0])
      fail($sformatf("the stores restarted no walk step (%0d steps, %0d beside loads)", steps[2],
                     steps[0]));
    for (int k = 0; k < 2; k++) begin
      if (steps[k] > STEPS + 4 * WALK_STALE_RUN)
        fail($sformatf("walk of slice 0 took %0d steps beside stream %0d, above %0d", steps[k], k,
                       STEPS + 4 * WALK_STALE_RUN));
      if (latency[k] > bound)
        fail($sformatf("second system acquire beside stream %0d took %0d cycles, above %0d", k,
                       latency[k], bound));
    end
    mem_set_latency(150, 400, 0);
  endtask

  // Tenant 0 holds twelve clean system lines in a set of slice 0 and tenant 1 the other four
  // ways, to which it stores 32 lines in turn. After the flip every allocation of the stores takes
  // the lowest of tenant 0's old ways, so a step at the set is stale whenever such a store commits
  // one or two slots ahead of it, and the walk restarts there. A step that finds the set unchanged
  // clears every old way there, so the set lies within a few steps of the start, where most old
  // ways are left. The tries vary the set and the weights of tenants 0 and 1, which space the
  // steps and the stores.
  localparam int SYS_HOLD_OWN = 12;
  localparam int SYS_HOLD_TRIES = 8;

  function automatic int sys_hold_try(input int k, input int field);
    int sets[SYS_HOLD_TRIES] = '{4, 8, 12, 5, 6, 0, 4, 8};
    int own[SYS_HOLD_TRIES] = '{16, 16, 16, 16, 16, 1, 8, 4};
    int other[SYS_HOLD_TRIES] = '{16, 16, 16, 16, 16, 4, 16, 16};
    case (field)
      0: return sets[k];
      1: return own[k];
      default: return other[k];
    endcase
  endfunction

  task automatic t_bound_sys_walk_hold();
    localparam int STEPS = 256;
    longint latency;
    longint steps;
    longint worst_latency;
    longint worst_steps;
    longint weight_own;
    longint weight_stream;
    longint bound;
    longint flush_cycles;
    int only;
    int rewind_worst;
    int holds;
    int tries;
    mem_set_latency(0, 0, walk_latency);
    set_sys_window(0, BOUND_REGION + 30'(32 * 256), SYS_HOLD_OWN * 256);
    maint_program(MAINT_FLUSH, SEL_TENANT, 1, '0, '0, 16);

    // +sys_hold_try=k runs one try only, and its settings can be given as plusargs
    only = -1;
    void'($value$plusargs("sys_hold_try=%d", only));
    worst_latency = 0;
    worst_steps = 0;
    rewind_worst = 0;
    holds = 0;
    tries = 0;
    for (int k = 0; k < SYS_HOLD_TRIES && holds == 0; k++) begin
      if (only >= 0 && k != only) continue;
      walk_set = 8'(sys_hold_try(k, 0));
      weight_own = sys_hold_try(k, 1);
      weight_stream = sys_hold_try(k, 2);
      void'($value$plusargs("sys_hold_set=%d", walk_set));
      void'($value$plusargs("sys_hold_weight_own=%d", weight_own));
      void'($value$plusargs("sys_hold_weight_stream=%d", weight_stream));
      set_weight(0, int'(weight_own));
      set_weight(1, int'(weight_stream));
      // tenant 1's lines of the last try leave the set, so that tenant 0 can fill it
      maint_run(40_000, flush_cycles);
      bound = (STEPS + 4 * WALK_STALE_RUN) * (weight_own + weight_stream) / weight_own +
          (weight_own + weight_stream) + 400;
      acquire_beside_stream($sformatf("stores at set %0d, try %0d (weights %0d and %0d)", walk_set, k,
                                      weight_own, weight_stream), STREAM_STORES, latency, steps,
                            SYS_HOLD_OWN);
      tries++;
      holds += sys_holds;
      if (sys_rewind_worst > rewind_worst) rewind_worst = sys_rewind_worst;
      if (latency > worst_latency) worst_latency = latency;
      if (steps > worst_steps) worst_steps = steps;
      if (steps > STEPS + 4 * WALK_STALE_RUN)
        fail($sformatf("walk of slice 0 took %0d steps beside the stores, above %0d", steps,
                       STEPS + 4 * WALK_STALE_RUN));
      if (latency > bound)
        fail($sformatf("second system acquire beside the stores took %0d cycles, above %0d", latency,
                       bound));
      // the step after the hold starts may still meet a store taken before it, the next one may not
      if (sys_rewind_worst > 6)
        fail($sformatf("%0d rewinds of one set in a row, the hold after four allows six",
                       sys_rewind_worst));
    end
    set_weight(0, 16);
    set_weight(1, 16);
    walk_set = walk_sys_set(0);
    $display("FIGURE bound_sys_walk_hold_cycles %0d", worst_latency);
    $display("FIGURE bound_sys_walk_hold_steps %0d", worst_steps);
    $display("INFO %0d tries, at most %0d rewinds of one set in a row, %0d holds", tries, rewind_worst,
             holds);
    if (holds == 0)
      fail($sformatf("at most %0d rewinds of one set in a row and no hold, so the walk never held a set",
                     rewind_worst));
    mem_set_latency(150, 400, 0);
  endtask

  // l1 request queue: sm 0's first miss waits for a credit of tenant 2 in slice 5, where sms 1 to
  // 7 fill tenant 2's channel behind its quota of four mshrs at a memory latency of 3000 cycles

  localparam int QUEUE_SLICE = 5;
  localparam int QUEUE_ROWS = 8;
  localparam int QUEUE_AHEAD = 3;

  int queue_latency = 3000;
  int queue_lead = 1000;
  int queue_window = 900;
  int queue_accepts = 0;
  int queue_answers = 0;
  bit queue_watch = 0;
  longint queue_first_accept = -1;
  longint queue_first_answer = -1;

  always @(posedge clk) begin
    if (rst_n && queue_watch) begin
      if (sm_req_valid[0] && sm_req_ready[0]) begin
        queue_accepts++;
        if (queue_first_accept < 0) queue_first_accept = cycle;
      end
      if (sm_rsp_valid[0]) queue_answers++;
    end
    if (rst_n && sm_rsp_valid[0] && sm_rsp_warp[5:0] == 6'd0 && queue_first_answer < 0)
      queue_first_answer = cycle;
  end

  function automatic int queue_other_slice(input int k);
    return (k % 7 >= QUEUE_SLICE) ? k % 7 + 1 : k % 7;
  endfunction

  task automatic t_bound_l1_queue();
    logic [32:0] shared;
    int held;
    void'($value$plusargs("queue_latency=%d", queue_latency));
    void'($value$plusargs("queue_lead=%d", queue_lead));
    void'($value$plusargs("queue_window=%d", queue_window));
    apb_write(treg(2, TREG_SHADOW_QUOTA), 32'd4);
    apply_tenants(8'h04);
    mem_set_latency(0, 0, queue_latency);
    // six misses from each of sms 1 to 7 are more than the four mshrs, twelve channel places and
    // the crossbar inputs take, and few enough to drain at four fills per memory latency
    for (int s = 1; s < 8; s++)
      for (int k = 0; k < 6; k++)
        push(s, stim.rq_load(2, k, stim.ln(QUEUE_SLICE, BOUND_REGION + 30'h10_0000 + 30'(s * 4096 + k))));
    repeat (queue_lead) @(posedge clk);

    // one warp each, so the port takes them in warp order: the blocked miss, 39 misses to other
    // slices, then one line stored, loaded and added to in turn
    shared = stim.ln(3, BOUND_REGION + 30'h10_F000);
    queue_accepts = 0;
    queue_answers = 0;
    queue_first_accept = -1;
    queue_first_answer = -1;
    queue_watch = 1;
    push(0, stim.rq_load(2, 0, stim.ln(QUEUE_SLICE, BOUND_REGION + 30'h10_E000)));
    for (int k = 1; k < 40; k++)
      push(0, stim.rq_load(2, k, stim.ln(queue_other_slice(k), BOUND_REGION + 30'h10_E000 + 30'(k)),
                           4'(1 << (k % 4))));
    push(0, stim.rq_store(2, 40, shared, '1, stim.random_line()));
    push(0, stim.rq_load(2, 41, shared));
    push(0, stim.rq_store(2, 42, shared, stim.sector_be(4'b0010), stim.random_line()));
    push(0, stim.rq_load(2, 43, shared, 4'b0011));
    push(0, stim.rq_atomic(2, 44, shared, AMO_ADD, 1, 40, 64'd5, 64'd0));
    push(0, stim.rq_load(2, 45, shared, 4'b0010));

    repeat (queue_window) @(posedge clk);
    queue_watch = 0;
    held = queue_accepts;
    $display("FIGURE bound_l1_queue_held_requests %0d", held);
    $display("INFO sm 0 port took %0d requests and answered %0d in %0d cycles from its first", held,
             queue_answers, queue_window);
    if (queue_answers != 0)
      fail($sformatf("sm 0 answered %0d requests while its first miss waited for a credit", queue_answers));
    if (held != QUEUE_ROWS + QUEUE_AHEAD)
      fail($sformatf("sm 0 took %0d requests while blocked, expected %0d queue rows and %0d ahead of them",
                     held, QUEUE_ROWS, QUEUE_AHEAD));

    wait_idle(600_000);

    // a miss that waited for a credit is answered a fill after the fill that freed the credit
    $display("INFO sm 0's first miss answered %0d cycles after it was taken",
             queue_first_answer - queue_first_accept);
    if (queue_first_answer - queue_first_accept < 2 * queue_latency)
      fail($sformatf("sm 0's first miss answered %0d cycles after it was taken, so it did not wait for a credit",
                     queue_first_answer - queue_first_accept));
    apb_write(treg(2, TREG_SHADOW_QUOTA), 32'd68);
    apply_tenants(8'h04);
    mem_set_latency(150, 400, 0);
  endtask

  // system release beside atomics of its tenant parked in slice 6

  localparam int RELEASE_SLICE = 6;
  localparam logic [29:0] RELEASE_WINDOW = BOUND_REGION + 30'h20_0000;
  localparam int RELEASE_TAIL = 1000;

  bit release_stream_on = 0;
  longint release_stream_sent = 0;
  longint release_last_atomic = 0;
  int release_next[NSM];
  int release_depth = 8;

  always @(posedge clk) begin
    if (rst_n)
      for (int s = 1; s < 8; s++)
        if (sm_rsp_valid[s]) release_last_atomic = cycle;
  end

  // Slice 6 counts the atomics of tenant 3 it takes and the write responses of the tenant's
  // system writes, which return in order on one ID. The marker of SM 0 needs the responses of
  // every write taken before it.
  localparam logic [7:0] RELEASE_WRITE_ID = 8'h83;
  localparam int RELEASE_ACK_CYCLES = 64;

  longint release_writes_taken = 0;
  longint release_writes_done = 0;
  longint release_marker_needs = 0;
  longint release_marker_behind = 0;
  longint release_marker_taken = -1;
  longint release_writes_ready = -1;
  longint release_marker_answered = -1;

  wire release_flit_valid = u_dut.g_slice[RELEASE_SLICE].u_slice.s_req_flit_valid;
  wire [`WBL_REQ_FLIT_W-1:0] release_flit = u_dut.g_slice[RELEASE_SLICE].u_slice.s_req_flit;
  wire release_b_valid = u_dut.g_slice[RELEASE_SLICE].u_slice.m_axi_bvalid &&
      u_dut.g_slice[RELEASE_SLICE].u_slice.m_axi_bready;
  wire [7:0] release_b_id = 8'(u_dut.g_slice[RELEASE_SLICE].u_slice.m_axi_bid);
  wire release_answer_valid = u_dut.g_slice[RELEASE_SLICE].u_slice.m_egress_flit_valid;
  wire [`WBL_RSP_FLIT_W-1:0] release_answer = u_dut.g_slice[RELEASE_SLICE].u_slice.m_egress_flit;

  always @(posedge clk) begin
    if (rst_n) begin
      automatic logic [2:0] op = release_flit[`WBL_RQ_OP_MSB:`WBL_RQ_OP_LSB];
      automatic logic last = !release_flit[`WBL_RQ_TWO] || release_flit[`WBL_RQ_HALF];
      automatic bit mine = release_flit[`WBL_RQ_TENANT_MSB:`WBL_RQ_TENANT_LSB] == 3'd3;
      automatic longint done = release_writes_done + longint'(release_b_valid && release_b_id == RELEASE_WRITE_ID);
      if (release_flit_valid && last && mine && op == `WBL_OP_ATOMIC) release_writes_taken <= release_writes_taken + 1;
      if (release_flit_valid && last && mine && op == `WBL_OP_MARKER &&
          release_flit[`WBL_RQ_SRC_MSB:`WBL_RQ_SRC_LSB] == 4'd0 &&
          release_flit[`WBL_RQ_SEM_MSB:`WBL_RQ_SEM_LSB] == SEM_RELEASE &&
          release_flit[`WBL_RQ_SCOPE_MSB:`WBL_RQ_SCOPE_LSB] == SCOPE_SYS) begin
        release_marker_needs <= release_writes_taken;
        release_marker_behind <= release_writes_taken - release_writes_done;
        release_marker_taken <= cycle;
        release_writes_ready <= -1;
        release_marker_answered <= -1;
      end else if (release_marker_taken >= 0) begin
        if (release_writes_ready < 0 && done >= release_marker_needs)
          release_writes_ready <= cycle;
        if (release_marker_answered < 0 && release_answer_valid &&
            release_answer[`WBL_RS_DST_MSB:`WBL_RS_DST_LSB] == 4'd0)
          release_marker_answered <= cycle;
      end
      release_writes_done <= done;
    end
  end

  // sms 1 to 7 of tenant 3 add to new system lines of the slice, so each atomic misses and parks
  task automatic release_stream_start();
    release_stream_on = 1;
    fork
      begin
        while (release_stream_on) begin
          for (int s = 1; s < 8; s++) begin
            while (agents[s].queued < release_depth) begin
              automatic logic [32:0] l =
                  stim.ln(RELEASE_SLICE, RELEASE_WINDOW + 30'(s * 4096 + release_next[s]));
              push(s, stim.rq_atomic(3, release_next[s] % 48, l, AMO_ADD, 0, 4 * (release_next[s] % 32),
                                     64'(release_next[s] + 1), 64'd0));
              release_next[s]++;
              release_stream_sent++;
            end
          end
          @(posedge clk);
        end
      end
    join_none
  endtask

  task automatic release_stream_stop();
    release_stream_on = 0;
    @(posedge clk);
    for (int s = 1; s < 8; s++) drop_queued(s);
  endtask

  task automatic t_bound_sys_release_atomics();
    int durations[2] = '{3000, 9000};
    wbl_rsp_t rsp;
    longint offered;
    longint answered;
    longint stopped;
    longint quiet;
    void'($value$plusargs("release_short=%d", durations[0]));
    void'($value$plusargs("release_long=%d", durations[1]));
    void'($value$plusargs("release_depth=%d", release_depth));
    foreach (release_next[s]) release_next[s] = 0;
    set_sys_window(3, RELEASE_WINDOW, 'h1_0000);
    timed_req(0, stim.rq_fence(3, 0, SEM_RELEASE, SCOPE_SYS), rsp, offered, answered);
    expect_okay(rsp, "system release alone");
    release_check_slice("alone");
    quiet = answered - offered;
    $display("FIGURE bound_sys_release_quiet_cycles %0d", quiet);

    foreach (durations[d]) begin
      bit done;
      longint atomics_before;
      release_stream_sent = 0;
      release_stream_start();
      repeat (500) @(posedge clk);
      done = 0;
      stopped = -1;
      atomics_before = 0;
      for (int s = 1; s < 8; s++) atomics_before += agents[s].answered;
      fork
        begin
          timed_req(0, stim.rq_fence(3, 0, SEM_RELEASE, SCOPE_SYS), rsp, offered, answered);
          for (int s = 1; s < 8; s++) atomics_before -= agents[s].answered;
          done = 1;
        end
        begin
          repeat (durations[d]) begin
            if (done) break;
            @(posedge clk);
          end
          release_stream_stop();
          stopped = cycle;
        end
      join
      wait_idle();
      expect_okay(rsp, "system release beside parked atomics");
      $display("FIGURE bound_sys_release_parked_atomics_%0d_cycles %0d", durations[d], answered - offered);
      if (stopped >= 0 && stopped <= answered)
        $display("INFO release answered %0d cycles after the stream stopped", answered - stopped);
      else
        $display("INFO release answered while the stream ran, %0d atomics answered during its wait",
                 -atomics_before);
      if (answered > release_last_atomic + RELEASE_TAIL)
        fail($sformatf("release answered %0d cycles after the last parked atomic, above %0d",
                       answered - release_last_atomic, RELEASE_TAIL));
      release_check_slice($sformatf("parked_atomics_%0d", durations[d]));
    end
  endtask

  // the marker is answered after the writes taken before it, and at most 64 cycles after them
  task automatic release_check_slice(input string name);
    longint from;
    if (release_marker_taken < 0 || release_writes_ready < 0 || release_marker_answered < 0) begin
      fail($sformatf("release %s: marker in slice %0d not seen, taken %0d, writes ready %0d, answered %0d",
                     name, RELEASE_SLICE, release_marker_taken, release_writes_ready,
                     release_marker_answered));
      return;
    end
    from = (release_writes_ready > release_marker_taken) ? release_writes_ready : release_marker_taken;
    $display("INFO release %s: %0d atomic writes ahead of the marker without a response, the last %0d cycles after it arrived",
             name, release_marker_behind, release_writes_ready - release_marker_taken);
    $display("FIGURE bound_sys_release_%s_answer_cycles %0d", name, release_marker_answered - from);
    if (release_marker_answered < release_writes_ready)
      fail($sformatf("release %s: marker answered %0d cycles before the write responses of the writes ahead of it",
                     name, release_writes_ready - release_marker_answered));
    else if (release_marker_answered - from > RELEASE_ACK_CYCLES)
      fail($sformatf("release %s: marker answered %0d cycles after its writes ahead were done, above %0d",
                     name, release_marker_answered - from, RELEASE_ACK_CYCLES));
  endtask

  // host probes of tenant 0's lines in slice 2 while tenants 1 to 7 load other lines there

  localparam int PROBE_SLICE = 2;
  localparam logic [29:0] PROBE_LINES = BOUND_REGION + 30'h30_0000;

  function automatic logic [32:0] probe_target(input int phase, input int k);
    return stim.ln(PROBE_SLICE, PROBE_LINES + 30'(phase * 64 + k));
  endfunction

  // four dirty, four clean and four absent lines, probed one after another
  task automatic probe_phase(input string name, input int phase);
    string kinds[3] = '{"dirty", "clean", "absent"};
    longint kind_worst[3];
    longint worst;
    longint sum;
    longint taken;
    longint latency;
    for (int k = 0; k < 4; k++) begin
      push(0, stim.rq_store(0, k, probe_target(phase, k), '1, stim.random_line()));
      push(1, stim.rq_load(0, k, probe_target(phase, 4 + k)));
    end
    wait_sm(0);
    wait_sm(1);
    if (phase > 0) aggressors_start(2, 1, PROBE_SLICE, BOUND_REGION + 30'h38_0000, phase == 2);
    repeat (1000) @(posedge clk);
    worst = 0;
    sum = 0;
    foreach (kind_worst[i]) kind_worst[i] = 0;
    for (int k = 0; k < 12; k++) begin
      automatic logic [7:0] id = 8'(16 * phase + k);
      probe_send(id, probe_target(phase, k), 1);
      taken = cycle;
      probe_expect(id, ST_OKAY, 40_000);
      latency = probe_answered_at[id] - taken;
      sum += latency;
      if (latency > worst) worst = latency;
      if (latency > kind_worst[k / 4]) kind_worst[k / 4] = latency;
    end
    if (phase > 0) begin
      aggressors_stop();
      for (int s = 2; s < NSM; s++) drop_queued(s);
    end
    wait_idle();
    $display("FIGURE bound_probe_%s_worst_cycles %0d", name, worst);
    $display("FIGURE bound_probe_%s_mean_cycles %0d", name, sum / 12);
    foreach (kinds[i]) $display("INFO %s: worst probe of a %s line %0d cycles", name, kinds[i], kind_worst[i]);
  endtask

  task automatic t_bound_probe_loaded();
    probe_phase("quiet", 0);
    probe_phase("hit_load", 1);
    probe_phase("miss_load", 2);
  endtask

  task automatic bound_test(input string name, output bit found);
    found = 1;
    case (name)
      "bound_maint_walk": t_bound_maint_walk();
      "bound_sys_walk": t_bound_sys_walk();
      "bound_sys_walk_hold": t_bound_sys_walk_hold();
      "bound_l1_queue": t_bound_l1_queue();
      "bound_sys_release_atomics": t_bound_sys_release_atomics();
      "bound_probe_loaded": t_bound_probe_loaded();
      default: found = 0;
    endcase
  endtask
