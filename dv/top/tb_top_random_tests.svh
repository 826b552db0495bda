  // full random mix

  localparam logic [29:0] MIX_REGION = REGION + 30'h90_0000;
  localparam int MIX_PRIVATE = 6;
  localparam int MIX_SHARED = 8;
  localparam int MIX_SYS = 6;
  localparam int MIX_HOST_ONLY = 2;

  int mix_tenant_of[NSM];
  logic [1:0] mix_mode[NUM_TENANT];
  logic [32:0] mix_lines[$];
  int mix_owner[logic [32:0]];
  logic [3:0] mix_color[logic [32:0]];
  bit mix_write_error_on;
  int mix_probe_id;
  int mix_counts[string];
  longint mix_probe_worst;
  longint mix_probe_cycles;

  function automatic logic [32:0] mix_private_line(input int s, input int k);
    return stim.ln((s + k) % 8, MIX_REGION + 30'(s * 64 + k));
  endfunction

  function automatic logic [32:0] mix_shared_line(input int t, input int k);
    return stim.ln(k % 8, MIX_REGION + 30'h1000 + 30'(t * 64 + k));
  endfunction

  // the first MIX_SYS lines are written by the tenant, the rest only by the host
  function automatic logic [32:0] mix_sys_line(input int t, input int k);
    return stim.ln((t + k) % 8, MIX_REGION + 30'h2000 + 30'(t * 64 + k));
  endfunction

  function automatic void mix_count(input string what);
    if (mix_counts.exists(what)) mix_counts[what]++;
    else mix_counts[what] = 1;
  endfunction

  function automatic void mix_add_line(input logic [32:0] line, input int tenant);
    mix_lines.push_back(line);
    mix_owner[line] = tenant;
    mix_color[line] = 4'(stim.urand(16));
  endfunction

  function automatic bit mix_memory_idle();
    bit quiet;
    quiet = g_mem[0].u_mem.idle() && g_mem[1].u_mem.idle() && g_mem[2].u_mem.idle() &&
        g_mem[3].u_mem.idle() && g_mem[4].u_mem.idle() && g_mem[5].u_mem.idle() &&
        g_mem[6].u_mem.idle() && g_mem[7].u_mem.idle();
    return quiet;
  endfunction

  task automatic mix_quiesce();
    wait_idle();
    for (int k = 0; k < 100_000 && !mix_memory_idle(); k++) @(posedge clk);
    if (!mix_memory_idle()) fail("memory not idle 100,000 cycles after the sms");
    repeat (4) @(posedge clk);
  endtask

  // registers that a reset clears
  task automatic mix_program();
    for (int t = 0; t < NUM_TENANT; t++) begin
      set_check_mode(t, mix_mode[t]);
      set_sys_window(t, MIX_REGION + 30'h2000 + 30'(t * 64), MIX_SYS + MIX_HOST_ONLY);
    end
  endtask

  // eight tenants of two sms each, every check mode used
  task automatic mix_setup();
    int order[NSM];
    foreach (order[s]) order[s] = s;
    for (int s = NSM - 1; s > 0; s--) begin
      automatic int j = stim.urand(s + 1);
      automatic int v = order[s];
      order[s] = order[j];
      order[j] = v;
    end
    foreach (order[s]) mix_tenant_of[order[s]] = s / 2;
    begin
      automatic int offset = stim.urand(3);
      for (int t = 0; t < NUM_TENANT; t++) mix_mode[t] = 2'((t + offset) % 3);
    end
    for (int s = 0; s < NSM; s++)
      for (int k = 0; k < MIX_PRIVATE; k++) mix_add_line(mix_private_line(s, k), mix_tenant_of[s]);
    for (int t = 0; t < NUM_TENANT; t++) begin
      for (int k = 0; k < MIX_SHARED; k++) mix_add_line(mix_shared_line(t, k), t);
      for (int k = 0; k < MIX_SYS + MIX_HOST_ONLY; k++) mix_add_line(mix_sys_line(t, k), t);
    end
    for (int s = 0; s < NSM; s++)
      $display("INFO rand mix: sm %0d tenant %0d mode %0d", s, mix_tenant_of[s],
               mix_mode[mix_tenant_of[s]]);
    mix_program();

    // every line gets its colour, so most pointer tags match
    foreach (mix_lines[i]) begin
      automatic logic [32:0] line = mix_lines[i];
      automatic int t = mix_owner[line];
      automatic int s = -1;
      for (int u = 0; u < NSM; u++) begin
        for (int k = 0; k < MIX_PRIVATE; k++) if (mix_private_line(u, k) == line) s = u;
      end
      if (s < 0) for (int u = 0; u < NSM && s < 0; u++) if (mix_tenant_of[u] == t) s = u;
      push(s, stim.rq_tag_store(t, i % NUM_WARP, line, 4'hf, mix_color[line]));
    end
    mix_quiesce();
  endtask

  function automatic logic [3:0] mix_ptag(input logic [32:0] line);
    if (stim.urand(100) < 85) return mix_color[line];
    return 4'(stim.urand(16));
  endfunction

  function automatic logic [1:0] mix_scope();
    return 2'(stim.urand(3));
  endfunction

  function automatic logic [127:0] mix_partial_be();
    logic [127:0] be;
    int first;
    int count;
    be = '0;
    first = stim.urand(128);
    count = 1 + stim.urand(40);
    for (int b = first; b < first + count && b < 128; b++) be[b] = 1'b1;
    return be;
  endfunction

  // one random request of sm s
  function automatic wbl_req_t mix_request(input int s);
    int t;
    int w;
    int kind;
    int pool;
    bit host_only;
    logic [32:0] line;
    logic [3:0] sect;
    logic [1:0] sem;
    wbl_req_t r;
    t = mix_tenant_of[s];
    w = stim.urand(NUM_WARP);
    pool = stim.urand(100);
    host_only = 0;
    if (pool < 40) line = mix_private_line(s, stim.urand(MIX_PRIVATE));
    else if (pool < 75) line = mix_shared_line(t, stim.urand(MIX_SHARED));
    else begin
      automatic int k = stim.urand(MIX_SYS + MIX_HOST_ONLY);
      host_only = k >= MIX_SYS;
      line = mix_sys_line(t, k);
    end
    sect = 4'(1 + stim.urand(15));
    kind = stim.urand(100);
    if (host_only && kind >= 35 && kind < 95) kind = stim.urand(35);
    if (kind < 35) begin
      sem = (stim.urand(100) < 60) ? SEM_RELAXED : SEM_ACQUIRE;
      r = stim.rq_load(t, w, line, sect, sem, mix_scope(), mix_ptag(line));
      if (sem == SEM_ACQUIRE) mix_count("load_acquire");
      else mix_count("load");
    end else if (kind < 47) begin
      sem = (stim.urand(100) < 75) ? SEM_RELAXED : SEM_RELEASE;
      r = stim.rq_store(t, w, line, stim.sector_be(sect), stim.random_line(), mix_ptag(line), sem,
                        mix_scope());
      mix_count("store_sectors");
    end else if (kind < 59) begin
      sem = (stim.urand(100) < 75) ? SEM_RELAXED : SEM_RELEASE;
      r = stim.rq_store(t, w, line, mix_partial_be(), stim.random_line(), mix_ptag(line), sem,
                        mix_scope());
      mix_count("store_partial");
    end else if (kind < 65) begin
      automatic logic [3:0] tag = (stim.urand(100) < 90) ? mix_color[line] : 4'(stim.urand(16));
      sem = (stim.urand(100) < 75) ? SEM_RELAXED : SEM_RELEASE;
      r = stim.rq_tag_store(t, w, line, sect, tag, sem, mix_scope());
      mix_count("tag_store");
    end else if (kind < 89) begin
      automatic logic [3:0] amo = 4'(stim.urand(11));
      automatic bit wide = (amo == AMO_FADD) ? 1'b0 : 1'(stim.urand(2));
      automatic int bytes = wide ? 8 : 4;
      automatic int offset = bytes * stim.urand(128 / bytes);
      automatic logic [63:0] operand = random_operand(amo);
      automatic logic [63:0] compare = stim.next_data();
      // a compare that matches the initial contents some of the time
      if (amo == AMO_CAS && stim.urand(2) == 0) begin
        automatic logic [1023:0] initial_data = init_line_data(line);
        compare = initial_data[8*offset+:64];
      end
      sem = 2'(stim.urand(4));
      r = stim.rq_atomic(t, w, line, amo, wide, offset, operand, compare, mix_ptag(line), sem,
                         mix_scope());
      if (wide) mix_count("atomic_64");
      else mix_count("atomic_32");
    end else if (kind < 95) begin
      sem = 2'(1 + stim.urand(3));
      r = stim.rq_fence(t, w, sem, mix_scope());
      mix_count("fence");
    end else begin
      r = stim.rq_load(t, w, line, sect, SEM_ACQUIRE, SCOPE_SYS, mix_ptag(line));
      mix_count("load_acquire");
    end
    return r;
  endfunction

  task automatic mix_push(input int ops_per_sm);
    for (int s = 0; s < NSM; s++) for (int k = 0; k < ops_per_sm; k++) push(s, mix_request(s));
  endtask

  // Probes of the mix in flight, by probe ID. An entry is filled before its probe is queued and
  // cleared by the response at the port, so an answer is never missed by a waiting process.
  bit mix_probe_open[256];
  longint mix_probe_sent[256];
  logic [32:0] mix_probe_line[256];
  bit mix_probe_error_window[256];
  int mix_probes_open = 0;

  initial foreach (mix_probe_open[i]) mix_probe_open[i] = 0;

  always @(posedge clk) begin
    if (rst_n && probe_rsp_valid && probe_rsp_ready && mix_probe_open[probe_rsp_id]) begin
      automatic int id = int'(probe_rsp_id);
      automatic longint latency = cycle - mix_probe_sent[id];
      automatic bit error_window = mix_probe_error_window[id] || mix_write_error_on;
      mix_probe_open[id] = 0;
      mix_probes_open--;
      if (latency > mix_probe_worst) mix_probe_worst = latency;
      mix_probe_cycles += latency;
      if (probe_rsp_status != ST_OKAY && !(probe_rsp_status == ST_BUS_ERROR && error_window))
        fail($sformatf("probe %0d of line 0x%h answered %0d", id, mix_probe_line[id],
                       probe_rsp_status));
    end
  end

  task automatic mix_probe_send(input logic [32:0] line);
    automatic int id = mix_probe_id % 256;
    mix_probe_id++;
    if (mix_probe_open[id]) fail($sformatf("probe %0d sent again while in flight", id));
    else mix_probes_open++;
    mix_probe_open[id] = 1;
    mix_probe_sent[id] = cycle;
    mix_probe_line[id] = line;
    mix_probe_error_window[id] = mix_write_error_on;
    mix_count("probe");
    probe_send(8'(id), line, 0);
  endtask

  // every probe of the phase answered
  task automatic mix_probes_wait(input string what);
    for (int k = 0; k < 40000 && mix_probes_open > 0; k++) @(posedge clk);
    foreach (mix_probe_open[i])
      if (mix_probe_open[i])
        fail($sformatf("probe %0d of line 0x%h sent at %0d not answered %s", i, mix_probe_line[i],
                       mix_probe_sent[i], what));
  endtask

  // a reset discards the probes in flight
  function automatic void mix_probes_drop();
    foreach (mix_probe_open[i]) mix_probe_open[i] = 0;
    mix_probes_open = 0;
  endfunction

  // host probes of random lines at random gaps while the sms run, none waited for before the next
  task automatic mix_probes(input int count);
    for (int n = 0; n < count; n++) begin
      repeat (stim.urand(400)) @(posedge clk);
      mix_probe_send(mix_lines[stim.urand(mix_lines.size())]);
    end
  endtask

  // new way masks, weights and quotas for one or two tenants, applied under traffic
  task automatic mix_apply();
    logic [7:0] tenants;
    logic [15:0] mask[NUM_TENANT];
    logic [7:0] weight[NUM_TENANT];
    logic [6:0] quota[NUM_TENANT];
    tenants = 8'(1 << stim.urand(8));
    if (stim.urand(2) == 0) tenants |= 8'(1 << stim.urand(8));
    for (int t = 0; t < NUM_TENANT; t++) begin
      int q;
      if (!tenants[t]) continue;
      mask[t] = (stim.urand(8) == 0) ? 16'h0 : 16'(stim.next_data());
      weight[t] = 8'(stim.urand(40));
      q = stim.urand(80);
      quota[t] = 7'(q < 4 ? 4 : q > 68 ? 68 : q);
      apb_write(treg(t, TREG_SHADOW_WAY_MASK), 32'(mask[t]));
      apb_write(treg(t, TREG_SHADOW_WEIGHT), 32'(weight[t]));
      apb_write(treg(t, TREG_SHADOW_QUOTA), 32'(q));
      if (weight[t] == 0) weight[t] = 8'd1;
    end
    apb_write(REG_APPLY, 32'(tenants));
    for (int t = 0; t < NUM_TENANT; t++) begin
      if (!tenants[t]) continue;
      wait_apply(t, 40000);
      expect_reg(treg(t, TREG_WAY_MASK), 32'(mask[t]), "WAY_MASK after a random apply");
      expect_reg(treg(t, TREG_WEIGHT), 32'(weight[t]), "WEIGHT after a random apply");
      expect_reg(treg(t, TREG_QUOTA), 32'(quota[t]), "QUOTA after a random apply");
      mix_count("apply");
    end
    apb_write(REG_APPLY_DONE, 32'(tenants));
  endtask

  // selection of a command: every line, a tenant's lines, or the lines of a range
  task automatic mix_maint_pick(output int sel, output int tenant, output logic [32:0] base,
                                output logic [32:0] limit);
    logic [32:0] a;
    logic [32:0] b;
    sel = stim.urand(3);
    tenant = stim.urand(NUM_TENANT);
    a = mix_lines[stim.urand(mix_lines.size())];
    b = mix_lines[stim.urand(mix_lines.size())];
    base = (a < b) ? a : b;
    limit = (a < b) ? b : a;
  endtask

  // a flush changes no value, so it runs under traffic
  task automatic mix_flush();
    int sel;
    int tenant;
    logic [32:0] base;
    logic [32:0] limit;
    longint cycles;
    mix_maint_pick(sel, tenant, base, limit);
    maint_program(MAINT_FLUSH, sel, tenant, base, limit, 1 + stim.urand(32));
    maint_run(400000, cycles);
    if (sel == SEL_ALL) mix_count("flush_all");
    else if (sel == SEL_TENANT) mix_count("flush_tenant");
    else mix_count("flush_range");
  endtask

  // an invalidate drops dirty data, so it runs on a quiet block and the model takes memory as the
  // new contents of every selected line
  task automatic mix_invalidate();
    int sel;
    int tenant;
    logic [32:0] base;
    logic [32:0] limit;
    longint cycles;
    mix_maint_pick(sel, tenant, base, limit);
    mix_quiesce();
    maint_program(MAINT_INVAL, sel, tenant, base, limit, 1 + stim.urand(32));
    maint_run(400000, cycles);
    mix_quiesce();
    foreach (mix_lines[i]) begin
      automatic logic [32:0] line = mix_lines[i];
      if (maint_selected(sel, tenant, base, limit, mix_owner[line], line))
        model.maint_discard(line, mem_line(line), cycle);
    end
    if (sel == SEL_ALL) mix_count("inval_all");
    else if (sel == SEL_TENANT) mix_count("inval_tenant");
    else mix_count("inval_range");
  endtask

  // a few lines of one channel; returns the channel-local byte range
  task automatic mix_error_range(output int channel, output logic [36:0] lo, output logic [36:0] hi,
                                 output logic [32:0] hit[$]);
    logic [32:0] first;
    first = mix_lines[stim.urand(mix_lines.size())];
    channel = int'(slice_of(first));
    lo = data_addr_of(first);
    hi = lo + 37'(128 * 64 * (1 + stim.urand(4)) - 1);
    hit.delete();
    foreach (mix_lines[i])
      if (int'(slice_of(mix_lines[i])) == channel && data_addr_of(mix_lines[i]) >= lo &&
          data_addr_of(mix_lines[i]) <= hi)
        hit.push_back(mix_lines[i]);
  endtask

  // memory checked against the model on quiet lines
  task automatic mix_check_memory(input string what, input bit with_tags);
    foreach (mix_lines[i])
      model.check_memory(mix_lines[i], mem_line(mix_lines[i]), ms_memory_tags(mix_lines[i]),
                         with_tags, what);
  endtask

  // traffic of one phase, with probes and apb work beside it
  task automatic mix_phase(input int ops_per_sm, input bit probes, input bit apply, input bit flush);
    longint start;
    longint sms_done;
    longint probes_done;
    longint apply_done;
    longint flush_done;
    start = cycle;
    sms_done = -1;
    probes_done = start;
    apply_done = start;
    flush_done = start;
    mix_probe_worst = 0;
    mix_probe_cycles = 0;
    mix_push(ops_per_sm);
    fork
      begin
        if (probes) mix_probes(4 + stim.urand(8));
        probes_done = cycle;
      end
      begin
        repeat (stim.urand(2000)) @(posedge clk);
        if (apply) mix_apply();
        apply_done = cycle;
        if (flush) mix_flush();
        flush_done = cycle;
      end
      begin
        while (!all_idle()) @(posedge clk);
        sms_done = cycle;
      end
    join
    mix_probes_wait("at the end of the phase");
    wait_idle(2_000_000);
    $display("INFO rand mix: %0d cycles, sms idle at %0d, probes at %0d (%0d, worst %0d), apply at %0d, flush at %0d",
             cycle - start, sms_done - start, probes_done - start, mix_probe_cycles, mix_probe_worst,
             apply_done - start, flush_done - start);
  endtask

  task automatic t_rand_full_mix(input int ops, input int phases);
    int ops_per_phase;
    int reset_phase;
    string summary;
    mix_probe_id = 0;
    mix_write_error_on = 0;
    ops_per_phase = (ops + phases - 1) / phases;
    reset_phase = 1 + stim.urand(phases - 1);
    mix_setup();
    for (int p = 0; p < phases; p++) begin
      automatic int event_kind = stim.urand(5);
      if (stim.urand(2) == 0) mem_set_latency(150, 400, 0);
      else mem_set_latency(0, 0, 150 + stim.urand(251));
      mem_set_stall(stim.urand(25));
      $display("INFO rand mix: phase %0d at cycle %0d, event %0d%s", p, cycle, event_kind,
               p == reset_phase ? ", reset" : "");
      $fflush();

      if (p == reset_phase) begin
        // reset in the middle of traffic, with a request waiting at every sm
        mix_push(ops_per_phase);
        repeat (300 + stim.urand(3000)) @(posedge clk);
        reset_block(4 + stim.urand(8), 1);
        u_probe.flush();
        mix_probes_drop();
        mix_count("reset");

        // registers come back only after the first requests, so none of them is in flight when
        // the check mode changes
        wait_idle();
        mix_program();
        mix_phase(ops_per_phase / 2, 1, 0, 0);
        continue;
      end

      case (event_kind)
        0: begin
          automatic int channel;
          automatic logic [36:0] lo;
          automatic logic [36:0] hi;
          automatic logic [32:0] hit[$];
          mix_quiesce();
          mix_error_range(channel, lo, hi, hit);
          mem_set_read_error(channel, lo, hi);
          mix_phase(ops_per_phase, 1, 0, 0);
          mem_set_read_error(channel, '1, '0);
          mix_count("read_error_window");
        end
        1: begin
          automatic int channel;
          automatic logic [36:0] lo;
          automatic logic [36:0] hi;
          automatic logic [32:0] hit[$];
          automatic wbl_write lost[$];
          mix_quiesce();
          mix_error_range(channel, lo, hi, hit);
          foreach (hit[i]) lost.push_back(model.lost_data_open(hit[i], cycle));
          mem_set_write_error(channel, lo, hi);
          mix_write_error_on = 1;
          mix_phase(ops_per_phase, 1, 0, 1);
          mix_quiesce();
          mem_set_write_error(channel, '1, '0);
          mix_write_error_on = 0;
          foreach (lost[i]) model.lost_data_close(lost[i], cycle);
          apb_write(REG_ERR_STATUS, 32'h3);
          mix_count("write_error_window");
        end
        2: begin
          mix_phase(ops_per_phase, 1, 1, 0);
          mix_invalidate();
        end
        3: begin
          // the host writes system lines of a quiet block, then probes every line and memory
          // must hold what the model allows
          mix_quiesce();
          for (int t = 0; t < NUM_TENANT; t++) begin
            automatic int k = stim.urand(MIX_SYS + MIX_HOST_ONLY);
            automatic logic [3:0] sect = 4'(1 + stim.urand(15));
            host_write(mix_sys_line(t, k), stim.sector_be(sect), stim.random_line());
            mix_count("host_write");
          end
          mix_phase(ops_per_phase, 0, 1, 1);
          mix_quiesce();
          foreach (mix_lines[i]) mix_probe_send(mix_lines[i]);
          mix_probes_wait("after the probes of every line");
          mix_quiesce();
          mix_check_memory("after probes of every line", 0);
        end
        default: mix_phase(ops_per_phase, 1, 1, 1);
      endcase
    end

    // everything written back, then memory data and tags against the model
    mix_quiesce();
    maint_program(MAINT_FLUSH, SEL_ALL, 0, '0, '0, 16);
    begin
      longint cycles;
      maint_run(400000, cycles);
    end
    mix_quiesce();
    mix_check_memory("final memory", 1);
    summary = "";
    foreach (mix_counts[what]) summary = {summary, $sformatf(" %s %0d", what, mix_counts[what])};
    $display("INFO rand mix:%s", summary);
  endtask

  task automatic random_test(input string name, output bit found);
    int ops;
    int phases;
    ops = 200;
    phases = 10;
    void'($value$plusargs("ops=%d", ops));
    void'($value$plusargs("phases=%d", phases));
    found = 1;
    case (name)
      "rand_full_mix_a", "rand_full_mix_b", "rand_full_mix_c", "rand_full_mix_d", "long_rand_full_mix":
      t_rand_full_mix(ops, phases);
      default: begin
        // further seeds run under their own names
        if (name.len() > 14 && name.substr(0, 13) == "rand_full_mix_") t_rand_full_mix(ops, phases);
        else found = 0;
      end
    endcase
  endtask
