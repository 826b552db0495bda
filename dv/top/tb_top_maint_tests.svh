  // maintenance commands

  localparam logic [11:0] REG_MAINT_CMD = 12'h100;
  localparam logic [11:0] REG_MAINT_BASE_LO = 12'h104;
  localparam logic [11:0] REG_MAINT_BASE_HI = 12'h108;
  localparam logic [11:0] REG_MAINT_LIMIT_LO = 12'h10C;
  localparam logic [11:0] REG_MAINT_LIMIT_HI = 12'h110;
  localparam logic [11:0] REG_MAINT_START = 12'h114;
  localparam logic [11:0] REG_MAINT_DONE = 12'h118;
  localparam int MAINT_FLUSH = 0;
  localparam int MAINT_INVAL = 1;
  localparam int SEL_ALL = 0;
  localparam int SEL_TENANT = 1;
  localparam int SEL_RANGE = 2;
  localparam logic [29:0] MAINT_REGION = REGION + 30'h50_0000;

  // responses per sm, for the share of the other tenants while a command runs
  longint maint_rsp[NSM];
  always @(posedge clk) begin
    for (int s = 0; s < NSM; s++) if (rst_n && sm_rsp_valid[s]) maint_rsp[s]++;
  end

  function automatic longint maint_rsp_sum(input int tenant_of[NSM], input int tenant);
    longint n = 0;
    for (int s = 0; s < NSM; s++) if (tenant_of[s] == tenant) n += maint_rsp[s];
    return n;
  endfunction

  // the first cycle in which every streaming sm has run out of requests, and their response count
  bit [NSM-1:0] maint_watch_sms;
  longint maint_watch_end;
  longint maint_watch_count;
  always @(posedge clk) begin
    if (maint_watch_sms != '0 && maint_watch_end < 0) begin
      automatic bit quiet = 1;
      automatic longint n = 0;
      for (int s = 0; s < NSM; s++) begin
        if (!maint_watch_sms[s]) continue;
        if (!sm_idle(s)) quiet = 0;
        n += maint_rsp[s];
      end
      if (quiet) begin
        maint_watch_end = cycle;
        maint_watch_count = n;
      end
    end
  end

  task automatic maint_program(input int op, input int sel, input int tenant, input logic [32:0] base,
                               input logic [32:0] limit, input int weight);
    apb_write(REG_MAINT_CMD, {8'd0, 8'(weight), 5'd0, 3'(tenant), 2'd0, 2'(sel), 3'd0, 1'(op)});
    apb_write(REG_MAINT_BASE_LO, {base[24:0], 7'd0});
    apb_write(REG_MAINT_BASE_HI, {24'd0, base[32:25]});
    apb_write(REG_MAINT_LIMIT_LO, {limit[24:0], 7'd0});
    apb_write(REG_MAINT_LIMIT_HI, {24'd0, limit[32:25]});
  endtask

  // A walk slot is stale only when a write to the way it works on commits one or two slots
  // ahead of it, so whether a stream keeps a set stale depends on how the writes and the walk
  // slots are spaced. The tries that look for such a set vary the weights that set the spacing:
  // the stream tenants' quantum and the walker's.
  localparam int STALE_TRIES = 8;

  function automatic int stale_try_weight(input int k, input bit walker);
    int stream[STALE_TRIES] = '{2, 16, 1, 2, 4, 1, 16, 2};
    int walk[STALE_TRIES] = '{2, 16, 16, 16, 16, 1, 1, 4};
    return walker ? walk[k] : stream[k];
  endfunction

  // weight of a tenant in every slice, applied while it is idle
  task automatic set_weight(input int tenant, input int weight);
    apb_write(treg(tenant, TREG_SHADOW_WEIGHT), 32'(weight));
    apb_write(REG_APPLY, 32'(1 << tenant));
    wait_apply(tenant, 2000);
  endtask

  // starts the programmed command and polls until it is done; returns its length in cycles
  task automatic maint_run(input int limit, output longint cycles);
    logic [31:0] v;
    longint start;
    int polls;
    start = cycle;
    maint_since = cycle;
    apb_write(REG_MAINT_START, 32'h1);
    polls = 0;
    do begin
      apb_read(REG_MAINT_START, v);
      polls++;
      if (polls > limit) begin
        fail($sformatf("maintenance command not done after %0d polls", limit));
        cycles = cycle - start;
        maint_since = -1;
        return;
      end
    end while (v[0]);
    maint_since = -1;
    last_progress_cycle = cycle;
    cycles = cycle - start;
    expect_reg(REG_MAINT_DONE, 32'h1, "MAINT_DONE after the command");
    apb_write(REG_MAINT_DONE, 32'h1);
    expect_reg(REG_MAINT_DONE, 32'h0, "MAINT_DONE after the clear");
  endtask

  // dirty lines: each sm stores whole lines, some merged with partial stores
  function automatic logic [32:0] maint_line(input int s, input int k);
    return stim.ln(k % 8, MAINT_REGION + 30'(s * 4096 + k));
  endfunction

  task automatic maint_fill(input int tenant_of[NSM], input int lines);
    for (int s = 0; s < NSM; s++) begin
      for (int k = 0; k < lines; k++) begin
        push(s, stim.rq_store(tenant_of[s], k % 48, maint_line(s, k), '1, stim.random_line()));
        if (k % 3 == 0)
          push(s, stim.rq_store(tenant_of[s], k % 48, maint_line(s, k), stim.sector_be(4'b0100),
                                stim.random_line()));
      end
    end
  endtask

  // streaming traffic of the tenants not selected, on lines of their own
  task automatic maint_stream(input int tenant_of[NSM], input bit [7:0] tenants, input int ops);
    int stream_of[NSM];
    for (int s = 0; s < NSM; s++) stream_of[s] = tenants[tenant_of[s]] ? tenant_of[s] : -1;
    for (int s = 0; s < NSM; s++) begin
      if (stream_of[s] < 0) continue;
      for (int k = 0; k < ops; k++) begin
        automatic logic [32:0] line = stim.ln(k % 8, REGION + 30'h60_0000 + 30'(s * 4096 + stim.urand(64)));
        if (stim.urand(100) < 70) push(s, stim.rq_load(stream_of[s], stim.urand(48), line));
        else push(s, stim.rq_store(stream_of[s], stim.urand(48), line, stim.sector_be(4'b0011), stim.random_line()));
      end
    end
  endtask

  function automatic bit maint_selected(input int sel, input int tenant, input logic [32:0] base,
                                        input logic [32:0] limit, input int owner,
                                        input logic [32:0] line);
    case (sel)
      SEL_TENANT: return owner == tenant;
      SEL_RANGE: return line >= base && line <= limit;
      default: return 1;
    endcase
  endfunction

  // one command on dirty lines of four tenants, two of them streaming meanwhile when stream is set
  task automatic t_maint_cmd(input int op, input int sel, input bit stream);
    int tenant_of[NSM];
    int lines;
    int tenant;
    logic [32:0] base;
    logic [32:0] limit;
    longint cycles;
    longint earlier;
    longint window;
    longint during;
    real rate_before;
    real rate_during;
    int selected;
    int written;
    bit [7:0] streaming;
    string name;
    // string literals of different lengths in one conditional are padded, so the name is built
    // in steps
    name = (op == MAINT_FLUSH) ? "flush" : "inval";
    if (sel == SEL_ALL) name = {name, "_all"};
    else if (sel == SEL_TENANT) name = {name, "_tenant"};
    else name = {name, "_range"};
    lines = 24;
    tenant = 2;
    foreach (tenant_of[s]) tenant_of[s] = 1 + s / 4;
    base = maint_line(8, 0);
    limit = maint_line(9, lines - 1);
    for (int k = 0; k < lines; k++) begin
      if (maint_line(8, k) < base) base = maint_line(8, k);
      if (maint_line(9, k) > limit) limit = maint_line(9, k);
    end
    mem_set_latency(150, 400, 0);

    maint_fill(tenant_of, lines);
    wait_idle();

    // the streaming tenants are never selected
    streaming = 8'b0;
    if (stream) begin
      streaming = (sel == SEL_TENANT) ? 8'b0001_1010 : (sel == SEL_RANGE) ? 8'b0001_0110 : 8'b0001_0110;
      if (op == MAINT_INVAL && sel == SEL_ALL) streaming = 8'b0;
    end
    maint_program(op, sel, tenant, base, limit, 16);
    if (streaming != 0) begin
      maint_stream(tenant_of, streaming, 2000);
      repeat (2000) @(posedge clk);
      earlier = 0;
      for (int t = 0; t < 8; t++) if (streaming[t]) earlier -= maint_rsp_sum(tenant_of, t);
      window = cycle;
      repeat (3000) @(posedge clk);
      for (int t = 0; t < 8; t++) if (streaming[t]) earlier += maint_rsp_sum(tenant_of, t);
      window = cycle - window;
      rate_before = real'(earlier) / real'(window);
      during = 0;
      for (int t = 0; t < 8; t++) if (streaming[t]) during -= maint_rsp_sum(tenant_of, t);
    end
    maint_watch_end = -1;
    for (int s = 0; s < NSM; s++) maint_watch_sms[s] = streaming[tenant_of[s]];
    maint_run(200000, cycles);
    maint_watch_sms = '0;
    $display("FIGURE maint_%s_cycles %0d", name, cycles);
    if (streaming != 0) begin
      // only the part of the command during which the streams still had requests counts
      window = cycles;
      if (maint_watch_end >= 0) begin
        window = cycles - (cycle - maint_watch_end);
        during += maint_watch_count;
        $display("INFO maint_%s: streams ran out %0d cycles into the command", name, window);
        if (window < cycles / 2) fail("the streams ended before half of the command");
      end else begin
        for (int t = 0; t < 8; t++) if (streaming[t]) during += maint_rsp_sum(tenant_of, t);
      end
      rate_during = real'(during) / real'(window);
      $display("INFO maint_%s: streaming tenants %0.3f responses per cycle before, %0.3f during", name,
               rate_before, rate_during);
      // the walker has the weight of one tenant against the three streaming ones
      $display("FIGURE maint_%s_stream_ratio %0.3f", name, rate_during / rate_before);
      if (rate_during < 0.75 * rate_before)
        fail($sformatf("streaming tenants fell to %0.3f of their rate during the command",
                       rate_during / rate_before));
    end
    if (op == MAINT_INVAL) wait_idle();

    // selected lines are in memory when the command is done (flush), or read from memory again
    // (invalidate)
    selected = 0;
    written = 0;
    for (int s = 0; s < NSM; s++) begin
      for (int k = 0; k < lines; k++) begin
        automatic logic [32:0] line = maint_line(s, k);
        automatic logic [1023:0] m = mem_line(line);
        if (!maint_selected(sel, tenant, base, limit, tenant_of[s], line)) continue;
        selected++;
        if (op == MAINT_FLUSH) begin
          if (model.maint_flushed(line, m)) written++;
          else fail($sformatf("line 0x%h not in memory after the flush", line));
        end else begin
          if (!model.maint_flushed(line, m)) written++;
          model.maint_discard(line, m, cycle);
        end
      end
    end
    $display("INFO maint_%s: %0d lines selected, %0d %s", name, selected, written,
             op == MAINT_FLUSH ? "in memory" : "discarded with dirty data");
    if (selected == 0) fail("no line selected");
    if (op == MAINT_INVAL && written == 0) fail("no dirty line was discarded");
    wait_idle();

    // every line reads back as the model says, selected or not
    for (int s = 0; s < NSM; s++)
      for (int k = 0; k < lines; k++) push(s, stim.rq_load(tenant_of[s], k % 48, maint_line(s, k)));
    wait_idle();
  endtask

  // a reset lands in the middle of a flush; the first cycle after it carries an sm request and an
  // apb access
  task automatic t_maint_reset_mid_flush();
    int tenant_of[NSM];
    logic [31:0] v;
    longint cycles;
    bit err;
    foreach (tenant_of[s]) tenant_of[s] = s % 4;
    mem_set_latency(200, 400, 0);
    maint_fill(tenant_of, 24);
    wait_idle();
    maint_program(MAINT_FLUSH, SEL_ALL, 0, '0, '1, 4);
    apb_write(REG_MAINT_START, 32'h1);
    repeat (600) @(posedge clk);
    expect_reg(REG_MAINT_START, 32'h1, "MAINT_START while the flush runs");
    fork
      reset_block(8, 1);
      begin
        wait (rst_n === 1'b0);
        repeat (8) @(posedge clk);
        u_apb.read(REG_MAINT_START, v, err);
        if (err || v !== 32'h0)
          fail($sformatf("MAINT_START read %h err %0d in the first cycle after reset", v, err));
      end
    join
    expect_reg(REG_MAINT_DONE, 32'h0, "MAINT_DONE after reset");
    expect_reg(REG_MAINT_CMD, 32'h0010_0000, "MAINT_CMD after reset");
    mem_set_latency(40, 120, 0);
    wait_idle();

    // the next command runs to the end
    maint_fill(tenant_of, 12);
    wait_idle();
    maint_program(MAINT_FLUSH, SEL_ALL, 0, '0, '1, 16);
    maint_run(200000, cycles);
    for (int s = 0; s < NSM; s++)
      for (int k = 0; k < 12; k++)
        if (!model.maint_flushed(maint_line(s, k), mem_line(maint_line(s, k))))
          fail($sformatf("line 0x%h not in memory after the flush", maint_line(s, k)));
  endtask

  // A reset while a store of sm 1 is answered but its check still waits. The wait is made by an
  // l1 hit of sm 1 on a line whose atomic from sm 0 is held by a slow fill.
  task automatic t_reset_check_waiting();
    logic [32:0] held;
    logic [32:0] line;
    wbl_rsp_t rsp;
    longint cycles;
    held = stim.ln(2, REGION + 30'h50_0000);
    line = stim.ln(3, REGION + 30'h50_0001);
    do_req(1, stim.rq_load(0, 0, held), rsp);
    wait_idle();
    maint_program(MAINT_INVAL, SEL_ALL, 0, '0, '0, 16);
    maint_run(20000, cycles);
    model.maint_discard(held, mem_line(held), cycle);

    // the store's line is brought into its slice first, so the store is answered during the slow fill
    do_req(4, stim.rq_load(0, 0, line), rsp);
    wait_idle();
    mem_set_latency(0, 0, 3000);
    push(0, stim.rq_atomic(0, 0, held, AMO_ADD, 0, 0, 64'd1, 64'd0));
    repeat (50) @(posedge clk);
    do_req(1, stim.rq_load(0, 1, held), rsp);
    do_req(1, stim.rq_store(0, 2, line, '1, stim.random_line()), rsp);
    repeat (20) @(posedge clk);
    if (model.quiet()) fail("no check waits at the reset, so the test shows nothing");

    reset_block(8, 0);
    mem_set_latency(150, 400, 0);
    do_req(4, stim.rq_load(0, 0, line), rsp);
    wait_idle();
  endtask

  // a way mask shrinks while the removed ways hold the tenant's dirty lines
  task automatic t_cc_way_mask_shrink();
    logic [32:0] own[16];
    logic [32:0] other[16];
    int written;
    mem_set_latency(150, 300, 0);
    for (int k = 0; k < 16; k++) begin
      own[k] = stim.ln(0, MAINT_REGION + 30'h8_0000 + 30'(k * 256));
      other[k] = stim.ln(0, MAINT_REGION + 30'hC_0000 + 30'(k * 256));
    end

    // tenant 5 fills the sixteen ways of one set with dirty lines
    for (int k = 0; k < 16; k++) push(k % 2, stim.rq_store(5, k, own[k], '1, stim.random_line()));
    wait_idle();
    apb_write(treg(5, TREG_SHADOW_WAY_MASK), 32'h0000_00FF);
    apb_write(REG_APPLY, 32'h0000_0020);
    wait_apply(5, 2000);
    expect_reg(treg(5, TREG_WAY_MASK), 32'h0000_00FF, "WAY_MASK after the apply");

    // the lines in the removed ways stay readable
    for (int k = 0; k < 16; k++) push(k % 2, stim.rq_load(5, k, own[k]));
    wait_idle();
    written = 0;
    for (int k = 0; k < 16; k++) if (model.maint_flushed(own[k], mem_line(own[k]))) written++;
    if (written != 0) fail($sformatf("%0d lines written back before any fill needed their way", written));

    // tenant 6 fills into the removed ways, which writes tenant 5's lines back first
    for (int k = 0; k < 16; k++) push(2 + k % 2, stim.rq_load(6, k, other[k]));
    wait_idle();
    written = 0;
    for (int k = 0; k < 16; k++) if (model.maint_flushed(own[k], mem_line(own[k]))) written++;
    $display("INFO cc_way_mask_shrink: %0d of tenant 5's lines written back by tenant 6's fills", written);
    if (written == 0) fail("no line of the removed ways was written back");

    // every line still reads as the model says
    for (int k = 0; k < 16; k++) begin
      push(k % 2, stim.rq_load(5, k, own[k]));
      push(2 + k % 2, stim.rq_load(6, k, other[k]));
    end
    wait_idle();
    apb_write(treg(5, TREG_SHADOW_WAY_MASK), 32'h0000_FFFF);
    apb_write(REG_APPLY, 32'h0000_0020);
    wait_apply(5, 2000);
  endtask

  // register fields of the maintenance block, called from apb_regs
  task automatic maint_apb_regs();
    longint cycles;
    expect_reg(REG_MAINT_CMD, 32'h0010_0000, "MAINT_CMD");
    expect_reg(REG_MAINT_BASE_LO, 32'hFFFF_FF80, "MAINT_BASE_LO");
    expect_reg(REG_MAINT_BASE_HI, 32'h0000_00FF, "MAINT_BASE_HI");
    expect_reg(REG_MAINT_LIMIT_LO, 32'h0, "MAINT_LIMIT_LO");
    expect_reg(REG_MAINT_LIMIT_HI, 32'h0, "MAINT_LIMIT_HI");
    expect_reg(REG_MAINT_START, 32'h0, "MAINT_START");
    expect_reg(REG_MAINT_DONE, 32'h0, "MAINT_DONE");

    apb_write(REG_MAINT_CMD, 32'hFFFF_FFFF);
    expect_reg(REG_MAINT_CMD, 32'h00FF_0701, "MAINT_CMD after a write of ones (SELECT 3 ignored)");
    apb_write(REG_MAINT_CMD, 32'h0000_0621);
    expect_reg(REG_MAINT_CMD, 32'h0001_0621, "MAINT_CMD after a write of weight 0");
    apb_write(REG_MAINT_BASE_LO, 32'hFFFF_FFFF);
    apb_write(REG_MAINT_BASE_HI, 32'hFFFF_FFFF);
    apb_write(REG_MAINT_LIMIT_LO, 32'h1234_5678);
    apb_write(REG_MAINT_LIMIT_HI, 32'h0000_0155);
    expect_reg(REG_MAINT_BASE_LO, 32'hFFFF_FF80, "MAINT_BASE_LO written");
    expect_reg(REG_MAINT_BASE_HI, 32'h0000_00FF, "MAINT_BASE_HI written");
    expect_reg(REG_MAINT_LIMIT_LO, 32'h1234_5600, "MAINT_LIMIT_LO written");
    expect_reg(REG_MAINT_LIMIT_HI, 32'h0000_0055, "MAINT_LIMIT_HI written");
    apb_write(REG_MAINT_DONE, 32'hFFFF_FFFF);
    expect_reg(REG_MAINT_DONE, 32'h0, "MAINT_DONE is cleared by writes only");
    apb_write(REG_MAINT_START, 32'hFFFF_FFFE);
    expect_reg(REG_MAINT_START, 32'h0, "MAINT_START after a write of 0 to bit 0");

    // an empty range walks every set and selects nothing
    maint_run(20000, cycles);
    $display("INFO maint_apb_regs: empty command %0d cycles", cycles);
    maint_program(MAINT_FLUSH, SEL_ALL, 0, '1, '0, 16);
    expect_reg(REG_MAINT_CMD, 32'h0010_0000, "MAINT_CMD back at reset value");
    expect_unmapped(12'h11C);
    expect_unmapped(12'h1FC);
    expect_unmapped(12'h200);
  endtask

  // Tenant 0 has four dirty lines in set STREAM_SET of each of slices 0 to 3. Tenant t of 1 to 4
  // holds three lines of that set in slice t - 1 and streams tag stores from three sms to the last
  // of tenant 0's lines there, the line the flush works on last in that slice. Tenant 0 also keeps
  // gpu acquire loads to eight lines of the next set of slice 0 queued on sms 1 and 2. The arbiter
  // never idles, so these loads fill the slots between the tag stores, and because tenant 0 comes
  // before tenant 1 in the round-robin, a pick of the walker can follow a tag store directly.
  localparam int MAINT_STREAM_OWN = 4;
  localparam int MAINT_STREAM_SMS = 3;
  bit maint_tag_stream_on = 0;
  longint maint_tag_stream_count = 0;
  int maint_tag_stream_depth = 32;
  int maint_load_sms = 2;

  initial void'($value$plusargs("maint_stream_depth=%d", maint_tag_stream_depth));
  initial void'($value$plusargs("maint_load_sms=%d", maint_load_sms));

  // lines of tenant 0 in the next set of slice 0, which its loads beside the stream hit
  function automatic logic [32:0] maint_load_line(input int k);
    return stim.ln(0, STREAM_REGION + 30'(k * 256) + 30'(STREAM_SET + 1));
  endfunction

  function automatic logic [32:0] maint_walk_line(input int slice, input int k);
    return stim.ln(slice, STREAM_REGION + 30'(k * 256) + 30'(STREAM_SET));
  endfunction

  function automatic logic [32:0] maint_walk_own_line(input int slice, input int k);
    return maint_walk_line(slice, 12 + k);
  endfunction

  task automatic maint_tag_stream_start();
    wbl_rsp_t rsp;
    for (int t = 1; t <= 4; t++) begin
      automatic int s = 4 + (t - 1) * MAINT_STREAM_SMS;
      for (int k = 0; k < 3; k++) begin
        do_req(s, stim.rq_load(t, 0, maint_walk_line(t - 1, k)), rsp);
        do_req(s, stim.rq_tag_store(t, 0, maint_walk_line(t - 1, k), 4'hf, 4'h1), rsp);
      end
      do_req(s, stim.rq_tag_store(t, 0, maint_walk_own_line(t - 1, MAINT_STREAM_OWN - 1), 4'hf, 4'h1),
             rsp);
    end
    for (int k = 0; k < 8; k++) do_req(1, stim.rq_load(0, 0, maint_load_line(k)), rsp);
    wait_idle();
    maint_tag_stream_on = 1;
    maint_tag_stream_count = 0;
    fork
      begin
        int n[NSM];
        foreach (n[s]) n[s] = 0;
        while (maint_tag_stream_on) begin
          for (int s = 1; s < 1 + maint_load_sms; s++) begin
            while (agents[s].queued < maint_tag_stream_depth) begin
              push(s, stim.rq_load(0, n[s] % 48, maint_load_line((s + n[s]) % 8), 4'h1, SEM_ACQUIRE,
                                   SCOPE_GPU));
              n[s]++;
            end
          end
          for (int s = 4; s < 4 + 4 * MAINT_STREAM_SMS; s++) begin
            automatic int t = 1 + (s - 4) / MAINT_STREAM_SMS;
            while (agents[s].queued < maint_tag_stream_depth) begin
              push(s, stim.rq_tag_store(t, n[s] % 48, maint_walk_own_line(t - 1, MAINT_STREAM_OWN - 1),
                                        4'(1 << (n[s] % 4)), 4'(n[s] % 16)));
              n[s]++;
              maint_tag_stream_count++;
            end
          end
          @(posedge clk);
        end
      end
    join_none
  endtask

  // results of the walk slots of slice 0 by kind: clean, done, retry, stale
  longint maint_walk_results[4];

  always @(posedge clk) begin
    if (rst_n && u_dut.g_slice[0].u_slice.u_maint.s_result_valid)
      maint_walk_results[u_dut.g_slice[0].u_slice.u_maint.s_result]++;
  end

  task automatic maint_tag_stream_stop();
    maint_tag_stream_on = 0;
    @(posedge clk);
    for (int s = 4; s < 4 + 4 * MAINT_STREAM_SMS; s++) drop_queued(s);
    for (int s = 1; s < 1 + maint_load_sms; s++) drop_queued(s);
    wait_idle();
  endtask

  // A walk slot is stale when a tag write of the way it works on commits one or two slots ahead
  // of it, and tag stores of one tag line commit at least three slots apart, so each slice meets
  // the tag stores of one tenant only. Whether a store keeps landing just ahead of the walker's
  // slot depends on how the deficit round-robin spaces their picks, so the tries vary the weights
  // of the streaming tenants and the walker.
  localparam int MAINT_WALK_TRIES = 8;
  localparam int MAINT_STREAM_BOUND = 30_000;

  function automatic int maint_walk_try(input int k, input bit walker);
    int stream[MAINT_WALK_TRIES] = '{1, 16, 1, 2, 16, 4, 2, 1};
    int walk[MAINT_WALK_TRIES] = '{1, 16, 16, 4, 1, 4, 1, 2};
    return walker ? walk[k] : stream[k];
  endfunction

  task automatic t_maint_walk_tag_stream();
    wbl_rsp_t rsp;
    longint quiet_cycles;
    longint cycles;
    longint worst_cycles;
    int weight_stream;
    int weight_walker;
    int only;
    int stale_worst;
    int holds;
    int tries;
    for (int sl = 0; sl < 4; sl++)
      for (int k = 0; k < MAINT_STREAM_OWN; k++)
        do_req(0, stim.rq_store(0, 0, maint_walk_own_line(sl, k), '1, stim.random_line()), rsp);
    wait_idle();
    maint_program(MAINT_FLUSH, SEL_TENANT, 0, '0, '0, 16);
    maint_run(20_000, quiet_cycles);
    $display("INFO flush of tenant 0 without the stream: %0d cycles", quiet_cycles);

    // +maint_try=k runs one try only, and its weights can be given as plusargs
    only = -1;
    void'($value$plusargs("maint_try=%d", only));
    worst_cycles = 0;
    stale_worst = 0;
    holds = 0;
    tries = 0;
    for (int k = 0; k < MAINT_WALK_TRIES && holds == 0; k++) begin
      if (only >= 0 && k != only) continue;
      weight_stream = maint_walk_try(k, 0);
      weight_walker = maint_walk_try(k, 1);
      void'($value$plusargs("maint_weight_stream=%d", weight_stream));
      void'($value$plusargs("maint_weight_walker=%d", weight_walker));
      for (int t = 1; t <= 4; t++) set_weight(t, weight_stream);
      maint_program(MAINT_FLUSH, SEL_TENANT, 0, '0, '0, weight_walker);
      for (int sl = 0; sl < 4; sl++)
        for (int j = 0; j < MAINT_STREAM_OWN; j++)
          do_req(0, stim.rq_store(0, 0, maint_walk_own_line(sl, j), '1, stim.random_line()), rsp);
      wait_idle();
      maint_tag_stream_start();
      repeat (300) @(posedge clk);
      maint_stale_worst = 0;
      maint_holds = 0;
      foreach (maint_walk_results[r]) maint_walk_results[r] = 0;
      maint_run(MAINT_STREAM_BOUND / 4, cycles);
      maint_tag_stream_stop();
      tries++;
      $display("INFO try %0d (weights %0d and walker %0d): flush %0d cycles, %0d tag stores, %0d stale walk slots in a row at worst, %0d holds",
               k, weight_stream, weight_walker, cycles, maint_tag_stream_count, maint_stale_worst,
               maint_holds);
      $display("INFO try %0d: walk slots of slice 0 %0d clean, %0d done, %0d retried, %0d stale", k,
               maint_walk_results[0], maint_walk_results[1], maint_walk_results[2],
               maint_walk_results[3]);
      if (cycles > worst_cycles) worst_cycles = cycles;
      if (maint_stale_worst > stale_worst) stale_worst = maint_stale_worst;
      holds += maint_holds;
      if (cycles > MAINT_STREAM_BOUND)
        fail($sformatf("flush beside a tag-store stream took %0d cycles, above %0d", cycles,
                       MAINT_STREAM_BOUND));
      // the slot after the hold starts may still see a tag write queued before it, the next one may not
      if (maint_stale_worst > 6)
        fail($sformatf("%0d stale walk slots in a row, the hold after four allows six", maint_stale_worst));
    end
    for (int t = 1; t <= 4; t++) set_weight(t, 16);
    $display("FIGURE maint_walk_tag_stream_cycles %0d", worst_cycles);
    $display("INFO %0d tries, %0d stale walk slots in a row at worst, %0d holds", tries, stale_worst, holds);
    if (stale_worst < 4 || holds == 0)
      fail($sformatf("at most %0d stale walk slots in a row and %0d holds, so the walk never held a set kept stale",
                     stale_worst, holds));
    for (int sl = 0; sl < 4; sl++)
      for (int k = 0; k < MAINT_STREAM_OWN; k++)
        expect_in_memory(maint_walk_own_line(sl, k), "flushed line");
  endtask

  function automatic bit maint_test_known(input string name);
    return name == "maint_flush_tenant" || name == "maint_flush_range" || name == "maint_flush_all" ||
           name == "maint_inval_tenant" || name == "maint_inval_range" || name == "maint_inval_all" ||
           name == "maint_reset_mid_flush" || name == "cc_way_mask_shrink" ||
           name == "reset_check_waiting" || name == "maint_walk_tag_stream";
  endfunction

  task automatic run_maint_test(input string name);
    case (name)
      "maint_flush_tenant": t_maint_cmd(MAINT_FLUSH, SEL_TENANT, 1);
      "maint_flush_range": t_maint_cmd(MAINT_FLUSH, SEL_RANGE, 1);
      "maint_flush_all": t_maint_cmd(MAINT_FLUSH, SEL_ALL, 1);
      "maint_inval_tenant": t_maint_cmd(MAINT_INVAL, SEL_TENANT, 1);
      "maint_inval_range": t_maint_cmd(MAINT_INVAL, SEL_RANGE, 1);
      "maint_inval_all": t_maint_cmd(MAINT_INVAL, SEL_ALL, 0);
      "maint_reset_mid_flush": t_maint_reset_mid_flush();
      "cc_way_mask_shrink": t_cc_way_mask_shrink();
      "reset_check_waiting": t_reset_check_waiting();
      "maint_walk_tag_stream": t_maint_walk_tag_stream();
      default: ;
    endcase
  endtask
