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

  // other tenants keep one slice busy with gpu acquire loads, on a small warm set or, when
  // streaming, on new lines so that fills take the slice's top-priority slots
  bit aggressors_on = 0;

  task automatic aggressors_start(input int first_sm, input int first_tenant, input int slice,
                                  input logic [29:0] base, input bit streaming = 0);
    aggressors_on = 1;
    fork
      automatic int sm0 = first_sm;
      automatic int tenant0 = first_tenant;
      automatic int target = slice;
      automatic logic [29:0] lines = base;
      automatic bit misses = streaming;
      begin
        int next[NSM];
        foreach (next[s]) next[s] = 0;
        while (aggressors_on) begin
          for (int s = sm0; s < NSM; s++) begin
            automatic int t = tenant0 + (s - sm0) / 2;
            while (agents[s].queued < 64) begin
              automatic logic [29:0] offset = misses ?
                  30'(t * 'h1_0000 + (s % 2) * 'h8000 + next[s]) : 30'(t * 16 + next[s] % 16);
              automatic logic [32:0] l = stim.ln(target, lines + offset);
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

  // one request from an idle sm, timed from the cycle it is offered; the l1 holds an acquire or
  // release at its port during the marker rounds, so the handshake comes late
  task automatic timed_req(input int s, input wbl_req_t r, output wbl_rsp_t rsp,
                           output longint offered, output longint answered);
    longint accepted;
    drop_warp(s, int'(r.warp));
    push(s, r, 1);
    do @(posedge clk); while (!sm_req_valid[s]);
    offered = cycle;
    while (!(sm_req_valid[s] && sm_req_ready[s])) @(posedge clk);
    accepted = cycle;
    take_rsp(s, int'(r.warp), rsp);
    answered = accepted + agents[s].last_latency;
  endtask

  // phases of the system acquires of tenant 0 in the slices, printed while sys_trace is set; the l1
  // is a separate verilated block, so its side is seen only in the answer time
  bit sys_trace = 0;
  longint sys_trace_start = 0;
  bit [7:0] sys_trace_walking = 8'h00;
  int sys_walk_steps[8];

  for (genvar sl = 0; sl < 8; sl++) begin : g_sys_trace
    always @(posedge clk) begin
      if (sys_trace && rst_n) begin
        if (u_dut.g_slice[sl].u_slice.u_ingress.arrive_valid_reg &&
            u_dut.g_slice[sl].u_slice.u_ingress.arrival_channel == 3'd0)
          $display("TRACE %0d slice %0d marker arrives", cycle - sys_trace_start, sl);
        if (u_dut.g_slice[sl].u_slice.u_pipeline.m_squash_valid &&
            u_dut.g_slice[sl].u_slice.u_pipeline.m_squash_tenant == 3'd0)
          $display("TRACE %0d slice %0d squash of tenant 0, reason %b", cycle - sys_trace_start, sl,
                   u_dut.g_slice[sl].u_slice.u_pipeline.u_back.u_commit.reason);
        if (u_dut.g_slice[sl].u_slice.u_pipeline.u_back.u_sys.s_flip_valid &&
            u_dut.g_slice[sl].u_slice.u_pipeline.u_back.u_sys.s4_tenant == 3'd0)
          $display("TRACE %0d slice %0d flip, walk starts", cycle - sys_trace_start, sl);
        if (sys_trace_walking[sl] && !u_dut.g_slice[sl].u_slice.u_pipeline.u_back.u_sys.walk_busy[0])
          $display("TRACE %0d slice %0d walk ends", cycle - sys_trace_start, sl);
        if (u_dut.g_slice[sl].u_slice.u_pipeline.u_back.u_sys.s_walk_take &&
            u_dut.g_slice[sl].u_slice.u_pipeline.u_back.u_sys.s_walk_take_tenant == 3'd0)
          sys_walk_steps[sl]++;
      end
      sys_trace_walking[sl] <= u_dut.g_slice[sl].u_slice.u_pipeline.u_back.u_sys.walk_busy[0];
    end
  end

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
  // is answered only after every slice has flipped, so an atomic behind it reads the host's data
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

    // fills of four other tenants hold the slice's marker source back
    aggressors_start(8, 4, 2, SCOPE_REGION + 30'h1_0000, 1);
    repeat (200) @(posedge clk);
    for (int round = 0; round < 2; round++) begin
      x = stim.ln(2, SCOPE_REGION + 30'h210 + 30'(round));
      if (round == 1) begin
        // the marker of the next acquire also waits for this acquire's walk
        do_req(2, stim.rq_fence(3, 2, SEM_ACQUIRE, SCOPE_SYS), rsp);
        expect_okay(rsp, "system acquire that starts the walk");
      end
      do_req(0, stim.rq_load(3, 1, x), rsp);
      host = stim.random_line();
      host_write(x, '1, host);
      do_req(1, stim.rq_fence(3, 1, SEM_ACQUIRE, SCOPE_SYS), rsp);
      expect_okay(rsp, "system acquire fence");
      do_req(1, stim.rq_atomic(3, 1, x, AMO_ADD, 1, 0, 64'd5, 64'd0), rsp);
      expect_okay(rsp, "atomic after the system acquire");
      if (rsp.status == ST_OKAY && rsp.data[63:0] !== host[63:0])
        fail($sformatf("round %0d: atomic old value %h, expected the host's %h", round,
                       rsp.data[63:0], host[63:0]));
      do_req(1, stim.rq_fence(3, 1, SEM_RELEASE, SCOPE_SYS), rsp);
      if (rsp.status == ST_OKAY) expect_in_memory(x, "atomic after the system release");
    end
    aggressors_stop();
    wait_idle();
  endtask

  // a second system acquire waits for the walk of the first, which takes at least one slot per
  // set, and old lines met by the walk late must not hit again
  task automatic t_pm_dr3_walk_wait();
    logic [32:0] x[4];
    logic [1023:0] host[4];
    longint first_offered;
    longint first_answered;
    longint second_offered;
    longint second_answered;
    wbl_rsp_t rsp;
    set_sys_window(3, SCOPE_REGION + 30'h300, 256);
    for (int i = 0; i < 4; i++) x[i] = stim.ln(4, SCOPE_REGION + 30'h300 + 30'(i * 'h55));
    aggressors_start(8, 4, 4, SCOPE_REGION + 30'h1100);
    repeat (200) @(posedge clk);
    for (int k = 0; k < 4; k++) begin
      for (int i = 0; i < 4; i++) do_req(0, stim.rq_load(3, 0, x[i]), rsp);
      timed_req(1, stim.rq_fence(3, 1, SEM_ACQUIRE, SCOPE_SYS), rsp, first_offered,
                first_answered);
      expect_okay(rsp, "first system acquire");
      for (int i = 0; i < 4; i++) begin
        host[i] = stim.random_line();
        host_write(x[i], '1, host[i]);
      end
      timed_req(0, stim.rq_fence(3, 0, SEM_ACQUIRE, SCOPE_SYS), rsp, second_offered,
                second_answered);
      expect_okay(rsp, "second system acquire");
      $display("INFO round %0d: first acquire %0d cycles, second %0d cycles, %0d cycles apart", k,
               first_answered - first_offered, second_answered - second_offered,
               second_answered - first_offered);
      if (second_answered - first_offered <= 256)
        fail($sformatf("round %0d: second system acquire answered %0d cycles after the first was offered, before a 256-step walk",
                       k, second_answered - first_offered));
      for (int i = 0; i < 4; i++) begin
        do_req(0, stim.rq_load(3, 0, x[i]), rsp);
        expect_okay(rsp, "load after the second acquire");
        if (rsp.status == ST_OKAY && rsp.data !== host[i])
          fail($sformatf("round %0d: load of set 0x%h after the second system acquire missed the host write",
                         k, 8'(local_of(x[i]))));
      end
    end
    aggressors_stop();
    wait_idle();
  endtask

  // A marker that meets the walk is parked and answered only after a flip of its own, so a line
  // that was filled during the walk, before a host write, misses after the acquire.
  int parked_markers = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.g_slice[4].u_slice.u_pipeline.u_back.u_markers.s_park_valid &&
        u_dut.g_slice[4].u_slice.u_pipeline.u_back.u_markers.s4_tenant == 3'd3)
      parked_markers++;
  end

  task automatic t_pm_parked_marker_flip();
    logic [32:0] x;
    logic [1023:0] host;
    int parked_before;
    wbl_rsp_t rsp;
    set_sys_window(3, SCOPE_REGION + 30'h380, 16);
    aggressors_start(8, 4, 4, SCOPE_REGION + 30'h1180);
    repeat (200) @(posedge clk);
    for (int k = 0; k < 4; k++) begin
      x = stim.ln(4, SCOPE_REGION + 30'h380 + 30'(k));
      do_req(1, stim.rq_fence(3, 1, SEM_ACQUIRE, SCOPE_SYS), rsp);
      expect_okay(rsp, "system acquire that starts the walk");
      do_req(0, stim.rq_load(3, 0, x), rsp);
      expect_okay(rsp, "load during the walk");
      host = stim.random_line();
      host_write(x, '1, host);
      parked_before = parked_markers;
      do_req(0, stim.rq_fence(3, 0, SEM_ACQUIRE, SCOPE_SYS), rsp);
      expect_okay(rsp, "system acquire behind the walk");
      if (parked_markers == parked_before)
        fail($sformatf("round %0d: the marker of slice 4 met no walk", k));
      do_req(0, stim.rq_load(3, 0, x), rsp);
      expect_okay(rsp, "load after the acquire");
      if (rsp.status == ST_OKAY && rsp.data !== host)
        fail($sformatf("round %0d: load after the parked acquire missed the host write", k));
    end
    $display("INFO %0d markers of tenant 3 parked in slice 4", parked_markers);
    aggressors_stop();
    wait_idle();
  endtask

  // System acquires of four warps of sm 0 meet a walk in slice 4. The fence of warp 4 and the
  // round of the first answered load park in both of the sm's entries there, and the l1 sends the
  // markers of the other two loads only after that round, so none is answered before the walk ends.
  bit entries_watch = 0;
  bit slice4_walking = 0;
  longint slice4_walk_end = 0;
  int both_entries_cycles = 0;

  always @(posedge clk) begin
    if (rst_n && entries_watch) begin
      if (u_dut.g_slice[4].u_slice.u_pipeline.u_back.u_markers.valid_reg[1:0] == 2'b11)
        both_entries_cycles++;
      if (slice4_walking && !u_dut.g_slice[4].u_slice.u_pipeline.u_back.u_sys.walk_busy[3] &&
          slice4_walk_end == 0)
        slice4_walk_end = cycle;
    end
    slice4_walking <= u_dut.g_slice[4].u_slice.u_pipeline.u_back.u_sys.walk_busy[3];
  end

  task automatic t_sys_acquire_marker_entries();
    logic [32:0] x[4];
    logic [1023:0] host[4];
    longint answered[5];
    longint start;
    bit waiting;
    wbl_rsp_t rsp;
    set_sys_window(3, SCOPE_REGION + 30'hE80, 16);
    for (int w = 1; w <= 3; w++) x[w] = stim.ln(2, SCOPE_REGION + 30'hE80 + 30'(w));
    aggressors_start(8, 4, 4, SCOPE_REGION + 30'h1280);
    repeat (200) @(posedge clk);
    for (int round = 0; round < 2; round++) begin
      for (int w = 1; w <= 3; w++) do_req(0, stim.rq_load(3, w, x[w]), rsp);
      do_req(1, stim.rq_fence(3, 1, SEM_ACQUIRE, SCOPE_SYS), rsp);
      expect_okay(rsp, "system acquire that starts the walk");
      for (int w = 1; w <= 3; w++) begin
        host[w] = stim.random_line();
        host_write(x[w], '1, host[w]);
      end

      // three acquire loads, and an acquire fence once the first load's marker has parked in
      // slice 4, because the agent may offer the fence first and it holds the port
      slice4_walk_end = 0;
      both_entries_cycles = 0;
      entries_watch = 1;
      for (int w = 1; w <= 4; w++) begin
        drop_warp(0, w);
        answered[w] = 0;
      end
      start = cycle;
      for (int w = 1; w <= 3; w++) push(0, stim.rq_load(3, w, x[w], 4'hf, SEM_ACQUIRE, SCOPE_SYS));
      while (u_dut.g_slice[4].u_slice.u_pipeline.u_back.u_markers.valid_reg[1:0] == 2'b00 &&
             slice4_walk_end == 0)
        @(posedge clk);
      if (slice4_walk_end != 0)
        fail($sformatf("round %0d: no marker of sm 0 parked in slice 4 during the walk", round));
      push(0, stim.rq_fence(3, 4, SEM_ACQUIRE, SCOPE_SYS));
      do begin
        @(posedge clk);
        waiting = 0;
        for (int w = 1; w <= 4; w++) begin
          if (answered[w] == 0 && agents[0].responses[w].size() > 0) answered[w] = cycle;
          if (answered[w] == 0) waiting = 1;
        end
      end while (waiting && cycle - start < 100_000);
      entries_watch = 0;

      for (int w = 1; w <= 3; w++) begin
        take_rsp(0, w, rsp);
        expect_okay(rsp, "system acquire load");
        if (rsp.status == ST_OKAY && rsp.data !== host[w])
          fail($sformatf("round %0d warp %0d: system acquire load missed the host write", round, w));
      end
      take_rsp(0, 4, rsp);
      expect_okay(rsp, "system acquire fence");
      $display("INFO round %0d: walk in slice 4 ended after %0d cycles, acquires answered after %0d %0d %0d %0d, both entries held %0d cycles",
               round, slice4_walk_end - start, answered[1] - start, answered[2] - start,
               answered[3] - start, answered[4] - start, both_entries_cycles);
      if (both_entries_cycles == 0)
        fail($sformatf("round %0d: slice 4 never held two markers of sm 0", round));
      if (slice4_walk_end == 0) fail($sformatf("round %0d: the walk in slice 4 did not end", round));
      for (int w = 1; w <= 4; w++) begin
        if (answered[w] <= slice4_walk_end)
          fail($sformatf("round %0d warp %0d: system acquire answered before the walk in slice 4 ended",
                         round, w));
      end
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

  // a tag store with release races acquire loads of the same granule, with its tag line
  // present, absent and pending
  task automatic tag_store_race(input int tenant, input logic [1:0] scope, input logic [29:0] base,
                                input int runs);
    for (int run = 0; run < runs; run++) begin
      logic [32:0] g;
      logic [32:0] y;
      logic [32:0] neighbour;
      logic [3:0] old_tag;
      logic [29:0] local_line;
      longint released;
      bit seen_new;
      int okay_count;
      wbl_rsp_t rsp;
      local_line = base + 30'(run * 64);
      g = stim.ln(run + 1, local_line);
      while (model.expected_tags(g)[3:0] == 4'h5) begin
        local_line = local_line + 30'd2;
        g = stim.ln(run + 1, local_line);
      end
      old_tag = model.expected_tags(g)[3:0];
      y = stim.ln(0, base + 30'hF0 + 30'(run));
      neighbour = stim.ln(run + 1, local_line ^ 30'd1);
      if (run == 0) do_req(2, stim.rq_load(tenant, 0, g, 4'b0001, SEM_RELAXED, SCOPE_CTA, old_tag), rsp);
      if (run == 2) begin
        automatic logic [36:0] t = tag_line_addr(g);
        mem_set_slow(run + 1, t, t + 37'd63, 1500);
        push(2, stim.rq_load(tenant, 0, neighbour, 4'b0001, SEM_RELAXED, SCOPE_CTA,
                             model.expected_tags(neighbour)[3:0]));
        repeat (50) @(posedge clk);
      end
      do_req(1, stim.rq_load(tenant, 0, y, 4'b0001, SEM_RELAXED, SCOPE_CTA, model.expected_tags(y)[3:0]),
             rsp);
      released = 0;
      seen_new = 0;
      okay_count = 0;
      fork
        begin
          automatic wbl_rsp_t r0;
          repeat (40) @(posedge clk);
          do_req(0, stim.rq_tag_store(tenant, 0, g, 4'b0001, 4'h5, SEM_RELEASE, scope), r0);
          expect_okay(r0, "tag store with release");
          released = cycle;
        end
        begin
          automatic wbl_rsp_t r1;
          for (int k = 0; k < 400 && okay_count < 3; k++) begin
            automatic longint issued = cycle;
            do_req(1, stim.rq_load(tenant, 1, g, 4'b0001, SEM_ACQUIRE, scope, 4'h5), r1);
            if (r1.status == ST_TAG_FAULT) begin
              if (r1.fault_atag != old_tag)
                fail($sformatf("run %0d: faulting acquire carries atag %h, expected the old %h", run,
                               r1.fault_atag, old_tag));
              if (seen_new) fail($sformatf("run %0d: acquire faulted after tag 5 was seen", run));
              if (released != 0 && issued > released)
                fail($sformatf("run %0d: acquire issued after the release faulted", run));
              do_req(1, stim.rq_load(tenant, 2, y, 4'b0001, SEM_RELAXED, SCOPE_CTA,
                                     model.expected_tags(y)[3:0]), r1);
              if (agents[1].last_latency > 6)
                fail($sformatf("run %0d: faulting acquire invalidated the L1 (hit took %0d cycles)",
                               run, agents[1].last_latency));
            end else if (r1.status == ST_OKAY) begin
              if (r1.atags[3:0] != 4'h5)
                fail($sformatf("run %0d: acquire OKAY with atag %h", run, r1.atags[3:0]));
              seen_new = 1;
              okay_count++;
              do_req(1, stim.rq_load(tenant, 2, y, 4'b0001, SEM_RELAXED, SCOPE_CTA,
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

  task automatic t_cc_tag_store_vs_acquire();
    set_check_mode(1, MODE_SYNC);
    tag_store_race(1, SCOPE_GPU, SCOPE_REGION + 30'h500, 3);
  endtask

  // the same race on a system line at system scope; the acquire load reads memory for data but
  // takes the tags from the slice, which never refetches them
  task automatic t_cc_tag_store_vs_sys_acquire();
    set_check_mode(6, MODE_SYNC);
    set_sys_window(6, SCOPE_REGION + 30'hB00, 256);
    tag_store_race(6, SCOPE_SYS, SCOPE_REGION + 30'hB00, 3);
  endtask

  // system acquires of tenant 0 while seven tenants saturate slice 3; the walk of each acquire
  // runs on tenant 0's share of the slice
  task automatic t_fig_sys_acquire_loaded();
    localparam int ACQUIRES = 6;
    localparam int WALK_STEPS = 256;
    longint offered;
    longint answered;
    longint latency;
    longint worst;
    longint bound;
    longint weight_sum;
    longint weight_own;
    longint aggressor_answers;
    longint window_start;
    longint misses;
    logic [31:0] value;
    wbl_rsp_t rsp;
    set_sys_window(0, SCOPE_REGION + 30'h700, 64);
    for (int k = 0; k < 16; k++) do_req(0, stim.rq_load(0, 0, stim.ln(3, SCOPE_REGION + 30'h700 + 30'(k))), rsp);

    // bound from the active weights
    weight_sum = 0;
    weight_own = 0;
    for (int t = 0; t < NUM_TENANT; t++) begin
      apb_read(treg(t, TREG_WEIGHT), value);
      if (t == 0) weight_own = longint'(value[7:0]);
      weight_sum += longint'(value[7:0]);
    end
    if (weight_own == 0) weight_own = 1;
    bound = WALK_STEPS * weight_sum / weight_own + weight_sum + 400;

    aggressors_start(2, 1, 3, SCOPE_REGION + 30'h1200);
    repeat (500) @(posedge clk);
    aggressor_answers = 0;
    for (int s = 2; s < NSM; s++) aggressor_answers -= agents[s].answered;
    window_start = cycle;
    worst = 0;
    foreach (sys_walk_steps[sl]) sys_walk_steps[sl] = 0;
    sys_trace = 1;
    for (int k = 0; k < ACQUIRES; k++) begin
      sys_trace_start = cycle;
      $display("TRACE 0 acquire %0d offered", k);
      timed_req(0, stim.rq_fence(0, 1, SEM_ACQUIRE, SCOPE_SYS), rsp, offered, answered);
      $display("TRACE %0d acquire %0d answered", answered - sys_trace_start, k);
      expect_okay(rsp, "system acquire under load");
      latency = answered - offered;
      $display("INFO system acquire %0d under load: %0d cycles from offer, %0d from handshake", k,
               latency, agents[0].last_latency);
      if (latency > worst) worst = latency;
    end
    for (int s = 2; s < NSM; s++) aggressor_answers += agents[s].answered;
    $display("INFO aggressor loads answered during the acquires: %0d in %0d cycles",
             aggressor_answers, cycle - window_start);
    aggressors_stop();
    $display("FIGURE sys_acquire_loaded_latency_cycles %0d", worst);
    $display("INFO bound %0d cycles from weight %0d of %0d", bound, weight_own, weight_sum);
    a_sys_acquire_bound :
    assert (worst <= bound)
    else fail($sformatf("system acquire latency %0d above the bound %0d", worst, bound));
    wait_idle();

    // every slice walked once per acquire, and the lines loaded before the acquires miss
    repeat (2 * bound) @(posedge clk);
    sys_trace = 0;
    for (int sl = 0; sl < NSLICE; sl++) begin
      if (sys_walk_steps[sl] < ACQUIRES * WALK_STEPS)
        fail($sformatf("slice %0d took %0d walk steps for %0d acquires", sl, sys_walk_steps[sl],
                       ACQUIRES));
    end
    apb_read(treg(0, TREG_MISS_LO), value);
    misses = longint'(value);
    for (int k = 0; k < 16; k++)
      do_req(0, stim.rq_load(0, 2, stim.ln(3, SCOPE_REGION + 30'h700 + 30'(k)), 4'hf, SEM_ACQUIRE,
                             SCOPE_GPU), rsp);
    apb_read(treg(0, TREG_MISS_LO), value);
    if (longint'(value) - misses != 16)
      fail($sformatf("%0d of 16 lines from before the acquires missed", longint'(value) - misses));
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

  // a system acquire load of a system line reads memory, with the line held in the l1 and the
  // l2, and with a live mshr of the line
  task automatic t_sys_acquire_load_host();
    logic [32:0] x;
    logic [1023:0] host;
    wbl_rsp_t rsp;
    set_sys_window(5, SCOPE_REGION + 30'h900, 64);
    for (int k = 0; k < 8; k++) begin
      x = stim.ln(k, SCOPE_REGION + 30'h900 + 30'(k));
      do_req(0, stim.rq_load(5, 0, x), rsp);
      do_req(0, stim.rq_load(5, 0, x), rsp);
      host = stim.random_line();
      host_write(x, '1, host);
      do_req(0, stim.rq_load(5, 1, x, 4'hf, SEM_ACQUIRE, SCOPE_SYS), rsp);
      expect_okay(rsp, "system acquire load of a held line");
      if (rsp.status == ST_OKAY && rsp.data !== host)
        fail($sformatf("line 0x%h: system acquire load returned the cached copy, not memory", x));
    end

    // the read of the first load leaves before the host write and returns after it
    mem_set_latency(400, 400, 400);
    for (int k = 0; k < 8; k++) begin
      x = stim.ln(k, SCOPE_REGION + 30'h910 + 30'(k));
      push(1, stim.rq_load(5, k, x));
      repeat (100) @(posedge clk);
      host = stim.random_line();
      host_write(x, '1, host);
      do_req(0, stim.rq_load(5, 1, x, 4'hf, SEM_ACQUIRE, SCOPE_SYS), rsp);
      expect_okay(rsp, "system acquire load behind a live mshr");
      if (rsp.status == ST_OKAY && rsp.data !== host)
        fail($sformatf("line 0x%h: system acquire load behind a live mshr missed the host write",
                       x));
    end
    wait_idle();
  endtask

  // an sm hands data to the host: once the flag is in memory, so is every data line
  task automatic t_sys_msg_pass_to_host();
    logic [32:0] flag;
    logic [32:0] data[8];
    logic [1023:0] flag_value;
    longint released;
    bit flag_seen;
    wbl_rsp_t rsp;
    set_sys_window(2, SCOPE_REGION + 30'hA00, 64);
    mem_set_write_delay(300);
    for (int round = 0; round < 4; round++) begin
      flag = stim.ln(round, SCOPE_REGION + 30'hA00 + 30'(round * 16));
      for (int d = 0; d < 8; d++) data[d] = stim.ln(d, SCOPE_REGION + 30'hA01 + 30'(round * 16 + d));
      flag_value = stim.random_line();
      for (int d = 0; d < 8; d += 2) do_req(4, stim.rq_load(2, 0, data[d]), rsp);
      flag_seen = 0;
      released = 0;
      fork
        begin
          for (int d = 0; d < 8; d++) begin
            automatic logic [127:0] be = (d % 3 == 0) ? '1 :
                (d % 3 == 1) ? stim.sector_be(4'b0101) : 128'hFF << (8 * d);
            push(0, stim.rq_store(2, 1 + d, data[d], be, stim.random_line()));
          end
          wait_sm(0);
          if (round % 2 == 0)
            do_req(0, stim.rq_store(2, 0, flag, stim.sector_be(4'b0001), flag_value, 4'h0,
                                    SEM_RELEASE, SCOPE_SYS), rsp);
          else begin
            do_req(0, stim.rq_fence(2, 0, SEM_RELEASE, SCOPE_SYS), rsp);
            expect_okay(rsp, "system release fence");
            do_req(0, stim.rq_store(2, 0, flag, stim.sector_be(4'b0001), flag_value), rsp);
          end
          expect_okay(rsp, "flag store");
          released = cycle;
        end
        begin
          // the host polls memory every cycle
          while (!flag_seen && (released == 0 || cycle < released + 4000)) begin
            logic [1023:0] in_memory;
            @(posedge clk);
            in_memory = mem_line(flag);
            if (in_memory[255:0] == flag_value[255:0]) begin
              flag_seen = 1;
              for (int d = 0; d < 8; d++)
                expect_in_memory(data[d], $sformatf("round %0d: when the flag reached memory", round));
            end
          end
        end
      join
      if (!flag_seen) fail($sformatf("round %0d: flag not in memory 4000 cycles after its store", round));
      wait_idle();
    end
    mem_set_write_delay(0);
  endtask

  // the host hands data to an sm that holds the old lines in its l1 and the l2
  task automatic t_sys_msg_pass_from_host();
    logic [32:0] flag;
    logic [32:0] data[4];
    logic [1023:0] flag_value;
    logic [1023:0] host[4];
    bit seen;
    wbl_rsp_t rsp;
    set_sys_window(2, SCOPE_REGION + 30'hA80, 64);
    for (int round = 0; round < 2; round++) begin
      flag = stim.ln(round + 3, SCOPE_REGION + 30'hA80 + 30'(round * 8));
      for (int d = 0; d < 4; d++) begin
        data[d] = stim.ln(d + 4, SCOPE_REGION + 30'hA81 + 30'(round * 8 + d));
        do_req(1, stim.rq_load(2, 0, data[d]), rsp);
      end
      do_req(1, stim.rq_load(2, 0, flag), rsp);
      for (int d = 0; d < 4; d++) begin
        host[d] = stim.random_line();
        host_write(data[d], '1, host[d]);
      end
      flag_value = stim.random_line();
      host_write(flag, stim.sector_be(4'b0001), flag_value);
      seen = 0;
      for (int poll = 0; poll < 100 && !seen; poll++) begin
        if (round == 0) begin
          do_req(1, stim.rq_load(2, 1, flag, 4'b0001, SEM_ACQUIRE, SCOPE_SYS), rsp);
        end else begin
          do_req(1, stim.rq_fence(2, 1, SEM_ACQUIRE, SCOPE_SYS), rsp);
          do_req(1, stim.rq_load(2, 1, flag, 4'b0001), rsp);
        end
        if (rsp.status != ST_OKAY) break;
        seen = rsp.data[255:0] == flag_value[255:0];
        if (!seen) repeat (20) @(posedge clk);
      end
      if (!seen) begin
        fail($sformatf("round %0d: host flag not seen after 100 system acquires", round));
        continue;
      end
      for (int d = 0; d < 4; d++) begin
        do_req(1, stim.rq_load(2, 2, data[d]), rsp);
        if (rsp.status == ST_OKAY && rsp.data !== host[d])
          fail($sformatf("round %0d: line 0x%h after the flag is not the host's data", round,
                         data[d]));
      end
    end
    wait_idle();
  endtask

  // cycles from the end of the last reset to the first ready sm port and the first axi request
  longint reset_end = 0;
  longint first_ready = 0;
  longint first_axi = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_end <= 0;
      first_ready <= 0;
      first_axi <= 0;
    end else begin
      if (reset_end == 0) reset_end <= cycle;
      if (first_ready == 0 && sm_req_ready != '0) first_ready <= cycle;
      if (first_axi == 0 && (axi_arvalid != '0 || axi_awvalid != '0)) first_axi <= cycle;
    end
  end

  task automatic expect_reset_walk(input string what);
    wait (first_ready != 0);
    $display("INFO %s: first sm ready %0d cycles after reset", what, first_ready - reset_end);
    if (first_ready - reset_end < 256)
      fail($sformatf("%s: sm port ready %0d cycles after reset, inside the 256-cycle walk", what,
                     first_ready - reset_end));
    if (first_axi != 0 && first_axi < first_ready)
      fail($sformatf("%s: axi request %0d cycles after reset, before the walk ended", what,
                     first_axi - reset_end));
  endtask

  // resets in the middle of the tag ram walk and of system acquire rounds and epoch walks,
  // each followed by an access in the first cycle after reset
  task automatic t_sys_reset_walk();
    logic [32:0] lines[16];
    wbl_rsp_t rsp;
    for (int k = 0; k < 16; k++) lines[k] = stim.ln(k % 8, SCOPE_REGION + 30'hC00 + 30'(k));

    reset_block(8, 0);
    repeat (100) @(posedge clk);
    reset_block(8, 1);
    expect_reset_walk("reset 100 cycles into the tag ram walk");
    wait_idle();

    for (int round = 0; round < 3; round++) begin
      set_sys_window(1, SCOPE_REGION + 30'hC00, 64);
      for (int k = 0; k < 16; k++) do_req(k % 4, stim.rq_load(1, 0, lines[k]), rsp);
      aggressors_start(8, 4, 3, SCOPE_REGION + 30'h2_0000 + 30'(round * 'h8_0000), 1);
      for (int s = 0; s < 4; s++)
        for (int r = 0; r < 8; r++) begin
          push(s, stim.rq_fence(1, r, SEM_ACQUIRE, SCOPE_SYS));
          push(s, stim.rq_load(1, r, lines[(s * 4 + r) % 16]));
          push(s, stim.rq_load(1, r, lines[(s * 4 + r + 1) % 16], 4'hf, SEM_ACQUIRE, SCOPE_SYS));
        end
      repeat (150 + 97 * round) @(posedge clk);
      aggressors_stop();
      reset_block(8, 1);
      expect_reset_walk($sformatf("reset %0d during system acquire rounds", round));
    end

    set_sys_window(1, SCOPE_REGION + 30'hC00, 64);
    for (int s = 0; s < 4; s++) begin
      for (int r = 0; r < 4; r++) begin
        push(s, stim.rq_store(1, r, lines[s * 4 + r], '1, stim.random_line()));
        push(s, stim.rq_fence(1, r, SEM_RELEASE, SCOPE_SYS));
        push(s, stim.rq_fence(1, r, SEM_ACQUIRE, SCOPE_SYS));
        push(s, stim.rq_load(1, r, lines[(s * 4 + r + 1) % 16], 4'hf, SEM_ACQUIRE, SCOPE_SYS));
      end
    end
    wait_idle();
    repeat (500) @(posedge clk);
    for (int k = 0; k < 16; k++) expect_in_memory(lines[k], "after the last reset");
  endtask

  // Tenant 7 shares lines of tenant 6's system window. Its dirty data survives tenant 6's system
  // acquire, walk and stale mshr, and tenant 6's system acquire load returns it. After its acquire,
  // tenant 6 never takes tenant 7's older fill of a line in its window.
  function automatic void expect_line(input wbl_rsp_t rsp, input logic [3:0] sectors,
                                      input logic [1023:0] want, input string what);
    if (rsp.status != ST_OKAY) begin
      fail($sformatf("%s: status %0d", what, rsp.status));
      return;
    end
    for (int q = 0; q < 4; q++) begin
      if (sectors[q] && rsp.data[256*q+:256] !== want[256*q+:256])
        fail($sformatf("%s: sector %0d lost its data", what, q));
    end
  endfunction

  task automatic t_sys_shared_line();
    logic [32:0] x;
    logic [1023:0] data;
    logic [1023:0] host;
    wbl_rsp_t rsp;
    set_sys_window(6, SCOPE_REGION + 30'hD00, 64);

    // a system line of tenant 6 written whole by tenant 7, then tenant 6's walk
    for (int k = 0; k < 4; k++) begin
      x = stim.ln(2 * k, SCOPE_REGION + 30'hD00 + 30'(k));
      do_req(0, stim.rq_load(6, 0, x), rsp);
      data = stim.random_line();
      do_req(1, stim.rq_store(7, 0, x, '1, data), rsp);
      expect_okay(rsp, "store of tenant 7");
      do_req(0, stim.rq_fence(6, 1, SEM_ACQUIRE, SCOPE_SYS), rsp);
      expect_okay(rsp, "system acquire of tenant 6");
      repeat (800) @(posedge clk);
      do_req(1, stim.rq_load(7, 1, x), rsp);
      expect_line(rsp, 4'hf, data, "load of tenant 7 after the walk of tenant 6");
      do_req(0, stim.rq_load(6, 2, x), rsp);
      expect_line(rsp, 4'hf, data, "load of tenant 6 after its walk");
    end

    // tenant 7 writes sector 0 of an absent line, tenant 6 misses on sector 1 and its system
    // acquire makes that mshr stale
    mem_set_latency(600, 600, 600);
    for (int k = 0; k < 4; k++) begin
      x = stim.ln(2 * k + 1, SCOPE_REGION + 30'hD10 + 30'(k));
      data = stim.random_line();
      do_req(1, stim.rq_store(7, 2, x, stim.sector_be(4'b0001), data), rsp);
      expect_okay(rsp, "sector store of tenant 7");
      push(0, stim.rq_load(6, 3, x, 4'b0010));
      repeat (100) @(posedge clk);
      do_req(2, stim.rq_fence(6, 1, SEM_ACQUIRE, SCOPE_SYS), rsp);
      expect_okay(rsp, "system acquire of tenant 6 with its mshr pending");
      wait_idle();
      do_req(1, stim.rq_load(7, 3, x, 4'b0001), rsp);
      expect_line(rsp, 4'b0001, data, "load of tenant 7 after the stale mshr of tenant 6");
    end

    // a line of tenant 7 missing with its read on the way, the host writes it, tenant 6 acquires
    // and loads it
    for (int k = 0; k < 4; k++) begin
      x = stim.ln(k + 3, SCOPE_REGION + 30'hD20 + 30'(k));
      push(1, stim.rq_load(7, 4, x));
      repeat (100) @(posedge clk);
      host = stim.random_line();
      host_write(x, '1, host);
      do_req(0, stim.rq_fence(6, 1, SEM_ACQUIRE, SCOPE_SYS), rsp);
      expect_okay(rsp, "system acquire of tenant 6 beside the fill of tenant 7");
      do_req(0, stim.rq_load(6, 4, x), rsp);
      expect_line(rsp, 4'hf, host, "load of tenant 6 after its acquire, beside the fill of tenant 7");
      wait_idle();
    end
    mem_set_latency(150, 400, 0);

    // a system acquire load of tenant 6 on a line that tenant 7 holds dirty
    for (int k = 0; k < 4; k++) begin
      x = stim.ln(k + 4, SCOPE_REGION + 30'hD30 + 30'(k));
      data = stim.random_line();
      do_req(1, stim.rq_store(7, 5, x, '1, data), rsp);
      expect_okay(rsp, "store of tenant 7");
      do_req(0, stim.rq_load(6, 5, x, 4'hf, SEM_ACQUIRE, SCOPE_SYS), rsp);
      expect_line(rsp, 4'hf, data, "system acquire load of tenant 6 on a dirty line of tenant 7");
      do_req(1, stim.rq_load(7, 6, x), rsp);
      expect_line(rsp, 4'hf, data, "load of tenant 7 after the system acquire load");
    end
    wait_idle();

    // every line written by tenant 7 reaches memory when probed
    for (int k = 0; k < 4; k++) begin
      probe_line(8'(k), stim.ln(2 * k, SCOPE_REGION + 30'hD00 + 30'(k)), ST_OKAY);
      probe_line(8'(k + 4), stim.ln(2 * k + 1, SCOPE_REGION + 30'hD10 + 30'(k)), ST_OKAY);
      probe_line(8'(k + 8), stim.ln(k + 4, SCOPE_REGION + 30'hD30 + 30'(k)), ST_OKAY);
    end
  endtask

  task automatic scope_test(input string name, output bit found);
    found = 1;
    case (name)
      "sys_msg_pass": t_sys_msg_pass();
      "pm_dr2_stale_mshr": t_pm_dr2_stale_mshr();
      "pm_dr3_marker_ack": t_pm_dr3_marker_ack();
      "pm_dr3_walk_wait": t_pm_dr3_walk_wait();
      "pm_parked_marker_flip": t_pm_parked_marker_flip();
      "sys_acquire_marker_entries": t_sys_acquire_marker_entries();
      "pm_sys_tags": t_pm_sys_tags();
      "cc_tag_store_vs_acquire": t_cc_tag_store_vs_acquire();
      "fig_sys_acquire_loaded": t_fig_sys_acquire_loaded();
      "sys_reset_marker": t_sys_reset_marker();
      "sys_reset_walk": t_sys_reset_walk();
      "sys_acquire_load_host": t_sys_acquire_load_host();
      "sys_msg_pass_to_host": t_sys_msg_pass_to_host();
      "sys_msg_pass_from_host": t_sys_msg_pass_from_host();
      "cc_tag_store_vs_sys_acquire": t_cc_tag_store_vs_sys_acquire();
      "sys_shared_line": t_sys_shared_line();
      default: found = 0;
    endcase
  endtask
