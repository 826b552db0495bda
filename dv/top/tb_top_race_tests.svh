  // requests that meet on one line, resource or register

  localparam logic [29:0] RACE_REGION = REGION + 30'hE0_0000;

  // axi events of the write-error and ordering checks
  logic [36:0] race_aw_addr[NSLICE][256];
  longint race_w_last[NSLICE];
  longint race_b_error_cycle[NSLICE][$];
  logic [36:0] race_b_error_addr[NSLICE][$];
  longint race_rsp_cycle[NSM][NUM_WARP];
  longint race_rsp_at[NSM][256];
  typedef struct {
    logic [2:0] op;
    logic [7:0] id;
    longint accepted;
  } race_accept_t;
  race_accept_t race_accepts[NSM][$];
  longint race_clear_cycle = -1;
  longint race_irq_rise = -1;
  longint race_irq_fall = -1;
  bit race_irq_prev = 0;

  initial begin
    for (int c = 0; c < NSLICE; c++) race_w_last[c] = -1;
    foreach (race_rsp_cycle[s, w]) race_rsp_cycle[s][w] = -1;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NSLICE; c++) begin
        if (axi_awvalid[c] && axi_awready[c])
          race_aw_addr[c][axi_awid[AXI_ID_W*c+:AXI_ID_W]] = axi_awaddr[37*c+:37];
        if (axi_wvalid[c] && axi_wready[c] && axi_wlast[c]) race_w_last[c] = cycle;
        if (axi_bvalid[c] && axi_bready[c] && axi_bresp[2*c+1]) begin
          race_b_error_cycle[c].push_back(cycle);
          race_b_error_addr[c].push_back(race_aw_addr[c][axi_bid[AXI_ID_W*c+:AXI_ID_W]]);
        end
      end
      for (int s = 0; s < NSM; s++) begin
        if (sm_rsp_valid[s]) begin
          race_rsp_cycle[s][sm_rsp_warp[6*s+:6]] = cycle;
          race_rsp_at[s][sm_rsp_id[8*s+:8]] = cycle;
        end
        if (sm_req_valid[s] && sm_req_ready[s]) begin
          automatic race_accept_t a;
          a.op = sm_req_op[3*s+:3];
          a.id = sm_req_id[8*s+:8];
          a.accepted = cycle;
          race_accepts[s].push_back(a);
          if (race_accepts[s].size() > 64) void'(race_accepts[s].pop_front());
        end
      end
      if (apb_psel && apb_penable && apb_pready && apb_pwrite && apb_paddr == REG_ERR_STATUS)
        race_clear_cycle = cycle;
      if (irq_error && !race_irq_prev) race_irq_rise = cycle;
      if (!irq_error && race_irq_prev) race_irq_fall = cycle;
    end
    race_irq_prev = irq_error;
  end

  // every ready, valid and interrupt output while reset is held
  bit race_reset_watch = 0;
  int race_reset_edges = 0;
  int race_reset_faults = 0;
  always @(posedge clk) begin
    race_reset_edges <= rst_n ? 0 : race_reset_edges + 1;
    if (race_reset_watch && !rst_n && race_reset_edges >= 1) begin
      if (sm_req_ready != '0 || sm_rsp_valid != '0 || axi_awvalid != '0 || axi_wvalid != '0 ||
          axi_bready != '0 || axi_arvalid != '0 || axi_rready != '0 || probe_req_ready ||
          probe_rsp_valid || apb_pready || irq_fault != '0 || irq_error) begin
        race_reset_faults++;
        if (race_reset_faults <= 4)
          fail($sformatf("output active in reset: irq_fault %h irq_error %0d sm ready %h rsp valid %h", irq_fault,
                         irq_error, sm_req_ready, sm_rsp_valid));
      end
    end
  end

  function automatic void race_set_write_delay(input int c, input int extra);
    mem_write_delay[c] = extra;
    ->mem_extra_apply;
  endfunction

  // lines of the failing write range, the same local lines in every channel
  function automatic logic [32:0] err_line(input int c, input int k);
    return stim.ln(c, RACE_REGION + 30'h100 + 30'(k));
  endfunction

  // ten bytes inside one sector; a store of whole sectors to an absent line is installed, so only
  // a store like this one goes around the l2
  function automatic logic [127:0] race_partial_be(input int sector);
    logic [127:0] be;
    be = '0;
    for (int b = 4; b < 14; b++) be[32*sector+b] = 1'b1;
    return be;
  endfunction

  function automatic wbl_req_t err_store(input int c, input int k);
    return stim.rq_store(0, k % 48, err_line(c, k), race_partial_be(1), stim.random_line());
  endfunction

  task automatic race_expect_err(input logic [31:0] status, input logic [36:0] addr, input string what);
    logic [31:0] v;
    logic [31:0] vhi;
    apb_read(REG_ERR_STATUS, v);
    if (v !== status) fail($sformatf("%s: ERR_STATUS 0x%h, expected 0x%h", what, v, status));
    apb_read(REG_ERR_ADDR_LO, v);
    apb_read(REG_ERR_ADDR_HI, vhi);
    if ({vhi[4:0], v} !== addr) fail($sformatf("%s: ERR_ADDR 0x%h, expected 0x%h", what, {vhi[4:0], v}, addr));
  endtask

  task automatic race_clear_errors();
    apb_write(REG_ERR_STATUS, 32'h3);
    @(posedge clk);
    if (irq_error) fail("irq_error high after ERR_STATUS was cleared");
  endtask

  // ERR_STATUS: the first error is kept, later ones set MULTIPLE, the lowest slice wins a tie,
  // and a clear that meets an error does not lose it
  task automatic t_cc_err_status_races();
    logic [36:0] lo;
    logic [36:0] hi;
    logic [31:0] v;
    int n2;
    int n6;
    int natural;
    int offset;
    int ties;
    int lead;
    int met;
    bit seen;
    wbl_rsp_t rsp;
    mem_set_latency(0, 0, 100);
    mem_set_stall(0);
    lo = data_addr_of(err_line(2, 0));
    hi = data_addr_of(err_line(2, 63)) + 37'd127;
    mem_set_write_error(2, lo, hi);
    mem_set_write_error(6, lo, hi);

    // one error, then a second one from another slice
    n2 = race_b_error_cycle[2].size();
    race_irq_rise = -1;
    do_req(0, err_store(2, 0), rsp);
    expect_okay(rsp, "store written around a failing address");
    seen = 0;
    for (int k = 0; k < 5000 && !seen; k++) begin
      @(posedge clk);
      seen = race_b_error_cycle[2].size() > n2;
    end
    if (!seen) begin
      fail("no failing write response on slice 2");
      return;
    end
    repeat (10) @(posedge clk);
    if (race_irq_rise < 0 || race_irq_rise - race_b_error_cycle[2][n2] > 9)
      fail($sformatf("irq_error rose at %0d, failing response at %0d", race_irq_rise, race_b_error_cycle[2][n2]));
    race_expect_err(32'h0000_0021, race_b_error_addr[2][n2], "first error");
    n6 = race_b_error_cycle[6].size();
    do_req(1, err_store(6, 0), rsp);
    seen = 0;
    for (int k = 0; k < 5000 && !seen; k++) begin
      @(posedge clk);
      seen = race_b_error_cycle[6].size() > n6;
    end
    repeat (10) @(posedge clk);
    race_expect_err(32'h0000_0023, race_b_error_addr[2][n2], "second error while VALID is set");
    apb_write(REG_ERR_STATUS, 32'h2);
    race_expect_err(32'h0000_0021, race_b_error_addr[2][n2], "MULTIPLE cleared alone");
    if (!irq_error) fail("irq_error low while VALID is still set");
    race_irq_fall = -1;
    apb_write(REG_ERR_STATUS, 32'h1);
    lead = int'(race_irq_fall - race_clear_cycle);
    $display("INFO cc_err_status_races: irq_error falls %0d cycles after the clearing write's last cycle", lead);
    @(posedge clk);
    if (irq_error) fail("irq_error high after VALID was cleared");
    apb_read(REG_ERR_STATUS, v);
    if (v[1:0] != 2'b00) fail($sformatf("ERR_STATUS 0x%h after both clears", v));

    // slices 2 and 6 fail in the same cycle or one or two cycles apart; the per-channel write
    // delay is steered by the difference measured in the previous trial
    offset = 0;
    natural = 0;
    ties = 0;
    for (int trial = 0; trial < 12; trial++) begin
      automatic int target = (trial == 0) ? 0 : ((trial - 1) % 5) - 2;
      automatic longint b2;
      automatic longint b6;
      automatic int first;
      automatic logic [36:0] first_addr;
      if (trial > 0) offset = target - natural;
      if (offset < -90) offset = -90;
      race_set_write_delay(2, 100 + offset);
      race_set_write_delay(6, 100);
      @(posedge clk);
      n2 = race_b_error_cycle[2].size();
      n6 = race_b_error_cycle[6].size();
      drop_warp(2, (1 + trial) % 48);
      drop_warp(6, (1 + trial) % 48);
      push(2, err_store(2, 1 + trial));
      push(6, err_store(6, 1 + trial));
      seen = 0;
      for (int k = 0; k < 5000 && !seen; k++) begin
        @(posedge clk);
        seen = race_b_error_cycle[2].size() > n2 && race_b_error_cycle[6].size() > n6;
      end
      if (!seen) begin
        fail($sformatf("trial %0d: failing write responses not seen on slices 2 and 6", trial));
        break;
      end
      repeat (12) @(posedge clk);
      b2 = race_b_error_cycle[2][n2];
      b6 = race_b_error_cycle[6][n6];
      natural = int'(b2 - b6) - offset;
      first = (b6 < b2) ? 6 : 2;
      first_addr = (first == 6) ? race_b_error_addr[6][n6] : race_b_error_addr[2][n2];
      if (b2 == b6) ties++;
      race_expect_err(32'h3 | (32'(first) << 4), first_addr,
                      $sformatf("slice 2 failing at %0d, slice 6 at %0d", b2, b6));
      race_clear_errors();
    end
    $display("INFO cc_err_status_races: %0d of 12 two-slice trials failed in the same cycle", ties);
    if (ties == 0) fail("no trial produced write errors of two slices in the same cycle");
    race_set_write_delay(2, 0);
    race_set_write_delay(6, 0);
    @(posedge clk);

    // a clear whose last cycle lands around the failing response; an error that was not yet
    // visible at the clear must be recorded after it
    lead = 0;
    met = 0;
    for (int trial = 0; trial < 16; trial++) begin
      automatic longint w0 = race_w_last[2];
      automatic longint cw;
      automatic longint cb;
      automatic longint rise;
      automatic longint target;
      automatic logic [31:0] status;
      n2 = race_b_error_cycle[2].size();
      race_irq_rise = -1;
      race_clear_cycle = -1;
      drop_warp(3, (20 + trial) % 48);
      push(3, err_store(2, 20 + trial));
      seen = 0;
      for (int k = 0; k < 5000 && !seen; k++) begin
        @(posedge clk);
        seen = race_w_last[2] != w0;
      end
      if (!seen) begin
        fail($sformatf("clear trial %0d: no write burst on slice 2", trial));
        break;
      end
      if (trial > 0) begin
        target = race_w_last[2] + lead - 6 + trial;
        while (cycle < target) @(posedge clk);
        apb_write(REG_ERR_STATUS, 32'h3);
      end
      seen = 0;
      for (int k = 0; k < 5000 && !seen; k++) begin
        @(posedge clk);
        seen = race_b_error_cycle[2].size() > n2;
      end
      repeat (20) @(posedge clk);
      cb = race_b_error_cycle[2][n2];
      cw = race_clear_cycle;
      rise = race_irq_rise;
      if (trial == 0) begin
        // the clear takes about three cycles from the call to its last cycle
        lead = int'(cb - race_w_last[2]) - 3;
        race_clear_errors();
        continue;
      end
      apb_read(REG_ERR_STATUS, status);
      if (rise < 0) fail($sformatf("clear trial %0d: failing response at %0d, clear ending at %0d, irq_error never rose",
                                   trial, cb, cw));
      else if (rise > cw && !status[0])
        fail($sformatf("clear trial %0d: error at %0d lost by the clear ending at %0d (irq_error rose at %0d)", trial,
                       cb, cw, rise));
      else if (rise < cw && status[0])
        fail($sformatf("clear trial %0d: error visible at %0d survived the clear ending at %0d", trial, rise, cw));
      if (cb <= cw && (rise < 0 || rise >= cw)) met++;
      race_clear_errors();
    end
    $display("INFO cc_err_status_races: %0d clears met an error that was not yet visible", met);
    if (met == 0) fail("no clear met a failing response before it became visible");
    mem_set_write_error(2, '1, '0);
    mem_set_write_error(6, '1, '0);
    mem_set_latency(40, 120, 0);
    wait_idle();
  endtask

  // a maintenance command completes only after every memory write outstanding at that point has
  // its response; written-around lines are selected by the range, or lie outside it
  task automatic t_cc_flush_write_around(input bit selected);
    logic [32:0] around[8];
    logic [32:0] dirty[8];
    logic [32:0] base;
    logic [32:0] limit;
    logic [31:0] v;
    longint started;
    int polls;
    wbl_rsp_t rsp;
    for (int k = 0; k < 8; k++) dirty[k] = stim.ln(k, RACE_REGION + 30'h1010 + 30'(k));
    for (int round = 0; round < 2; round++) begin
      automatic int op = (round == 0) ? MAINT_FLUSH : MAINT_INVAL;
      for (int k = 0; k < 8; k++) around[k] = stim.ln(k, RACE_REGION + 30'h1000 + 30'(32 * round + k));
      if (op == MAINT_FLUSH)
        for (int k = 0; k < 8; k++) do_req(k, stim.rq_store(0, 1, dirty[k], '1, stim.random_line()), rsp);
      wait_idle();
      mem_set_write_delay(1500);
      for (int k = 0; k < 8; k++) begin
        do_req(k, stim.rq_store(0, 0, around[k], race_partial_be(2), stim.random_line()), rsp);
        expect_okay(rsp, "partial store to an absent line");
      end
      begin
        automatic int open_writes = 0;
        for (int k = 0; k < 8; k++) if (line_write_pending(around[k])) open_writes++;
        if (open_writes == 0) fail("no write-around outstanding when the command starts");
      end
      if (selected) begin
        base = {RACE_REGION + 30'h1000, 3'b000};
        limit = {RACE_REGION + 30'h103F, 3'b111};
      end else begin
        base = {RACE_REGION + 30'h8000, 3'b000};
        limit = {RACE_REGION + 30'h80FF, 3'b111};
      end
      maint_program(op, SEL_RANGE, 0, base, limit, 16);
      started = cycle;
      apb_write(REG_MAINT_START, 32'h1);
      polls = 0;
      do begin
        apb_read(REG_MAINT_START, v);
        polls++;
      end while (v[0] && polls < 20000);
      if (v[0]) fail("maintenance command not done");
      for (int k = 0; k < 8; k++) begin
        if (line_write_pending(around[k]))
          fail($sformatf("%s %s done %0d cycles after its start with the write-around of line 0x%h outstanding",
                         op == MAINT_FLUSH ? "flush" : "invalidate", selected ? "of the line" : "of another range",
                         cycle - started, around[k]));
        if (op == MAINT_FLUSH && selected && line_write_pending(dirty[k]))
          fail($sformatf("flush done with the write-back of line 0x%h outstanding", dirty[k]));
      end
      $display("INFO %s round %0d: command done %0d cycles after its start", test_name, round, cycle - started);
      expect_reg(REG_MAINT_DONE, 32'h1, "MAINT_DONE");
      apb_write(REG_MAINT_DONE, 32'h1);
      mem_set_write_delay(0);
      wait_idle();
      for (int k = 0; k < 4000 && !mix_memory_idle(); k++) @(posedge clk);
      for (int k = 0; k < 8; k++) begin
        expect_in_memory(around[k], "written-around line");
        if (op == MAINT_FLUSH && selected) expect_in_memory(dirty[k], "flushed line");
      end
    end
    for (int k = 0; k < 8; k++) push(8 + k, stim.rq_load(0, 2, around[k]));
    wait_idle();
  endtask

  // a start while a command runs has no effect, and fields rewritten meanwhile go to the next one
  task automatic t_cc_maint_start_busy();
    logic [32:0] ranged[8];
    logic [32:0] unranged[8];
    logic [31:0] v;
    int polls;
    longint started;
    wbl_rsp_t rsp;
    for (int k = 0; k < 8; k++) begin
      ranged[k] = stim.ln(k, RACE_REGION + 30'h1800 + 30'(k));
      unranged[k] = stim.ln(k, RACE_REGION + 30'h1900 + 30'(k));
      push(k, stim.rq_store(0, 0, ranged[k], '1, stim.random_line()));
      push(8 + k, stim.rq_store(0, 0, unranged[k], '1, stim.random_line()));
    end
    wait_idle();
    mem_set_write_delay(1500);
    maint_program(MAINT_FLUSH, SEL_RANGE, 0, {RACE_REGION + 30'h1800, 3'b000}, {RACE_REGION + 30'h1807, 3'b111}, 16);
    started = cycle;
    apb_write(REG_MAINT_START, 32'h1);

    // flush everything next time, and try to start it now
    apb_write(REG_MAINT_CMD, {8'd0, 8'd16, 5'd0, 3'd0, 2'd0, 2'(SEL_ALL), 3'd0, 1'(MAINT_FLUSH)});
    apb_write(REG_MAINT_START, 32'h1);
    expect_reg(REG_MAINT_CMD, 32'h0010_0000, "MAINT_CMD rewritten while the command runs");
    expect_reg(REG_MAINT_START, 32'h1, "MAINT_START while the command runs");
    polls = 0;
    do begin
      apb_read(REG_MAINT_START, v);
      polls++;
    end while (v[0] && polls < 20000);
    $display("INFO cc_maint_start_busy: first command done after %0d cycles", cycle - started);
    expect_reg(REG_MAINT_DONE, 32'h1, "MAINT_DONE after the first command");
    repeat (3000) @(posedge clk);
    expect_reg(REG_MAINT_START, 32'h0, "MAINT_START 3,000 cycles after the first command");
    mem_set_write_delay(0);
    wait_idle();
    for (int k = 0; k < 4000 && !mix_memory_idle(); k++) @(posedge clk);
    for (int k = 0; k < 8; k++) begin
      expect_in_memory(ranged[k], "line of the range");
      if (mem_line(unranged[k]) === model.expected_data(unranged[k]))
        fail($sformatf("line 0x%h outside the range was written back by the ignored start", unranged[k]));
    end

    // the next start uses the rewritten fields and clears MAINT_DONE
    mem_set_write_delay(1500);
    apb_write(REG_MAINT_START, 32'h1);
    expect_reg(REG_MAINT_DONE, 32'h0, "MAINT_DONE once the next command starts");
    polls = 0;
    do begin
      apb_read(REG_MAINT_START, v);
      polls++;
    end while (v[0] && polls < 20000);
    if (v[0]) fail("second command not done");
    mem_set_write_delay(0);
    wait_idle();
    for (int k = 0; k < 4000 && !mix_memory_idle(); k++) @(posedge clk);
    for (int k = 0; k < 8; k++) expect_in_memory(unranged[k], "line flushed by the second command");
    for (int k = 0; k < 8; k++) begin
      push(k, stim.rq_load(0, 1, unranged[k]));
      push(8 + k, stim.rq_load(0, 1, ranged[k]));
    end
    wait_idle();
  endtask

  // markers that each l1 sends to the request crossbar
  localparam int RACE_FLIT_W = 651;
  localparam int RACE_FLIT_OP_LSB = 628;
  localparam logic [2:0] RACE_OP_MARKER = 3'd5;
  longint race_markers[NSM];

  initial foreach (race_markers[s]) race_markers[s] = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < NSM; s++)
        if (u_dut.l1_xreq_valid[s] && u_dut.l1_xreq_ready[s] &&
            u_dut.l1_xreq_flit[RACE_FLIT_W*s+RACE_FLIT_OP_LSB+:3] == RACE_OP_MARKER)
          race_markers[s]++;
    end
  end

  // a malformed release neither waits for the earlier writes of its warp nor counts as one
  task automatic t_cc_malformed_release();
    wbl_rsp_t rsp;
    // Ready depends on the request presented, so the port is opened by a first request. It is
    // answered before the timed cases, which keeps the tag RAM clear after reset out of their times.
    do_req(0, stim.rq_fence(0, 0, SEM_RELEASE, SCOPE_CTA), rsp);
    set_check_mode(0, MODE_SYNC);
    for (int k = 0; k < 6; k++) begin
      automatic int sl = k % 8;
      automatic int s = k;
      automatic logic [32:0] line = stim.ln(sl, RACE_REGION + 30'h2000 + 30'(k * 64));
      automatic logic [36:0] tag_addr = tag_line_addr(line);
      automatic logic [15:0] tags = model.expected_tags(line);
      automatic wbl_req_t bad;
      automatic wbl_rsp_t first;
      automatic wbl_rsp_t second;
      automatic wbl_rsp_t third;
      automatic longint offered;
      automatic longint markers;
      case (k)
        0: begin
          bad = stim.rq_store(0, 0, line, stim.sector_be(4'b0001), stim.random_line(), tags[3:0], SEM_RELEASE,
                              SCOPE_GPU);
          bad.be[100] = 1'b1;
        end
        1: begin
          bad = stim.rq_store(0, 0, line, '0, stim.random_line(), tags[3:0], SEM_RELEASE, SCOPE_SYS);
          bad.sectors = 4'b0001;
        end
        2: bad = stim.rq_tag_store(0, 0, line, 4'b0000, 4'h3, SEM_RELEASE, SCOPE_GPU);
        3: bad = stim.rq_atomic(0, 0, line, AMO_ADD, 0, 2, 64'd1, 64'd0, tags[3:0], SEM_ACQ_REL, SCOPE_SYS);
        4: bad = stim.rq_load(0, 0, line, 4'hf, SEM_RELEASE, SCOPE_GPU, tags[3:0]);
        default: begin
          bad = stim.rq_fence(0, 0, SEM_RELEASE, SCOPE_GPU);
          bad.op = 3'd6;
        end
      endcase

      // the earlier store waits for its tag line, which memory holds back
      mem_set_slow(sl, tag_addr, tag_addr + 37'd63, 1500);
      drop_warp(s, 0);
      race_accepts[s].delete();
      offered = cycle;
      push(s, stim.rq_store(0, 0, line, stim.sector_be(4'b0010), stim.random_line(), tags[7:4]));
      repeat (40) @(posedge clk);
      markers = race_markers[s];
      push(s, bad, 1);
      take_rsp(s, 0, first);
      if (race_markers[s] != markers)
        fail($sformatf("case %0d: %0d markers sent for the malformed release", k, race_markers[s] - markers));
      if (first.status != ST_REQ_ERROR)
        fail($sformatf("case %0d: first answer of the warp has status %0d, expected REQ_ERROR of the malformed release",
                       k, first.status));
      else if (cycle - offered > 240)
        fail($sformatf("case %0d: malformed release answered %0d cycles after it was offered", k, cycle - offered));
      push(s, stim.rq_fence(0, 0, SEM_RELEASE, SCOPE_GPU), 1);
      take_rsp(s, 0, second, 20000);
      take_rsp(s, 0, third, 20000);
      if (second.status != ST_OKAY || third.status != ST_OKAY)
        fail($sformatf("case %0d: store and release fence answered %0d and %0d", k, second.status, third.status));
      begin
        automatic longint store_answer = -1;
        automatic longint fence_answer = -1;
        foreach (race_accepts[s][i]) begin
          if (race_accepts[s][i].accepted < offered - 40) continue;
          if (race_accepts[s][i].op == OP_STORE && store_answer < 0)
            store_answer = race_rsp_at[s][race_accepts[s][i].id];
          if (race_accepts[s][i].op == OP_FENCE) fence_answer = race_rsp_at[s][race_accepts[s][i].id];
        end
        if (fence_answer < store_answer)
          fail($sformatf("case %0d: release fence answered at %0d, before the earlier store at %0d", k, fence_answer,
                         store_answer));
      end
      mem_set_slow(sl, '1, '0, 0);
      wait_idle();
    end
    set_check_mode(0, MODE_OFF);
  endtask

  // a probe of a line with a fill pending waits for the store and the atomic parked on the fill
  task automatic t_cc_probe_parked_writes();
    wait (probe_req_ready);
    repeat (4) @(posedge clk);
    for (int k = 0; k < 8; k++) begin
      automatic logic [32:0] x = stim.ln(k, RACE_REGION + 30'h3000 + 30'(k));
      automatic logic [36:0] a = data_addr_of(x);
      automatic longint reads = axi_rd_data_bursts[k];
      automatic longint store_done;
      automatic longint atomic_done;
      automatic wbl_rsp_t rsp;
      mem_set_slow(k, a, a + 37'd127, 600);
      drop_warp(k, 0);
      drop_warp(8 + k, 1);
      drop_warp((k + 4) % 8, 2);
      push(k, stim.rq_load(0, 0, x));
      repeat (60) @(posedge clk);
      push(8 + k, stim.rq_store(0, 1, x, stim.sector_be(4'b0010), stim.random_line()));
      repeat (20) @(posedge clk);
      push((k + 4) % 8, stim.rq_atomic(0, 2, x, AMO_ADD, 1, 64 + 8 * k, 64'h0101_0101_0101_0101, 64'd0));
      repeat (40) @(posedge clk);
      probe_send(8'(k), x, 1);
      repeat (20) @(posedge clk);
      push(8 + ((k + 1) % 8), stim.rq_load(0, 3, x));
      probe_expect(8'(k), ST_OKAY, 20000);
      wait_idle();
      store_done = race_rsp_cycle[8+k][1];
      atomic_done = race_rsp_cycle[(k+4)%8][2];
      if (probe_answered_at[k] >= 0 && (probe_answered_at[k] < store_done || probe_answered_at[k] < atomic_done))
        fail($sformatf("probe of line 0x%h answered at %0d, before the parked store (%0d) or atomic (%0d)", x,
                       probe_answered_at[k], store_done, atomic_done));
      if (axi_rd_data_bursts[k] - reads < 2)
        fail($sformatf("line 0x%h read %0d times, the load after the probe must read memory", x,
                       axi_rd_data_bursts[k] - reads));
      mem_set_slow(k, '1, '0, 0);
      do_req(12, stim.rq_load(0, 4, x, 4'hf, SEM_ACQUIRE, SCOPE_GPU), rsp);
    end
    wait_idle();
  endtask

  // an apply waits for the tenant's outstanding memory writes, takes shadow values written while
  // it waits, and ignores a second start
  task automatic t_cc_apply_waits_writes();
    logic [32:0] around[8];
    logic [31:0] v;
    longint last_busy;
    longint written;
    int polls;
    bit pending;
    wbl_rsp_t rsp;
    mem_set_write_delay(1500);
    for (int k = 0; k < 8; k++) begin
      around[k] = stim.ln(k, RACE_REGION + 30'h4000 + 30'(k));
      do_req(k, stim.rq_store(3, 0, around[k], race_partial_be(3), stim.random_line()), rsp);
    end
    pending = 0;
    for (int k = 0; k < 8; k++) if (line_write_pending(around[k])) pending = 1;
    if (!pending) fail("no write-around of tenant 3 outstanding when the apply starts");
    apb_write(treg(3, TREG_SHADOW_WEIGHT), 32'd5);
    apb_write(REG_APPLY, 32'h0000_0008);
    repeat (200) @(posedge clk);
    drop_warp(0, 5);
    push(0, stim.rq_load(3, 5, stim.ln(2, RACE_REGION + 30'h4100)));
    apb_write(treg(3, TREG_SHADOW_WEIGHT), 32'd7);
    apb_write(treg(3, TREG_SHADOW_QUOTA), 32'd20);
    apb_write(REG_APPLY, 32'h0000_0008);
    last_busy = -1;
    polls = 0;
    do begin
      apb_read(REG_APPLY, v);
      pending = 0;
      for (int k = 0; k < 8; k++) if (line_write_pending(around[k])) pending = 1;
      if (v[3]) last_busy = cycle;
      else if (pending) fail("apply of tenant 3 done while a write of the tenant is outstanding");
      polls++;
    end while (v[3] && polls < 5000);
    if (v[3]) fail("apply of tenant 3 not done");
    expect_reg(REG_APPLY_DONE, 32'h0000_0008, "APPLY_DONE");
    expect_reg(treg(3, TREG_WEIGHT), 32'd7, "WEIGHT taken from a shadow written during the apply");
    expect_reg(treg(3, TREG_QUOTA), 32'd20, "QUOTA taken from a shadow written during the apply");
    wait_idle();
    if (race_rsp_cycle[0][5] <= last_busy)
      fail($sformatf("load of tenant 3 answered at %0d, while the apply was still running at %0d", race_rsp_cycle[0][5],
                     last_busy));
    mem_set_write_delay(0);

    // an idle tenant applies within eight cycles of the write
    apb_write(treg(3, TREG_SHADOW_WEIGHT), 32'd16);
    apb_write(treg(3, TREG_SHADOW_QUOTA), 32'd68);
    apb_write(REG_APPLY_DONE, 32'h0000_0008);
    apb_write(REG_APPLY, 32'h0000_0008);
    written = cycle;
    do begin
      apb_read(REG_APPLY_DONE, v);
      if (!v[3] && cycle - written > 10)
        fail($sformatf("idle apply not done %0d cycles after the write", cycle - written));
    end while (!v[3] && cycle - written < 200);
    expect_reg(treg(3, TREG_WEIGHT), 32'd16, "WEIGHT after the idle apply");
    expect_reg(treg(3, TREG_QUOTA), 32'd68, "QUOTA after the idle apply");
    for (int k = 0; k < 8; k++) push(8 + k, stim.rq_load(3, 1, around[k]));
    wait_idle();
  endtask

  // loads and stores of a line held in the l2 whose dirty tag line was pushed out of the tag cache
  task automatic race_push_tag_line(input int sl, input logic [29:0] ll, input int round);
    for (int k = 0; k < 16; k++)
      push(8 + k % 8, stim.rq_load(0, k, stim.ln(sl, ll + 30'((k + 1 + 16 * round) << 17) + 30'(1 + k))));
    wait_idle();
  endtask

  task automatic t_cc_tag_refetch_hit();
    set_check_mode(1, MODE_SYNC);
    for (int r = 0; r < 2; r++) begin
      automatic int sl = 3 + 3 * r;
      automatic logic [29:0] ll = RACE_REGION + 30'h5000 + 30'(r * 'h1000);
      automatic logic [32:0] a = stim.ln(sl, ll);
      automatic logic [32:0] b = stim.ln(sl, ll + 30'd1);
      automatic logic [3:0] tag = model.expected_tags(a)[3:0] ^ 4'h9;
      automatic wbl_rsp_t rsp;
      do_req(0, stim.rq_tag_store(1, 0, a, 4'hf, tag), rsp);
      do_req(0, stim.rq_store(1, 0, a, '1, stim.random_line(), tag), rsp);
      expect_okay(rsp, "store with the new tag");
      for (int step = 0; step < 5; step++) begin
        race_push_tag_line(sl, ll, step);
        repeat (600) @(posedge clk);
        if (step == 0 && ms_memory_tags(a) !== {4{tag}})
          fail($sformatf("slice %0d: tag line of 0x%h not written back when pushed out (memory %h)", sl, a,
                         ms_memory_tags(a)));
        case (step)
          0: begin
            do_req(4, stim.rq_load(1, 0, a, 4'hf, SEM_ACQUIRE, SCOPE_GPU, tag), rsp);
            if (rsp.status != ST_OKAY || rsp.atags !== {4{tag}})
              fail($sformatf("slice %0d: acquire load after the tag refetch: status %0d atags %h", sl, rsp.status,
                             rsp.atags));
          end
          1: begin
            do_req(5, stim.rq_load(1, 0, a, 4'b0110, SEM_ACQUIRE, SCOPE_GPU, tag ^ 4'h1), rsp);
            if (rsp.status != ST_TAG_FAULT || rsp.fault_atag !== tag || rsp.fault_addr !== {a, 2'd1, 5'd0})
              fail($sformatf("slice %0d: wrong-tag acquire load: status %0d atag %h addr %h", sl, rsp.status,
                             rsp.fault_atag, rsp.fault_addr));
          end
          2: begin
            do_req(6, stim.rq_load(1, 0, a, 4'b1001, SEM_RELAXED, SCOPE_CTA, tag), rsp);
            if (rsp.status != ST_OKAY || rsp.atags !== {tag, 8'h00, tag})
              fail($sformatf("slice %0d: relaxed load after the tag refetch: status %0d atags %h", sl, rsp.status,
                             rsp.atags));
          end
          3: begin
            fork
              do_req(7, stim.rq_store(1, 0, a, stim.sector_be(4'b0100), stim.random_line(), tag ^ 4'h2), rsp);
              begin
                automatic wbl_rsp_t other;
                do_req(1, stim.rq_load(1, 0, b, 4'hf, SEM_ACQUIRE, SCOPE_GPU, model.expected_tags(b)[3:0]), other);
              end
            join
            if (rsp.status != ST_TAG_FAULT || rsp.fault_atag !== tag)
              fail($sformatf("slice %0d: wrong-tag store after the tag refetch: status %0d atag %h", sl, rsp.status,
                             rsp.fault_atag));
          end
          default: begin
            do_req(7, stim.rq_store(1, 0, a, stim.sector_be(4'b0100), stim.random_line(), tag), rsp);
            expect_okay(rsp, "store with the right tag after the tag refetch");
            do_req(2, stim.rq_load(1, 0, a, 4'hf, SEM_ACQUIRE, SCOPE_GPU, tag), rsp);
            expect_okay(rsp, "acquire load after the store");
          end
        endcase
      end
    end
    set_check_mode(1, MODE_OFF);
    wait_idle();
  endtask

  // reset clears the fault queues, counters, error status, applied values and maintenance state;
  // the apb slave answers in the first cycle after reset
  task automatic t_cc_reset_clears_state();
    logic [32:0] l;
    logic [15:0] tags;
    logic [36:0] lo;
    logic [31:0] v;
    longint waits0;
    bit err;
    longint cycles;
    wbl_rsp_t rsp;
    set_tag_base(37'h1_0000_0000);

    // faults, counters and an overflowing queue
    set_check_mode(3, MODE_SYNC);
    set_check_mode(4, MODE_ASYNC);
    l = stim.ln(1, RACE_REGION + 30'h6000);
    tags = model.expected_tags(l);
    for (int k = 0; k < 36; k++) push(k % 8, stim.rq_load(3, k % 48, l, 4'b0001, SEM_RELAXED, SCOPE_CTA, tags[3:0] ^ 4'h4));
    for (int k = 0; k < 3; k++) push(8 + k, stim.rq_load(4, k, l, 4'b0001, SEM_RELAXED, SCOPE_CTA, tags[3:0] ^ 4'h5));
    wait_idle();
    repeat (100) @(posedge clk);
    expect_reg(treg(3, TREG_FQ_STATUS), 32'd32, "FQ_STATUS[3] before reset");
    if (irq_fault != 8'b0001_1000) fail($sformatf("irq_fault 0x%h before reset", irq_fault));

    // a write error, an apply and a finished maintenance command
    lo = data_addr_of(stim.ln(5, RACE_REGION + 30'h6100));
    mem_set_write_error(5, lo, lo + 37'd127);
    do_req(0, stim.rq_store(0, 0, stim.ln(5, RACE_REGION + 30'h6100), race_partial_be(0), stim.random_line()), rsp);
    for (int k = 0; k < 3000 && !irq_error; k++) @(posedge clk);
    if (!irq_error) fail("irq_error not raised before reset");
    mem_set_write_error(5, '1, '0);
    apb_write(treg(2, TREG_SHADOW_WAY_MASK), 32'h0000_0F0F);
    apb_write(treg(2, TREG_SHADOW_WEIGHT), 32'd9);
    apb_write(treg(2, TREG_SHADOW_QUOTA), 32'd20);
    apb_write(REG_APPLY, 32'h0000_0004);
    wait_apply(2, 2000);
    apb_write(treg(6, TREG_SYS_BASE_LO), 32'h0000_1000);
    apb_write(treg(6, TREG_SYS_LIMIT_LO), 32'h0001_0000);
    maint_program(MAINT_FLUSH, SEL_TENANT, 5, 33'h1_0000, 33'h2_0000, 7);
    apb_write(REG_MAINT_START, 32'h1);
    for (int k = 0; k < 2000; k++) begin
      apb_read(REG_MAINT_START, v);
      if (!v[0]) break;
    end
    expect_reg(REG_MAINT_DONE, 32'h1, "MAINT_DONE before reset");

    // reset, with an apb read presented in the first cycle after it
    race_reset_watch = 1;
    waits0 = u_apb.wait_states;
    fork
      reset_block(8, 1);
      begin
        wait (rst_n === 1'b0);
        repeat (8) @(posedge clk);
        u_apb.read(treg(3, TREG_FQ_STATUS), v, err);
        if (err || v !== 32'h0)
          fail($sformatf("FQ_STATUS[3] read 0x%h err %0d in the first cycle after reset", v, err));
        if (u_apb.wait_states - waits0 != 1)
          fail($sformatf("first read after reset took %0d wait states", u_apb.wait_states - waits0));
      end
    join
    race_reset_watch = 0;
    model.set_tag_base('0);
    tag_base_value = '0;
    if (irq_fault != '0 || irq_error) fail($sformatf("irq_fault 0x%h irq_error %0d after reset", irq_fault, irq_error));

    // every register at its reset value
    expect_reg(REG_TAG_BASE_LO, 32'h0, "TAG_BASE_LO after reset");
    expect_reg(REG_TAG_BASE_HI, 32'h0, "TAG_BASE_HI after reset");
    expect_reg(REG_ERR_STATUS, 32'h0, "ERR_STATUS after reset");
    expect_reg(REG_ERR_ADDR_LO, 32'h0, "ERR_ADDR_LO after reset");
    expect_reg(REG_ERR_ADDR_HI, 32'h0, "ERR_ADDR_HI after reset");
    expect_reg(REG_FAULT_PENDING, 32'h0, "FAULT_PENDING after reset");
    expect_reg(REG_APPLY, 32'h0, "APPLY after reset");
    expect_reg(REG_APPLY_DONE, 32'h0, "APPLY_DONE after reset");
    expect_reg(REG_MAINT_CMD, 32'h0010_0000, "MAINT_CMD after reset");
    expect_reg(REG_MAINT_BASE_LO, 32'hFFFF_FF80, "MAINT_BASE_LO after reset");
    expect_reg(REG_MAINT_BASE_HI, 32'h0000_00FF, "MAINT_BASE_HI after reset");
    expect_reg(REG_MAINT_LIMIT_LO, 32'h0, "MAINT_LIMIT_LO after reset");
    expect_reg(REG_MAINT_LIMIT_HI, 32'h0, "MAINT_LIMIT_HI after reset");
    expect_reg(REG_MAINT_START, 32'h0, "MAINT_START after reset");
    expect_reg(REG_MAINT_DONE, 32'h0, "MAINT_DONE after reset");
    for (int t = 0; t < 8; t++) begin
      expect_reg(treg(t, TREG_CHECK_MODE), 32'h0, $sformatf("CHECK_MODE[%0d] after reset", t));
      expect_reg(treg(t, TREG_SYS_BASE_LO), 32'hFFFF_FF80, $sformatf("SYS_BASE_LO[%0d] after reset", t));
      expect_reg(treg(t, TREG_SYS_LIMIT_LO), 32'h0, $sformatf("SYS_LIMIT_LO[%0d] after reset", t));
      expect_reg(treg(t, TREG_WAY_MASK), 32'h0000_FFFF, $sformatf("WAY_MASK[%0d] after reset", t));
      expect_reg(treg(t, TREG_WEIGHT), 32'd16, $sformatf("WEIGHT[%0d] after reset", t));
      expect_reg(treg(t, TREG_QUOTA), 32'd68, $sformatf("QUOTA[%0d] after reset", t));
      expect_reg(treg(t, TREG_SHADOW_WAY_MASK), 32'h0000_FFFF, $sformatf("SHADOW_WAY_MASK[%0d] after reset", t));
      expect_reg(treg(t, TREG_SHADOW_WEIGHT), 32'd16, $sformatf("SHADOW_WEIGHT[%0d] after reset", t));
      expect_reg(treg(t, TREG_SHADOW_QUOTA), 32'd68, $sformatf("SHADOW_QUOTA[%0d] after reset", t));
      expect_reg(treg(t, TREG_HIT_LO), 32'h0, $sformatf("HIT_LO[%0d] after reset", t));
      expect_reg(treg(t, TREG_MISS_LO), 32'h0, $sformatf("MISS_LO[%0d] after reset", t));
      expect_reg(treg(t, TREG_FAULT_LO), 32'h0, $sformatf("FAULT_LO[%0d] after reset", t));
      expect_reg(treg(t, TREG_FAULT_HI), 32'h0, $sformatf("FAULT_HI[%0d] after reset", t));
      expect_reg(treg(t, TREG_FQ_STATUS), 32'h0, $sformatf("FQ_STATUS[%0d] after reset", t));
      expect_reg(treg(t, TREG_FQ_OVERFLOW), 32'h0, $sformatf("FQ_OVERFLOW[%0d] after reset", t));
      expect_reg(treg(t, TREG_FQ_HEAD_INFO), 32'h0, $sformatf("FQ_HEAD_INFO[%0d] after reset", t));
    end

    // the first requests were checked by the model; the fault path works again
    wait_idle();
    set_check_mode(3, MODE_SYNC);
    l = stim.ln(2, RACE_REGION + 30'h6200);
    tags = model.expected_tags(l);
    do_req(5, stim.rq_load(3, 7, l, 4'b0100, SEM_RELAXED, SCOPE_CTA, tags[11:8] ^ 4'h3), rsp);
    if (rsp.status != ST_TAG_FAULT) fail($sformatf("wrong-tag load after reset: status %0d", rsp.status));
    repeat (20) @(posedge clk);
    expect_reg(treg(3, TREG_FQ_STATUS), 32'd1, "FQ_STATUS[3] after one fault");
    expect_reg(treg(3, TREG_FQ_OVERFLOW), 32'd0, "FQ_OVERFLOW[3] after one fault");
    expect_reg(treg(3, TREG_FQ_HEAD_ADDR_LO), {l[24:0], 2'd2, 5'b0}, "FQ_HEAD_ADDR_LO[3] after reset");
    expect_reg(treg(3, TREG_FAULT_LO), 32'd1, "FAULT_LO[3] after one fault");
    if (irq_fault != 8'b0000_1000) fail($sformatf("irq_fault 0x%h after one fault", irq_fault));
    set_check_mode(3, MODE_OFF);
  endtask

  // probes that need no memory access: an absent line, the tag line of a probed line, and the
  // copy of the line in an l1
  task automatic t_cc_probe_quiet_paths();
    wait (probe_req_ready);
    repeat (4) @(posedge clk);
    for (int k = 0; k < 8; k++) begin
      automatic logic [32:0] absent = stim.ln(k, RACE_REGION + 30'h7000 + 30'(k));
      automatic logic [32:0] held = stim.ln(k, RACE_REGION + 30'h7020 + 30'(k));
      automatic longint reads;
      automatic longint writes;
      automatic longint tag_writes;
      automatic wbl_rsp_t rsp;
      wait_idle();
      for (int j = 0; j < 2000 && !mix_memory_idle(); j++) @(posedge clk);
      reads = axi_rd_data_bursts[k] + axi_rd_tag_bursts[k];
      writes = axi_wr_bursts[k];
      probe_line(8'(2 * k), absent, ST_OKAY);
      if (axi_rd_data_bursts[k] + axi_rd_tag_bursts[k] != reads || axi_wr_bursts[k] != writes)
        fail($sformatf("probe of absent line 0x%h made %0d reads and %0d writes", absent,
                       axi_rd_data_bursts[k] + axi_rd_tag_bursts[k] - reads, axi_wr_bursts[k] - writes));

      // a dirty line whose tag line is dirty too: only the data goes to memory
      do_req(k, stim.rq_load(0, 0, held), rsp);
      do_req(8 + k, stim.rq_store(0, 0, held, '1, stim.random_line()), rsp);
      do_req(8 + k, stim.rq_tag_store(0, 0, held, 4'b0110, model.expected_tags(held)[7:4] ^ 4'h7), rsp);
      wait_idle();
      for (int j = 0; j < 2000 && !mix_memory_idle(); j++) @(posedge clk);
      tag_writes = rv_tag_writes[k];
      writes = axi_wr_bursts[k];
      probe_line(8'(2 * k + 1), held, ST_OKAY);
      repeat (300) @(posedge clk);
      if (rv_tag_writes[k] != tag_writes)
        fail($sformatf("probe of line 0x%h wrote %0d tag lines back", held, rv_tag_writes[k] - tag_writes));
      if (axi_wr_bursts[k] == writes) fail($sformatf("probe of dirty line 0x%h wrote nothing back", held));

      // the l1 copy of sm k is untouched and still hits
      reads = axi_rd_data_bursts[k];
      do_req(k, stim.rq_load(0, 1, held, 4'b0001), rsp);
      if (agents[k].last_latency > 8 || axi_rd_data_bursts[k] != reads)
        fail($sformatf("load of the l1 copy of probed line 0x%h took %0d cycles and %0d reads", held,
                       agents[k].last_latency, axi_rd_data_bursts[k] - reads));
    end
    wait_idle();
  endtask

  // fault queue edges: a pop of an empty queue, the lowest faulting sector of a partly matching
  // access, the overflow clear, and irq_fault falling with the pop that empties the queue
  task automatic t_cc_fault_queue_edges();
    logic [32:0] l;
    logic [15:0] tags;
    logic [31:0] v;
    wbl_rsp_t rsp;
    set_check_mode(6, MODE_ASYNC);
    l = stim.ln(4, RACE_REGION + 30'h7100);
    tags = model.expected_tags(l);
    do_req(0, stim.rq_tag_store(6, 0, l, 4'b1010, tags[3:0] ^ 4'h3), rsp);
    tags = model.expected_tags(l);

    // an empty queue ignores a pop and reads zero
    apb_write(treg(6, TREG_FQ_POP), 32'h1);
    expect_reg(treg(6, TREG_FQ_STATUS), 32'd0, "FQ_STATUS[6] after a pop of an empty queue");
    expect_reg(treg(6, TREG_FQ_HEAD_INFO), 32'd0, "FQ_HEAD_INFO[6] of an empty queue");

    // sector 0 matches, sectors 1 and 3 do not: the record names sector 1
    do_req(1, stim.rq_load(6, 3, l, 4'b1011, SEM_RELAXED, SCOPE_CTA, tags[3:0]), rsp);
    expect_okay(rsp, "async load with two faulting sectors");
    do_req(2, stim.rq_store(6, 4, l, stim.sector_be(4'b1010), stim.random_line(), tags[3:0]), rsp);
    expect_okay(rsp, "async store with two faulting sectors");
    do_req(3, stim.rq_load(6, 5, l, 4'b1011, SEM_ACQUIRE, SCOPE_GPU, tags[3:0]), rsp);
    if (rsp.status != ST_TAG_FAULT || rsp.fault_addr !== {l, 2'd1, 5'd0} || rsp.fault_atag !== tags[7:4])
      fail($sformatf("async acquire load: status %0d fault_addr %h atag %h", rsp.status, rsp.fault_addr,
                     rsp.fault_atag));
    repeat (40) @(posedge clk);
    expect_reg(treg(6, TREG_FQ_STATUS), 32'd3, "FQ_STATUS[6] after three faults");
    expect_reg(treg(6, TREG_FQ_HEAD_ADDR_LO), {l[24:0], 2'd1, 5'b0}, "FQ_HEAD_ADDR_LO[6] of the load");
    expect_reg(treg(6, TREG_FQ_HEAD_INFO),
               {1'b1, 3'(OP_LOAD), tags[7:4], tags[3:0], 2'b0, 2'(SCOPE_CTA), 2'b0, 6'd3, 1'b1, 3'b0, 4'd1},
               "FQ_HEAD_INFO[6] of the load");
    apb_write(treg(6, TREG_FQ_POP), 32'h0);
    expect_reg(treg(6, TREG_FQ_HEAD_INFO),
               {1'b1, 3'(OP_STORE), tags[7:4], tags[3:0], 2'b0, 2'(SCOPE_CTA), 2'b0, 6'd4, 1'b1, 3'b0, 4'd2},
               "FQ_HEAD_INFO[6] of the store");
    apb_write(treg(6, TREG_FQ_POP), 32'h0);
    expect_reg(treg(6, TREG_FQ_HEAD_INFO),
               {1'b0, 3'(OP_LOAD), tags[7:4], tags[3:0], 2'b0, 2'(SCOPE_GPU), 2'b0, 6'd5, 1'b1, 3'b0, 4'd3},
               "FQ_HEAD_INFO[6] of the acquire load");
    if (irq_fault[6] !== 1'b1) fail("irq_fault[6] low with a record queued");
    apb_write(treg(6, TREG_FQ_POP), 32'h0);
    @(negedge clk);
    if (irq_fault[6] !== 1'b0) fail("irq_fault[6] still high after the pop that emptied the queue");
    expect_reg(treg(6, TREG_FQ_HEAD_ADDR_LO), 32'd0, "FQ_HEAD_ADDR_LO[6] once empty");

    // overflow, then any write clears the count
    for (int k = 0; k < 35; k++) push(4 + k % 8, stim.rq_load(6, k % 48, l, 4'b0010, SEM_RELAXED, SCOPE_CTA, tags[3:0]));
    wait_idle();
    repeat (60) @(posedge clk);
    expect_reg(treg(6, TREG_FQ_STATUS), 32'd32, "FQ_STATUS[6] full");
    expect_reg(treg(6, TREG_FQ_OVERFLOW), 32'd3, "FQ_OVERFLOW[6]");
    apb_write(treg(6, TREG_FQ_OVERFLOW), 32'h0);
    expect_reg(treg(6, TREG_FQ_OVERFLOW), 32'd0, "FQ_OVERFLOW[6] after a write");
    expect_reg(treg(6, TREG_FQ_STATUS), 32'd32, "FQ_STATUS[6] after the overflow clear");
    set_check_mode(6, MODE_OFF);
  endtask

  task automatic race_test(input string name, output bit found);
    found = 1;
    case (name)
      "cc_err_status_races": t_cc_err_status_races();
      "cc_flush_write_around": t_cc_flush_write_around(1);
      "cc_flush_other_range_write": t_cc_flush_write_around(0);
      "cc_maint_start_busy": t_cc_maint_start_busy();
      "cc_malformed_release": t_cc_malformed_release();
      "cc_probe_parked_writes": t_cc_probe_parked_writes();
      "cc_apply_waits_writes": t_cc_apply_waits_writes();
      "cc_tag_refetch_hit": t_cc_tag_refetch_hit();
      "cc_reset_clears_state": t_cc_reset_clears_state();
      "cc_probe_quiet_paths": t_cc_probe_quiet_paths();
      "cc_fault_queue_edges": t_cc_fault_queue_edges();
      default: found = 0;
    endcase
  endtask
