  // tests of the design review cases
  localparam logic [29:0] REVIEW_REGION = REGION + 30'hD0_0000;

  // read beats held back, write responses, failed tag-line beats and tag-line writes per channel
  longint rv_r_held[NSLICE];
  longint rv_b_seen[NSLICE];
  longint rv_tag_errors[NSLICE];
  longint rv_tag_error_cycles[NSLICE][$];
  longint rv_tag_writes[NSLICE];
  int rv_tag_read_delay = 0;
  event rv_mem_apply;

  initial begin
    for (int c = 0; c < NSLICE; c++) begin
      rv_r_held[c] = 0;
      rv_b_seen[c] = 0;
      rv_tag_errors[c] = 0;
      rv_tag_writes[c] = 0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NSLICE; c++) begin
        if (axi_rvalid[c] && !axi_rready[c]) rv_r_held[c]++;
        if (axi_bvalid[c] && axi_bready[c]) rv_b_seen[c]++;
        if (axi_rvalid[c] && axi_rready[c] && axi_rresp[2*c+1] && axi_rid[AXI_ID_W*c+AXI_ID_W-1]) begin
          rv_tag_errors[c]++;
          rv_tag_error_cycles[c].push_back(cycle);
        end
        if (axi_awvalid[c] && axi_awready[c] && axi_awaddr[37*c+:37] < {REGION, 7'b0}) rv_tag_writes[c]++;
      end
    end
  end

  for (genvar c = 0; c < NSLICE; c++) begin : g_mem_review
    always @(rv_mem_apply) g_mem[c].u_mem.set_tag_read_delay(rv_tag_read_delay);
  end

  task automatic mem_set_tag_read_delay(input int extra);
    rv_tag_read_delay = extra;
    ->rv_mem_apply;
    @(posedge clk);
  endtask

  function automatic longint rv_answered(input int first, input int last);
    longint n;
    n = 0;
    for (int s = first; s <= last; s++) n += agents[s].answered;
    return n;
  endfunction

  // gpu acquire loads bypass the l1, so a small warm set keeps a slice busy
  bit rv_stream_on = 0;

  task automatic rv_stream_start(input int first_sm, input int last_sm, input int tenant, input int slice,
                                 input logic [29:0] base, input int lines);
    rv_stream_on = 1;
    fork
      automatic int sm0 = first_sm;
      automatic int sm1 = last_sm;
      automatic int t = tenant;
      automatic int target = slice;
      automatic logic [29:0] first_line = base;
      automatic int count = lines;
      begin
        int next[NSM];
        foreach (next[s]) next[s] = 0;
        while (rv_stream_on) begin
          for (int s = sm0; s <= sm1; s++) begin
            while (agents[s].queued < 64) begin
              automatic logic [32:0] l = stim.ln(target, first_line + 30'(s * count + next[s] % count));
              push(s, stim.rq_load(t, next[s] % 48, l, 4'hf, SEM_ACQUIRE, SCOPE_GPU));
              next[s]++;
            end
          end
          @(posedge clk);
        end
      end
    join_none
  endtask

  task automatic rv_stream_stop(input int first_sm, input int last_sm);
    rv_stream_on = 0;
    @(posedge clk);
    for (int s = first_sm; s <= last_sm; s++) drop_queued(s);
  endtask

  task automatic rv_warm(input int first_sm, input int last_sm, input int tenant, input int slice,
                         input logic [29:0] base, input int lines);
    for (int s = first_sm; s <= last_sm; s++)
      for (int k = 0; k < lines; k++) push(s, stim.rq_load(tenant, k % 48, stim.ln(slice, base + 30'(s * lines + k))));
    wait_idle();
  endtask

  // sr3: a full-line store of sm 0 among one-flit loads of fifteen sms of the same tenant, all
  // bound for slice 3
  task automatic t_sr3_two_flit_store_starve();
    wbl_rsp_t rsp;
    longint start;
    longint loads0;
    longint before_rate_x1000;
    longint during_rate_x1000;
    longint worst;
    longint lat;
    real ratio;
    rv_warm(1, 15, 1, 3, REVIEW_REGION, 16);

    // the stores' tag line is fetched first, so that no store waits for memory
    do_req(0, stim.rq_load(1, 0, stim.ln(3, REVIEW_REGION + 30'h101F)), rsp);
    rv_stream_start(1, 15, 1, 3, REVIEW_REGION, 16);
    repeat (1000) @(posedge clk);
    loads0 = rv_answered(1, 15);
    start = cycle;
    repeat (2000) @(posedge clk);
    before_rate_x1000 = (rv_answered(1, 15) - loads0) * 1000 / (cycle - start);

    worst = 0;
    loads0 = rv_answered(1, 15);
    start = cycle;
    for (int i = 0; i < 24; i++) begin
      do_req(0, stim.rq_store(1, i % 48, stim.ln(3, REVIEW_REGION + 30'h1000 + 30'(i)), '1, stim.random_line()), rsp);
      lat = agents[0].last_latency;
      if (rsp.status != ST_OKAY) fail($sformatf("store %0d: status %0d", i, rsp.status));
      if (lat > worst) worst = lat;
      if (lat > 200) fail($sformatf("store %0d acknowledged after %0d cycles, above 200", i, lat));
      repeat (20) @(posedge clk);
    end
    during_rate_x1000 = (rv_answered(1, 15) - loads0) * 1000 / (cycle - start);
    rv_stream_stop(1, 15);

    ratio = (before_rate_x1000 == 0) ? 0.0 : 100.0 * real'(during_rate_x1000) / real'(before_rate_x1000);
    $display("FIGURE sr3_store_worst_latency_cycles %0d", worst);
    $display("FIGURE sr3_load_rate_kept_pct %0.1f", ratio);
    $display("INFO sr3: loads answered per 1000 cycles %0d before the stores, %0d while they ran",
             before_rate_x1000, during_rate_x1000);
    if (before_rate_x1000 == 0) fail("no load answered before the stores");
    if (ratio < 50.0) fail($sformatf("load rate fell to %0.1f%% while the stores ran", ratio));
    wait_idle();
  endtask

  // sr6: tenant 1 on two sms with weight 48 and tenant 2 on fourteen sms with weight 16 stream
  // full-line stores to slice 5; lines stay in the l2, so memory does not limit the stream
  task automatic t_sr6_xbar_weights();
    longint start;
    longint first0;
    longint second0;
    longint first_flits;
    longint second_flits;
    real share;
    real rate;
    apb_write(treg(1, TREG_SHADOW_WEIGHT), 32'd48);
    apply_tenants(8'h02);
    expect_reg(treg(1, TREG_WEIGHT), 32'd48, "WEIGHT[1] after the apply");
    expect_reg(treg(2, TREG_WEIGHT), 32'd16, "WEIGHT[2]");
    for (int s = 0; s < NSM; s++) begin
      automatic int t = (s < 2) ? 1 : 2;
      for (int k = 0; k < 16; k++)
        push(s, stim.rq_store(t, k, stim.ln(5, REVIEW_REGION + 30'h2000 + 30'(s * 16 + k)), '1, stim.random_line()));
    end
    wait_idle();

    for (int s = 0; s < NSM; s++) begin
      automatic int t = (s < 2) ? 1 : 2;
      automatic int n = (s < 2) ? 1600 : 300;
      for (int i = 0; i < n; i++)
        push(s, stim.rq_store(t, i % 48, stim.ln(5, REVIEW_REGION + 30'h2000 + 30'(s * 16 + i % 16)), '1,
                              stim.random_line()));
    end
    repeat (1000) @(posedge clk);
    first0 = rv_answered(0, 1);
    second0 = rv_answered(2, 15);
    start = cycle;
    repeat (3000) @(posedge clk);
    first_flits = 2 * (rv_answered(0, 1) - first0);
    second_flits = 2 * (rv_answered(2, 15) - second0);
    for (int s = 0; s < NSM; s++)
      if (agents[s].queued == 0) fail($sformatf("sm %0d ran out of stores inside the window", s));
    for (int s = 0; s < NSM; s++) drop_queued(s);

    share = (first_flits + second_flits == 0) ? 0.0 :
        100.0 * real'(first_flits) / real'(first_flits + second_flits);
    rate = real'(first_flits + second_flits) / real'(cycle - start);
    $display("FIGURE sr6_weight48_flit_share_pct %0.1f", share);
    $display("FIGURE sr6_slice_input_flits_per_cycle %0.3f", rate);
    $display("INFO sr6: %0d flits of tenant 1, %0d of tenant 2 in %0d cycles", first_flits, second_flits,
             cycle - start);
    if (share < 67.5) fail($sformatf("tenant 1 received %0.1f%% of the flits, below 90%% of 75%%", share));
    wait_idle();
  endtask

  // m12: a tenant without ways and with quota 4 holds its four write-tracking entries of a slice
  // with write-arounds whose responses are delayed, then an atomic misses in that slice
  task automatic t_pm_atomic_writearound();
    wbl_rsp_t rsp;
    logic [32:0] lines[$];
    apb_write(treg(4, TREG_SHADOW_WAY_MASK), 32'h0);
    apb_write(treg(4, TREG_SHADOW_QUOTA), 32'd4);
    apply_tenants(8'h10);
    expect_reg(treg(4, TREG_WAY_MASK), 32'h0, "WAY_MASK[4] after the apply");
    expect_reg(treg(4, TREG_QUOTA), 32'd4, "QUOTA[4] after the apply");
    mem_set_write_delay(1500);
    for (int r = 0; r < 4; r++) begin
      automatic int sl = (2 + 3 * r) % NSLICE;
      automatic bit wide = r % 2;
      automatic int offset = wide ? 8 * (r + 1) : 4 * (r + 5);
      automatic logic [32:0] x = stim.ln(sl, REVIEW_REGION + 30'h3000 + 30'(r * 64 + 8));
      automatic logic [63:0] old;
      automatic logic [63:0] operand = 64'h0123_4567_89ab_cdef + 64'(r);
      automatic longint b0;
      automatic longint latency;
      b0 = rv_b_seen[sl];
      for (int k = 0; k < 4; k++) begin
        automatic logic [32:0] w = stim.ln(sl, REVIEW_REGION + 30'h3000 + 30'(r * 64 + k));
        automatic logic [127:0] be = '0;
        for (int b = 40; b < 60; b++) be[b] = 1'b1;
        push(4, stim.rq_store(4, k, w, be, stim.random_line()), 1);
        lines.push_back(w);
      end
      for (int k = 0; k < 4; k++) begin
        take_rsp(4, k, rsp);
        if (rsp.status != ST_OKAY) fail($sformatf("write-around %0d on slice %0d: status %0d", k, sl, rsp.status));
      end
      if (rv_b_seen[sl] != b0) fail("a write response came back before the atomic was sent");
      old = element_of(model.expected_data(x), offset, wide);
      do_req(4, stim.rq_atomic(4, 8, x, AMO_ADD, wide, offset, operand, 64'd0), rsp);
      latency = agents[4].last_latency;
      @(posedge clk);
      $display("INFO slice %0d: atomic answered after %0d cycles, %0d write responses before it", sl, latency,
               rv_b_seen[sl] - b0);
      if (rsp.status != ST_OKAY) fail($sformatf("atomic on slice %0d: status %0d", sl, rsp.status));
      else if (rsp.data[63:0] !== old)
        fail($sformatf("atomic on slice %0d: old value %h, expected %h", sl, rsp.data[63:0], old));
      if (rv_b_seen[sl] == b0)
        fail($sformatf("atomic on slice %0d answered before any write-tracking entry of the tenant was freed", sl));
      do_req(5, stim.rq_load(4, 0, x), rsp);
      lines.push_back(x);
    end
    wait_idle();
    repeat (2500) @(posedge clk);
    foreach (lines[i]) expect_in_memory(lines[i], "write-around or atomic of a tenant without ways");
    mem_set_write_delay(0);
  endtask

  // dr7: a tag store meets its tag line pending for another line, and the tag-line read fails;
  // then the same with the tag store fetching the tag line itself
  task automatic t_dr7_tag_store_read_error();
    for (int r = 0; r < 2; r++) begin
      automatic int sl = 1 + 4 * r;
      automatic logic [29:0] ll = REVIEW_REGION + 30'h4000 + 30'(r * 'h1000);
      automatic logic [32:0] a = stim.ln(sl, ll);
      automatic logic [32:0] b = stim.ln(sl, ll + 30'd1);
      automatic logic [32:0] d = stim.ln(sl, ll + 30'd2);
      automatic logic [36:0] tag_addr = tag_line_addr(a);
      automatic logic [15:0] old_tags;
      automatic logic [3:0] new_tag;
      automatic wbl_rsp_t rsp;
      automatic wbl_rsp_t rsp_b;
      automatic wbl_rsp_t rsp_d;
      automatic longint offered;
      automatic longint answered;
      automatic longint errors0;
      wbl_rsp_t rsp_ts;

      do_req(0, stim.rq_load(0, 0, a), rsp);

      // sixteen tag lines that differ above bit 11 share the set of a's tag line and push it out;
      // their data lines fall in other l2 sets than a
      for (int k = 0; k < 16; k++)
        push(8 + k % 8, stim.rq_load(k % 8, k, stim.ln(sl, ll + 30'((k + 1) << 17) + 30'(1 + k))));
      wait_idle();

      old_tags = model.expected_tags(a);
      new_tag = old_tags[3:0] ^ 4'h6;
      mem_set_slow(sl, tag_addr, tag_addr + 37'd63, 1200);
      mem_set_read_error(sl, tag_addr, tag_addr + 37'd63);
      errors0 = rv_tag_errors[sl];
      drop_warp(1, 0);
      push(1, stim.rq_load(0, 0, b), 1);
      repeat (100) @(posedge clk);
      fork
        timed_req(2, stim.rq_tag_store(0, 0, a, 4'b0101, new_tag), rsp_ts, offered, answered);
        begin
          drop_warp(3, 0);
          push(3, stim.rq_store(0, 0, d, stim.sector_be(4'b0010), stim.random_line()), 1);
          take_rsp(3, 0, rsp_d);
        end
      join
      take_rsp(1, 0, rsp_b);
      if (rsp_b.status != ST_BUS_ERROR)
        fail($sformatf("slice %0d: load waiting for the failed tag line answered with status %0d", sl, rsp_b.status));
      if (rsp_ts.status != ST_BUS_ERROR)
        fail($sformatf("slice %0d: tag store on the failed pending tag line answered with status %0d", sl,
                       rsp_ts.status));
      if (rv_tag_errors[sl] == errors0) fail($sformatf("slice %0d: no failed tag-line read seen", sl));
      else begin
        automatic bit failed_in_wait = 0;
        foreach (rv_tag_error_cycles[sl][i])
          if (rv_tag_error_cycles[sl][i] >= offered && rv_tag_error_cycles[sl][i] <= answered) failed_in_wait = 1;
        if (!failed_in_wait)
          fail($sformatf("slice %0d: tag store answered at %0d with no failed tag-line read since it was offered at %0d",
                         sl, answered, offered));
      end
      $display("INFO slice %0d: tag store answered %0d cycles after it was offered, store to the absent line status %0d",
               sl, answered - offered, rsp_d.status);

      // the failed fill left the tag line invalid, so a tag store alone now fetches it
      errors0 = rv_tag_errors[sl];
      timed_req(2, stim.rq_tag_store(0, 1, a, 4'b1010, new_tag ^ 4'h1), rsp_ts, offered, answered);
      if (rsp_ts.status != ST_BUS_ERROR)
        fail($sformatf("slice %0d: tag store fetching a failing tag line answered with status %0d", sl, rsp_ts.status));
      if (rv_tag_errors[sl] == errors0) fail($sformatf("slice %0d: the tag store's own fetch did not fail", sl));

      // with the error gone, a still holds its old tags, and a new tag store takes effect
      mem_set_read_error(sl, '1, '0);
      mem_set_slow(sl, '1, '0, 0);
      do_req(4, stim.rq_load(0, 0, a, 4'hf, SEM_ACQUIRE, SCOPE_GPU), rsp);
      if (rsp.status != ST_OKAY || rsp.atags !== old_tags)
        fail($sformatf("slice %0d: acquire load after the failed tag stores: status %0d atags %h, expected %h", sl,
                       rsp.status, rsp.atags, old_tags));
      do_req(5, stim.rq_load(0, 0, a), rsp);
      if (rsp.status != ST_OKAY || rsp.atags !== old_tags)
        fail($sformatf("slice %0d: load after the failed tag stores: status %0d atags %h, expected %h", sl,
                       rsp.status, rsp.atags, old_tags));
      do_req(6, stim.rq_load(0, 0, b), rsp);
      expect_okay(rsp, "load of the line whose tag line failed earlier");
      do_req(6, stim.rq_load(0, 1, d), rsp);
      expect_okay(rsp, "load of the stored line");
      do_req(2, stim.rq_tag_store(0, 2, a, 4'b0101, new_tag), rsp);
      expect_okay(rsp, "tag store after the error");
      do_req(4, stim.rq_load(0, 1, a, 4'hf, SEM_ACQUIRE, SCOPE_GPU), rsp);
      if (rsp.atags[3:0] !== new_tag || rsp.atags[11:8] !== new_tag)
        fail($sformatf("slice %0d: atags %h after the tag store of %h", sl, rsp.atags, new_tag));
    end
    wait_idle();
  endtask

  // victim tenant 0 offers 0.5 full-line loads per cycle on its warm lines, as in fig_isolation,
  // while the caller's aggressor traffic runs
  task automatic rv_victim_window(input string name, output real share, output longint p99, output longint misses);
    longint start;
    longint bytes;
    longint misses0;
    logic [31:0] value;
    int turn;
    int victim_sms;
    victim_sms = 0;
    for (int s = 0; s < NSM; s++) if (iso_tenant_of[s] == 0) victim_sms++;
    turn = 0;
    start = cycle;
    while (cycle - start < ISO_LEAD) begin
      @(negedge clk);
      iso_arrive(cycle, turn, victim_sms);
    end
    apb_read(treg(0, TREG_MISS_LO), value);
    misses0 = longint'(value);
    for (int s = 0; s < NSM; s++) begin
      if (iso_tenant_of[s] != 0) continue;
      agents[s].clear_stats();
      agents[s].window_min_latency = 8;
      agents[s].window_on = 1;
      iso_seen[s] = 0;
    end
    iso_latency.delete();
    start = cycle;
    while (cycle - start < ISO_WINDOW) begin
      @(negedge clk);
      iso_arrive(cycle, turn, victim_sms);
      for (int s = 0; s < NSM; s++) begin
        if (iso_tenant_of[s] != 0) continue;
        if (agents[s].answered != iso_seen[s]) begin
          iso_seen[s] = agents[s].answered;
          if (agents[s].last_latency >= 8) iso_latency.push_back(agents[s].last_latency);
        end
      end
    end
    bytes = 0;
    for (int s = 0; s < NSM; s++) begin
      if (iso_tenant_of[s] != 0) continue;
      bytes += agents[s].window_bytes;
      agents[s].window_on = 0;
      drop_queued(s);
    end
    apb_read(treg(0, TREG_MISS_LO), value);
    misses = longint'(value) - misses0;
    share = 100.0 * real'(bytes) / (64.0 * real'(ISO_WINDOW));
    p99 = percentile_99(iso_latency);
    $display("FIGURE %s_share_pct %0.1f", name, share);
    $display("FIGURE %s_p99_cycles %0d", name, p99);
    $display("INFO %s: %0d victim answers above 8 cycles, %0d victim misses in the window", name,
             iso_latency.size(), misses);
  endtask

  function automatic void rv_victim_checks(input string name, input real share, input longint p99,
                                           input longint misses);
    if (misses != 0) fail($sformatf("%s: the victim missed in its window", name));
    if (share < 90.0) fail($sformatf("%s: victim share %0.1f%% below 90%%", name, share));
    if (p99 > 120) fail($sformatf("%s: victim p99 l2-hit latency %0d above 120 cycles", name, p99));
  endfunction

  // victim on ways 0 and 1 with its warm lines, the given aggressors without ways at full quota
  task automatic rv_noway_setup(input logic [7:0] noway);
    for (int s = 0; s < NSM; s++) iso_tenant_of[s] = s / 2;
    for (int t = 1; t < 8; t++) begin
      apb_write(treg(t, TREG_SHADOW_WAY_MASK), noway[t] ? 32'h0 : 32'hFFFC);
      apb_write(treg(t, TREG_SHADOW_QUOTA), noway[t] ? 32'd68 : 32'd8);
    end
    apb_write(treg(0, TREG_SHADOW_WAY_MASK), 32'h0003);
    apply_tenants(8'hFF);
    for (int k = 0; k < ISO_VICTIM_LINES; k++) push(k % 2, stim.rq_load(0, k % 48, iso_victim_line(k)));
    wait_idle();
    for (int s = 0; s < 2; s++) iso_victim_next[s] = s;
  endtask

  // sr1: tenants 1 to 4 have no ways; their loads of slice 3 need tag lines that were made dirty,
  // evicted and written back, and tag-line reads return 300 cycles after the data
  task automatic t_sr1_noway_fill_tag_wait();
    real share;
    longint p99;
    longint misses;
    longint tag_writes0;
    int stores_per_sm;
    stores_per_sm = 40;
    rv_noway_setup(8'h1E);

    // one tag store per new tag line, 320 tag lines in slice 3 against the tag cache's 128
    for (int s = 2; s < 10; s++)
      for (int n = 0; n < stores_per_sm; n++)
        push(s, stim.rq_tag_store(s / 2, n % 48, stim.ln(3, REVIEW_REGION + 30'h10_0000 + 30'((s * 256 + n) * 32)),
                                  4'(1 + n % 15), 4'(n + s)));
    wait_idle();

    // reload the stored lines, oldest first, while more tag stores keep evicting dirty tag lines
    mem_set_write_delay(300);
    mem_set_tag_read_delay(300);
    tag_writes0 = rv_tag_writes[3];
    for (int s = 2; s < 10; s++)
      for (int n = 0; n < 24; n++) begin
        push(s, stim.rq_load(s / 2, (2 * n) % 48, stim.ln(3, REVIEW_REGION + 30'h10_0000 + 30'((s * 256 + n) * 32))));
        push(s, stim.rq_tag_store(s / 2, (2 * n + 1) % 48,
                                  stim.ln(3, REVIEW_REGION + 30'h10_0000 + 30'((s * 256 + stores_per_sm + n) * 32)),
                                  4'b1111, 4'(n)));
      end
    rv_victim_window("sr1_noway_victim", share, p99, misses);
    for (int s = 2; s < 10; s++)
      if (sm_idle(s)) fail($sformatf("sm %0d: the no-way stream ended inside the victim window", s));
    $display("INFO sr1: %0d tag-line writes on slice 3 since the reloads started", rv_tag_writes[3] - tag_writes0);
    wait_idle(2_000_000);
    mem_set_tag_read_delay(0);
    mem_set_write_delay(0);
    $display("FIGURE sr1_read_beats_held %0d", sum8(rv_r_held));
    rv_victim_checks("sr1", share, p99, misses);
    if (rv_tag_writes[3] == tag_writes0) fail("no dirty tag line was written back while the reloads ran");
    if (sum8(rv_r_held) != 0) fail($sformatf("%0d read beats held back by RREADY", sum8(rv_r_held)));
  endtask

  // dr9: as fig_isolation with aggressor loads, but both sms of each aggressor load the same
  // new lines one sector at a time, so most of their loads reach a slice whose miss is pending
  task automatic t_dr9_duplicate_miss();
    real share;
    longint p99;
    longint misses;
    iso_setup(0);
    for (int s = 2; s < NSM; s++) begin
      automatic int t = iso_tenant_of[s];
      for (int n = 0; n < 300; n++) begin
        automatic logic [32:0] l = stim.ln(n % 8, ISO_AGGRESSOR_BASE + 30'(t) * 30'h1_0000 + 30'(n / 8));
        for (int j = 0; j < 4; j++) push(s, stim.rq_load(t, (4 * n + j) % 48, l, 4'(1 << j)));
      end
    end
    rv_victim_window("isolation_duplicate_miss", share, p99, misses);
    for (int s = 2; s < NSM; s++) drop_queued(s);
    wait_idle(2_000_000);
    rv_victim_checks("duplicate_miss", share, p99, misses);
  endtask

  // dr13: tenant 1 keeps its egress share of slice 3 full with full-line hits from six sms while
  // loads of new lines from two more of its sms park on their mshrs; tenant 2 samples the slice
  task automatic t_dr13_fill_egress_full();
    longint start;
    longint seen[NSM];
    longint latencies[$];
    longint offered;
    longint answered0;
    longint p99;
    longint worst_miss;
    real kept;
    int misses_sent;
    rv_warm(0, 5, 1, 3, REVIEW_REGION + 30'h5000, 32);
    rv_warm(8, 9, 2, 3, REVIEW_REGION + 30'h5400, 48);
    rv_stream_start(0, 5, 1, 3, REVIEW_REGION + 30'h5000, 32);
    repeat (500) @(posedge clk);

    for (int s = 0; s < NSM; s++) seen[s] = agents[s].answered;
    agents[6].clear_stats();
    agents[7].clear_stats();
    answered0 = rv_answered(8, 9);
    offered = 0;
    misses_sent = 0;
    start = cycle;
    while (cycle - start < 3000) begin
      @(negedge clk);
      if ((cycle - start) % 8 == 0) begin
        automatic int s = 8 + int'(offered % 2);
        automatic int k = int'(offered / 2);
        push(s, stim.rq_load(2, k % 48, stim.ln(3, REVIEW_REGION + 30'h5400 + 30'(s * 48 + k % 48)), 4'hf,
                             SEM_ACQUIRE, SCOPE_GPU));
        offered++;
      end
      if ((cycle - start) % 60 == 0 && misses_sent < 40) begin
        automatic logic [32:0] x = stim.ln(3, REVIEW_REGION + 30'h5800 + 30'(misses_sent));
        push(6, stim.rq_load(1, misses_sent % 48, x));
        push(7, stim.rq_load(1, misses_sent % 48, x, 4'hf, SEM_ACQUIRE, SCOPE_GPU));
        misses_sent++;
      end
      for (int s = 8; s < 10; s++) begin
        if (agents[s].answered != seen[s]) begin
          seen[s] = agents[s].answered;
          latencies.push_back(agents[s].last_latency);
        end
      end
    end
    kept = (offered == 0) ? 0.0 : 100.0 * real'(rv_answered(8, 9) - answered0) / real'(offered);
    rv_stream_stop(0, 5);
    wait_idle();
    p99 = percentile_99(latencies);
    worst_miss = (agents[6].latency_max > agents[7].latency_max) ? agents[6].latency_max : agents[7].latency_max;
    $display("FIGURE dr13_other_tenant_answered_pct %0.1f", kept);
    $display("FIGURE dr13_other_tenant_p99_cycles %0d", p99);
    $display("INFO dr13: %0d misses sent twice, worst miss latency %0d cycles, %0d answers to sms 6 and 7",
             misses_sent, worst_miss, agents[6].answered + agents[7].answered);
    if (agents[6].answered + agents[7].answered != 2 * misses_sent)
      fail($sformatf("%0d answers to the parked loads, expected %0d", agents[6].answered + agents[7].answered,
                     2 * misses_sent));
    if (kept < 90.0) fail($sformatf("tenant 2 got %0.1f%% of its loads answered in the window", kept));
    if (p99 > 120) fail($sformatf("tenant 2 p99 l2-hit latency %0d above 120 cycles", p99));
  endtask

  task automatic review_test(input string name, output bit found);
    found = 1;
    case (name)
      "sr1_noway_fill_tag_wait": t_sr1_noway_fill_tag_wait();
      "sr3_two_flit_store_starve": t_sr3_two_flit_store_starve();
      "sr6_xbar_weights": t_sr6_xbar_weights();
      "pm_atomic_writearound": t_pm_atomic_writearound();
      "dr7_tag_store_read_error": t_dr7_tag_store_read_error();
      "dr9_duplicate_miss": t_dr9_duplicate_miss();
      "dr13_fill_egress_full": t_dr13_fill_egress_full();
      default: found = 0;
    endcase
  endtask
