  // cases driven and judged at the ports only

  localparam logic [29:0] PC_REGION = REGION + 30'h70_0000;

  // a mismatching store of tenant 2 in flight across a CHECK_MODE write

  localparam int PC_MODE_SLICE = 5;
  localparam int PC_MODE_TENANT = 2;
  // extra read latency of the line's fill, so the store waits at the slice
  localparam int PC_FILL_HOLD = 50;
  localparam int PC_OFFSETS = 14;
  localparam int PC_TRIALS = 2 * (PC_OFFSETS + 2);
  localparam logic [3:0] PC_LINE_TAG = 4'h3;
  localparam logic [3:0] PC_STORE_TAG = 4'h9;

  bit pc_mode_armed = 0;
  bit pc_store_watch = 0;
  longint pc_mode_done = -1;
  longint pc_store_answer = -1;

  function automatic bit pc_mode_write_now();
    return apb_psel && apb_penable && apb_pready && apb_pwrite &&
        apb_paddr == treg(PC_MODE_TENANT, TREG_CHECK_MODE);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (pc_mode_armed && pc_mode_write_now()) pc_mode_done = cycle;
      if (pc_store_watch && sm_rsp_valid[2] && sm_rsp_warp[6*2+:6] == 6'd1) pc_store_answer = cycle;
    end
  end

  // A store in flight when the mode write completes may see either mode. The reference model
  // takes the mode at the SM port, so it is told the mode that the answer shows, half a cycle
  // before the scoreboard takes the answer. The line's bytes must then agree with that answer.
  always @(negedge clk) begin
    if (rst_n && pc_store_watch && sm_rsp_valid[2] && sm_rsp_warp[6*2+:6] == 6'd1 &&
        (pc_mode_done >= 0 || (pc_mode_armed && pc_mode_write_now()))) begin
      automatic int id = int'(sm_rsp_id[8*2+:8]);
      foreach (handles[2][id][k]) begin
        automatic int handle = handles[2][id][k];
        if (model.txns.exists(handle) && model.txns[handle].req.warp == 6'd1) begin
          if (sm_rsp_status[2*2+:2] == ST_OKAY) model.txns[handle].mode = MODE_ASYNC;
          if (sm_rsp_status[2*2+:2] == ST_TAG_FAULT) model.txns[handle].mode = MODE_SYNC;
        end
      end
    end
  end

  function automatic string pc_mode_name(input logic [1:0] mode);
    return (mode == MODE_SYNC) ? "SYNC" : (mode == MODE_ASYNC) ? "ASYNC" : "OFF";
  endfunction

  function automatic logic [127:0] pc_store_be();
    logic [127:0] be;
    be = '0;
    for (int b = 36; b < 44; b++) be[b] = 1'b1;
    return be;
  endfunction

  // bytes of the store in data: 1 when they are the store's, 0 when they are the old ones, -1
  // when they are neither
  function automatic int pc_bytes_of(input logic [1023:0] data, input logic [1023:0] stored,
                                     input logic [1023:0] old);
    bit is_new;
    bit is_old;
    logic [127:0] be;
    be = pc_store_be();
    is_new = 1;
    is_old = 1;
    for (int b = 0; b < 128; b++) begin
      if (!be[b]) continue;
      if (data[8*b+:8] !== stored[8*b+:8]) is_new = 0;
      if (data[8*b+:8] !== old[8*b+:8]) is_old = 0;
    end
    return is_new ? 1 : is_old ? 0 : -1;
  endfunction

  logic [32:0] pc_trial_line[PC_TRIALS];
  logic [1023:0] pc_trial_data[PC_TRIALS];
  logic [1023:0] pc_trial_old[PC_TRIALS];
  logic [1:0] pc_trial_status[PC_TRIALS];
  string pc_trial_name[PC_TRIALS];
  int pc_bad_trials = 0;
  int pc_timed_trials = 0;

  // one trial: the store waits for the fill of the acquire's miss, and the mode write, when
  // lead >= 0, is started to complete lead cycles before the answer expected from answer_at;
  // skew takes up the error of the previous trial's timing
  task automatic pc_mode_trial(input int n, input logic [1:0] mode_from, input logic [1:0] mode_to,
                               input int lead, inout longint answer_at, inout longint skew);
    logic [32:0] line;
    logic [1023:0] old;
    logic [1023:0] stored;
    logic [31:0] info;
    logic [31:0] level;
    logic [31:0] addr_lo;
    logic [1:0] status;
    logic [1:0] status_before;
    wbl_rsp_t rsp;
    wbl_rsp_t load_rsp;
    longint start;
    longint called;
    longint apb_cycles;
    longint offset;
    int seen;
    bit bad;
    string what;

    line = stim.ln(PC_MODE_SLICE, PC_REGION + 30'(32 * n));
    pc_mode_armed = 1;
    pc_mode_done = -1;
    called = cycle;
    set_check_mode(PC_MODE_TENANT, mode_from);
    @(posedge clk);
    apb_cycles = pc_mode_done - called - 1;
    pc_mode_armed = 0;
    pc_mode_done = -1;
    do_req(0, stim.rq_tag_store(PC_MODE_TENANT, 0, line, 4'hf, PC_LINE_TAG), rsp);
    expect_okay(rsp, "tag store of the line");
    wait_idle();

    old = model.expected_data(line);
    stored = stim.random_line();
    mem_set_slow(PC_MODE_SLICE, data_addr_of(line), data_addr_of(line) + 37'd127, PC_FILL_HOLD);
    pc_store_answer = -1;
    pc_store_watch = 1;
    drop_warp(1, 0);
    drop_warp(2, 1);
    start = cycle;
    push(1, stim.rq_load(PC_MODE_TENANT, 0, line, 4'hf, SEM_ACQUIRE, SCOPE_GPU, PC_LINE_TAG));
    repeat (40) @(posedge clk);
    push(2, stim.rq_store(PC_MODE_TENANT, 1, line, pc_store_be(), stored, PC_STORE_TAG));
    if (lead >= 0) begin
      while (cycle < start + answer_at - longint'(lead) - apb_cycles - skew && pc_store_answer < 0)
        @(posedge clk);
      pc_mode_armed = 1;
      apb_write(treg(PC_MODE_TENANT, TREG_CHECK_MODE), 32'(mode_to));
      model.set_check_mode(PC_MODE_TENANT, mode_to);
    end
    take_rsp(2, 1, rsp);
    take_rsp(1, 0, load_rsp);
    @(posedge clk);
    pc_store_watch = 0;
    pc_mode_armed = 0;
    mem_set_slow(PC_MODE_SLICE, '1, '0, 0);
    status = rsp.status;
    answer_at = pc_store_answer - start;
    offset = (lead >= 0) ? pc_store_answer - pc_mode_done : -1;
    if (lead >= 0) skew += longint'(lead) - offset;
    what = (lead >= 0) ?
        $sformatf("trial %0d (%s to %s, write done %0d cycles before the answer)", n,
                  pc_mode_name(mode_from), pc_mode_name(mode_to), offset) :
        $sformatf("trial %0d (%s, no mode write)", n, pc_mode_name(mode_from));
    $display("INFO %s: store answered %0d cycles after the acquire was sent, status %0d", what,
             answer_at, status);
    bad = 0;

    if (answer_at < PC_FILL_HOLD) begin
      fail($sformatf("%s: the store was answered before the held fill, so it did not wait at the slice",
                     what));
      bad = 1;
    end
    if (load_rsp.status != ST_OKAY) begin
      fail($sformatf("%s: acquire load of sm 1 answered %0d", what, load_rsp.status));
      bad = 1;
    end

    // a write done after the answer cannot have been seen
    status_before = (mode_from == MODE_SYNC) ? ST_TAG_FAULT : ST_OKAY;
    if (status != ST_OKAY && status != ST_TAG_FAULT) begin
      fail($sformatf("%s: store answered %0d", what, status));
      bad = 1;
    end else if ((lead < 0 || offset < 0) && status != status_before) begin
      fail($sformatf("%s: store answered %0d, expected %0d from the mode it met", what, status,
                     status_before));
      bad = 1;
    end

    // the line as a GPU-scope acquire load of another sm sees it
    do_req(3, stim.rq_load(PC_MODE_TENANT, 0, line, 4'b0010, SEM_ACQUIRE, SCOPE_GPU, PC_LINE_TAG), rsp);
    expect_okay(rsp, $sformatf("%s: acquire load of sm 3", what));
    seen = pc_bytes_of(rsp.data, stored, old);
    if (rsp.status == ST_OKAY) begin
      if (seen < 0) begin
        fail($sformatf("%s: acquire load of sm 3 sees neither the store's bytes nor the old ones", what));
        bad = 1;
      end else if (status == ST_OKAY && seen == 0) begin
        fail($sformatf("%s: store answered OKAY and its bytes are not in the line (acquire load of sm 3)",
                       what));
        bad = 1;
      end else if (status == ST_TAG_FAULT && seen == 1) begin
        fail($sformatf("%s: store answered TAG_FAULT and its bytes are in the line (acquire load of sm 3)",
                       what));
        bad = 1;
      end
    end

    // one fault record, ASYNC set exactly when the store was performed
    repeat (40) @(posedge clk);
    apb_read(treg(PC_MODE_TENANT, TREG_FQ_STATUS), level);
    apb_read(treg(PC_MODE_TENANT, TREG_FQ_HEAD_ADDR_LO), addr_lo);
    apb_read(treg(PC_MODE_TENANT, TREG_FQ_HEAD_INFO), info);
    if (level[5:0] != 6'd1) begin
      fail($sformatf("%s: %0d fault records, expected the store's one", what, level[5:0]));
      bad = 1;
    end
    if (level[5:0] != 6'd0) begin
      if (!info[7] || info[3:0] != 4'd2 || info[13:8] != 6'd1 || info[30:28] != OP_STORE ||
          info[23:20] != PC_STORE_TAG || info[27:24] != PC_LINE_TAG ||
          info[17:16] != SCOPE_CTA || addr_lo != {line[24:0], 2'd1, 5'b0}) begin
        fail($sformatf("%s: fault record 0x%h at 0x%h, expected sm 2 warp 1 op %0d ptag %h atag %h at 0x%h",
                       what, info, addr_lo, OP_STORE, PC_STORE_TAG, PC_LINE_TAG,
                       {line[24:0], 2'd1, 5'b0}));
        bad = 1;
      end
      if (info[31] != (status == ST_OKAY)) begin
        fail($sformatf("%s: fault record ASYNC %0d for a store answered %0d", what, info[31], status));
        bad = 1;
      end
      if (rsp.status == ST_OKAY && seen >= 0 && info[31] != seen[0]) begin
        fail($sformatf("%s: fault record ASYNC %0d, the store's bytes %s", what, info[31],
                       seen[0] ? "are in the line" : "are not in the line"));
        bad = 1;
      end
    end
    for (int k = 0; k < level[5:0]; k++) apb_write(treg(PC_MODE_TENANT, TREG_FQ_POP), 32'h0);

    pc_trial_line[n] = line;
    pc_trial_data[n] = stored;
    pc_trial_old[n] = old;
    pc_trial_status[n] = status;
    pc_trial_name[n] = what;
    if (bad) pc_bad_trials++;
    if (lead >= 0 && offset >= 0 && offset < PC_OFFSETS) pc_timed_trials++;
    wait_idle();
  endtask

  task automatic t_check_mode_switch_store();
    longint answer_at;
    longint skew;
    longint cycles;
    logic [32:0] first;
    logic [32:0] last;
    int n;
    // every failing trial also gives a model error, so the run is let go on to the memory check
    max_model_errors = 4 * PC_TRIALS;
    mem_set_latency(20, 20, 20);
    n = 0;
    for (int direction = 0; direction < 2; direction++) begin
      automatic logic [1:0] mode_from = direction ? MODE_ASYNC : MODE_SYNC;
      automatic logic [1:0] mode_to = direction ? MODE_SYNC : MODE_ASYNC;
      answer_at = 0;
      skew = 0;
      pc_mode_trial(n, mode_from, mode_to, -1, answer_at, skew);
      n++;
      for (int lead = -1; lead < PC_OFFSETS; lead++) begin
        pc_mode_trial(n, mode_from, mode_to, (lead < 0) ? PC_OFFSETS / 2 : lead, answer_at, skew);
        n++;
      end
    end

    // memory after a flush of the trial lines
    first = pc_trial_line[0];
    last = pc_trial_line[0];
    for (int k = 1; k < n; k++) begin
      if (pc_trial_line[k] < first) first = pc_trial_line[k];
      if (pc_trial_line[k] > last) last = pc_trial_line[k];
    end
    maint_program(MAINT_FLUSH, SEL_RANGE, 0, first, last, 16);
    maint_run(4000, cycles);
    wait_idle();
    for (int k = 0; k < n; k++) begin
      automatic int in_memory = pc_bytes_of(mem_line(pc_trial_line[k]), pc_trial_data[k], pc_trial_old[k]);
      if (in_memory < 0)
        fail($sformatf("%s: memory after a flush holds neither the store's bytes nor the old ones",
                       pc_trial_name[k]));
      else if (pc_trial_status[k] == ST_OKAY && in_memory == 0)
        fail($sformatf("%s: store answered OKAY and memory after a flush holds the old bytes",
                       pc_trial_name[k]));
      else if (pc_trial_status[k] == ST_TAG_FAULT && in_memory == 1)
        fail($sformatf("%s: store answered TAG_FAULT and memory after a flush holds its bytes",
                       pc_trial_name[k]));
      expect_in_memory(pc_trial_line[k], pc_trial_name[k]);
    end
    $display("INFO check_mode_switch_store: %0d of %0d trials with answer, line and record apart, %0d with the write done 0 to %0d cycles before the answer",
             pc_bad_trials, n, pc_timed_trials, PC_OFFSETS - 1);
    if (pc_timed_trials < PC_OFFSETS)
      fail($sformatf("setup: only %0d of %0d mode writes done 0 to %0d cycles before the store's answer",
                     pc_timed_trials, 2 * (PC_OFFSETS + 1), PC_OFFSETS - 1));
    set_check_mode(PC_MODE_TENANT, MODE_OFF);
  endtask

  // tag stores to more tag lines of one slice than its tag cache holds

  localparam int PC_TAG_SLICE = 0;

  // reads take 20 to 60 cycles and write responses 150 to 400: the draw of the read latency plus
  // a write delay drawn again in every cycle
  bit pc_write_spread_on = 0;

  task automatic pc_memory_spread();
    mem_set_latency(20, 60, 0);
    pc_write_spread_on = 1;
    fork
      while (pc_write_spread_on) begin
        for (int c = 0; c < NSLICE; c++) mem_write_delay[c] = 130 + stim.urand(211);
        ->mem_extra_apply;
        @(posedge clk);
      end
    join_none
  endtask

  task automatic pc_memory_spread_stop();
    pc_write_spread_on = 0;
    @(posedge clk);
    mem_set_write_delay(0);
  endtask

  // tenant t stores tags of local lines (t + 1) * 2^24 + 32 k + r from sms 5t to 5t + 4, each
  // store to a tag line of its own, and with acquires a GPU acquire load follows every third;
  // with one warp an acquire holds its sm's later stores until it is answered
  task automatic pc_tag_stores(input int tenants, input int per_tenant, input bit acquires,
                               input int warps, input string name);
    longint start;
    longint answered;
    longint tag_reads;
    longint writes;
    int count;
    tag_reads = axi_rd_tag_bursts[PC_TAG_SLICE];
    writes = axi_wr_bursts[PC_TAG_SLICE];
    answered = sb_responses;
    count = 0;
    start = cycle;
    for (int t = 0; t < tenants; t++) begin
      for (int k = 0; k < per_tenant; k++) begin
        automatic int s = 5 * t + k % 5;
        automatic int w = (k / 5) % warps;
        automatic logic [29:0] local_line = 30'((t + 1) * 'h100_0000 + 32 * k + stim.urand(32));
        automatic logic [32:0] line = stim.ln(PC_TAG_SLICE, local_line);
        push(s, stim.rq_tag_store(t, w, line, 4'hf, 4'(stim.urand(16))));
        count++;
        if (acquires && k % 3 == 2) begin
          push(s, stim.rq_load(t, w, line, 4'hf, SEM_ACQUIRE, SCOPE_GPU));
          count++;
        end
      end
    end
    wait_idle();
    $display("INFO %s: %0d requests answered in %0d cycles, %0d responses, %0d tag-line reads and %0d writes in slice %0d",
             name, count, cycle - start, sb_responses - answered,
             axi_rd_tag_bursts[PC_TAG_SLICE] - tag_reads, axi_wr_bursts[PC_TAG_SLICE] - writes,
             PC_TAG_SLICE);
    if (sb_responses - answered != longint'(count))
      fail($sformatf("%s: %0d responses to %0d requests", name, sb_responses - answered, count));
  endtask

  // A stall shows within a few write round trips, so the hang watchdog is cut to 5,000 cycles
  // to keep a failing run short.
  localparam longint PC_STALL_CYCLES = 5_000;

  task automatic t_tag_store_victim_stream();
    stall_cycles = PC_STALL_CYCLES;
    pc_memory_spread();
    pc_tag_stores(1, 200, 0, NUM_WARP, "one tenant");
    reset_block(10, 0);
    pc_tag_stores(3, 72, 1, NUM_WARP, "three tenants");
    pc_memory_spread_stop();
  endtask

  // the design's bound checker on tag-line reads over clean ways watches both rounds: one warp
  // per sm, then a warp per store
  task automatic t_tag_clean_fetch_bound();
    stall_cycles = PC_STALL_CYCLES;
    pc_memory_spread();
    pc_tag_stores(3, 72, 1, 1, "three tenants, one warp per sm");
    reset_block(10, 0);
    pc_tag_stores(3, 72, 1, NUM_WARP, "three tenants, a warp per store");
    pc_memory_spread_stop();
  endtask

  // a malformed request of another tenant while the sm has a miss outstanding

  localparam int PC_MALFORMED_SM = 3;
  // answered by the l1 alone, so no drain: six cycles of an l1 hit plus room for the port
  localparam int PC_MALFORMED_BOUND = 16;
  localparam int PC_MISS_HOLD = 500;

  task automatic t_malformed_other_tenant();
    logic [32:0] hit_line;
    logic [32:0] miss_line;
    logic [31:0] hits_before;
    logic [31:0] misses_before;
    logic [31:0] value;
    wbl_req_t bad_store;
    wbl_rsp_t rsp;
    longint offered;
    longint answered;
    longint miss_start;
    longint hit_before;
    int s;
    s = PC_MALFORMED_SM;
    mem_set_latency(20, 60, 0);
    hit_line = stim.ln(2, PC_REGION + 30'h8_0001);
    miss_line = stim.ln(4, PC_REGION + 30'h8_0002);

    do_req(s, stim.rq_load(1, 0, hit_line), rsp);
    repeat (20) @(posedge clk);
    do_req(s, stim.rq_load(1, 0, hit_line), rsp);
    hit_before = agents[s].last_latency;
    $display("INFO l1 hit of tenant 1 before: %0d cycles", hit_before);
    if (hit_before > 6) fail($sformatf("setup: l1 hit of tenant 1 took %0d cycles, above 6", hit_before));

    // the miss of tenant 1 waits for its held read
    mem_set_slow(4, data_addr_of(miss_line), data_addr_of(miss_line) + 37'd127, PC_MISS_HOLD);
    drop_warp(s, 1);
    miss_start = cycle;
    push(s, stim.rq_load(1, 1, miss_line));
    while (agents[s].outstanding == 0) @(posedge clk);
    repeat (30) @(posedge clk);

    // a store of tenant 5 with no byte enabled
    bad_store = stim.rq_store(5, 2, hit_line, '0, stim.random_line());
    bad_store.sectors = 4'b0001;
    drop_warp(s, 2);
    push(s, bad_store, 1);
    do @(posedge clk); while (!sm_req_valid[s]);
    offered = cycle;
    take_rsp(s, 2, rsp, 5000);
    answered = cycle;
    $display("INFO malformed store of tenant 5 answered %0d cycles after it was offered, status %0d",
             answered - offered, rsp.status);
    if (rsp.status != ST_REQ_ERROR) fail($sformatf("malformed store of tenant 5 answered %0d", rsp.status));
    if (answered - offered > PC_MALFORMED_BOUND)
      fail($sformatf("malformed store of tenant 5 answered %0d cycles after it was offered, bound %0d (load of tenant 1 outstanding)",
                     answered - offered, PC_MALFORMED_BOUND));

    // the l1, its tenant and its miss are untouched
    repeat (10) @(posedge clk);
    apb_read(treg(1, TREG_HIT_LO), hits_before);
    apb_read(treg(1, TREG_MISS_LO), misses_before);
    do_req(s, stim.rq_load(1, 3, hit_line), rsp);
    expect_okay(rsp, "load of tenant 1 after the malformed store");
    $display("INFO l1 hit of tenant 1 after: %0d cycles", agents[s].last_latency);
    if (agents[s].last_latency > 6)
      fail($sformatf("load of tenant 1 that hit in %0d cycles before takes %0d after the malformed store of tenant 5",
                     hit_before, agents[s].last_latency));
    repeat (10) @(posedge clk);
    apb_read(treg(1, TREG_HIT_LO), value);
    if (value != hits_before) fail($sformatf("the hit of tenant 1 reached an l2 slice (HIT %0d to %0d)", hits_before, value));
    apb_read(treg(1, TREG_MISS_LO), value);
    if (value != misses_before) fail($sformatf("the hit of tenant 1 missed in the l2 (MISS %0d to %0d)", misses_before, value));

    take_rsp(s, 1, rsp, 5000);
    expect_okay(rsp, "held load of tenant 1");
    $display("INFO held load of tenant 1 answered %0d cycles after it was sent",
             race_rsp_cycle[s][1] - miss_start);
    if (race_rsp_cycle[s][1] - miss_start < PC_MISS_HOLD)
      fail($sformatf("setup: the held load of tenant 1 was answered after %0d cycles, before its read returned",
                     race_rsp_cycle[s][1] - miss_start));
    mem_set_slow(4, '1, '0, 0);
    expect_reg(treg(5, TREG_HIT_LO), 32'd0, "HIT_LO[5]");
    expect_reg(treg(5, TREG_MISS_LO), 32'd0, "MISS_LO[5]");
    wait_idle();
  endtask

  task automatic port_case_test(input string name, output bit found);
    found = 1;
    case (name)
      "check_mode_switch_store": t_check_mode_switch_store();
      "tag_store_victim_stream": t_tag_store_victim_stream();
      "tag_clean_fetch_bound": t_tag_clean_fetch_bound();
      "malformed_other_tenant": t_malformed_other_tenant();
      default: found = 0;
    endcase
  endtask
