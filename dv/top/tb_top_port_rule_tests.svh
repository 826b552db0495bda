  localparam logic [29:0] PORT_REGION = REGION + 30'hB0_0000;

  // Sm 0 alone: warp 0's system acquire load is answered, and warp 1 sends another one 0 to 24
  // cycles later while the walks of the first still run. Warps 2 to 5 meanwhile stream loads of
  // lines warm in idle slices until warp 1 is answered, and each load is timed from the cycle it
  // is offered.
  localparam int OWN_WALK_BOUND = 150;
  localparam int OWN_WALK_OFFSETS = 25;
  localparam int OWN_WALK_LINES = 32;

  bit own_walk_on = 0;
  bit own_walk_presenting = 0;
  bit own_walk_acquired = 0;
  longint own_walk_offered[256];
  longint own_walk_worst;
  int own_walk_worst_warp;
  int own_walk_answers;
  int own_walk_l1_hits;

  always @(posedge clk) begin
    if (rst_n) begin
      if (sm_rsp_valid[0] && own_walk_on && sm_rsp_warp[5:0] >= 6'd2 && sm_rsp_warp[5:0] <= 6'd5) begin
        automatic longint latency = cycle - own_walk_offered[sm_rsp_id[7:0]];
        own_walk_answers++;
        if (latency < 8) own_walk_l1_hits++;
        if (latency > own_walk_worst) begin
          own_walk_worst = latency;
          own_walk_worst_warp = int'(sm_rsp_warp[5:0]);
        end
      end
      if (sm_req_valid[0] && !own_walk_presenting) own_walk_offered[sm_req_id[7:0]] = cycle;
      own_walk_presenting = sm_req_valid[0] && !sm_req_ready[0];
    end
  end

  function automatic logic [32:0] own_walk_line(input int warp, input int k);
    return stim.ln((warp + k) % 8, PORT_REGION + 30'h100 + 30'(warp * 64 + k));
  endfunction

  // both acquires invalidate the l1, so every round finds these lines absent from it
  task automatic own_walk_stream(input int w, input int offset);
    wbl_rsp_t rsp;
    for (int k = 0; k < OWN_WALK_LINES && !own_walk_acquired; k++) begin
      push(0, stim.rq_load(0, w, own_walk_line(w, k)));
      take_rsp(0, w, rsp);
      expect_okay(rsp, $sformatf("offset %0d: load of warp %0d", offset, w));
      repeat (4) @(posedge clk);
    end
  endtask

  task automatic t_sys_acquire_behind_own_walk();
    wbl_rsp_t rsp;
    longint offered;
    longint answered;
    longint reads0;
    longint worst;
    int slow;
    logic [32:0] first_line;
    logic [32:0] second_line;
    first_line = stim.ln(1, PORT_REGION + 30'h10);
    second_line = stim.ln(6, PORT_REGION + 30'h11);

    // warm every line in the l2 from another sm
    push(8, stim.rq_load(0, 0, first_line));
    push(8, stim.rq_load(0, 1, second_line));
    for (int w = 2; w < 6; w++)
      for (int k = 0; k < OWN_WALK_LINES; k++) push(8, stim.rq_load(0, w, own_walk_line(w, k)));
    wait_idle();

    worst = 0;
    slow = 0;
    for (int d = 0; d < OWN_WALK_OFFSETS; d++) begin
      reads0 = sum8(axi_rd_data_bursts);
      timed_req(0, stim.rq_load(0, 0, first_line, 4'hf, SEM_ACQUIRE, SCOPE_SYS), rsp, offered, answered);
      expect_okay(rsp, $sformatf("offset %0d: system acquire load of warp 0", d));
      repeat (d) @(posedge clk);

      own_walk_worst = 0;
      own_walk_worst_warp = 0;
      own_walk_answers = 0;
      own_walk_l1_hits = 0;
      own_walk_acquired = 0;
      own_walk_on = 1;
      for (int w = 2; w < 6; w++) drop_warp(0, w);
      fork
        begin
          timed_req(0, stim.rq_load(0, 1, second_line, 4'hf, SEM_ACQUIRE, SCOPE_SYS), rsp, offered, answered);
          own_walk_acquired = 1;
          expect_okay(rsp, $sformatf("offset %0d: system acquire load of warp 1", d));
        end
        begin
          while (!(sm_req_valid[0] && sm_req_ready[0] && sm_req_warp[5:0] == 6'd1)) @(posedge clk);
          for (int w = 2; w < 6; w++)
            fork
              automatic int warp = w;
              own_walk_stream(warp, d);
            join_none
          wait fork;
        end
      join
      own_walk_on = 0;

      $display("INFO offset %0d: %0d loads of warps 2 to 5, the slowest answered %0d cycles after being offered (warp %0d)",
               d, own_walk_answers, own_walk_worst, own_walk_worst_warp);
      if (own_walk_answers < 4) fail($sformatf("offset %0d: only %0d loads of warps 2 to 5 beside the acquire", d, own_walk_answers));
      if (own_walk_l1_hits > 0) fail($sformatf("offset %0d: %0d loads hit the l1", d, own_walk_l1_hits));
      if (sum8(axi_rd_data_bursts) != reads0)
        fail($sformatf("offset %0d: %0d memory reads, so a load missed the l2", d, sum8(axi_rd_data_bursts) - reads0));
      if (own_walk_worst > OWN_WALK_BOUND) begin
        slow++;
        fail($sformatf("offset %0d: a load of warp %0d was answered %0d cycles after being offered, above %0d",
                       d, own_walk_worst_warp, own_walk_worst, OWN_WALK_BOUND));
      end
      if (own_walk_worst > worst) worst = own_walk_worst;
    end
    $display("FIGURE sys_acquire_behind_own_walk_cycles %0d", worst);
    $display("INFO %0d of %0d offsets above %0d cycles", slow, OWN_WALK_OFFSETS, OWN_WALK_BOUND);
    wait_idle();
  endtask

  // Every tenant's weight is applied as 1, and all sixteen sms stream whole-line loads over 1,024
  // lines warm in the l2, 128 in each slice, keeping four loads queued. One tenant owns every sm,
  // or eight tenants own two each and read the same lines.
  localparam int WEIGHT_ONE_LINES = 1024;
  localparam int WEIGHT_ONE_QUEUE = 4;
  localparam int WEIGHT_ONE_WINDOW = 2000;

  bit weight_one_on = 0;

  function automatic logic [32:0] weight_one_line(input int k);
    return stim.ln(k % 8, PORT_REGION + 30'h1_0000 + 30'(k / 8));
  endfunction

  function automatic int weight_one_tenant(input int tenants, input int s);
    return (tenants == 1) ? 0 : s / 2;
  endfunction

  // +hit_bw_weight=16 runs the same stream at the default weight
  task automatic t_hit_bw_weight_one(input int tenants);
    longint reads0;
    longint start;
    longint cycles;
    longint bytes;
    real pct;
    int weight;
    weight = 1;
    void'($value$plusargs("hit_bw_weight=%d", weight));
    for (int t = 0; t < NUM_TENANT; t++) apb_write(treg(t, TREG_SHADOW_WEIGHT), 32'(weight));
    apply_tenants(8'hFF);
    for (int t = 0; t < NUM_TENANT; t++)
      expect_reg(treg(t, TREG_WEIGHT), 32'(weight), $sformatf("WEIGHT[%0d] after the apply", t));

    for (int k = 0; k < WEIGHT_ONE_LINES; k++)
      push(k % NSM, stim.rq_load(weight_one_tenant(tenants, k % NSM), k % 48, weight_one_line(k)));
    wait_idle();

    weight_one_on = 1;
    fork
      automatic int group = tenants;
      begin
        int next[NSM];
        foreach (next[s]) next[s] = 0;
        while (weight_one_on) begin
          for (int s = 0; s < NSM; s++) begin
            while (agents[s].queued < WEIGHT_ONE_QUEUE) begin
              automatic int k = (next[s] + s * 67) % WEIGHT_ONE_LINES;
              push(s, stim.rq_load(weight_one_tenant(group, s), next[s] % 48, weight_one_line(k)));
              next[s]++;
            end
          end
          @(posedge clk);
        end
      end
    join_none

    // responses slower than an l1 hit, in a window that starts once the stream has settled
    repeat (200) @(posedge clk);
    for (int s = 0; s < NSM; s++) begin
      agents[s].clear_stats();
      agents[s].window_min_latency = 8;
      agents[s].window_on = 1;
    end
    start = cycle;
    reads0 = axi_reads();
    repeat (WEIGHT_ONE_WINDOW) @(posedge clk);
    cycles = cycle - start;
    bytes = 0;
    for (int s = 0; s < NSM; s++) begin
      bytes += agents[s].window_bytes;
      agents[s].window_on = 0;
    end
    if (axi_reads() != reads0)
      fail($sformatf("%0d AXI reads inside the hit window, so it measured misses", axi_reads() - reads0));
    weight_one_on = 0;
    @(posedge clk);
    for (int s = 0; s < NSM; s++) drop_queued(s);

    pct = 100.0 * real'(bytes) / real'(cycles) / 8.0 / 64.0;
    $display("FIGURE hit_bw_weight1_%0dtenant_pct %0.1f", tenants, pct);
    $display("INFO hit bandwidth at weight %0d: %0d bytes in %0d cycles over 8 slices", weight, bytes, cycles);
    if (pct < 85.0) fail($sformatf("hit bandwidth %0.1f%% at weight %0d below the 85%% target", pct, weight));
    wait_idle();
  endtask

  // Every sm sends 24 stores from warp 0 and 24 loads from warps 1 to 24, all with id 5, back to
  // back over cold lines, so the id is in flight many times over. Load k reads the line of
  // store k, which is accepted before it only for k = 0.
  localparam logic [7:0] REUSED_ID = 8'd5;
  localparam int REUSE_COUNT = 24;

  function automatic logic [32:0] reuse_line(input int s, input int k);
    return stim.ln((s + k) % 8, PORT_REGION + 30'h2_0000 + 30'(s * 64 + k));
  endfunction

  task automatic t_id_reuse();
    wbl_req_t r;
    wbl_rsp_t rsp;
    int peak[NSM];
    int lowest;
    for (int s = 0; s < NSM; s++) begin
      peak[s] = 0;
      drop_rsps(s);
      for (int k = 0; k < REUSE_COUNT; k++) begin
        r = stim.rq_store(0, 0, reuse_line(s, k), '1, stim.random_line());
        r.id = REUSED_ID;
        agents[s].push(r, 0, 1);
      end
      for (int k = 0; k < REUSE_COUNT; k++) begin
        r = stim.rq_load(0, 1 + k, reuse_line(s, k));
        r.id = REUSED_ID;
        agents[s].push(r, 0, 1);
      end
    end
    while (!all_idle()) begin
      @(posedge clk);
      for (int s = 0; s < NSM; s++) if (agents[s].outstanding > peak[s]) peak[s] = agents[s].outstanding;
    end
    wait_idle();

    lowest = REUSE_COUNT * 2;
    for (int s = 0; s < NSM; s++) begin
      if (peak[s] < lowest) lowest = peak[s];
      if (agents[s].responses[0].size() != REUSE_COUNT)
        fail($sformatf("sm %0d: %0d answers to the stores of warp 0, expected %0d", s,
                       agents[s].responses[0].size(), REUSE_COUNT));
      while (agents[s].responses[0].size() > 0) begin
        rsp = agents[s].responses[0].pop_front();
        if (rsp.id !== REUSED_ID || rsp.status != ST_OKAY)
          fail($sformatf("sm %0d: store answered with id %0d status %0d", s, rsp.id, rsp.status));
      end
      for (int w = 1; w <= REUSE_COUNT; w++) begin
        if (agents[s].responses[w].size() != 1) begin
          fail($sformatf("sm %0d warp %0d: %0d answers to its load, expected 1", s, w,
                         agents[s].responses[w].size()));
          continue;
        end
        rsp = agents[s].responses[w].pop_front();
        if (rsp.id !== REUSED_ID || rsp.status != ST_OKAY || rsp.sectors != 4'hf)
          fail($sformatf("sm %0d warp %0d: load answered with id %0d status %0d sectors %b", s, w,
                         rsp.id, rsp.status, rsp.sectors));
      end
    end
    $display("INFO requests of one id in flight at once: at least %0d on every sm", lowest);
    if (lowest < 2) fail($sformatf("id %0d was in flight only %0d times at once on some sm", REUSED_ID, lowest));
  endtask

  // Reads of the identification and tenant registers while PWDATA and PSTRB change in every
  // cycle. The tenant registers hold values written before; the second pass shows that no read
  // wrote anything.
  function automatic logic [31:0] noise_sys_base_lo(input int t);
    return {25'(25'h12_3456 + t * 'h111), 7'b0};
  endfunction

  task automatic noise_expect_tenant(input int t);
    expect_reg(treg(t, TREG_CHECK_MODE), 32'(t % 3), $sformatf("CHECK_MODE[%0d]", t));
    expect_reg(treg(t, TREG_SYS_BASE_LO), noise_sys_base_lo(t), $sformatf("SYS_BASE_LO[%0d]", t));
    expect_reg(treg(t, TREG_SYS_BASE_HI), 32'(8'h40 + t), $sformatf("SYS_BASE_HI[%0d]", t));
    expect_reg(treg(t, TREG_SYS_LIMIT_LO), ~noise_sys_base_lo(t) & 32'hFFFF_FF80, $sformatf("SYS_LIMIT_LO[%0d]", t));
    expect_reg(treg(t, TREG_SYS_LIMIT_HI), 32'(8'hC0 + t), $sformatf("SYS_LIMIT_HI[%0d]", t));
    expect_reg(treg(t, TREG_WAY_MASK), 32'h0000_FFFF, $sformatf("WAY_MASK[%0d]", t));
    expect_reg(treg(t, TREG_WEIGHT), 32'd16, $sformatf("WEIGHT[%0d]", t));
    expect_reg(treg(t, TREG_QUOTA), 32'd68, $sformatf("QUOTA[%0d]", t));
    expect_reg(treg(t, TREG_HIT_LO), 32'h0, $sformatf("HIT_LO[%0d]", t));
    expect_reg(treg(t, TREG_HIT_HI), 32'h0, $sformatf("HIT_HI[%0d]", t));
    expect_reg(treg(t, TREG_MISS_LO), 32'h0, $sformatf("MISS_LO[%0d]", t));
    expect_reg(treg(t, TREG_MISS_HI), 32'h0, $sformatf("MISS_HI[%0d]", t));
    expect_reg(treg(t, TREG_FAULT_LO), 32'h0, $sformatf("FAULT_LO[%0d]", t));
    expect_reg(treg(t, TREG_FAULT_HI), 32'h0, $sformatf("FAULT_HI[%0d]", t));
    expect_reg(treg(t, TREG_FQ_STATUS), 32'h0, $sformatf("FQ_STATUS[%0d]", t));
    expect_reg(treg(t, TREG_FQ_OVERFLOW), 32'h0, $sformatf("FQ_OVERFLOW[%0d]", t));
    expect_reg(treg(t, TREG_FQ_HEAD_ADDR_LO), 32'h0, $sformatf("FQ_HEAD_ADDR_LO[%0d]", t));
    expect_reg(treg(t, TREG_FQ_HEAD_ADDR_HI), 32'h0, $sformatf("FQ_HEAD_ADDR_HI[%0d]", t));
    expect_reg(treg(t, TREG_FQ_HEAD_INFO), 32'h0, $sformatf("FQ_HEAD_INFO[%0d]", t));
    expect_reg(treg(t, TREG_FQ_POP), 32'h0, $sformatf("FQ_POP[%0d]", t));
    expect_reg(treg(t, TREG_SHADOW_WAY_MASK), 32'(16'h0F0F ^ 16'(t)), $sformatf("SHADOW_WAY_MASK[%0d]", t));
    expect_reg(treg(t, TREG_SHADOW_WEIGHT), 32'(3 + t), $sformatf("SHADOW_WEIGHT[%0d]", t));
    expect_reg(treg(t, TREG_SHADOW_QUOTA), 32'(10 + t), $sformatf("SHADOW_QUOTA[%0d]", t));
  endtask

  task automatic t_apb_read_noise();
    longint transfers0;
    longint waits0;
    for (int t = 0; t < NUM_TENANT; t++) begin
      automatic logic [31:0] base_lo = noise_sys_base_lo(t);
      set_check_mode(t, 2'(t % 3));
      apb_write(treg(t, TREG_SYS_BASE_LO), noise_sys_base_lo(t) | 32'h7F);
      apb_write(treg(t, TREG_SYS_BASE_HI), 32'(8'h40 + t));
      apb_write(treg(t, TREG_SYS_LIMIT_LO), ~noise_sys_base_lo(t));
      apb_write(treg(t, TREG_SYS_LIMIT_HI), 32'(8'hC0 + t));
      apb_write(treg(t, TREG_SHADOW_WAY_MASK), 32'(16'h0F0F ^ 16'(t)));
      apb_write(treg(t, TREG_SHADOW_WEIGHT), 32'(3 + t));
      apb_write(treg(t, TREG_SHADOW_QUOTA), 32'(10 + t));
      model.set_sys_window(t, {8'(8'h40 + t), base_lo[31:7]}, {8'(8'hC0 + t), ~base_lo[31:7]});
    end

    transfers0 = u_apb.transfers;
    waits0 = u_apb.wait_states;
    u_apb.read_noise = 1;
    for (int pass = 0; pass < 2; pass++) begin
      expect_reg(REG_ID, 32'h5742_4C32, "ID");
      expect_reg(REG_VERSION, 32'h0001_0000, "VERSION");
      expect_reg(REG_PARAMS, 32'h2008_0810, "PARAMS");
      for (int t = 0; t < NUM_TENANT; t++) noise_expect_tenant(t);
    end
    u_apb.read_noise = 0;
    if (u_apb.wait_states - waits0 < u_apb.transfers - transfers0)
      fail($sformatf("%0d wait states in %0d reads, so PWDATA did not change inside an access",
                     u_apb.wait_states - waits0, u_apb.transfers - transfers0));

    // the block still works
    for (int k = 0; k < 4; k++) push(k, stim.rq_load(0, 0, stim.ln(k, PORT_REGION + 30'h3_0000 + 30'(k))));
    wait_idle();
  endtask

  task automatic port_rule_test(input string name, output bit found);
    found = 1;
    case (name)
      "sys_acquire_behind_own_walk": t_sys_acquire_behind_own_walk();
      "hit_bw_weight1_1tenant": t_hit_bw_weight_one(1);
      "hit_bw_weight1_8tenant": t_hit_bw_weight_one(8);
      "id_reuse": t_id_reuse();
      "apb_read_noise": t_apb_read_noise();
      default: found = 0;
    endcase
  endtask
