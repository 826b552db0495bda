  // memory side: tag write-back pool, tag-cache set isolation, flush of dirty tag lines

  // a victim miss waits at most two write round trips for its tag write-back to enter the pool, then
  // one tag read; with 400-cycle memory, 100 cycles of queueing per trip and 500 for the pipeline
  localparam int MS_MISS_BOUND = 2 * 500 + 500 + 500;
  localparam int MS_ROUNDS = 8;
  localparam logic [29:0] MS_VICTIM_BASE = REGION + 30'h30_0000;
  localparam logic [29:0] MS_AGGRESSOR_BASE = REGION + 30'h80_0000;
  localparam logic [29:0] MS_TAG_SET_BASE = REGION + 30'h40_0000;
  localparam logic [29:0] MS_TAGS_BASE = REGION + 30'h48_0000;

  // tag-line numbers 4096 apart share a tag-cache set
  localparam int MS_SET_STRIDE = 4096 * 32;

  // victim line j of round r: two per slice in one l2 set, each in a tag line of its own, and in
  // the aggressors' tag-cache set when one_set is given
  function automatic logic [32:0] ms_victim_line(input int r, input int j, input bit one_set);
    if (one_set) return stim.ln(j % 8, MS_TAG_SET_BASE + 30'(((r * 2 + j / 8) * 16) * MS_SET_STRIDE));
    return stim.ln(j % 8, MS_VICTIM_BASE + 30'(r) * 30'h10_0000 + 30'(j * 32));
  endfunction

  // aggressor request n of sm s: 1 write-around, 2 full-line store that evicts dirty lines, 3 tag
  // store to a new tag line, all in one tag-cache set per slice when one_set is given
  function automatic wbl_req_t ms_aggressor_req(input int kind, input int s, input int n,
                                                input bit one_set);
    int t;
    int w;
    logic [29:0] base;
    logic [32:0] line;
    t = s / 2;
    w = n % 48;
    base = MS_AGGRESSOR_BASE + 30'(kind) * 30'h10_0000 + 30'(s) * 30'h1_0000;
    case (kind)
      1: begin
        line = stim.ln(n % 8, base + 30'(n / 8));
        return stim.rq_store(t, w, line, 128'hFF << (8 * (n % 16)), stim.random_line());
      end
      2: begin
        line = stim.ln(n % 8, base + 30'((n / 128) * 256 + (n / 8) % 16));
        return stim.rq_store(t, w, line, '1, stim.random_line());
      end
      default: begin
        if (one_set)
          line = stim.ln(n % 8, MS_TAG_SET_BASE + 30'((((n / 8) % 200) * 16 + s) * MS_SET_STRIDE));
        else line = stim.ln(n % 8, base + 30'((n / 8) * 32));
        return stim.rq_tag_store(t, w, line, 4'(1 << (n % 4)), 4'(n % 16));
      end
    endcase
  endfunction

  // the victim (tenant 0, sms 0 and 1) owns ways 0 and 1; tenants 1 to 7 have ways 2 to 15 and a
  // quota of eight
  task automatic ms_setup();
    for (int s = 0; s < NSM; s++) iso_tenant_of[s] = s / 2;
    for (int t = 1; t < 8; t++) begin
      apb_write(treg(t, TREG_SHADOW_QUOTA), 32'd8);
      apb_write(treg(t, TREG_SHADOW_WAY_MASK), 32'hFFFC);
    end
    apb_write(treg(0, TREG_SHADOW_WAY_MASK), 32'h0003);
    apply_tenants(8'hFF);
  endtask

  // aggressors stream by kind while the victim runs rounds: its loads miss and evict its own dirty
  // lines of the round before, then it stores to the loaded lines so that the next round evicts
  // dirty lines again
  task automatic ms_victim_run(input string name, input int kind_of[8], input bit one_set);
    wbl_rsp_t rsp;
    longint worst;
    longint sum;
    longint count;
    int left;
    mem_set_latency(150, 400, 0);
    ms_setup();
    for (int j = 0; j < 16; j++)
      push(j % 2, stim.rq_store(0, j, ms_victim_line(0, j, one_set), '1, stim.random_line()));
    wait_idle();

    for (int s = 2; s < NSM; s++) begin
      set_gap(s, 0);
      for (int n = 0; n < 4000; n++) push(s, ms_aggressor_req(kind_of[s/2], s, n, one_set));
    end
    repeat (1000) @(posedge clk);

    worst = 0;
    sum = 0;
    count = 0;
    for (int r = 1; r <= MS_ROUNDS; r++) begin
      agents[0].clear_stats();
      agents[1].clear_stats();
      for (int j = 0; j < 16; j++) push(j % 2, stim.rq_load(0, j, ms_victim_line(r, j, one_set)));
      wait_sm(0, 100_000);
      wait_sm(1, 100_000);
      for (int s = 0; s < 2; s++) begin
        if (agents[s].latency_max > worst) worst = agents[s].latency_max;
        sum += agents[s].latency_sum;
        count += agents[s].answered;
      end
      for (int j = 0; j < 16; j++)
        push(j % 2, stim.rq_store(0, j + 16, ms_victim_line(r, j, one_set), '1, stim.random_line()));
      wait_sm(0, 100_000);
      wait_sm(1, 100_000);
    end

    left = 0;
    for (int s = 2; s < NSM; s++) left += agents[s].queued;
    $display("FIGURE %s_victim_miss_max_cycles %0d", name, worst);
    $display("FIGURE %s_victim_miss_mean_cycles %0d", name, count ? sum / count : 0);
    $display("INFO %s: %0d victim misses, %0d aggressor requests still queued at the end", name,
             count, left);
    if (count != 16 * MS_ROUNDS) fail($sformatf("%s: %0d victim answers, expected %0d", name, count,
                                                16 * MS_ROUNDS));
    if (left == 0) fail($sformatf("%s: the aggressors ran out before the victim finished", name));
    if (worst > MS_MISS_BOUND)
      fail($sformatf("%s: a victim miss took %0d cycles, above the bound of %0d", name, worst,
                     MS_MISS_BOUND));

    for (int s = 0; s < NSM; s++) drop_queued(s);
    wait_idle(2_000_000);
    for (int r = 0; r <= MS_ROUNDS; r++)
      for (int j = 0; j < 16; j++) push(j % 2, stim.rq_load(0, j, ms_victim_line(r, j, one_set)));
    wait_idle();
  endtask

  // seven tenants stream dirty evictions, write-arounds and tag stores that evict dirty tag lines
  task automatic t_sr5_two_writeback_entries();
    int kind_of[8];
    kind_of = '{0, 2, 2, 1, 1, 3, 3, 3};
    ms_victim_run("sr5", kind_of, 0);
  endtask

  // every aggressor sends tag stores to new tag lines of one tag-cache set in each slice, and the
  // victim misses on lines whose tag lines fall in the same set
  task automatic t_dr7_isolation_tag_set();
    int kind_of[8];
    kind_of = '{0, 3, 3, 3, 3, 3, 3, 3};
    ms_victim_run("dr7_tag_set", kind_of, 1);
  endtask

  // the tag bits of a line in the memory's tag carve-out, and whether a write of its tag line is
  // still outstanding there
  function automatic logic [15:0] ms_memory_tags(input logic [32:0] line);
    logic [36:0] a;
    logic [29:0] local_line;
    logic [511:0] beat;
    a = tag_line_addr(line);
    local_line = local_of(line);
    case (slice_of(line))
      0: beat = g_mem[0].u_mem.peek(a);
      1: beat = g_mem[1].u_mem.peek(a);
      2: beat = g_mem[2].u_mem.peek(a);
      3: beat = g_mem[3].u_mem.peek(a);
      4: beat = g_mem[4].u_mem.peek(a);
      5: beat = g_mem[5].u_mem.peek(a);
      6: beat = g_mem[6].u_mem.peek(a);
      default: beat = g_mem[7].u_mem.peek(a);
    endcase
    return beat[local_line[4:0]*16+:16];
  endfunction

  function automatic bit ms_tag_write_pending(input logic [32:0] line);
    logic [36:0] a;
    a = tag_line_addr(line);
    case (slice_of(line))
      0: return g_mem[0].u_mem.write_outstanding(a, 1);
      1: return g_mem[1].u_mem.write_outstanding(a, 1);
      2: return g_mem[2].u_mem.write_outstanding(a, 1);
      3: return g_mem[3].u_mem.write_outstanding(a, 1);
      4: return g_mem[4].u_mem.write_outstanding(a, 1);
      5: return g_mem[5].u_mem.write_outstanding(a, 1);
      6: return g_mem[6].u_mem.write_outstanding(a, 1);
      default: return g_mem[7].u_mem.write_outstanding(a, 1);
    endcase
  endfunction

  // line k of the tag test: eight tag lines per slice, three tag lines apart
  function automatic logic [32:0] ms_tags_line(input int k);
    return stim.ln(k % 8, MS_TAGS_BASE + 30'((k / 8) * 96 + k % 5));
  endfunction

  // tag stores that flip sector 0 of each line away from its memory value
  task automatic ms_store_tags(input int first, input int last);
    for (int k = first; k <= last; k++) begin
      automatic logic [3:0] tag = ms_memory_tags(ms_tags_line(k))[3:0] ^ 4'(1 + k % 15);
      push(k % 2, stim.rq_tag_store(3, k % 48, ms_tags_line(k), 4'b0001, tag));
    end
    wait_idle();
  endtask

  function automatic int ms_tags_in_memory(input int first, input int last);
    int n = 0;
    for (int k = first; k <= last; k++)
      if (ms_memory_tags(ms_tags_line(k)) === model.expected_tags(ms_tags_line(k))) n++;
    return n;
  endfunction

  // dirty tag lines reach memory with a flush by range, by tenant and of the whole cache, each
  // with its write responses in by the time the command is done, and not with an invalidate
  task automatic t_maint_flush_tags();
    logic [32:0] base;
    logic [32:0] limit;
    longint cycles;
    int pending;
    mem_set_latency(150, 400, 0);
    ms_store_tags(0, 63);
    if (ms_tags_in_memory(0, 63) != 0)
      fail($sformatf("%0d tag lines in memory before any flush", ms_tags_in_memory(0, 63)));

    // lines 16 to 39 lie in tag lines numbered base >> 8 to limit >> 8
    base = {MS_TAGS_BASE[29:5] + 25'(2 * 3), 8'h00};
    limit = {MS_TAGS_BASE[29:5] + 25'(4 * 3), 8'hFF};
    maint_program(MAINT_FLUSH, SEL_RANGE, 0, base, limit, 16);
    maint_run(200000, cycles);
    pending = 0;
    for (int k = 0; k < 64; k++) if (ms_tag_write_pending(ms_tags_line(k))) pending++;
    $display("FIGURE maint_flush_tags_range_cycles %0d", cycles);
    if (pending != 0) fail($sformatf("%0d tag-line writes outstanding at MAINT_DONE", pending));
    if (ms_tags_in_memory(16, 39) != 24)
      fail($sformatf("%0d of 24 tag lines in range in memory after the flush",
                     ms_tags_in_memory(16, 39)));
    if (ms_tags_in_memory(0, 15) + ms_tags_in_memory(40, 63) != 0)
      fail("tag lines outside the range written by the range flush");

    // an invalidate leaves tag lines alone
    maint_program(MAINT_INVAL, SEL_ALL, 0, '0, '1, 16);
    maint_run(200000, cycles);
    wait_idle();
    if (ms_tags_in_memory(0, 15) != 0) fail("tag lines written by an invalidate");

    // a flush by tenant writes every dirty tag line, the tenant's lines or not
    maint_program(MAINT_FLUSH, SEL_TENANT, 6, '0, '1, 16);
    maint_run(200000, cycles);
    $display("FIGURE maint_flush_tags_tenant_cycles %0d", cycles);
    for (int k = 0; k < 64; k++) if (ms_tag_write_pending(ms_tags_line(k))) pending++;
    if (pending != 0) fail($sformatf("%0d tag-line writes outstanding at MAINT_DONE", pending));
    if (ms_tags_in_memory(0, 63) != 64)
      fail($sformatf("%0d of 64 tag lines in memory after the flush by tenant",
                     ms_tags_in_memory(0, 63)));

    // stores after a flush make the lines dirty again, and a whole flush writes them
    ms_store_tags(0, 31);
    if (ms_tags_in_memory(0, 31) != 0) fail("new tags in memory before the whole flush");
    maint_program(MAINT_FLUSH, SEL_ALL, 0, '0, '1, 16);
    maint_run(200000, cycles);
    $display("FIGURE maint_flush_tags_all_cycles %0d", cycles);
    if (ms_tags_in_memory(0, 63) != 64)
      fail($sformatf("%0d of 64 tag lines in memory after the whole flush", ms_tags_in_memory(0, 63)));

    // the tags still read back as the model says
    for (int k = 0; k < 64; k++)
      push(k % 2, stim.rq_load(3, k % 48, ms_tags_line(k), 4'hf, SEM_ACQUIRE, SCOPE_GPU));
    wait_idle();
  endtask

  task automatic memside_test(input string name, output bit found);
    found = 1;
    case (name)
      "sr5_two_writeback_entries": t_sr5_two_writeback_entries();
      "dr7_isolation_tag_set": t_dr7_isolation_tag_set();
      "maint_flush_tags": t_maint_flush_tags();
      default: found = 0;
    endcase
  endtask
