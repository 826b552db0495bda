  localparam logic [29:0] AMO_REGION = REGION + 30'h70_0000;
  localparam logic [11:0] AMO_REG_APPLY = 12'h040;

  function automatic logic [63:0] element_of(input logic [1023:0] d, input int offset, input bit wide);
    logic [63:0] v;
    v = d[8*offset+:64];
    return wide ? v : {32'b0, v[31:0]};
  endfunction

  function automatic logic [63:0] random_operand(input logic [3:0] amo);
    logic [63:0] v;
    v = stim.next_data();
    // small values make add, min and max cross zero and the sign bit more often
    if (amo <= AMO_UMAX && stim.urand(2) == 0) v = {{48{v[63]}}, v[15:0]};
    return v;
  endfunction

  // one atomic on an element whose value the model knows exactly
  task automatic amo_exact(input int s, input int tenant, input int warp, input logic [32:0] line,
                           input logic [3:0] amo, input bit wide, input int offset,
                           input logic [63:0] operand, input logic [63:0] compare,
                           input logic [1:0] sem, input logic [1:0] scope);
    logic [63:0] current;
    logic [63:0] want;
    logic [15:0] want_atags;
    wbl_rsp_t rsp;
    current = element_of(model.expected_data(line), offset, wide);
    want_atags = model.expected_tags(line) & (16'hf << (4 * (offset / 32)));
    do_req(s, stim.rq_atomic(tenant, warp, line, amo, wide, offset, operand, compare, 4'h0, sem,
                             scope), rsp);
    // the scoreboard hands the response to the model in the same edge
    @(posedge clk);
    if (rsp.status != ST_OKAY) begin
      fail($sformatf("atomic %0d wide %0d on line 0x%h: status %0d", amo, wide, line, rsp.status));
      return;
    end
    if (rsp.data[63:0] !== current)
      fail($sformatf("atomic %0d wide %0d on line 0x%h: old value %h, expected %h", amo, wide, line,
                     rsp.data[63:0], current));
    if (rsp.atags !== want_atags)
      fail($sformatf("atomic %0d wide %0d on line 0x%h: atags %h, expected %h", amo, wide, line,
                     rsp.atags, want_atags));
    want = amo_result(amo, wide, current, operand, compare);
    if (element_of(model.expected_data(line), offset, wide) !== want)
      fail($sformatf("atomic %0d wide %0d on line 0x%h: model result %h, expected %h", amo, wide,
                     line, element_of(model.expected_data(line), offset, wide), want));
  endtask

  // every operation at both widths, a miss and then a hit on each element
  task automatic t_amo_ops();
    int k;
    wbl_rsp_t rsp;
    k = 0;
    for (int amo = 0; amo <= 10; amo++) begin
      for (int wide = 0; wide < 2; wide++) begin
        automatic logic [32:0] l;
        automatic int offset;
        automatic int s;
        automatic logic [1:0] sem;
        automatic logic [1:0] scope;
        if (amo == 10 && wide == 1) continue;
        l = stim.ln(k % 8, AMO_REGION + 30'(k));
        offset = wide ? 8 * (k % 16) : 4 * ((3 * k) % 32);
        s = k % NSM;
        sem = 2'(k % 4);
        scope = (k % 3 == 0) ? SCOPE_CTA : SCOPE_GPU;
        for (int pass = 0; pass < 2; pass++) begin
          automatic logic [63:0] compare;
          compare = element_of(model.expected_data(l), offset, wide[0]);
          if (pass == 1) compare = compare ^ 64'h1_0000_0001;
          amo_exact(s, 0, pass, l, 4'(amo), wide[0], offset, random_operand(4'(amo)), compare,
                    pass ? SEM_RELAXED : sem, scope);
        end
        do_req(s, stim.rq_load(0, 2, l), rsp);
        k++;
      end
    end

    // a hit on a line that another sm holds in its l1, and a sector already valid in the l2
    for (int j = 0; j < 8; j++) begin
      automatic logic [32:0] l = stim.ln(j, AMO_REGION + 30'h40 + 30'(j));
      do_req(j + 8, stim.rq_load(0, 0, l), rsp);
      amo_exact(j, 0, 0, l, AMO_ADD, j % 2, 8 * j, 64'(j + 1), 64'd0, SEM_RELAXED, SCOPE_GPU);
      do_req(j + 8, stim.rq_load(0, 1, l, 4'hf, SEM_ACQUIRE, SCOPE_GPU), rsp);
    end
    wait_idle();
  endtask

  // malformed atomics between well-formed ones
  task automatic t_amo_malformed();
    logic [32:0] l;
    wbl_req_t r;
    wbl_req_t bad[$];
    wbl_rsp_t rsp;
    l = stim.ln(3, AMO_REGION + 30'h80);
    for (int op = 11; op < 16; op++) bad.push_back(stim.rq_atomic(0, 0, l, 4'(op), 0, 0, 64'd1, 64'd0));
    bad.push_back(stim.rq_atomic(0, 0, l, AMO_FADD, 1, 0, 64'h3f80_0000, 64'd0));
    r = stim.rq_atomic(0, 0, l, AMO_ADD, 0, 0, 64'd1, 64'd0);
    r.be = 128'hf << 2;
    bad.push_back(r);
    r = stim.rq_atomic(0, 0, l, AMO_ADD, 0, 0, 64'd1, 64'd0);
    r.be = 128'hff;
    bad.push_back(r);
    r = stim.rq_atomic(0, 0, l, AMO_ADD, 1, 0, 64'd1, 64'd0);
    r.be = 128'hf;
    bad.push_back(r);
    r = stim.rq_atomic(0, 0, l, AMO_ADD, 1, 0, 64'd1, 64'd0);
    r.be = 128'hff << 4;
    bad.push_back(r);
    r = stim.rq_atomic(0, 0, l, AMO_ADD, 0, 0, 64'd1, 64'd0);
    r.be = '0;
    bad.push_back(r);
    r = stim.rq_atomic(0, 0, l, AMO_ADD, 0, 36, 64'd1, 64'd0);
    r.sectors = 4'b0001;
    bad.push_back(r);
    r = stim.rq_atomic(0, 0, l, AMO_ADD, 0, 36, 64'd1, 64'd0);
    r.sectors = 4'b0011;
    bad.push_back(r);
    r = stim.rq_atomic(0, 0, l, AMO_ADD, 0, 0, 64'd1, 64'd0);
    r.scope = 2'd3;
    bad.push_back(r);
    foreach (bad[i]) begin
      do_req(i % NSM, bad[i], rsp);
      if (rsp.status != ST_REQ_ERROR) fail($sformatf("malformed atomic %0d: status %0d", i, rsp.status));
      amo_exact(i % NSM, 0, 1, l, AMO_ADD, 0, 4 * (i % 32), 64'(i + 1), 64'd0, SEM_RELAXED, SCOPE_GPU);
    end
    do_req(0, stim.rq_load(0, 2, l), rsp);
    wait_idle();
  endtask

  // fp32 add through the sm port against the softfloat vectors; each chain keeps one word, so an
  // exchange returns the previous sum and the add returns the exchanged operand
  localparam int FP_MAX_VECTORS = 65536;
  localparam int FP_CHAINS = 64;
  logic [95:0] fp_vectors[FP_MAX_VECTORS];

  task automatic t_amo_fp32_vectors();
    string path;
    int count;
    int limit;
    int picked[$];
    int errors;
    if (!$value$plusargs("vectors=%s", path)) begin
      fail("no vector file given (+vectors=<path>)");
      return;
    end
    $readmemh(path, fp_vectors);
    if ($isunknown(fp_vectors[0])) begin
      fail($sformatf("no vectors read from %s", path));
      return;
    end
    count = int'(fp_vectors[0][31:0]);
    limit = 2048;
    void'($value$plusargs("fp32_vectors=%d", limit));
    // the special-value pairs lead the file and are all taken, the rest is sampled evenly
    for (int i = 1; i <= count && i <= limit / 2; i++) picked.push_back(i);
    for (int i = limit / 2 + 1; i <= count && picked.size() < limit;
         i += (count - limit / 2) / (limit / 2) + 1)
      picked.push_back(i);
    $display("INFO fp32 vectors: %0d of %0d from %s", picked.size(), count, path);
    errors = 0;
    for (int c = 0; c < FP_CHAINS; c++) begin
      fork
        automatic int cc = c;
        begin
          automatic int s = cc % NSM;
          automatic int w = cc / NSM;
          automatic logic [32:0] l = stim.ln(cc % 8, AMO_REGION + 30'h100 + 30'(cc));
          automatic int offset = 4 * (cc % 32);
          automatic logic [31:0] last_sum = 'x;
          automatic wbl_rsp_t rsp;
          for (int n = cc; n < picked.size(); n += FP_CHAINS) begin
            automatic logic [31:0] a;
            automatic logic [31:0] b;
            automatic logic [31:0] sum;
            {a, b, sum} = fp_vectors[picked[n]];
            do_req(s, stim.rq_atomic(0, w, l, AMO_XCHG, 0, offset, {32'b0, a}, 64'd0), rsp);
            if (n != cc && rsp.status == ST_OKAY && rsp.data[31:0] !== last_sum) begin
              errors++;
              if (errors <= 10)
                fail($sformatf("fp32 vector %0d: sum %h, expected %h", picked[n - FP_CHAINS],
                               rsp.data[31:0], last_sum));
            end
            do_req(s, stim.rq_atomic(0, w, l, AMO_FADD, 0, offset, {32'b0, b}, 64'd0), rsp);
            if (rsp.status != ST_OKAY || rsp.data[31:0] !== a) begin
              errors++;
              if (errors <= 10)
                fail($sformatf("fp32 vector %0d: add returned status %0d old %h, expected %h",
                               picked[n], rsp.status, rsp.data[31:0], a));
            end
            last_sum = sum;
          end
          if (cc < picked.size()) begin
            do_req(s, stim.rq_atomic(0, w, l, AMO_XCHG, 0, offset, 64'd0, 64'd0), rsp);
            if (rsp.data[31:0] !== last_sum) begin
              errors++;
              fail($sformatf("fp32 chain %0d: last sum %h, expected %h", cc, rsp.data[31:0], last_sum));
            end
          end
        end
      join_none
    end
    wait fork;
    $display("INFO fp32 vectors: %0d mismatches", errors);
    wait_idle();
  endtask

  // the returned old values of adds to one element must form one chain from the first value to
  // the last, each used exactly once
  function automatic void check_add_chain(input string what, input logic [63:0] first,
                                          input logic [63:0] last, input bit wide,
                                          input logic [63:0] olds[$], input logic [63:0] operands[$]);
    int index_of[logic [63:0]];
    logic [63:0] v;
    logic [63:0] mask;
    mask = wide ? '1 : 64'hffff_ffff;
    foreach (olds[i]) begin
      if (index_of.exists(olds[i])) begin
        fail($sformatf("%s: old value %h returned twice", what, olds[i]));
        return;
      end
      index_of[olds[i]] = i;
    end
    v = first;
    for (int n = 0; n < olds.size(); n++) begin
      if (!index_of.exists(v)) begin
        fail($sformatf("%s: no atomic returned %h (step %0d of %0d)", what, v, n, olds.size()));
        return;
      end
      v = (v + operands[index_of[v]]) & mask;
    end
    if (v !== last) fail($sformatf("%s: final value %h, the chain gives %h", what, last, v));
  endfunction

  // sixteen sms add to one word, then each sm to its own word of one line
  task automatic t_amo_contention();
    localparam int WARPS = 4;
    localparam int ADDS = 4;
    logic [32:0] l;
    logic [63:0] first;
    logic [63:0] operand[NSM][WARPS][ADDS];
    logic [63:0] olds[$];
    logic [63:0] operands[$];
    wbl_rsp_t rsp;

    for (int pass = 0; pass < 2; pass++) begin
      l = stim.ln(2 + pass, AMO_REGION + 30'h200 + 30'(pass));
      do_req(0, stim.rq_load(0, 10, l), rsp);
      for (int s = 0; s < NSM; s++)
        for (int w = 0; w < WARPS; w++)
          for (int n = 0; n < ADDS; n++) begin
            operand[s][w][n] = 64'(1 + stim.urand(100_000));
            if (pass == 0) push(s, stim.rq_atomic(0, w, l, AMO_ADD, 0, 4, operand[s][w][n], 64'd0), 1);
            else push(s, stim.rq_atomic(0, w, l, AMO_ADD, 1, 8 * s, operand[s][w][n], 64'd0), 1);
          end
      wait_idle();
      do_req(0, stim.rq_load(0, 10, l, 4'hf, SEM_ACQUIRE, SCOPE_GPU), rsp);
      if (pass == 0) begin
        olds.delete();
        operands.delete();
        first = element_of(init_line_data(l), 4, 0);
        for (int s = 0; s < NSM; s++)
          for (int w = 0; w < WARPS; w++)
            for (int n = 0; n < ADDS; n++) begin
              automatic wbl_rsp_t r = agents[s].responses[w].pop_front();
              olds.push_back(r.data[63:0]);
              operands.push_back(operand[s][w][n]);
            end
        check_add_chain("one word", first, element_of(rsp.data, 4, 0), 0, olds, operands);
      end else begin
        for (int s = 0; s < NSM; s++) begin
          olds.delete();
          operands.delete();
          first = element_of(init_line_data(l), 8 * s, 1);
          for (int w = 0; w < WARPS; w++)
            for (int n = 0; n < ADDS; n++) begin
              automatic wbl_rsp_t r = agents[s].responses[w].pop_front();
              olds.push_back(r.data[63:0]);
              operands.push_back(operand[s][w][n]);
            end
          check_add_chain($sformatf("word %0d", s), first, element_of(rsp.data, 8 * s, 1), 1, olds,
                          operands);
        end
      end
      for (int s = 0; s < NSM; s++) drop_rsps(s);
    end
    wait_idle();
  endtask

  // a compare-swap with a wrong pointer tag in async mode, on a present and an absent line
  task automatic t_cc_cas_async_mismatch();
    logic [32:0] lines[2];
    logic [15:0] tags[2];
    int offset[2];
    logic [31:0] v;
    wbl_rsp_t rsp;
    set_check_mode(2, MODE_ASYNC);
    lines[0] = stim.ln(1, AMO_REGION + 30'h300);
    lines[1] = stim.ln(2, AMO_REGION + 30'h301);
    offset[0] = 8;
    offset[1] = 40;
    for (int k = 0; k < 2; k++) tags[k] = model.expected_tags(lines[k]);
    do_req(0, stim.rq_load(2, 0, lines[0], 4'b0001, SEM_RELAXED, SCOPE_CTA, tags[0][3:0]), rsp);
    for (int k = 0; k < 2; k++) begin
      automatic int sect = offset[k] / 32;
      automatic logic [3:0] atag = tags[k][4*sect+:4];
      automatic logic [3:0] ptag = atag ^ 4'h6;
      automatic logic [63:0] now = element_of(model.expected_data(lines[k]), offset[k], k[0]);
      do_req(1, stim.rq_atomic(2, 3, lines[k], AMO_CAS, k[0], offset[k], ~now, now, ptag), rsp);
      if (rsp.status != ST_TAG_FAULT) fail($sformatf("line %0d: compare-swap status %0d", k, rsp.status));
      else begin
        if (rsp.fault_addr != {lines[k], 2'(sect), 5'b0})
          fail($sformatf("line %0d: fault_addr %h", k, rsp.fault_addr));
        if (rsp.fault_atag != atag || rsp.fault_ptag != ptag || rsp.fault_scope != SCOPE_GPU)
          fail($sformatf("line %0d: fault atag %h ptag %h scope %0d", k, rsp.fault_atag,
                         rsp.fault_ptag, rsp.fault_scope));
      end
      do_req(0, stim.rq_load(2, 1, lines[k], 4'(1 << sect), SEM_ACQUIRE, SCOPE_GPU, atag), rsp);
      if (rsp.status == ST_OKAY && element_of(rsp.data, offset[k], k[0]) !== now)
        fail($sformatf("line %0d: element changed by a faulting compare-swap", k));
    end

    // two records, neither performed in async mode
    repeat (50) @(posedge clk);
    expect_reg(treg(2, TREG_FQ_STATUS), 32'd2, "FQ_STATUS[2]");
    for (int k = 0; k < 2; k++) begin
      automatic int sect = offset[k] / 32;
      automatic logic [39:0] a = {lines[k], 2'(sect), 5'b0};
      expect_reg(treg(2, TREG_FQ_HEAD_ADDR_LO), a[31:0], "FQ_HEAD_ADDR_LO[2]");
      apb_read(treg(2, TREG_FQ_HEAD_INFO), v);
      if (v[30:28] != OP_ATOMIC || v[31] != 1'b0 || v[3:0] != 4'd1 || v[13:8] != 6'd3 || !v[7])
        fail($sformatf("record %0d: FQ_HEAD_INFO %h (op %0d async %0d sm %0d warp %0d)", k, v,
                       v[30:28], v[31], v[3:0], v[13:8]));
      apb_write(treg(2, TREG_FQ_POP), 32'h0);
    end

    // an async store fault after them is the one recorded as performed
    do_req(1, stim.rq_store(2, 4, lines[0], stim.sector_be(4'b0001), stim.random_line(),
                            tags[0][3:0] ^ 4'h6), rsp);
    if (rsp.status != ST_OKAY) fail($sformatf("async store fault: status %0d", rsp.status));
    repeat (50) @(posedge clk);
    expect_reg(treg(2, TREG_FQ_STATUS), 32'd1, "FQ_STATUS[2] after the store");
    apb_read(treg(2, TREG_FQ_HEAD_INFO), v);
    if (v[30:28] != OP_STORE || v[31] != 1'b1) fail($sformatf("store record: FQ_HEAD_INFO %h", v));
    apb_write(treg(2, TREG_FQ_POP), 32'h0);
    expect_reg(treg(2, TREG_FAULT_LO), 32'd3, "FAULT_LO[2]");
    wait_idle();
    repeat (1000) @(posedge clk);
    expect_in_memory(lines[1], "absent line after a faulting compare-swap");
    set_check_mode(2, MODE_OFF);
  endtask

  // loads, an atomic and loads park on one pending miss in that order
  task automatic t_pm_atomic_park_order();
    logic [32:0] x;
    logic [31:0] init;
    wbl_rsp_t rsp;
    mem_set_latency(400, 400, 400);
    for (int k = 0; k < 4; k++) begin
      x = stim.ln(k + 4, AMO_REGION + 30'h400 + 30'(k));
      init = init_line_data(x)[31:0];
      push(1, stim.rq_load(0, 0, x, 4'b0001));
      push(1, stim.rq_load(0, 1, x, 4'b0001));
      repeat (20) @(posedge clk);
      push(2, stim.rq_atomic(0, 0, x, AMO_ADD, 0, 0, 64'd7, 64'd0), 1);
      repeat (20) @(posedge clk);
      push(3, stim.rq_load(0, 0, x, 4'b0001));
      push(3, stim.rq_load(0, 1, x, 4'b0001));
      wait_idle();
      for (int w = 0; w < 2; w++) begin
        take_rsp(1, w, rsp);
        if (rsp.data[31:0] !== init)
          fail($sformatf("line 0x%h: load parked before the atomic returned %h, expected %h", x,
                         rsp.data[31:0], init));
        take_rsp(3, w, rsp);
        if (rsp.data[31:0] !== init + 32'd7)
          fail($sformatf("line 0x%h: load parked after the atomic returned %h, expected %h", x,
                         rsp.data[31:0], init + 32'd7));
      end
      take_rsp(2, 0, rsp);
      if (rsp.status != ST_OKAY || rsp.data[31:0] !== init)
        fail($sformatf("line 0x%h: atomic status %0d old %h, expected %h", x, rsp.status,
                       rsp.data[31:0], init));
    end
  endtask

  // an atomic miss meets a persistent read error
  task automatic t_dr4_amo_read_error();
    logic [32:0] x;
    logic [36:0] a;
    wbl_rsp_t rsp;
    x = stim.ln(6, AMO_REGION + 30'h500);
    a = data_addr_of(x);
    mem_set_read_error(6, a, a + 37'd127);
    for (int k = 0; k < 3; k++) begin
      push(1, stim.rq_load(0, 0, x, 4'b0001));
      do_req(0, stim.rq_atomic(0, 0, x, AMO_ADD, 0, 0, 64'd1, 64'd0), rsp);
      if (rsp.status != ST_BUS_ERROR) fail($sformatf("atomic on a failing line: status %0d", rsp.status));
      take_rsp(1, 0, rsp);
      if (rsp.status != ST_BUS_ERROR) fail($sformatf("load on a failing line: status %0d", rsp.status));
    end
    do_req(0, stim.rq_fence(0, 1, SEM_RELEASE, SCOPE_GPU), rsp);
    expect_okay(rsp, "release after the failed atomics");
    mem_set_read_error(6, '1, '0);
    amo_exact(0, 0, 2, x, AMO_ADD, 0, 0, 64'd1, 64'd0, SEM_RELAXED, SCOPE_GPU);
    wait_idle();
  endtask

  // a tenant with an empty way mask has its atomics performed and written around
  task automatic t_dr4_amo_no_way();
    logic [32:0] l;
    wbl_rsp_t rsp;
    // WAY_MASK shows the active mask, so the empty mask goes through the shadow and an apply
    apb_write(treg(3, TREG_WAY_MASK + 12'h50), 32'h0);
    apb_write(AMO_REG_APPLY, 32'h0000_0008);
    wait_apply(3, 20000);
    expect_reg(treg(3, TREG_WAY_MASK), 32'h0, "WAY_MASK[3] after the apply");
    for (int k = 0; k < 8; k++) begin
      l = stim.ln(k, AMO_REGION + 30'h600 + 30'(k));
      amo_exact(0, 3, 0, l, AMO_ADD, k % 2, 8 * k, 64'(k + 3), 64'd0, SEM_RELAXED, SCOPE_GPU);
      amo_exact(1, 3, 0, l, AMO_XOR, k % 2, 8 * k, 64'h5555_aaaa_5555_aaaa, 64'd0, SEM_RELAXED,
                SCOPE_GPU);
      do_req(2, stim.rq_load(3, 0, l), rsp);
    end

    // an add, an xor and a load of one line from three sms at once, so the later requests
    // arrive while the add's result is on its way to the write-back buffer
    for (int k = 0; k < 8; k++) begin
      l = stim.ln(k, AMO_REGION + 30'h608 + 30'(k));
      push(0, stim.rq_atomic(3, 1, l, AMO_ADD, 1, 16, 64'(k + 11), 64'd0), 1);
      push(1, stim.rq_atomic(3, 1, l, AMO_XOR, 1, 16, 64'h0f0f_0000_ffff_0001, 64'd0), 1);
      push(2, stim.rq_load(3, 1, l), 1);
      wait_idle();
    end
    for (int s = 0; s < 3; s++) drop_rsps(s);
    wait_idle();
    repeat (1000) @(posedge clk);
    for (int k = 0; k < 8; k++) begin
      expect_in_memory(stim.ln(k, AMO_REGION + 30'h600 + 30'(k)), "no-way atomic");
      expect_in_memory(stim.ln(k, AMO_REGION + 30'h608 + 30'(k)), "no-way atomics at once");
    end
  endtask

  // atomics on system lines reach memory by the next system release
  task automatic t_amo_sys_line();
    logic [32:0] l;
    wbl_rsp_t rsp;
    set_sys_window(2, AMO_REGION + 30'h700, 64);
    for (int k = 0; k < 8; k++) begin
      l = stim.ln(k, AMO_REGION + 30'h700 + 30'(k));
      if (k % 2) do_req(0, stim.rq_load(2, 0, l), rsp);
      amo_exact(0, 2, 0, l, 4'(k % 9), k % 2, 8 * k, random_operand(4'(k % 9)),
                element_of(model.expected_data(l), 8 * k, k % 2), k == 7 ? SEM_RELEASE : SEM_RELAXED,
                k == 7 ? SCOPE_SYS : SCOPE_GPU);
    end
    do_req(0, stim.rq_fence(2, 0, SEM_RELEASE, SCOPE_SYS), rsp);
    expect_okay(rsp, "system release fence");
    for (int k = 0; k < 8; k++) expect_in_memory(stim.ln(k, AMO_REGION + 30'h700 + 30'(k)), "after the system release");
    l = stim.ln(3, AMO_REGION + 30'h710);
    amo_exact(0, 2, 0, l, AMO_ADD, 1, 0, 64'd9, 64'd0, SEM_ACQ_REL, SCOPE_SYS);
    do_req(0, stim.rq_fence(2, 0, SEM_RELEASE, SCOPE_SYS), rsp);
    expect_in_memory(l, "after an acq_rel atomic and a system release");
    wait_idle();
  endtask

  // message passing with a release exchange and acquire atomics, at gpu scope and then at
  // system scope in the system window
  task automatic t_amo_msg_pass();
    set_sys_window(0, AMO_REGION + 30'h800, 64);
    for (int round = 0; round < 2; round++) begin
      for (int p = 0; p < 4; p++) begin
        fork
          automatic int pp = p;
          automatic int qq = p + 8;
          automatic int rr = round;
          begin
            automatic logic [1:0] scope = rr ? SCOPE_SYS : SCOPE_GPU;
            automatic logic [29:0] base = AMO_REGION + (rr ? 30'h800 : 30'h900) + 30'(pp * 8);
            automatic logic [32:0] flag = stim.ln(pp, base);
            automatic logic [63:0] token = stim.next_data() | 64'd1;
            automatic wbl_rsp_t rsp;
            automatic bit seen = 0;
            for (int d = 0; d < 4; d++) do_req(qq, stim.rq_load(0, 1, stim.ln((pp + d + 1) % 8, base + 30'(1 + d))), rsp);
            drop_warp(pp, 1);
            for (int d = 0; d < 4; d++)
              push(pp, stim.rq_store(0, 1, stim.ln((pp + d + 1) % 8, base + 30'(1 + d)), '1,
                                     stim.random_line()));
            push(pp, stim.rq_atomic(0, 1, flag, AMO_XCHG, 1, 0, token, 64'd0, 4'h0,
                                    rr ? SEM_ACQ_REL : SEM_RELEASE, scope), 1);
            for (int n = 0; n < 5; n++) take_rsp(pp, 1, rsp);
            expect_okay(rsp, "release exchange");
            for (int poll = 0; poll < 200 && !seen; poll++) begin
              do_req(qq, stim.rq_atomic(0, 2, flag, rr ? AMO_OR : AMO_ADD, 1, 0, 64'd0, 64'd0, 4'h0,
                                        SEM_ACQUIRE, scope), rsp);
              if (rsp.status != ST_OKAY) break;
              seen = rsp.data[63:0] == token;
              if (!seen) repeat (20) @(posedge clk);
            end
            if (!seen) fail($sformatf("sm %0d: flag of sm %0d not seen after 200 polls", qq, pp));
            for (int d = 0; d < 4; d++) push(qq, stim.rq_load(0, 3, stim.ln((pp + d + 1) % 8, base + 30'(1 + d))));
            wait_sm(qq);
          end
        join_none
      end
      wait fork;
    end
    wait_idle();
  endtask

  task automatic amo_test(input string name, output bit found);
    found = 1;
    case (name)
      "amo_ops": t_amo_ops();
      "amo_malformed": t_amo_malformed();
      "amo_fp32_vectors": t_amo_fp32_vectors();
      "amo_contention": t_amo_contention();
      "cc_cas_async_mismatch": t_cc_cas_async_mismatch();
      "pm_atomic_park_order": t_pm_atomic_park_order();
      "dr4_amo_read_error": t_dr4_amo_read_error();
      "dr4_amo_no_way": t_dr4_amo_no_way();
      "amo_sys_line": t_amo_sys_line();
      "amo_msg_pass": t_amo_msg_pass();
      default: found = 0;
    endcase
  endtask
