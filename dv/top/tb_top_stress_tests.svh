  // tag streams of several tenants over one slice, with acquires, weights and mode switches

  localparam logic [29:0] ST_STREAM = REGION + 30'h140_0000;
  localparam logic [29:0] ST_SHARED = REGION + 30'h150_0000;
  localparam logic [29:0] ST_SYS = REGION + 30'h160_0000;
  localparam int ST_TAG_SLICE = 0;
  // 256 tag lines against the 128 that the slice's tag cache holds
  localparam int ST_TAG_LINES = 256;
  localparam int ST_TENANT_WINDOW = 112;
  localparam int ST_STREAM_TENANTS = 4;
  localparam int ST_SYS_SM = 12;
  localparam int ST_SYS_TENANT = 1;
  localparam int ST_SYS_LOCAL = 2;

  bit st_running = 0;
  bit st_switching = 0;
  int st_tenant_of[NSM];
  logic [1:0] st_mode[NUM_TENANT];
  logic [3:0] st_color[logic [32:0]];
  logic [32:0] st_shared_lines[$];
  logic [32:0] st_sys_lines[$];
  longint st_mode_written[NUM_TENANT];
  int st_weight_applies;
  int st_mode_writes;
  int st_straddling;
  int st_straddling_faults;

  // mode writes take effect in the model in the cycle they complete at the APB port
  always @(posedge clk) begin
    if (rst_n && st_switching && apb_psel && apb_penable && apb_pready && apb_pwrite &&
        apb_paddr[11:10] == 2'b01 && apb_paddr[6:0] == 7'h00 && apb_pstrb[0] &&
        apb_pwdata[1:0] != 2'd3) begin
      automatic int t = int'(apb_paddr[9:7]);
      st_mode_written[t] = cycle;
      st_mode[t] = apb_pwdata[1:0];
      model.set_check_mode(t, apb_pwdata[1:0]);
    end
  end

  // A store accepted no later than the cycle in which its tenant's mode write completed may
  // see either mode. The model is given the mode that the answer shows, before the scoreboard
  // takes the answer at the next edge, and the rest of the check follows that mode.
  always @(negedge clk) begin
    if (rst_n && st_switching) begin
      for (int s = 0; s < NSM; s++) begin
        if (sm_rsp_valid[s]) begin
          automatic int id = int'(sm_rsp_id[8*s+:8]);
          automatic int pick = -1;
          foreach (handles[s][id][k]) begin
            if (pick < 0 && model.txns.exists(handles[s][id][k]) &&
                model.txns[handles[s][id][k]].req.warp == sm_rsp_warp[6*s+:6])
              pick = k;
          end
          if (pick < 0 && handles[s][id].size() > 0) pick = 0;
          if (pick >= 0 && model.txns.exists(handles[s][id][pick])) begin
            automatic wbl_txn x = model.txns[handles[s][id][pick]];
            automatic int t = int'(x.req.tenant);
            if (x.req.op == OP_STORE && !x.malformed && st_mode_written[t] >= x.accepted) begin
              st_straddling++;
              if (sm_rsp_status[2*s+:2] == ST_TAG_FAULT) begin
                st_straddling_faults++;
                x.mode = MODE_SYNC;
              end
              if (sm_rsp_status[2*s+:2] == ST_OKAY) x.mode = MODE_ASYNC;
            end
          end
        end
      end
    end
  end

  function automatic logic [32:0] st_stream_line(input int t);
    int j;
    j = (48 * (t - 1) + stim.urand(ST_TENANT_WINDOW)) % ST_TAG_LINES;
    return stim.ln(ST_TAG_SLICE, ST_STREAM + 30'(32 * j + stim.urand(32)));
  endfunction

  // a sector of the line, the pointer tag that it is expected to hold (or, with chance miss_pct,
  // another one), and every sector that shares that tag
  function automatic void st_pick_tag(input logic [32:0] line, input int miss_pct,
                                      output logic [3:0] sectors, output logic [3:0] ptag,
                                      output int first);
    logic [15:0] tags;
    logic [3:0] wanted;
    tags = model.expected_tags(line);
    first = stim.urand(4);
    ptag = tags[4*first+:4];
    wanted = 4'(stim.urand(16)) | 4'(1 << first);
    sectors = '0;
    for (int k = 0; k < 4; k++) if (wanted[k] && tags[4*k+:4] == ptag) sectors[k] = 1'b1;
    if (stim.urand(100) < miss_pct) ptag = ptag ^ 4'(1 + stim.urand(15));
  endfunction

  function automatic logic [127:0] st_store_be(input logic [3:0] sectors, input int first);
    logic [127:0] be;
    int start;
    int count;
    if (stim.urand(2) == 0) return stim.sector_be(sectors);
    be = '0;
    start = stim.urand(32);
    count = 1 + stim.urand(32 - start);
    for (int b = 32 * first + start; b < 32 * first + start + count; b++) be[b] = 1'b1;
    return be;
  endfunction

  function automatic wbl_req_t st_load(input int t, input int w, input logic [32:0] line,
                                       input logic [1:0] sem, input logic [1:0] scope,
                                       input int miss_pct);
    logic [3:0] sectors;
    logic [3:0] ptag;
    int first;
    st_pick_tag(line, miss_pct, sectors, ptag, first);
    vf_add(line);
    return stim.rq_load(t, w, line, sectors, sem, scope, ptag);
  endfunction

  function automatic wbl_req_t st_store(input int t, input int w, input logic [32:0] line,
                                        input int miss_pct, input logic [1:0] sem = SEM_RELAXED,
                                        input logic [1:0] scope = SCOPE_CTA);
    logic [3:0] sectors;
    logic [3:0] ptag;
    int first;
    st_pick_tag(line, miss_pct, sectors, ptag, first);
    vf_add(line);
    return stim.rq_store(t, w, line, st_store_be(sectors, first), stim.random_line(), ptag, sem,
                         scope);
  endfunction

  function automatic wbl_req_t st_tag_store(input int t, input int w, input logic [32:0] line);
    vf_add(line);
    return stim.rq_tag_store(t, w, line, 4'(1 + stim.urand(15)), 4'(stim.urand(16)));
  endfunction

  // Relaxed loads of a tenant whose mode switches go only to lines whose tags never change,
  // because an l1 hit is checked against the mode in the l1, which the ordering rule for mode
  // writes does not cover.
  function automatic wbl_req_t st_stream_request(input int s, input bit switching);
    int t;
    int w;
    int kind;
    int miss_pct;
    logic [32:0] line;
    t = st_tenant_of[s];
    w = stim.urand(NUM_WARP);
    kind = stim.urand(100);
    miss_pct = switching ? 35 : 10;
    line = st_stream_line(t);
    if (kind < 40) return st_tag_store(t, w, line);
    if (kind < 55) return st_load(t, w, line, SEM_ACQUIRE, SCOPE_GPU, 10);
    if (kind < 67) begin
      if (switching) return st_load(t, w, line, SEM_ACQUIRE, SCOPE_GPU, 10);
      return st_load(t, w, line, SEM_RELAXED, SCOPE_CTA, 10);
    end
    if (kind < 80) return st_store(t, w, line, miss_pct);
    line = st_shared_lines[stim.urand(st_shared_lines.size())];
    if (kind < 86) return st_load(t, w, line, SEM_RELAXED, SCOPE_CTA, switching ? 0 : 10);
    if (kind < 92) return st_store(t, w, line, miss_pct);
    if (t == ST_SYS_TENANT) begin
      line = st_sys_lines[stim.urand(st_sys_lines.size())];
      if (kind < 96) return st_store(t, w, line, miss_pct);
      return st_store(t, w, line, 0, SEM_RELEASE, SCOPE_SYS);
    end
    return st_tag_store(t, w, st_stream_line(t));
  endfunction

  // warps 0 to 5 of the system sm send system acquires, the rest ordinary loads
  function automatic wbl_req_t st_sys_request(input bit switching);
    int w;
    int kind;
    logic [32:0] line;
    w = stim.urand(12);
    kind = stim.urand(100);
    line = st_sys_lines[stim.urand(st_sys_lines.size())];
    if (w < 6) begin
      if (kind < 8) return stim.rq_fence(ST_SYS_TENANT, w, SEM_ACQUIRE, SCOPE_SYS);
      if (kind < 70) return st_load(ST_SYS_TENANT, w, line, SEM_ACQUIRE, SCOPE_SYS, 5);
      return st_load(ST_SYS_TENANT, w, st_stream_line(ST_SYS_TENANT), SEM_ACQUIRE, SCOPE_SYS, 5);
    end
    if (kind < 50) return st_load(ST_SYS_TENANT, w, line, SEM_RELAXED, SCOPE_CTA, 0);
    if (kind < 75 && !switching)
      return st_load(ST_SYS_TENANT, w, st_stream_line(ST_SYS_TENANT), SEM_RELAXED, SCOPE_CTA, 10);
    return st_load(ST_SYS_TENANT, w, st_shared_lines[stim.urand(st_shared_lines.size())],
                   SEM_RELAXED, SCOPE_CTA, 0);
  endfunction

  // tenant 0 reads the stream lines and shares the data lines
  function automatic wbl_req_t st_reader_request(input int s);
    int w;
    int kind;
    logic [32:0] line;
    w = stim.urand(NUM_WARP);
    kind = stim.urand(100);
    line = st_shared_lines[stim.urand(st_shared_lines.size())];
    if (kind < 30) return st_load(0, w, st_stream_line(1 + stim.urand(ST_STREAM_TENANTS)), SEM_RELAXED,
                                  SCOPE_CTA, 10);
    if (kind < 50) return st_load(0, w, st_stream_line(1 + stim.urand(ST_STREAM_TENANTS)), SEM_ACQUIRE,
                                  SCOPE_GPU, 10);
    if (kind < 75) return st_load(0, w, line, SEM_RELAXED, SCOPE_CTA, 10);
    return st_store(0, w, line, 10);
  endfunction

  // requests are made a few at a time, so the pointer tags follow the tag stores accepted so far
  task automatic st_feed(input int s, input int ops, input bit switching);
    for (int n = 0; n < ops; n++) begin
      while (agents[s].queued >= 4) @(posedge clk);
      if (s == ST_SYS_SM) push(s, st_sys_request(switching));
      else if (st_tenant_of[s] == 0) push(s, st_reader_request(s));
      else push(s, st_stream_request(s, switching));
    end
  endtask

  task automatic st_apply_weights(input logic [7:0] tenants);
    logic [7:0] weight[NUM_TENANT];
    for (int t = 0; t < NUM_TENANT; t++) begin
      if (!tenants[t]) continue;
      weight[t] = 8'(1 + stim.urand(255));
      apb_write(treg(t, TREG_SHADOW_WEIGHT), 32'(weight[t]));
    end
    apb_write(REG_APPLY, 32'(tenants));
    for (int t = 0; t < NUM_TENANT; t++) begin
      if (!tenants[t]) continue;
      wait_apply(t, 40000);
      expect_reg(treg(t, TREG_WEIGHT), 32'(weight[t]), $sformatf("WEIGHT of tenant %0d", t));
      $display("INFO stress: tenant %0d weight %0d at cycle %0d", t, weight[t], cycle);
    end
    apb_write(REG_APPLY_DONE, 32'(tenants));
    st_weight_applies++;
  endtask

  // the only apb user while the sms run: weight applies and, when switching, mode flips
  task automatic st_registers(input bit switching);
    while (st_running) begin
      repeat (200 + stim.urand(600)) @(posedge clk);
      if (!st_running) break;
      if (switching) begin
        automatic int t = 1 + stim.urand(ST_STREAM_TENANTS);
        automatic logic [1:0] mode = (st_mode[t] == MODE_SYNC) ? MODE_ASYNC : MODE_SYNC;
        apb_write(treg(t, TREG_CHECK_MODE), 32'(mode));
        st_mode_writes++;
      end
      if (stim.urand(100) < (switching ? 10 : 30)) st_apply_weights(8'(1 << stim.urand(NUM_TENANT)));
    end
  endtask

  task automatic t_stress_tag_tenants(input bit switching, input string name);
    longint start;
    longint requests;
    longint answered;
    longint tag_reads;
    longint tag_writes;
    int ops;
    ops = 100;
    void'($value$plusargs("stress_ops=%d", ops));
    st_weight_applies = 0;
    st_mode_writes = 0;
    st_straddling = 0;
    st_straddling_faults = 0;
    foreach (st_mode_written[t]) st_mode_written[t] = -1;

    // memory: tag stream timing as in the victim tests, or the usual random latency
    if (stim.urand(2) == 0) pc_memory_spread();
    else mem_set_latency(150, 400, 0);
    mem_set_stall(stim.urand(20));

    // tenants 1 to 4 on three sms each, tenant 0 on sms 13 to 15
    for (int s = 0; s < NSM; s++) st_tenant_of[s] = (s < 3 * ST_STREAM_TENANTS) ? 1 + s / 3 : 0;
    st_tenant_of[ST_SYS_SM] = ST_SYS_TENANT;
    for (int t = 0; t < NUM_TENANT; t++) begin
      if (t >= 1 && t <= ST_STREAM_TENANTS)
        st_mode[t] = switching ? 2'(1 + stim.urand(2)) : 2'(stim.urand(3));
      else st_mode[t] = switching ? MODE_SYNC : 2'(stim.urand(3));
      set_check_mode(t, st_mode[t]);
      $display("INFO %s: tenant %0d mode %0d", name, t, st_mode[t]);
    end
    st_apply_weights(8'hFF);
    set_sys_window(ST_SYS_TENANT, ST_SYS, ST_SYS_LOCAL);

    // data and system lines get a colour once and keep it
    for (int c = 0; c < NSLICE; c++) begin
      for (int k = 0; k < 2; k++) st_shared_lines.push_back(stim.ln(c, ST_SHARED + 30'(k)));
      for (int k = 0; k < ST_SYS_LOCAL; k++) st_sys_lines.push_back(stim.ln(c, ST_SYS + 30'(k)));
    end
    foreach (st_shared_lines[i]) begin
      vf_add(st_shared_lines[i]);
      push(13 + i % 3, stim.rq_tag_store(0, i, st_shared_lines[i], 4'hf, 4'(stim.urand(16))));
    end
    foreach (st_sys_lines[i]) begin
      vf_add(st_sys_lines[i]);
      push(ST_SYS_SM, stim.rq_tag_store(ST_SYS_TENANT, i, st_sys_lines[i], 4'hf, 4'(stim.urand(16))));
    end
    wait_idle();
    for (int s = 0; s < NSM; s++) set_gap(s, 0);

    // traffic
    start = cycle;
    requests = sb_requests;
    answered = sb_responses;
    tag_reads = axi_rd_tag_bursts[ST_TAG_SLICE];
    tag_writes = axi_wr_bursts[ST_TAG_SLICE];
    st_running = 1;
    st_switching = switching;
    fork
      st_registers(switching);
      begin
        for (int s = 0; s < NSM; s++)
          fork
            automatic int sm = s;
            st_feed(sm, (sm == ST_SYS_SM || st_tenant_of[sm] == 0) ? ops / 2 : ops, switching);
          join_none
        wait fork;
        st_running = 0;
      end
    join
    wait_idle(2_000_000);
    st_switching = 0;
    pc_memory_spread_stop();

    $display("INFO %s: %0d requests answered in %0d cycles, %0d tag-line reads and %0d writes in slice %0d, %0d weight applies, %0d mode writes, %0d stores across a mode write (%0d answered TAG_FAULT)",
             name, sb_responses - answered, cycle - start, axi_rd_tag_bursts[ST_TAG_SLICE] - tag_reads,
             axi_wr_bursts[ST_TAG_SLICE] - tag_writes, ST_TAG_SLICE, st_weight_applies, st_mode_writes,
             st_straddling, st_straddling_faults);
    if (sb_responses - answered != sb_requests - requests)
      fail($sformatf("%s: %0d responses to %0d requests", name, sb_responses - answered,
                     sb_requests - requests));
    if (switching && st_straddling == 0)
      fail($sformatf("%s: setup: no store was in flight across a mode write", name));
    vf_finish(name, 1);
  endtask

  task automatic stress_test(input string name, output bit found);
    found = 1;
    case (name)
      "stress_tag_tenants": t_stress_tag_tenants(0, name);
      "stress_tag_mode_switch": t_stress_tag_tenants(1, name);
      default: found = 0;
    endcase
  endtask
