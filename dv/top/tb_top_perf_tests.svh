  // isolation: the victim is tenant 0, every other tenant streams misses at quota 8
  localparam int ISO_VICTIM_LINES = 2048;
  localparam int ISO_WINDOW = 3000;
  localparam int ISO_LEAD = 800;
  localparam logic [29:0] ISO_VICTIM_BASE = REGION + 30'h20_0000;
  localparam logic [29:0] ISO_AGGRESSOR_BASE = REGION + 30'h80_0000;

  int iso_tenant_of[NSM];
  int iso_victim_next[NSM];
  longint iso_seen[NSM];
  longint iso_latency[$];

  function automatic logic [32:0] iso_victim_line(input int k);
    return stim.ln(k % 8, ISO_VICTIM_BASE + 30'(k / 8));
  endfunction

  // drop what a warp stream has not issued yet; requests in flight still complete
  function automatic void drop_queued(input int s);
    for (int w = 0; w < NUM_WARP; w++) begin
      agents[s].queued -= agents[s].queue[w].size();
      agents[s].queue[w].delete();
    end
  endfunction

  // way masks, weights and quotas take effect only through an apply
  task automatic apply_tenants(input logic [7:0] tenants);
    apb_write(REG_APPLY, 32'(tenants));
    for (int t = 0; t < 8; t++) if (tenants[t]) wait_apply(t, 2000);
  endtask

  // two sms per tenant, or the victim on sm 0 and tenant 1 on nine sms
  task automatic iso_setup(input bit nine);
    int victim_sms;
    victim_sms = nine ? 1 : 2;
    for (int s = 0; s < NSM; s++) begin
      if (!nine) iso_tenant_of[s] = s / 2;
      else if (s == 0) iso_tenant_of[s] = 0;
      else if (s <= 9) iso_tenant_of[s] = 1;
      else iso_tenant_of[s] = s - 8;
    end
    for (int t = 1; t < 8; t++) begin
      apb_write(treg(t, TREG_SHADOW_QUOTA), 32'd8);
      apb_write(treg(t, TREG_SHADOW_WAY_MASK), 32'hFFFC);
    end
    apb_write(treg(0, TREG_SHADOW_WAY_MASK), 32'h0003);
    apply_tenants(8'hFF);

    // warm the victim's lines in its two ways, one per set
    for (int k = 0; k < ISO_VICTIM_LINES; k++)
      push(k % victim_sms, stim.rq_load(0, k % 48, iso_victim_line(k)));
    wait_idle();
    for (int s = 0; s < victim_sms; s++) iso_victim_next[s] = s;
  endtask

  // aggressor request n of sm s in one of the four traffic kinds
  function automatic wbl_req_t iso_aggressor_req(input int kind, input int s, input int n);
    int t;
    int w;
    logic [29:0] base;
    logic [29:0] local_line;
    logic [32:0] line;
    t = iso_tenant_of[s];
    w = n % 48;
    base = ISO_AGGRESSOR_BASE + 30'(kind) * 30'h10_0000 + 30'(s) * 30'h1_0000;
    case (kind)
      // fresh lines on every slice
      0, 1: begin
        local_line = base + 30'(n / 8);
        line = stim.ln(n % 8, local_line);
      end
      // sixteen sets per slice, so the aggressor ways fill with dirty lines and evict them
      2: begin
        local_line = base + 30'((n / 128) * 256 + (n / 8) % 16);
        line = stim.ln(n % 8, local_line);
      end
      // a new tag line every request
      default: begin
        local_line = base + 30'((n / 8) * 32);
        line = stim.ln(n % 8, local_line);
      end
    endcase
    case (kind)
      0: return stim.rq_load(t, w, line);
      1: return stim.rq_store(t, w, line, 128'hFF << (8 * (n % 16)), stim.random_line());
      2: return stim.rq_store(t, w, line, '1, stim.random_line());
      default: return stim.rq_tag_store(t, w, line, 4'(1 << (n % 4)), 4'(n % 16));
    endcase
  endfunction

  function automatic longint percentile_99(input longint values[$]);
    longint sorted[$];
    int index;
    if (values.size() == 0) return 0;
    sorted = values;
    sorted.sort();
    index = (values.size() * 99 + 99) / 100 - 1;
    return sorted[index];
  endfunction

  // victim arrivals: one load every second cycle, dealt to its sms in turn
  function automatic void iso_arrive(input longint now, inout int turn, input int victim_sms);
    int s;
    int seen;
    if (now % 2 != 0) return;
    s = -1;
    seen = 0;
    for (int k = 0; k < NSM; k++) begin
      if (iso_tenant_of[k] == 0) begin
        if (seen == turn) s = k;
        seen++;
      end
    end
    turn = (turn + 1) % victim_sms;
    push(s, stim.rq_load(0, int'(iso_victim_next[s] / victim_sms) % 48,
                         iso_victim_line(iso_victim_next[s] % ISO_VICTIM_LINES)));
    iso_victim_next[s] += victim_sms;
  endfunction

  // one run: aggressors stream, the victim offers 0.5 full-line loads per cycle
  task automatic iso_run(input string name, input int kind, input bit alone = 0);
    longint start;
    longint bytes;
    longint misses0;
    longint misses1;
    logic [31:0] value;
    real share;
    longint p99;
    int turn;
    int victim_sms;
    longint offered;
    longint answered0[NSM];
    longint stalled[NSM];
    longint backlog_peak[NSM];

    victim_sms = 0;
    for (int s = 0; s < NSM; s++) if (iso_tenant_of[s] == 0) victim_sms++;
    for (int s = 0; s < NSM; s++) begin
      set_gap(s, 0);
      if (iso_tenant_of[s] != 0 && !alone)
        for (int n = 0; n < 1200; n++) push(s, iso_aggressor_req(kind, s, n));
    end

    turn = 0;
    start = cycle;
    while (cycle - start < ISO_LEAD) begin
      @(negedge clk);
      iso_arrive(cycle, turn, victim_sms);
    end
    apb_read(treg(0, TREG_MISS_LO), value);
    misses0 = longint'(value);
    for (int s = 0; s < NSM; s++) begin
      agents[s].clear_stats();
      agents[s].window_min_latency = 8;
      agents[s].window_on = (iso_tenant_of[s] == 0);
      iso_seen[s] = 0;
      stalled[s] = 0;
      backlog_peak[s] = 0;
    end
    iso_latency.delete();
    for (int s = 0; s < NSM; s++) answered0[s] = agents[s].answered;
    offered = 0;
    start = cycle;
    while (cycle - start < ISO_WINDOW) begin
      @(negedge clk);
      if (cycle % 2 == 0) offered++;
      iso_arrive(cycle, turn, victim_sms);
      for (int s = 0; s < NSM; s++) begin
        if (iso_tenant_of[s] != 0) continue;
        if (agents[s].answered != iso_seen[s]) begin
          iso_seen[s] = agents[s].answered;
          if (agents[s].last_latency >= 8) iso_latency.push_back(agents[s].last_latency);
        end
        if (sm_req_valid[s] && !sm_req_ready[s]) stalled[s]++;
        if (agents[s].queued > backlog_peak[s]) backlog_peak[s] = agents[s].queued;
      end
    end
    bytes = 0;
    for (int s = 0; s < NSM; s++) begin
      if (iso_tenant_of[s] == 0) bytes += agents[s].window_bytes;
      agents[s].window_on = 0;
    end
    apb_read(treg(0, TREG_MISS_LO), value);
    misses1 = longint'(value);

    share = 100.0 * real'(bytes) / (64.0 * real'(ISO_WINDOW));
    p99 = percentile_99(iso_latency);
    $display("FIGURE isolation_%s_share_pct %0.1f", name, share);
    $display("FIGURE isolation_%s_p99_cycles %0d", name, p99);
    $display("INFO isolation %s: %0d loads offered, %0d victim answers, %0d bytes, %0d victim misses in the window",
             name, offered, iso_latency.size(), bytes, misses1 - misses0);
    for (int s = 0; s < NSM; s++)
      if (iso_tenant_of[s] == 0)
        $display("INFO isolation %s: sm %0d answered %0d, %0d above 8 cycles, port stalled %0d cycles, backlog peak %0d end %0d",
                 name, s, agents[s].answered - answered0[s], agents[s].window_answers, stalled[s],
                 backlog_peak[s], agents[s].queued);
    if (misses1 != misses0) fail($sformatf("%s: the victim missed in its window", name));
    if (share < 90.0) fail($sformatf("%s: victim share %0.1f%% below 90%%", name, share));
    if (p99 > 120) fail($sformatf("%s: victim p99 l2-hit latency %0d above 120 cycles", name, p99));

    for (int s = 0; s < NSM; s++) drop_queued(s);
    wait_idle(2_000_000);
  endtask

  task automatic t_fig_isolation();
    iso_setup(0);
    iso_run("loads", 0);
    iso_run("write_around", 1);
    iso_run("dirty_evict", 2);
    iso_run("tag_evict", 3);
  endtask

  // one aggressor on nine sms and the victim on one; crossbar outputs share by weight, not by sm.
  // The same victim then runs with every other sm quiet, which separates its own limit from the
  // aggressors' effect.
  task automatic t_fig_isolation_nine_sm();
    iso_setup(1);
    iso_run("nine_sm", 0);
    iso_run("nine_sm_alone", 0, 1);
  endtask

  // gpu-scope acquire loads that hit the l2, tenant 2 unchecked on sm 4 and tenant 3 in sync mode
  // on sm 6, so both take the same path and differ only by the slice's tag check
  task automatic t_fig_tag_check_cost();
    wbl_rsp_t rsp;
    longint off_latency;
    longint sync_latency;
    longint worst_off;
    longint worst_sync;
    longint worst_cost;
    set_check_mode(3, MODE_SYNC);
    worst_off = 0;
    worst_sync = 0;
    worst_cost = -100;
    for (int k = 0; k < 8; k++) begin
      automatic logic [32:0] plain = stim.ln(k, REGION + 30'h3_0000 + 30'(k));
      automatic logic [32:0] checked = stim.ln(k, REGION + 30'h3_1000 + 30'(k));
      do_req(4, stim.rq_load(2, 0, plain), rsp);
      do_req(6, stim.rq_tag_store(3, 0, checked, 4'hf, 4'h5), rsp);
      do_req(6, stim.rq_load(3, 0, checked, 4'hf, SEM_RELAXED, SCOPE_CTA, 4'h5), rsp);
      repeat (50) @(posedge clk);
      for (int round = 0; round < 2; round++) begin
        do_req(4, stim.rq_load(2, 1, plain, 4'hf, SEM_ACQUIRE, SCOPE_GPU), rsp);
        off_latency = agents[4].last_latency;
        repeat (50) @(posedge clk);
        do_req(6, stim.rq_load(3, 1, checked, 4'hf, SEM_ACQUIRE, SCOPE_GPU, 4'h5), rsp);
        sync_latency = agents[6].last_latency;
        if (rsp.status != ST_OKAY) fail($sformatf("slice %0d: checked acquire answered with status %0d", k, rsp.status));
        repeat (50) @(posedge clk);
      end
      $display("INFO slice %0d: acquire l2 hit %0d cycles unchecked, %0d cycles in sync mode", k,
               off_latency, sync_latency);
      if (off_latency > worst_off) worst_off = off_latency;
      if (sync_latency > worst_sync) worst_sync = sync_latency;
      if (sync_latency - off_latency > worst_cost) worst_cost = sync_latency - off_latency;
    end
    $display("FIGURE l2_hit_unchecked_cycles %0d", worst_off);
    $display("FIGURE l2_hit_sync_checked_cycles %0d", worst_sync);
    $display("FIGURE tag_check_cost_cycles %0d", worst_cost);
    if (worst_cost > 2) fail($sformatf("tag checking adds %0d cycles to an l2 hit, above 2", worst_cost));
    wait_idle();
  endtask

  // Aggressors hold every shared mshr of slice 0 for 1500 cycles, and the victim's four misses
  // still allocate its reserved entries at once and complete within one memory latency and 300
  // cycles, because their tag line is read beside their data. The victim alone is the control.
  localparam int MSHR_RESERVED_MEMORY = 1500;
  localparam int MSHR_RESERVED_MARGIN = 300;

  task automatic t_inv_mshr_reserved();
    int waited;
    bit shared_full;
    longint latency;
    longint alone;
    mem_set_latency(MSHR_RESERVED_MEMORY, MSHR_RESERVED_MEMORY, MSHR_RESERVED_MEMORY);

    // control: four cold lines of another cold tag line, with slice 0 idle
    agents[0].clear_stats();
    for (int k = 0; k < 4; k++) push(0, stim.rq_load(0, k, stim.ln(0, REGION + 30'h5_8100 + 30'(k))));
    wait_sm(0, 5000);
    alone = agents[0].latency_max;
    $display("FIGURE mshr_reserved_victim_alone_latency_cycles %0d", alone);
    wait_idle(100_000);

    for (int s = 2; s < NSM; s++)
      for (int k = 0; k < 32; k++)
        push(s, stim.rq_load(s / 2, k, stim.ln(0, REGION + 30'h5_0000 + 30'(s * 256 + k))));
    waited = 0;
    shared_full = 0;
    while (!shared_full && waited < 2000) begin
      @(posedge clk);
      waited++;
      shared_full = &u_dut.g_slice[0].u_slice.u_pipeline.u_lookup.u_mshr.valid_reg[95:32];
    end
    if (!shared_full) fail("the aggressors never held all 64 shared mshrs");
    agents[0].clear_stats();
    for (int k = 0; k < 4; k++) push(0, stim.rq_load(0, k, stim.ln(0, REGION + 30'h5_8000 + 30'(k))));
    waited = 0;
    while (!(&u_dut.g_slice[0].u_slice.u_pipeline.u_lookup.u_mshr.valid_reg[3:0]) && waited < 300) begin
      @(posedge clk);
      waited++;
    end
    $display("FIGURE mshr_reserved_alloc_cycles %0d", waited);
    if (waited >= 300) fail("the victim's four reserved mshrs were not all allocated within 300 cycles");
    if (!(&u_dut.g_slice[0].u_slice.u_pipeline.u_lookup.u_mshr.valid_reg[95:32]))
      fail("a shared mshr was freed before the victim allocated");
    wait_sm(0, 5000);
    latency = agents[0].latency_max;
    $display("FIGURE mshr_reserved_victim_latency_cycles %0d", latency);
    if (latency > MSHR_RESERVED_MEMORY + MSHR_RESERVED_MARGIN)
      fail($sformatf("victim miss took %0d cycles with the shared mshrs full, above %0d (%0d alone)",
                     latency, MSHR_RESERVED_MEMORY + MSHR_RESERVED_MARGIN, alone));
    wait_idle(100_000);
    mem_set_latency(150, 400, 0);
  endtask

  // tenant 1 fills every way of one set, then owns ways 0 to 7 while tenant 2 owns 8 to 15 and
  // streams misses into the set; exactly the eight lines in tenant 1's ways must survive
  task automatic t_inv_way_owner();
    logic [31:0] hits0;
    logic [31:0] hits1;
    for (int j = 0; j < 16; j++) push(2, stim.rq_load(1, j, stim.ln(0, REGION + 30'h6_0000 + 30'(j * 256))));
    wait_idle();
    apb_write(treg(1, TREG_SHADOW_WAY_MASK), 32'h00FF);
    apb_write(treg(2, TREG_SHADOW_WAY_MASK), 32'hFF00);
    apply_tenants(8'h06);
    for (int j = 0; j < 32; j++) push(4, stim.rq_load(2, j, stim.ln(0, REGION + 30'h7_0000 + 30'(j * 256))));
    wait_idle();

    // tenant 1 installs nothing while it checks, so its misses evict none of its own lines
    apb_write(treg(1, TREG_SHADOW_WAY_MASK), 32'h0000);
    apply_tenants(8'h02);
    apb_read(treg(1, TREG_HIT_LO), hits0);
    for (int j = 0; j < 16; j++) push(3, stim.rq_load(1, j, stim.ln(0, REGION + 30'h6_0000 + 30'(j * 256))));
    wait_idle();
    apb_read(treg(1, TREG_HIT_LO), hits1);
    $display("FIGURE way_owner_surviving_lines %0d", hits1 - hits0);
    if (hits1 - hits0 != 8) fail($sformatf("%0d of tenant 1's lines survived, expected 8", hits1 - hits0));
    apb_write(treg(1, TREG_SHADOW_WAY_MASK), 32'hFFFF);
    apb_write(treg(2, TREG_SHADOW_WAY_MASK), 32'hFFFF);
    apply_tenants(8'h06);
  endtask

  task automatic perf_test(input string name, output bit found);
    found = 1;
    case (name)
      "fig_isolation": t_fig_isolation();
      "fig_isolation_nine_sm": t_fig_isolation_nine_sm();
      "fig_tag_check_cost": t_fig_tag_check_cost();
      "inv_mshr_reserved": t_inv_mshr_reserved();
      "inv_way_owner": t_inv_way_owner();
      default: found = 0;
    endcase
  endtask

  // occupancy along the miss path of fig_miss_bw_all_slices, summed every cycle of its window
  bit mbw_on = 0;
  longint mbw_cycles;
  longint mbw_l1_sent[NSM];
  longint mbw_l1_filled[NSM];
  longint mbw_l1_open_sum;
  longint mbw_l1_full;
  longint mbw_port_stall;
  longint mbw_xreq_stall;
  longint mbw_data_beats[NSLICE];
  longint mbw_tag_beats[NSLICE];
  longint mbw_xreq_flits[NSLICE];
  longint mbw_xreq_credits[NSLICE];
  longint mbw_credit_sum[NSLICE];
  longint mbw_credit_min[NSLICE];
  longint mbw_credit_max[NSLICE];
  longint mbw_rsp_flits[NSLICE];
  longint mbw_mshr_sum[NSLICE];
  longint mbw_mshr_max[NSLICE];
  longint mbw_ar_open[NSLICE];
  longint mbw_ar_open_sum[NSLICE];
  longint mbw_ar_wait[NSLICE];
  longint mbw_r_wait[NSLICE];
  longint mbw_aw_open[NSLICE];
  longint mbw_aw_open_sum[NSLICE];
  longint mbw_w_wait[NSLICE];

  initial begin
    foreach (mbw_l1_sent[s]) begin
      mbw_l1_sent[s] = 0;
      mbw_l1_filled[s] = 0;
    end
    foreach (mbw_data_beats[c]) begin
      mbw_data_beats[c] = 0;
      mbw_tag_beats[c] = 0;
      mbw_xreq_flits[c] = 0;
      mbw_xreq_credits[c] = 0;
      mbw_ar_open[c] = 0;
      mbw_aw_open[c] = 0;
    end
  end

  function automatic void mbw_clear();
    mbw_cycles = 0;
    mbw_l1_open_sum = 0;
    mbw_l1_full = 0;
    mbw_port_stall = 0;
    mbw_xreq_stall = 0;
    for (int c = 0; c < NSLICE; c++) begin
      mbw_credit_sum[c] = 0;
      mbw_credit_min[c] = 1000;
      mbw_credit_max[c] = -1000;
      mbw_rsp_flits[c] = 0;
      mbw_mshr_sum[c] = 0;
      mbw_mshr_max[c] = 0;
      mbw_ar_open_sum[c] = 0;
      mbw_ar_wait[c] = 0;
      mbw_r_wait[c] = 0;
      mbw_aw_open_sum[c] = 0;
      mbw_w_wait[c] = 0;
    end
  endfunction

  // l1 misses are request flits into the crossbar against last response flits out of it
  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < NSM; s++) begin
        if (u_dut.u_xbar_req.s_flit_valid[s] && u_dut.u_xbar_req.s_flit_ready[s]) mbw_l1_sent[s]++;
        if (u_dut.u_xbar_rsp.m_flit_valid[s] &&
            u_dut.u_xbar_rsp.m_flit[`WBL_RSP_FLIT_W*s+`WBL_RS_LAST])
          mbw_l1_filled[s]++;
      end
      for (int c = 0; c < NSLICE; c++) begin
        if (u_dut.u_xbar_req.m_flit_valid[c]) mbw_xreq_flits[c]++;
        if (u_dut.u_xbar_req.s_credit_valid[c])
          mbw_xreq_credits[c] += longint'(u_dut.u_xbar_req.s_credit_count[2*c+:2]);
        if (axi_arvalid[c] && axi_arready[c]) mbw_ar_open[c]++;
        if (axi_awvalid[c] && axi_awready[c]) mbw_aw_open[c]++;
        if (axi_bvalid[c] && axi_bready[c]) mbw_aw_open[c]--;
        if (axi_rvalid[c] && axi_rready[c]) begin
          if (axi_rlast[c]) mbw_ar_open[c]--;
          if (axi_rid[AXI_ID_W*c+AXI_ID_W-1]) mbw_tag_beats[c]++;
          else mbw_data_beats[c]++;
        end
      end
      if (mbw_on) begin
        mbw_cycles++;
        for (int s = 0; s < NSM; s++) begin
          mbw_l1_open_sum += mbw_l1_sent[s] - mbw_l1_filled[s];
          if (mbw_l1_sent[s] - mbw_l1_filled[s] >= 32) mbw_l1_full++;
          if (sm_req_valid[s] && !sm_req_ready[s]) mbw_port_stall++;
          if (u_dut.u_xbar_req.s_flit_valid[s] && !u_dut.u_xbar_req.s_flit_ready[s]) mbw_xreq_stall++;
        end
        for (int c = 0; c < NSLICE; c++) begin
          automatic longint held = mbw_xreq_flits[c] - mbw_xreq_credits[c];
          mbw_credit_sum[c] += held;
          if (held < mbw_credit_min[c]) mbw_credit_min[c] = held;
          if (held > mbw_credit_max[c]) mbw_credit_max[c] = held;
          if (u_dut.u_xbar_rsp.s_egress_flit_valid[c]) mbw_rsp_flits[c]++;
          mbw_ar_open_sum[c] += mbw_ar_open[c];
          if (axi_arvalid[c] && !axi_arready[c]) mbw_ar_wait[c]++;
          if (axi_rvalid[c] && !axi_rready[c]) mbw_r_wait[c]++;
          mbw_aw_open_sum[c] += mbw_aw_open[c];
          if (axi_wvalid[c] && !axi_wready[c]) mbw_w_wait[c]++;
        end
      end
    end
  end

  for (genvar sl = 0; sl < NSLICE; sl++) begin : g_mbw
    always @(posedge clk) begin
      if (rst_n && mbw_on) begin
        automatic longint used = longint'($countones(u_dut.g_slice[sl].u_slice.u_pipeline.u_lookup.u_mshr.valid_reg));
        mbw_mshr_sum[sl] += used;
        if (used > mbw_mshr_max[sl]) mbw_mshr_max[sl] = used;
      end
    end
  end

  function automatic longint mbw_sum(input longint v[NSLICE]);
    longint t;
    t = 0;
    foreach (v[c]) t += v[c];
    return t;
  endfunction

  // window averages of the trace, and the round trip of the requests answered in it
  function automatic void mbw_report(input longint answers, input longint latency_sum);
    real n;
    n = real'(mbw_cycles);
    $display("INFO miss path: %0d cycles, round trip at the sm port %0.1f cycles over %0d answers",
             mbw_cycles, real'(latency_sum) / real'(answers), answers);
    $display("INFO miss path: l1 misses in flight %0.1f of 512, an l1 at 32 in %0.1f%% of l1 cycles, sm port stalled %0.1f%%, l1 flit waiting at the crossbar %0.1f%%",
             real'(mbw_l1_open_sum) / n, 100.0 * real'(mbw_l1_full) / (16.0 * n),
             100.0 * real'(mbw_port_stall) / (16.0 * n), 100.0 * real'(mbw_xreq_stall) / (16.0 * n));
    for (int c = 0; c < NSLICE; c++)
      $display("INFO miss path: slice %0d mshrs %0.1f (max %0d), request credits held %0.1f (%0d to %0d), response flits %0.3f/cycle, axi reads open %0.1f, ar waiting %0.1f%%, r waiting %0.1f%%, writes open %0.1f, w waiting %0.1f%%",
               c, real'(mbw_mshr_sum[c]) / n, mbw_mshr_max[c], real'(mbw_credit_sum[c]) / n,
               mbw_credit_min[c], mbw_credit_max[c], real'(mbw_rsp_flits[c]) / n,
               real'(mbw_ar_open_sum[c]) / n, 100.0 * real'(mbw_ar_wait[c]) / n,
               100.0 * real'(mbw_r_wait[c]) / n, real'(mbw_aw_open_sum[c]) / n,
               100.0 * real'(mbw_w_wait[c]) / n);
  endfunction
