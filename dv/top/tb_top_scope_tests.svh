  localparam logic [29:0] SCOPE_REGION = REGION + 30'h60_0000;
  localparam logic [AXI_ID_W-1:0] SYS_WRITE_ID = 8'h80;

  // system window of a tenant: every line whose local line is in first..first+count-1
  task automatic set_sys_window(input int tenant, input logic [29:0] first, input int count);
    logic [32:0] base;
    logic [32:0] limit;
    base = {first, 3'b000};
    limit = {first + 30'(count - 1), 3'b111};
    apb_write(treg(tenant, TREG_SYS_BASE_LO), {base[24:0], 7'b0});
    apb_write(treg(tenant, TREG_SYS_BASE_HI), 32'(base[32:25]));
    apb_write(treg(tenant, TREG_SYS_LIMIT_LO), {limit[24:0], 7'b0});
    apb_write(treg(tenant, TREG_SYS_LIMIT_HI), 32'(limit[32:25]));
    model.set_sys_window(tenant, base, limit);
  endtask

  // a host write to memory behind the block
  function automatic void host_write(input logic [32:0] line, input logic [127:0] be,
                                     input logic [1023:0] data);
    logic [36:0] a;
    a = data_addr_of(line);
    case (slice_of(line))
      0: begin
        g_mem[0].u_mem.poke(a, data[511:0], be[63:0]);
        g_mem[0].u_mem.poke(a + 37'd64, data[1023:512], be[127:64]);
      end
      1: begin
        g_mem[1].u_mem.poke(a, data[511:0], be[63:0]);
        g_mem[1].u_mem.poke(a + 37'd64, data[1023:512], be[127:64]);
      end
      2: begin
        g_mem[2].u_mem.poke(a, data[511:0], be[63:0]);
        g_mem[2].u_mem.poke(a + 37'd64, data[1023:512], be[127:64]);
      end
      3: begin
        g_mem[3].u_mem.poke(a, data[511:0], be[63:0]);
        g_mem[3].u_mem.poke(a + 37'd64, data[1023:512], be[127:64]);
      end
      4: begin
        g_mem[4].u_mem.poke(a, data[511:0], be[63:0]);
        g_mem[4].u_mem.poke(a + 37'd64, data[1023:512], be[127:64]);
      end
      5: begin
        g_mem[5].u_mem.poke(a, data[511:0], be[63:0]);
        g_mem[5].u_mem.poke(a + 37'd64, data[1023:512], be[127:64]);
      end
      6: begin
        g_mem[6].u_mem.poke(a, data[511:0], be[63:0]);
        g_mem[6].u_mem.poke(a + 37'd64, data[1023:512], be[127:64]);
      end
      default: begin
        g_mem[7].u_mem.poke(a, data[511:0], be[63:0]);
        g_mem[7].u_mem.poke(a + 37'd64, data[1023:512], be[127:64]);
      end
    endcase
    model.host_write(line, be, data, cycle);
  endfunction

  // slow reads of one address range and delayed write responses, per channel
  logic [36:0] mem_slow_lo[NSLICE];
  logic [36:0] mem_slow_hi[NSLICE];
  int mem_slow_cycles[NSLICE];
  int mem_write_delay[NSLICE];
  event mem_extra_apply;

  initial begin
    for (int c = 0; c < NSLICE; c++) begin
      mem_slow_lo[c] = '1;
      mem_slow_hi[c] = '0;
      mem_slow_cycles[c] = 0;
      mem_write_delay[c] = 0;
    end
  end

  for (genvar c = 0; c < NSLICE; c++) begin : g_mem_extra
    always @(mem_extra_apply) begin
      g_mem[c].u_mem.set_slow_range(mem_slow_lo[c], mem_slow_hi[c], mem_slow_cycles[c]);
      g_mem[c].u_mem.set_write_delay(mem_write_delay[c]);
    end
  end

  task automatic mem_set_slow(input int c, input logic [36:0] lo, input logic [36:0] hi,
                              input int extra);
    mem_slow_lo[c] = lo;
    mem_slow_hi[c] = hi;
    mem_slow_cycles[c] = extra;
    ->mem_extra_apply;
    @(posedge clk);
  endtask

  task automatic mem_set_write_delay(input int extra);
    for (int c = 0; c < NSLICE; c++) mem_write_delay[c] = extra;
    ->mem_extra_apply;
    @(posedge clk);
  endtask

  function automatic logic [36:0] tag_line_addr(input logic [32:0] line);
    return tag_line_addr_of(tag_base_value, local_of(line));
  endfunction

  // system write-throughs and tag-line writes seen on AXI
  longint sys_aw[NSLICE][NUM_TENANT];
  longint sys_b[NSLICE][NUM_TENANT];
  longint tag_line_writes = 0;

  initial foreach (sys_aw[c, t]) begin
    sys_aw[c][t] = 0;
    sys_b[c][t] = 0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NSLICE; c++) begin
        automatic logic [AXI_ID_W-1:0] aw_id = axi_awid[AXI_ID_W*c+:AXI_ID_W];
        automatic logic [AXI_ID_W-1:0] b_id = axi_bid[AXI_ID_W*c+:AXI_ID_W];
        if (axi_awvalid[c] && axi_awready[c]) begin
          if ((aw_id & ~8'h07) == SYS_WRITE_ID) sys_aw[c][aw_id[2:0]]++;
          else if (axi_awaddr[37*c+:37] < {REGION, 7'b0}) tag_line_writes++;
        end
        if (axi_bvalid[c] && axi_bready[c] && (b_id & ~8'h07) == SYS_WRITE_ID)
          sys_b[c][b_id[2:0]]++;
      end
    end
  end

  function automatic longint sys_writes_issued(input int tenant);
    longint n;
    n = 0;
    for (int c = 0; c < NSLICE; c++) n += sys_aw[c][tenant];
    return n;
  endfunction

  function automatic longint sys_writes_open(input int tenant);
    longint n;
    n = 0;
    for (int c = 0; c < NSLICE; c++) n += sys_aw[c][tenant] - sys_b[c][tenant];
    return n;
  endfunction

  function automatic void expect_in_memory(input logic [32:0] line, input string what);
    logic [1023:0] want;
    logic [1023:0] got;
    want = model.expected_data(line);
    got = mem_line(line);
    if (got !== want) begin
      for (int b = 0; b < 128; b++) begin
        if (got[8*b+:8] !== want[8*b+:8]) begin
          fail($sformatf("%s: line 0x%h byte %0d in memory is %h, expected %h", what, line, b,
                         got[8*b+:8], want[8*b+:8]));
          break;
        end
      end
    end
  endfunction

  // other tenants keep one slice busy with gpu acquire loads on a small warm set
  bit aggressors_on = 0;

  task automatic aggressors_start(input int first_sm, input int first_tenant, input int slice,
                                  input logic [29:0] base);
    aggressors_on = 1;
    fork
      automatic int sm0 = first_sm;
      automatic int tenant0 = first_tenant;
      automatic int target = slice;
      automatic logic [29:0] lines = base;
      begin
        int next[NSM];
        foreach (next[s]) next[s] = 0;
        while (aggressors_on) begin
          for (int s = sm0; s < NSM; s++) begin
            automatic int t = tenant0 + (s - sm0) / 2;
            while (agents[s].queued < 64) begin
              automatic logic [32:0] l = stim.ln(target, lines + 30'(t * 16 + next[s] % 16));
              push(s, stim.rq_load(t, next[s] % 48, l, 4'hf, SEM_ACQUIRE, SCOPE_GPU));
              next[s]++;
            end
          end
          @(posedge clk);
        end
      end
    join_none
  endtask

  task automatic aggressors_stop();
    aggressors_on = 0;
    @(posedge clk);
  endtask

  task automatic expect_okay(input wbl_rsp_t rsp, input string what);
    if (rsp.status != ST_OKAY) fail($sformatf("%s: status %0d", what, rsp.status));
  endtask

  // message passing through the system window, by release store and acquire load, then by
  // release fence and acquire fence
  task automatic t_sys_msg_pass();
    logic [32:0] written[$];
    set_sys_window(2, SCOPE_REGION, 64);
    for (int round = 0; round < 2; round++) begin
      for (int p = 0; p < 4; p++) begin
        fork
          automatic int pp = p;
          automatic int qq = p + 4;
          automatic int rr = round;
          begin
            automatic logic [32:0] flag = stim.ln(pp, SCOPE_REGION + 30'(rr * 32 + pp * 8));
            automatic logic [32:0] data[4];
            automatic logic [1023:0] flag_value;
            automatic wbl_rsp_t rsp;
            automatic bit seen;
            for (int d = 0; d < 4; d++) begin
              data[d] = stim.ln((pp + d + 1) % 8, SCOPE_REGION + 30'(rr * 32 + pp * 8 + 1 + d));
              written.push_back(data[d]);
            end
            written.push_back(flag);
            for (int d = 0; d < 4; d++) do_req(qq, stim.rq_load(2, 1, data[d]), rsp);
            flag_value = stim.random_line();

            // the release is answered last, after the stores of its warp
            drop_warp(pp, 1);
            for (int d = 0; d < 4; d++) push(pp, stim.rq_store(2, 1, data[d], '1, stim.random_line()));
            if (rr == 0)
              push(pp, stim.rq_store(2, 1, flag, stim.sector_be(4'b0001), flag_value, 4'h0,
                                     SEM_RELEASE, SCOPE_SYS), 1);
            else push(pp, stim.rq_fence(2, 1, SEM_RELEASE, SCOPE_SYS), 1);
            for (int n = 0; n < 5; n++) take_rsp(pp, 1, rsp);
            expect_okay(rsp, "system release");
            for (int d = 0; d < 4; d++) expect_in_memory(data[d], "after the system release");
            if (rr == 1) do_req(pp, stim.rq_store(2, 1, flag, stim.sector_be(4'b0001), flag_value), rsp);
            seen = 0;
            for (int poll = 0; poll < 200 && !seen; poll++) begin
              if (rr == 0) begin
                do_req(qq, stim.rq_load(2, 2, flag, 4'b0001, SEM_ACQUIRE, SCOPE_SYS), rsp);
              end else begin
                do_req(qq, stim.rq_fence(2, 2, SEM_ACQUIRE, SCOPE_SYS), rsp);
                do_req(qq, stim.rq_load(2, 2, flag, 4'b0001), rsp);
              end
              if (rsp.status != ST_OKAY) break;
              seen = rsp.data[255:0] == flag_value[255:0];
              if (!seen) repeat (20) @(posedge clk);
            end
            if (!seen) fail($sformatf("sm %0d: flag of sm %0d not seen after 200 polls", qq, pp));
            if (rr == 1) do_req(qq, stim.rq_fence(2, 2, SEM_ACQUIRE, SCOPE_SYS), rsp);
            for (int d = 0; d < 4; d++) push(qq, stim.rq_load(2, 3, data[d]));
            wait_sm(qq);
          end
        join_none
      end
      wait fork;
    end
    wait_idle();
    repeat (1000) @(posedge clk);
    foreach (written[i]) expect_in_memory(written[i], "at the end");
  endtask

  // a system line's fill waits for its tag line across a system acquire; the load after the
  // acquire must read the host's data
  task automatic t_pm_dr2_stale_mshr();
    logic [32:0] x;
    logic [1023:0] host;
    logic [36:0] t;
    wbl_rsp_t rsp;
    set_sys_window(2, SCOPE_REGION + 30'h100, 64);
    mem_set_latency(100, 100, 100);
    for (int k = 0; k < 4; k++) begin
      x = stim.ln(k + 2, SCOPE_REGION + 30'h100 + 30'(k * 8));
      t = tag_line_addr(x);
      mem_set_slow(k + 2, t, t + 37'd63, 1500);
      push(0, stim.rq_load(2, k, x));
      repeat (400) @(posedge clk);
      host = stim.random_line();
      host_write(x, '1, host);
      if (k % 2 == 0) do_req(1, stim.rq_fence(2, 1, SEM_ACQUIRE, SCOPE_SYS), rsp);
      else do_req(1, stim.rq_load(2, 1, stim.ln(k + 2, SCOPE_REGION + 30'h120), 4'hf, SEM_ACQUIRE,
                                  SCOPE_SYS), rsp);
      expect_okay(rsp, "system acquire");
      do_req(1, stim.rq_load(2, 2, x), rsp);
      expect_okay(rsp, "load after the acquire");
      if (rsp.status == ST_OKAY && rsp.data !== host)
        fail($sformatf("line 0x%h: load after the system acquire missed the host write", x));
      wait_idle();
    end
  endtask

  // a system release waits for the write responses of earlier write-throughs; a system acquire
  // is acknowledged only after the flip, so an atomic behind it reads the host's data
  task automatic t_pm_dr3_marker_ack();
    logic [32:0] lines[8];
    logic [32:0] x;
    logic [1023:0] host;
    longint start;
    wbl_rsp_t rsp;
    set_sys_window(3, SCOPE_REGION + 30'h200, 64);
    mem_set_latency(100, 100, 100);
    mem_set_write_delay(1500);
    for (int k = 0; k < 8; k++) begin
      lines[k] = stim.ln(k, SCOPE_REGION + 30'h200 + 30'(k));
      do_req(0, stim.rq_store(3, 0, lines[k], (k % 2) ? '1 : stim.sector_be(4'b0110),
                              stim.random_line()), rsp);
    end
    start = cycle;
    do_req(0, stim.rq_fence(3, 0, SEM_RELEASE, SCOPE_SYS), rsp);
    expect_okay(rsp, "system release fence");
    $display("INFO system release with 1500-cycle write responses: %0d cycles", cycle - start);
    if (sys_writes_issued(3) == 0) fail("no system write-through seen on AXI");
    if (sys_writes_open(3) != 0)
      fail($sformatf("system release answered with %0d write responses outstanding",
                     sys_writes_open(3)));
    for (int k = 0; k < 8; k++) expect_in_memory(lines[k], "after the system release");
    wait_idle();
    mem_set_write_delay(0);

    x = stim.ln(2, SCOPE_REGION + 30'h210);
    do_req(0, stim.rq_load(3, 1, x), rsp);
    host = stim.random_line();
    host_write(x, '1, host);
    aggressors_start(8, 4, 2, SCOPE_REGION + 30'h1000);
    repeat (200) @(posedge clk);
    do_req(1, stim.rq_fence(3, 1, SEM_ACQUIRE, SCOPE_SYS), rsp);
    expect_okay(rsp, "system acquire fence");
    do_req(1, stim.rq_atomic(3, 1, x, AMO_ADD, 1, 0, 64'd5, 64'd0), rsp);
    expect_okay(rsp, "atomic after the system acquire");
    if (rsp.status == ST_OKAY && rsp.data[63:0] !== host[63:0])
      fail($sformatf("atomic old value %h, expected the host's %h", rsp.data[63:0], host[63:0]));
    do_req(1, stim.rq_fence(3, 1, SEM_RELEASE, SCOPE_SYS), rsp);
    aggressors_stop();
    if (rsp.status == ST_OKAY) expect_in_memory(x, "atomic after the system release");
    wait_idle();
  endtask

  // back-to-back system acquires of one tenant while other tenants keep the slice busy; each
  // later load must see the host write made between them
  task automatic t_pm_dr3_walk_wait();
    logic [32:0] x;
    logic [1023:0] host;
    wbl_rsp_t rsp;
    set_sys_window(3, SCOPE_REGION + 30'h300, 64);
    x = stim.ln(4, SCOPE_REGION + 30'h300);
    do_req(0, stim.rq_load(3, 0, x), rsp);
    aggressors_start(8, 4, 4, SCOPE_REGION + 30'h1100);
    repeat (200) @(posedge clk);
    for (int k = 0; k < 4; k++) begin
      do_req(1, stim.rq_fence(3, 1, SEM_ACQUIRE, SCOPE_SYS), rsp);
      expect_okay(rsp, "first system acquire");
      host = stim.random_line();
      host_write(x, '1, host);
      do_req(0, stim.rq_fence(3, 0, SEM_ACQUIRE, SCOPE_SYS), rsp);
      expect_okay(rsp, "second system acquire");
      $display("INFO second system acquire %0d: %0d cycles", k, agents[0].last_latency);
      do_req(0, stim.rq_load(3, 0, x), rsp);
      expect_okay(rsp, "load after the second acquire");
      if (rsp.status == ST_OKAY && rsp.data !== host)
        fail($sformatf("round %0d: load after the second system acquire missed the host write", k));
    end
    aggressors_stop();
    wait_idle();
  endtask

  // a tag store to a system line is seen by another sm through a system release and acquire,
  // and the release writes no tag line to memory
  task automatic t_pm_sys_tags();
    logic [32:0] x;
    logic [15:0] old;
    logic [3:0] new_tag;
    longint writes_before;
    wbl_rsp_t rsp;
    set_sys_window(2, SCOPE_REGION + 30'h400, 64);
    for (int k = 0; k < 4; k++) begin
      x = stim.ln(2 * k + 1, SCOPE_REGION + 30'h400 + 30'(k));
      do_req(1, stim.rq_load(2, 0, x), rsp);
      old = model.expected_tags(x);
      new_tag = old[3:0] + 4'd1;
      do_req(0, stim.rq_tag_store(2, 0, x, 4'b0011, new_tag), rsp);
      expect_okay(rsp, "tag store");
      writes_before = tag_line_writes;
      do_req(0, stim.rq_fence(2, 0, SEM_RELEASE, SCOPE_SYS), rsp);
      expect_okay(rsp, "system release fence");
      if (tag_line_writes != writes_before) fail("tag-line write on AXI during the system release");
      if (k % 2 == 0) do_req(1, stim.rq_load(2, 1, x, 4'hf, SEM_ACQUIRE, SCOPE_SYS), rsp);
      else begin
        do_req(1, stim.rq_fence(2, 1, SEM_ACQUIRE, SCOPE_SYS), rsp);
        expect_okay(rsp, "system acquire fence");
        do_req(1, stim.rq_load(2, 1, x), rsp);
      end
      expect_okay(rsp, "load after the acquire");
      if (rsp.status == ST_OKAY && rsp.atags[7:0] !== {new_tag, new_tag})
        fail($sformatf("line 0x%h: atags %h after the acquire, expected %h in sectors 0 and 1", x,
                       rsp.atags, new_tag));
      do_req(1, stim.rq_load(2, 2, x, 4'b0011), rsp);
      if (rsp.status == ST_OKAY && rsp.atags[7:0] !== {new_tag, new_tag})
        fail($sformatf("line 0x%h: relaxed load atags %h, expected %h", x, rsp.atags, new_tag));
    end
    wait_idle();
  endtask

  // a tag store with gpu release races gpu acquire loads of the same granule, with its tag line
  // present, absent and pending
  task automatic t_cc_tag_store_vs_acquire();
    set_check_mode(1, MODE_SYNC);
    for (int run = 0; run < 3; run++) begin
      logic [32:0] g;
      logic [32:0] y;
      logic [32:0] neighbour;
      logic [3:0] old_tag;
      logic [29:0] local_line;
      longint released;
      bit seen_new;
      int okay_count;
      wbl_rsp_t rsp;
      local_line = SCOPE_REGION + 30'h500 + 30'(run * 64);
      g = stim.ln(run + 1, local_line);
      while (model.expected_tags(g)[3:0] == 4'h5) begin
        local_line = local_line + 30'd2;
        g = stim.ln(run + 1, local_line);
      end
      old_tag = model.expected_tags(g)[3:0];
      y = stim.ln(0, SCOPE_REGION + 30'h5F0 + 30'(run));
      neighbour = stim.ln(run + 1, local_line ^ 30'd1);
      if (run == 0) do_req(2, stim.rq_load(1, 0, g, 4'b0001, SEM_RELAXED, SCOPE_CTA, old_tag), rsp);
      if (run == 2) begin
        automatic logic [36:0] t = tag_line_addr(g);
        mem_set_slow(run + 1, t, t + 37'd63, 1500);
        push(2, stim.rq_load(1, 0, neighbour, 4'b0001, SEM_RELAXED, SCOPE_CTA,
                             model.expected_tags(neighbour)[3:0]));
        repeat (50) @(posedge clk);
      end
      do_req(1, stim.rq_load(1, 0, y, 4'b0001, SEM_RELAXED, SCOPE_CTA, model.expected_tags(y)[3:0]),
             rsp);
      released = 0;
      seen_new = 0;
      okay_count = 0;
      fork
        begin
          automatic wbl_rsp_t r0;
          repeat (40) @(posedge clk);
          do_req(0, stim.rq_tag_store(1, 0, g, 4'b0001, 4'h5, SEM_RELEASE, SCOPE_GPU), r0);
          expect_okay(r0, "tag store with release");
          released = cycle;
        end
        begin
          automatic wbl_rsp_t r1;
          for (int k = 0; k < 400 && okay_count < 3; k++) begin
            automatic longint issued = cycle;
            do_req(1, stim.rq_load(1, 1, g, 4'b0001, SEM_ACQUIRE, SCOPE_GPU, 4'h5), r1);
            if (r1.status == ST_TAG_FAULT) begin
              if (r1.fault_atag != old_tag)
                fail($sformatf("run %0d: faulting acquire carries atag %h, expected the old %h", run,
                               r1.fault_atag, old_tag));
              if (seen_new) fail($sformatf("run %0d: acquire faulted after tag 5 was seen", run));
              if (released != 0 && issued > released)
                fail($sformatf("run %0d: acquire issued after the release faulted", run));
              do_req(1, stim.rq_load(1, 2, y, 4'b0001, SEM_RELAXED, SCOPE_CTA,
                                     model.expected_tags(y)[3:0]), r1);
              if (agents[1].last_latency > 6)
                fail($sformatf("run %0d: faulting acquire invalidated the L1 (hit took %0d cycles)",
                               run, agents[1].last_latency));
            end else if (r1.status == ST_OKAY) begin
              if (r1.atags[3:0] != 4'h5)
                fail($sformatf("run %0d: acquire OKAY with atag %h", run, r1.atags[3:0]));
              seen_new = 1;
              okay_count++;
              do_req(1, stim.rq_load(1, 2, y, 4'b0001, SEM_RELAXED, SCOPE_CTA,
                                     model.expected_tags(y)[3:0]), r1);
            end else begin
              fail($sformatf("run %0d: acquire status %0d", run, r1.status));
              break;
            end
          end
          if (okay_count == 0) fail($sformatf("run %0d: tag 5 never seen", run));
        end
      join
      mem_set_slow(run + 1, '1, '0, 0);
      wait_idle();
    end
  endtask

  // system acquires of tenant 0 while seven tenants saturate slice 3; the walk of each acquire
  // runs on tenant 0's share of the slice
  task automatic t_fig_sys_acquire_loaded();
    localparam int ACQUIRES = 6;
    localparam int WALK_STEPS = 256;
    longint worst;
    longint bound;
    int weight_sum;
    int weight_own;
    wbl_rsp_t rsp;
    set_sys_window(0, SCOPE_REGION + 30'h700, 64);
    for (int k = 0; k < 16; k++) do_req(0, stim.rq_load(0, 0, stim.ln(3, SCOPE_REGION + 30'h700 + 30'(k))), rsp);
    aggressors_start(2, 1, 3, SCOPE_REGION + 30'h1200);
    repeat (500) @(posedge clk);
    weight_own = 16;
    weight_sum = 8 * 16;
    bound = longint'(WALK_STEPS * weight_sum / weight_own + weight_sum + 400);
    worst = 0;
    for (int k = 0; k < ACQUIRES; k++) begin
      do_req(0, stim.rq_fence(0, 1, SEM_ACQUIRE, SCOPE_SYS), rsp);
      expect_okay(rsp, "system acquire under load");
      $display("INFO system acquire %0d under load: %0d cycles", k, agents[0].last_latency);
      if (agents[0].last_latency > worst) worst = agents[0].last_latency;
    end
    aggressors_stop();
    $display("FIGURE sys_acquire_loaded_latency_cycles %0d", worst);
    a_sys_acquire_bound :
    assert (worst <= bound)
    else fail($sformatf("system acquire latency %0d above the bound %0d", worst, bound));
    wait_idle();
  endtask

  // reset while system release and acquire markers are in flight, an access in the first cycle
  // after reset, then system traffic again
  task automatic t_sys_reset_marker();
    logic [32:0] lines[16];
    set_sys_window(1, SCOPE_REGION + 30'h800, 64);
    mem_set_latency(100, 100, 100);
    mem_set_write_delay(400);
    for (int k = 0; k < 16; k++) lines[k] = stim.ln(k % 8, SCOPE_REGION + 30'h800 + 30'(k));
    for (int s = 0; s < 4; s++) begin
      for (int r = 0; r < 4; r++) begin
        push(s, stim.rq_store(1, r, lines[(s * 4 + r) % 16], '1, stim.random_line()));
        push(s, stim.rq_fence(1, r, SEM_RELEASE, SCOPE_SYS));
        push(s, stim.rq_fence(1, r, SEM_ACQUIRE, SCOPE_SYS));
        push(s, stim.rq_load(1, r, lines[(s * 4 + r + 1) % 16]));
      end
    end
    repeat (300) @(posedge clk);
    reset_block(8, 1);
    mem_set_write_delay(0);
    set_sys_window(1, SCOPE_REGION + 30'h800, 64);
    for (int s = 0; s < 4; s++) begin
      for (int r = 0; r < 4; r++) begin
        push(s, stim.rq_store(1, r, lines[(s * 4 + r) % 16], '1, stim.random_line()));
        push(s, stim.rq_fence(1, r, SEM_RELEASE, SCOPE_SYS));
        push(s, stim.rq_fence(1, r, SEM_ACQUIRE, SCOPE_SYS));
        push(s, stim.rq_load(1, r, lines[(s * 4 + r + 1) % 16], 4'hf, SEM_ACQUIRE, SCOPE_SYS));
      end
    end
    wait_idle();
    repeat (500) @(posedge clk);
    for (int k = 0; k < 16; k++) expect_in_memory(lines[k], "after reset");
  endtask

  task automatic scope_test(input string name, output bit found);
    found = 1;
    case (name)
      "sys_msg_pass": t_sys_msg_pass();
      "pm_dr2_stale_mshr": t_pm_dr2_stale_mshr();
      "pm_dr3_marker_ack": t_pm_dr3_marker_ack();
      "pm_dr3_walk_wait": t_pm_dr3_walk_wait();
      "pm_sys_tags": t_pm_sys_tags();
      "cc_tag_store_vs_acquire": t_cc_tag_store_vs_acquire();
      "fig_sys_acquire_loaded": t_fig_sys_acquire_loaded();
      "sys_reset_marker": t_sys_reset_marker();
      default: found = 0;
    endcase
  endtask
