  // test region: local lines from 2^24 up, clear of the tag carve-out at any TAG_BASE used here
  localparam logic [29:0] REGION = 30'h0100_0000;
  localparam int CLOCK_MHZ = 575;

  string test_name;
  int test_failures;
  logic [36:0] tag_base_value;
  wbl_stim stim;

  function automatic void fail(input string msg);
    test_failures++;
    $display("CHECK FAILED @%0d: %s", cycle, msg);
  endfunction

  // sm helpers
  function automatic void push(input int s, input wbl_req_t r, input bit hold = 0);
    agents[s].push(r, hold);
  endfunction

  function automatic bit sm_idle(input int s);
    bit b;
    b = agents[s].idle();
    return b;
  endfunction

  function automatic bit all_idle();
    for (int s = 0; s < NSM; s++) if (!sm_idle(s)) return 0;
    return 1;
  endfunction

  function automatic void set_gap(input int s, input int pct);
    agents[s].gap_pct = pct;
  endfunction

  task automatic wait_idle(input longint limit = 400_000);
    longint start;
    start = cycle;
    while (!(all_idle() && model.quiet())) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        dump_outstanding();
        $display("TEST FAILED: not idle after %0d cycles (%0d in flight)", limit, sb_outstanding());
        $fatal(1, "wait_idle timeout");
      end
    end
    @(posedge clk);
  endtask

  task automatic wait_sm(input int s, input longint limit = 400_000);
    longint start;
    start = cycle;
    while (!sm_idle(s)) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        dump_outstanding();
        $display("TEST FAILED: sm %0d not idle after %0d cycles", s, limit);
        $fatal(1, "wait_sm timeout");
      end
    end
  endtask

  // pop the oldest response a warp has received
  task automatic take_rsp(input int s, input int warp, output wbl_rsp_t rsp,
                          input longint limit = 200_000);
    longint start;
    int n;
    start = cycle;
    forever begin
      n = agents[s].responses[warp].size();
      if (n > 0) break;
      @(posedge clk);
      if (cycle - start > limit) begin
        dump_outstanding();
        $display("TEST FAILED: sm %0d warp %0d: no response after %0d cycles", s, warp, limit);
        $fatal(1, "take_rsp timeout");
      end
    end
    rsp = agents[s].responses[warp].pop_front();
  endtask

  function automatic void drop_rsps(input int s);
    for (int w = 0; w < NUM_WARP; w++) begin
      agents[s].responses[w].delete();
    end
  endfunction

  // issue one request from a warp and wait for its response
  task automatic do_req(input int s, input wbl_req_t r, output wbl_rsp_t rsp);
    drop_warp(s, int'(r.warp));
    push(s, r, 1);
    take_rsp(s, int'(r.warp), rsp);
  endtask

  function automatic void drop_warp(input int s, input int w);
    agents[s].responses[w].delete();
  endfunction

  // memory settings
  task automatic mem_set_latency(input int lo, input int hi, input int fixed);
    mem_lat_min = lo;
    mem_lat_max = hi;
    mem_lat_fixed = fixed;
    ->mem_apply;
    @(posedge clk);
  endtask

  task automatic mem_set_stall(input int pct);
    mem_stall = pct;
    ->mem_apply;
    @(posedge clk);
  endtask

  task automatic mem_set_read_error(input int c, input logic [36:0] lo, input logic [36:0] hi);
    mem_rerr_lo[c] = lo;
    mem_rerr_hi[c] = hi;
    model.set_read_error(c, lo, hi, 0);
    ->mem_apply;
    @(posedge clk);
  endtask

  task automatic mem_set_write_error(input int c, input logic [36:0] lo, input logic [36:0] hi);
    mem_werr_lo[c] = lo;
    mem_werr_hi[c] = hi;
    ->mem_apply;
    @(posedge clk);
  endtask

  // axi traffic counters, per channel; tag-line traffic is told apart by address
  longint axi_rd_beats[NSLICE];
  longint axi_wr_beats[NSLICE];
  longint axi_rd_data_bursts[NSLICE];
  longint axi_rd_tag_bursts[NSLICE];
  longint axi_wr_bursts[NSLICE];
  longint tag_reads_below_base = 0;

  initial begin
    for (int c = 0; c < NSLICE; c++) begin
      axi_rd_beats[c] = 0;
      axi_wr_beats[c] = 0;
      axi_rd_data_bursts[c] = 0;
      axi_rd_tag_bursts[c] = 0;
      axi_wr_bursts[c] = 0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NSLICE; c++) begin
        if (axi_rvalid[c] && axi_rready[c]) axi_rd_beats[c]++;
        if (axi_wvalid[c] && axi_wready[c]) axi_wr_beats[c]++;
        if (axi_awvalid[c] && axi_awready[c]) axi_wr_bursts[c]++;
        if (axi_arvalid[c] && axi_arready[c]) begin
          // tag-line reads carry id bit 7
          if (axi_arid[AXI_ID_W*c+AXI_ID_W-1]) begin
            axi_rd_tag_bursts[c]++;
            if (axi_araddr[37*c+:37] < tag_base_value) tag_reads_below_base++;
          end
          else axi_rd_data_bursts[c]++;
        end
      end
    end
  end

  function automatic longint sum8(input longint v[NSLICE]);
    longint t;
    t = 0;
    for (int c = 0; c < NSLICE; c++) t += v[c];
    return t;
  endfunction

  // registers
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_VERSION = 12'h004;
  localparam logic [11:0] REG_PARAMS = 12'h008;
  localparam logic [11:0] REG_TAG_BASE_LO = 12'h010;
  localparam logic [11:0] REG_TAG_BASE_HI = 12'h014;
  localparam logic [11:0] REG_ERR_STATUS = 12'h020;
  localparam logic [11:0] REG_ERR_ADDR_LO = 12'h024;
  localparam logic [11:0] REG_ERR_ADDR_HI = 12'h028;
  localparam logic [11:0] REG_FAULT_PENDING = 12'h030;
  localparam logic [11:0] TREG_CHECK_MODE = 12'h00;
  localparam logic [11:0] TREG_SYS_BASE_LO = 12'h08;
  localparam logic [11:0] TREG_SYS_BASE_HI = 12'h0C;
  localparam logic [11:0] TREG_SYS_LIMIT_LO = 12'h10;
  localparam logic [11:0] TREG_SYS_LIMIT_HI = 12'h14;
  localparam logic [11:0] TREG_WAY_MASK = 12'h20;
  localparam logic [11:0] TREG_WEIGHT = 12'h24;
  localparam logic [11:0] TREG_QUOTA = 12'h28;
  localparam logic [11:0] TREG_HIT_LO = 12'h30;
  localparam logic [11:0] TREG_HIT_HI = 12'h34;
  localparam logic [11:0] TREG_MISS_LO = 12'h38;
  localparam logic [11:0] TREG_MISS_HI = 12'h3C;
  localparam logic [11:0] TREG_FAULT_LO = 12'h40;
  localparam logic [11:0] TREG_FAULT_HI = 12'h44;
  localparam logic [11:0] TREG_FQ_STATUS = 12'h50;
  localparam logic [11:0] TREG_FQ_OVERFLOW = 12'h54;
  localparam logic [11:0] TREG_FQ_HEAD_ADDR_LO = 12'h58;
  localparam logic [11:0] TREG_FQ_HEAD_ADDR_HI = 12'h5C;
  localparam logic [11:0] TREG_FQ_HEAD_INFO = 12'h60;
  localparam logic [11:0] TREG_FQ_POP = 12'h64;

  function automatic logic [11:0] treg(input int tenant, input logic [11:0] offset);
    return 12'h400 + 12'(tenant * 'h80) + offset;
  endfunction

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    bit err;
    u_apb.write(addr, data, err);
    if (err) fail($sformatf("apb write 0x%h: PSLVERR", addr));
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    bit err;
    u_apb.read(addr, data, err);
    if (err) fail($sformatf("apb read 0x%h: PSLVERR", addr));
  endtask

  task automatic set_check_mode(input int tenant, input logic [1:0] mode);
    apb_write(treg(tenant, TREG_CHECK_MODE), 32'(mode));
    model.set_check_mode(tenant, mode);
  endtask

  task automatic set_tag_base(input logic [36:0] base);
    apb_write(REG_TAG_BASE_LO, base[31:0]);
    apb_write(REG_TAG_BASE_HI, 32'(base[36:32]));
    model.set_tag_base(base);
    tag_base_value = base;
  endtask

  // reset
  task automatic start_reset(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic reset_block(input int cycles, input bit first_cycle_access);
    @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    model.reset(cycle);
    for (int s = 0; s < NSM; s++) begin
      agents[s].flush();
    end
    foreach (handles[s, i]) handles[s][i].delete();
    sb_inflight = 0;
    if (first_cycle_access) begin
      for (int s = 0; s < NSM; s++) begin
        push(s, stim.rq_load(0, 0, stim.ln(s % 8, REGION + 30'h30_0000 + 30'(s))));
        agents[s].issue_in_reset = 1;
      end
    end
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int s = 0; s < NSM; s++) begin
      agents[s].issue_in_reset = 0;
    end
    if (first_cycle_access)
      for (int s = 0; s < NSM; s++)
        if (!sm_req_valid[s]) fail($sformatf("sm %0d: no request in the first cycle after reset", s));
  endtask

  task automatic finish_test();
    wait_idle();
    repeat (20) @(posedge clk);
    if (sb_outstanding() != 0) fail($sformatf("%0d requests without a response", sb_outstanding()));
    if (sb_errors != 0) fail($sformatf("%0d scoreboard errors", sb_errors));
    if (model.errors != 0) fail($sformatf("%0d reference model errors", model.errors));
    $display("SUMMARY %s: %0d requests, %0d responses, %0d checked (okay %0d tag_fault %0d bus_error %0d req_error %0d), %0d cycles",
             test_name, sb_requests, sb_responses, model.checked_count, model.status_count[0],
             model.status_count[1], model.status_count[2], model.status_count[3], cycle);
    if (test_failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d checks failed", test_failures);
    $finish;
  endtask

  // random traffic on lines only one sm writes: every value is exact
  task automatic traffic_private(input int ops_per_sm, input int lines_per_sm, input int tenant_of[NSM],
                                 input logic [29:0] base, input bit with_tags);
    for (int s = 0; s < NSM; s++) begin
      for (int k = 0; k < ops_per_sm; k++) begin
        automatic int w = stim.urand(48);
        automatic int slot = stim.urand(lines_per_sm);
        automatic logic [32:0] line = stim.ln(slot % 8, base + 30'(s * 4096 + slot));
        automatic int kind = stim.urand(100);
        automatic logic [3:0] sect = 4'(1 + stim.urand(15));
        automatic int t = tenant_of[s];
        if (kind < 45) push(s, stim.rq_load(t, w, line, sect));
        else if (kind < 55) push(s, stim.rq_load(t, w, line, sect, SEM_ACQUIRE, SCOPE_GPU));
        else if (kind < 70) push(s, stim.rq_store(t, w, line, stim.sector_be(sect), stim.random_line()));
        else if (kind < 88) begin
          automatic logic [127:0] be = '0;
          automatic int first = stim.urand(128);
          automatic int count = 1 + stim.urand(24);
          for (int b = first; b < first + count && b < 128; b++) be[b] = 1'b1;
          push(s, stim.rq_store(t, w, line, be, stim.random_line()));
        end else if (with_tags) push(s, stim.rq_tag_store(t, w, line, sect, 4'(stim.urand(16))));
        else push(s, stim.rq_load(t, w, line, 4'hf));
      end
    end
  endtask

  task automatic t_smoke_one_sm();
    wbl_rsp_t rsp;
    logic [32:0] a;
    logic [32:0] b;
    logic [32:0] c;
    logic [127:0] be;
    a = stim.ln(0, REGION + 30'h10);
    b = stim.ln(0, REGION + 30'h11);
    c = stim.ln(0, REGION + 30'h12);
    do_req(0, stim.rq_load(0, 0, a), rsp);
    do_req(0, stim.rq_load(0, 0, a), rsp);
    do_req(0, stim.rq_load(0, 1, b, 4'b0010), rsp);
    do_req(0, stim.rq_load(0, 1, b), rsp);
    do_req(0, stim.rq_store(0, 2, b, '1, stim.random_line()), rsp);
    do_req(0, stim.rq_load(0, 2, b), rsp);
    be = '0;
    be[9:5] = '1;
    do_req(0, stim.rq_store(0, 3, c, be, stim.random_line()), rsp);
    do_req(0, stim.rq_load(0, 3, c), rsp);
    do_req(0, stim.rq_tag_store(0, 4, a, 4'b0101, 4'h5), rsp);
    do_req(0, stim.rq_load(0, 4, a), rsp);
    do_req(0, stim.rq_store(0, 5, a, stim.sector_be(4'b0100), stim.random_line()), rsp);
    do_req(0, stim.rq_load(0, 5, a), rsp);
    do_req(0, stim.rq_load(0, 6, a, 4'hf, SEM_ACQUIRE, SCOPE_GPU), rsp);
    // the same, back to back from several warps
    for (int k = 0; k < 8; k++) begin
      automatic logic [32:0] l = stim.ln(0, REGION + 30'h20 + 30'(k));
      push(0, stim.rq_load(0, k, l));
      push(0, stim.rq_store(0, k + 8, l, stim.sector_be(4'(1 << (k % 4))), stim.random_line()));
      push(0, stim.rq_load(0, k + 16, l));
      push(0, stim.rq_tag_store(0, k + 24, l, 4'b0011, 4'(k)));
      push(0, stim.rq_load(0, k + 32, l, 4'b0111));
    end
    wait_idle();
  endtask

  task automatic t_all_sm_slices();
    for (int s = 0; s < NSM; s++) begin
      for (int sl = 0; sl < NSLICE; sl++) begin
        for (int k = 0; k < 3; k++) begin
          automatic logic [32:0] l = stim.ln(sl, REGION + 30'(s * 64 + sl * 4 + k));
          automatic int w = (sl * 3 + k) % 48;
          automatic logic [127:0] be = '0;
          push(s, stim.rq_load(0, w, l));
          push(s, stim.rq_store(0, w, l, stim.sector_be(4'b1001), stim.random_line()));
          be[40+:20] = '1;
          push(s, stim.rq_store(0, w, l, be, stim.random_line()));
          push(s, stim.rq_load(0, w, l, 4'b0110));
          push(s, stim.rq_tag_store(0, w, l, 4'b1100, 4'(s)));
          push(s, stim.rq_load(0, w, l));
        end
      end
    end
    wait_idle();
  endtask

  task automatic t_rand_private(input int ops);
    int tenant_of[NSM];
    foreach (tenant_of[s]) tenant_of[s] = 0;
    mem_set_stall(20);
    traffic_private(ops, 24, tenant_of, REGION, 1);
    wait_idle();
  endtask

  // shared lines, every sm reads and writes them; values follow the scope rules
  task automatic t_rand_shared(input int ops, input int nlines);
    mem_set_stall(10);
    for (int s = 0; s < NSM; s++) begin
      for (int k = 0; k < ops; k++) begin
        automatic int w = stim.urand(48);
        automatic int slot = stim.urand(nlines);
        automatic logic [32:0] line = stim.ln(slot % 8, REGION + 30'h1000 + 30'(slot));
        automatic int kind = stim.urand(100);
        automatic logic [3:0] sect = 4'(1 + stim.urand(15));
        if (kind < 40) push(s, stim.rq_load(0, w, line, sect));
        else if (kind < 60) push(s, stim.rq_load(0, w, line, sect, SEM_ACQUIRE, SCOPE_GPU));
        else if (kind < 80) push(s, stim.rq_store(0, w, line, stim.sector_be(sect), stim.random_line()));
        else if (kind < 92) begin
          automatic logic [127:0] be = '0;
          automatic int first = stim.urand(120);
          for (int b = first; b < first + 8; b++) be[b] = 1'b1;
          push(s, stim.rq_store(0, w, line, be, stim.random_line()));
        end else push(s, stim.rq_tag_store(0, w, line, sect, 4'(stim.urand(16))));
      end
    end
    wait_idle();
  endtask

  // a line handed from sm to sm; each acquire must see the previous sm's acknowledged store
  task automatic t_same_line_seq();
    wbl_rsp_t rsp;
    for (int k = 0; k < 4; k++) begin
      automatic logic [32:0] l = stim.ln(k * 2, REGION + 30'h2000 + 30'(k));
      for (int s = 0; s < NSM; s++) do_req(s, stim.rq_load(0, 1, l), rsp);
      for (int s = 0; s < NSM; s++) begin
        do_req(s, stim.rq_load(0, 2, l, 4'hf, SEM_ACQUIRE, SCOPE_GPU), rsp);
        do_req(s, stim.rq_store(0, 3, l, stim.sector_be(4'(1 << (s % 4))), stim.random_line()), rsp);
        do_req(s, stim.rq_tag_store(0, 3, l, 4'(1 << ((s + 1) % 4)), 4'(s)), rsp);
        do_req(s, stim.rq_load(0, 4, l), rsp);
      end
      for (int s = 0; s < NSM; s++) do_req(s, stim.rq_load(0, 5, l, 4'hf, SEM_ACQUIRE, SCOPE_GPU), rsp);
    end
    wait_idle();
  endtask

  // producer stores data, waits for every acknowledgment, then writes the flag (or releases
  // it); the consumer polls the flag with gpu acquire loads and then reads the data relaxed
  task automatic t_msg_pass(input bit use_release, input int rounds);
    for (int r = 0; r < rounds; r++) begin
      for (int p = 0; p < 8; p++) begin
        automatic int q = p + 8;
        fork
          automatic int pp = p;
          automatic int qq = q;
          automatic int rr = r;
          begin
            automatic logic [32:0] flag = stim.ln(pp, REGION + 30'h3000 + 30'(pp * 16));
            automatic wbl_rsp_t rsp;
            automatic logic [1023:0] flag_value;
            for (int d = 0; d < 4; d++)
              do_req(qq, stim.rq_load(0, 1, stim.ln((pp + d) % 8, REGION + 30'h3100 + 30'(pp * 16 + d))), rsp);
            for (int d = 0; d < 4; d++)
              push(pp, stim.rq_store(0, 1, stim.ln((pp + d) % 8, REGION + 30'h3100 + 30'(pp * 16 + d)),
                                stim.sector_be(4'hf), stim.random_line()), !use_release);
            flag_value = stim.random_line();
            if (use_release) push(pp, stim.rq_store(0, 1, flag, stim.sector_be(4'b0001), flag_value, 4'h0, SEM_RELEASE, SCOPE_GPU));
            else begin
              wait_sm(pp);
              push(pp, stim.rq_store(0, 1, flag, stim.sector_be(4'b0001), flag_value));
            end
            for (int poll = 0; poll <= 200; poll++) begin
              do_req(qq, stim.rq_load(0, 2, flag, 4'b0001, SEM_ACQUIRE, (rr % 2) ? SCOPE_SYS : SCOPE_GPU), rsp);
              if (rsp.status != ST_OKAY || rsp.data[255:0] == flag_value[255:0]) break;
              if (poll == 200) fail($sformatf("sm %0d: flag of sm %0d not seen after 200 polls", qq, pp));
              repeat (20) @(posedge clk);
            end
            for (int d = 0; d < 4; d++)
              push(qq, stim.rq_load(0, 3, stim.ln((pp + d) % 8, REGION + 30'h3100 + 30'(pp * 16 + d))));
            wait_sm(qq);
          end
        join_none
      end
      wait fork;
    end
    wait_idle();
  endtask

  // dirty lines pushed out of one l2 set per slice, then read back from memory
  task automatic t_evict_wb();
    for (int sl = 0; sl < NSLICE; sl++) begin
      for (int k = 0; k < 40; k++) begin
        automatic logic [32:0] l = stim.ln(sl, REGION + 30'h4_0000 + 30'(k * 256));
        automatic int s = (sl * 2 + k) % NSM;
        if (k % 3 == 0) push(s, stim.rq_store(0, k % 48, l, '1, stim.random_line()));
        else if (k % 3 == 1) push(s, stim.rq_store(0, k % 48, l, stim.sector_be(4'b0110), stim.random_line()));
        else begin
          push(s, stim.rq_load(0, k % 48, l));
          push(s, stim.rq_store(0, k % 48, l, stim.sector_be(4'b0001), stim.random_line()));
        end
      end
    end
    wait_idle();
    for (int sl = 0; sl < NSLICE; sl++)
      for (int k = 0; k < 40; k++)
        push((sl * 2 + k) % NSM, stim.rq_load(0, k % 48, stim.ln(sl, REGION + 30'h4_0000 + 30'(k * 256))));
    wait_idle();
    $display("INFO evict_wb: %0d write bursts, %0d write beats", sum8(axi_wr_bursts), sum8(axi_wr_beats));
    if (sum8(axi_wr_bursts) == 0) fail("no write-back reached memory");
  endtask

  // partial stores to absent lines go around the l2; partial stores to present lines merge
  task automatic t_write_around();
    for (int s = 0; s < 8; s++) begin
      for (int k = 0; k < 8; k++) begin
        automatic logic [32:0] l = stim.ln(k, REGION + 30'h5000 + 30'(s * 8 + k));
        automatic logic [127:0] be = '0;
        for (int b = 3 + k; b < 3 + k + 9; b++) be[b + 32 * (s % 4)] = 1'b1;
        push(s, stim.rq_store(0, k, l, be, stim.random_line()), 1);
        push(s, stim.rq_store(0, k, l, be << 1, stim.random_line()), 1);
        push(s, stim.rq_load(0, k, l));
        push(s, stim.rq_store(0, k, l, be << 2, stim.random_line()), 1);
        push(s, stim.rq_load(0, k, l, 4'(1 << (s % 4))));
      end
    end
    wait_idle();
  endtask

  // sector merging in the l1 and misses from several sms to one line in the l2
  task automatic t_merge();
    mem_set_latency(300, 300, 300);
    for (int k = 0; k < 8; k++) begin
      automatic logic [32:0] l = stim.ln(k, REGION + 30'h6000 + 30'(k));
      for (int w = 0; w < 8; w++) push(0, stim.rq_load(0, w, l, 4'(1 << (w % 4))));
      push(0, stim.rq_load(0, 9, l, 4'b0011));
      push(0, stim.rq_load(0, 10, l, 4'hf));
    end
    wait_idle();
    for (int k = 0; k < 8; k++) begin
      automatic logic [32:0] l = stim.ln(k, REGION + 30'h6100 + 30'(k));
      for (int s = 0; s < NSM; s++) push(s, stim.rq_load(0, k, l, (s % 2) ? 4'b1100 : 4'b1111));
    end
    wait_idle();
    // partial hit: sectors 0-1 present, the load asks for all four
    for (int k = 0; k < 8; k++) begin
      automatic logic [32:0] l = stim.ln(k, REGION + 30'h6200 + 30'(k));
      automatic wbl_rsp_t rsp;
      do_req(1, stim.rq_load(0, 0, l, 4'b0011), rsp);
      do_req(1, stim.rq_load(0, 0, l, 4'b1111), rsp);
    end
    wait_idle();
  endtask

  // a store from warp 7 lands while warp 3's miss on the same sector is in flight
  task automatic t_dr1_stale_entry(input bit tag_variant);
    mem_set_latency(300, 300, 300);
    for (int k = 0; k < 8; k++) begin
      automatic logic [32:0] x = stim.ln(k, REGION + 30'h7000 + 30'(k) + (tag_variant ? 30'h100 : 0));
      automatic wbl_rsp_t rsp;
      push(2, stim.rq_load(0, 3, x, 4'b0001));
      repeat (2) @(posedge clk);
      if (tag_variant) push(2, stim.rq_tag_store(0, 7, x, 4'b0001, 4'(k + 3)));
      else push(2, stim.rq_store(0, 7, x, stim.sector_be(4'b0001), stim.random_line()));
      push(2, stim.rq_load(0, 7, x, 4'b0001));
      push(2, stim.rq_load(0, 8, x, 4'b0011));
      wait_idle();
    end
  endtask

  // tag store to a present line whose tag line was pushed out of the tag cache, and a store
  // to an absent line whose tag line is not cached
  task automatic t_dr5_tag_miss();
    for (int i = 0; i < 2; i++) begin
      automatic int sl = i * 5;
      automatic logic [29:0] base = REGION + 30'h8_0000;
      automatic logic [32:0] a = stim.ln(sl, base);
      automatic logic [32:0] b = stim.ln(sl, base + 30'(32 * 300 + 2));
      automatic wbl_rsp_t rsp;
      do_req(0, stim.rq_load(0, 0, a), rsp);
      for (int j = 1; j <= 200; j++) push(1 + j % 8, stim.rq_load(0, j % 48, stim.ln(sl, base + 30'(1 + j * 32))));
      wait_idle();
      do_req(0, stim.rq_tag_store(0, 1, a, 4'b1010, 4'h9), rsp);
      do_req(0, stim.rq_load(0, 2, a), rsp);
      do_req(3, stim.rq_load(0, 2, a, 4'hf, SEM_ACQUIRE, SCOPE_GPU), rsp);
      do_req(0, stim.rq_store(0, 3, b, stim.sector_be(4'b0100), stim.random_line()), rsp);
      do_req(4, stim.rq_load(0, 3, b, 4'hf, SEM_ACQUIRE, SCOPE_GPU), rsp);
    end
    wait_idle();
  endtask

  // a tag store to a present line whose tag line is being fetched for another line
  task automatic t_pm_tag_store_shared_tag_line();
    logic [29:0] base;
    logic [32:0] a;
    logic [32:0] b;
    logic [32:0] c;
    wbl_rsp_t rsp;
    base = REGION + 30'h8_8000;
    a = stim.ln(1, base + 30'd8);
    b = stim.ln(1, base + 30'd9);
    c = stim.ln(1, base + 30'd10);
    set_check_mode(0, MODE_SYNC);
    do_req(0, stim.rq_tag_store(0, 0, a, 4'hf, 4'h1), rsp);
    do_req(0, stim.rq_load(0, 0, a, 4'hf, SEM_RELAXED, SCOPE_CTA, 4'h1), rsp);
    for (int j = 1; j <= 200; j++) push(1 + j % 8, stim.rq_load(0, j % 48, stim.ln(1, base + 30'(1 + j * 32))));
    wait_idle();
    mem_set_latency(400, 400, 400);
    push(2, stim.rq_load(0, 0, b, 4'hf, SEM_RELAXED, SCOPE_CTA, model.expected_tags(b)[3:0]));
    repeat (30) @(posedge clk);
    push(0, stim.rq_tag_store(0, 1, a, 4'hf, 4'h2));
    push(0, stim.rq_load(0, 1, a, 4'hf, SEM_RELAXED, SCOPE_CTA, 4'h2));
    push(0, stim.rq_store(0, 2, c, stim.sector_be(4'b0011), stim.random_line(), model.expected_tags(c)[3:0]));
    push(0, stim.rq_load(0, 2, c, 4'b0011, SEM_RELAXED, SCOPE_CTA, model.expected_tags(c)[3:0]));
    wait_idle();
    set_check_mode(0, MODE_OFF);
  endtask

  // back-to-back misses to two absent lines of one set, then a store to the first
  task automatic t_pm_same_set_misses();
    for (int r = 0; r < 4; r++) begin
      for (int sl = 0; sl < NSLICE; sl++) begin
        automatic logic [32:0] x = stim.ln(sl, REGION + 30'h8_C000 + 30'(r * 1024));
        automatic logic [32:0] y = stim.ln(sl, REGION + 30'h8_C000 + 30'(r * 1024 + 256));
        push(sl, stim.rq_load(0, 0, x));
        push(sl, stim.rq_load(0, 1, y));
        push(sl, stim.rq_store(0, 2, x, stim.sector_be(4'b0101), stim.random_line()));
        push(sl, stim.rq_load(0, 3, x));
        push(sl, stim.rq_load(0, 4, y));
      end
      wait_idle();
    end
  endtask

  // a second load of X reaches the slice around the cycle its fill commits
  task automatic t_pm_fill_meets_parking_load();
    mem_set_latency(200, 200, 200);
    for (int d = 0; d < 48; d++) begin
      automatic logic [32:0] x = stim.ln(d % 8, REGION + 30'h9_4000 + 30'(d));
      push(0, stim.rq_load(0, 0, x));
      repeat (180 + d) @(posedge clk);
      push(1 + d % 15, stim.rq_load(0, 0, x));
      wait_idle();
    end
  endtask

  // sync-mode stores with wrong tags to absent lines change nothing
  task automatic t_dr6_wrong_tag_absent();
    set_check_mode(1, MODE_SYNC);
    for (int k = 0; k < 16; k++) begin
      automatic logic [32:0] l = stim.ln(k % 8, REGION + 30'h9000 + 30'(k));
      automatic logic [15:0] tags = model.expected_tags(l);
      automatic logic [3:0] wrong = tags[3:0] ^ 4'h5;
      automatic wbl_rsp_t rsp;
      do_req(k % NSM, stim.rq_store(1, 0, l, (k % 2) ? '1 : stim.sector_be(4'b0001), stim.random_line(), wrong), rsp);
      if (rsp.status != ST_TAG_FAULT) fail($sformatf("line 0x%h: wrong-tag store status %0d", l, rsp.status));
      do_req((k + 1) % NSM, stim.rq_load(1, 1, l, 4'hf, SEM_ACQUIRE, SCOPE_GPU, tags[3:0]), rsp);
    end
    wait_idle();
  endtask

  // loads and stores with right and wrong pointer tags in each mode
  task automatic t_tag_modes();
    set_check_mode(1, MODE_SYNC);
    set_check_mode(2, MODE_ASYNC);
    for (int t = 0; t < 3; t++) begin
      for (int k = 0; k < 8; k++) begin
        automatic int s = t * 4 + (k % 4);
        automatic logic [32:0] l = stim.ln(k, REGION + 30'hA000 + 30'(t * 64 + k));
        automatic logic [15:0] tags;
        automatic wbl_rsp_t rsp;
        do_req(s, stim.rq_tag_store(t, 0, l, 4'b1111, 4'(k + 2)), rsp);
        tags = model.expected_tags(l);
        do_req(s, stim.rq_load(t, 1, l, 4'hf, SEM_RELAXED, SCOPE_CTA, tags[3:0]), rsp);
        do_req(s, stim.rq_load(t, 1, l, 4'b0010, SEM_RELAXED, SCOPE_CTA, tags[3:0] ^ 4'h1), rsp);
        do_req(s, stim.rq_load(t, 1, l, 4'hf, SEM_ACQUIRE, SCOPE_GPU, tags[3:0] ^ 4'h2), rsp);
        do_req(s, stim.rq_store(t, 2, l, stim.sector_be(4'b0100), stim.random_line(), tags[3:0] ^ 4'h3), rsp);
        do_req(s, stim.rq_store(t, 2, l, stim.sector_be(4'b1000), stim.random_line(), tags[3:0]), rsp);
        do_req(s, stim.rq_tag_store(t, 3, l, 4'b0001, 4'hc), rsp);
        do_req(s, stim.rq_load(t, 3, l, 4'b0011, SEM_RELAXED, SCOPE_CTA, 4'hc), rsp);
        do_req(s, stim.rq_load(t, 3, l, 4'hf, SEM_ACQUIRE, SCOPE_GPU, tags[3:0]), rsp);
      end
    end
    wait_idle();
  endtask

  // random traffic of a sync, an async and an unchecked tenant; each line is used by one warp of
  // one sm, so a shadow of its tags in issue order gives mostly matching pointer tags
  task automatic t_rand_tags(input int ops);
    logic [15:0] shadow[int];
    set_check_mode(1, MODE_SYNC);
    set_check_mode(2, MODE_ASYNC);
    for (int s = 0; s < NSM; s++) begin
      automatic int t = s % 3;
      for (int k = 0; k < ops; k++) begin
        automatic int slot = stim.urand(16);
        automatic int key = s * 16 + slot;
        automatic logic [32:0] line = stim.ln(slot % 8, REGION + 30'h3_8000 + 30'(key));
        automatic int kind = stim.urand(100);
        automatic logic [3:0] sect = 4'(1 + stim.urand(15));
        automatic int first = 0;
        automatic logic [3:0] ptag;
        if (!shadow.exists(key)) shadow[key] = model.expected_tags(line);
        while (!sect[first]) first++;
        ptag = (stim.urand(100) < 75) ? shadow[key][4*first+:4] : 4'(stim.urand(16));
        if (kind < 40) push(s, stim.rq_load(t, slot, line, sect, SEM_RELAXED, SCOPE_CTA, ptag));
        else if (kind < 55) push(s, stim.rq_load(t, slot, line, sect, SEM_ACQUIRE, SCOPE_GPU, ptag));
        else if (kind < 80) push(s, stim.rq_store(t, slot, line, stim.sector_be(sect), stim.random_line(), ptag));
        else begin
          automatic logic [3:0] tag = 4'(stim.urand(16));
          push(s, stim.rq_tag_store(t, slot, line, sect, tag));
          for (int i = 0; i < 4; i++) if (sect[i]) shadow[key][4*i+:4] = tag;
        end
      end
    end
    wait_idle();
  endtask

  // tenant switches on one sm under traffic; a line held in the l1 for one tenant must not
  // hit for the next
  task automatic t_dr8_tenant_switch();
    for (int round = 0; round < 6; round++) begin
      automatic int t = round % 2;
      for (int k = 0; k < 8; k++) begin
        automatic logic [32:0] l = stim.ln(k, REGION + 30'hB000 + 30'(k));
        push(0, stim.rq_load(t, k, l));
        push(0, stim.rq_load(t, k + 8, l, 4'b0101));
      end
      wait_sm(0);
      for (int k = 0; k < 8; k++) begin
        automatic logic [32:0] l = stim.ln(k, REGION + 30'hB000 + 30'(k));
        push(1, stim.rq_store(2, k, l, stim.sector_be(4'(1 << (round % 4))), stim.random_line()), 1);
      end
      wait_sm(1);
    end
    // switches while other sms keep the slices busy
    for (int s = 2; s < NSM; s++)
      for (int k = 0; k < 40; k++) push(s, stim.rq_load(3, k % 48, stim.ln(k % 8, REGION + 30'hB100 + 30'(s * 64 + k))));
    for (int k = 0; k < 60; k++) push(0, stim.rq_load(k % 4, k % 48, stim.ln(k % 8, REGION + 30'hB000 + 30'(k % 8))));
    wait_idle();
  endtask

  task automatic t_malformed();
    wbl_req_t r;
    logic [32:0] l;
    l = stim.ln(3, REGION + 30'hC000);
    push(3, stim.rq_load(0, 0, l, 4'b0000));
    r = stim.rq_load(0, 1, l, 4'b0001);
    r.be[40] = 1'b1;
    push(3, r);
    r = stim.rq_store(0, 2, l, stim.sector_be(4'b0001), stim.random_line());
    r.sectors = 4'b0000;
    push(3, r);
    r = stim.rq_store(0, 3, l, '0, stim.random_line());
    r.sectors = 4'b0001;
    push(3, r);
    push(3, stim.rq_atomic(0, 4, l, AMO_ADD, 0, 2, 64'd1, 64'd0));
    push(3, stim.rq_atomic(0, 5, l, AMO_ADD, 1, 4, 64'd1, 64'd0));
    r = stim.rq_atomic(0, 6, l, AMO_ADD, 0, 36, 64'd1, 64'd0);
    r.sectors = 4'b0011;
    push(3, r);
    push(3, stim.rq_atomic(0, 7, l, AMO_FADD, 1, 8, 64'd1, 64'd0));
    push(3, stim.rq_atomic(0, 8, l, 4'd11, 0, 8, 64'd1, 64'd0));
    push(3, stim.rq_fence(0, 9, SEM_RELAXED, SCOPE_GPU));
    push(3, stim.rq_load(0, 10, l, 4'hf, SEM_RELEASE, SCOPE_GPU));
    push(3, stim.rq_load(0, 11, l, 4'hf, SEM_ACQ_REL, SCOPE_GPU));
    push(3, stim.rq_store(0, 12, l, stim.sector_be(4'b0001), stim.random_line(), 4'h0, SEM_ACQUIRE, SCOPE_GPU));
    push(3, stim.rq_tag_store(0, 13, l, 4'b0001, 4'h1, SEM_ACQ_REL, SCOPE_GPU));
    r = stim.rq_load(0, 14, l);
    r.op = 3'd5;
    push(3, r);
    r.op = 3'd7;
    push(3, r);
    push(3, stim.rq_load(0, 15, l, 4'hf, SEM_RELAXED, 2'd3));
    push(3, stim.rq_tag_store(0, 16, l, 4'b0000, 4'h1));
    push(3, stim.rq_load(0, 17, l));
    push(3, stim.rq_store(0, 18, l, stim.sector_be(4'b0010), stim.random_line()));
    push(3, stim.rq_load(0, 19, l));
    wait_idle();
    if (model.status_count[ST_REQ_ERROR] != 18)
      fail($sformatf("%0d REQ_ERROR responses, expected 18", model.status_count[ST_REQ_ERROR]));
  endtask

  task automatic t_mem_read_error();
    logic [36:0] lo;
    lo = data_addr_of(stim.ln(2, REGION + 30'hD000));
    mem_set_read_error(2, lo, lo + 37'(128 * 8 - 1));
    for (int k = 0; k < 8; k++) begin
      automatic wbl_rsp_t rsp;
      do_req(k, stim.rq_load(0, 0, stim.ln(2, REGION + 30'hD000 + 30'(k))), rsp);
      if (rsp.status != ST_BUS_ERROR) fail($sformatf("load of a failing line: status %0d", rsp.status));
      do_req(k, stim.rq_load(0, 1, stim.ln(3, REGION + 30'hD000 + 30'(k))), rsp);
      if (rsp.status != ST_OKAY) fail($sformatf("load of a good line: status %0d", rsp.status));
    end
    mem_set_read_error(2, '1, '0);
    for (int k = 0; k < 8; k++) push(k, stim.rq_load(0, 2, stim.ln(2, REGION + 30'hD000 + 30'(k))));
    wait_idle();
  endtask

  task automatic t_mem_write_error();
    logic [36:0] lo;
    logic [31:0] v;
    logic [31:0] vhi;
    lo = data_addr_of(stim.ln(3, REGION + 30'hE000));
    mem_set_write_error(3, lo, lo + 37'(128 * 256 * 40));
    for (int k = 0; k < 40; k++)
      push(k % NSM, stim.rq_store(0, k % 48, stim.ln(3, REGION + 30'hE000 + 30'(k * 256)), '1, stim.random_line()));
    wait_idle();
    for (int k = 0; k < 2000 && !irq_error; k++) @(posedge clk);
    if (!irq_error) fail("irq_error not raised after a write error");
    apb_read(REG_ERR_STATUS, v);
    if (!v[0] || v[6:4] != 3'd3) fail($sformatf("ERR_STATUS 0x%h, expected VALID and SLICE 3", v));
    apb_read(REG_ERR_ADDR_LO, v);
    apb_read(REG_ERR_ADDR_HI, vhi);
    if ({vhi[4:0], v} < lo || {vhi[4:0], v} > lo + 37'(128 * 256 * 40))
      fail($sformatf("ERR_ADDR 0x%h outside the failing range", {vhi[4:0], v}));
    mem_set_write_error(3, '1, '0);
    apb_write(REG_ERR_STATUS, 32'h3);
    @(posedge clk);
    if (irq_error) fail("irq_error still high after ERR_STATUS was cleared");
    apb_read(REG_ERR_STATUS, v);
    if (v[1:0] != 2'b00) fail($sformatf("ERR_STATUS 0x%h after the clear", v));
    // the data of the failed writes is lost, so nothing reads those lines again
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] value, input string name);
    logic [31:0] v;
    bit err;
    u_apb.read(addr, v, err);
    if (err) fail($sformatf("%s (0x%h): PSLVERR on a mapped register", name, addr));
    if (v !== value) fail($sformatf("%s (0x%h): read 0x%h, expected 0x%h", name, addr, v, value));
  endtask

  task automatic expect_unmapped(input logic [11:0] addr);
    logic [31:0] v;
    bit err;
    u_apb.read(addr, v, err);
    if (!err) fail($sformatf("read of unmapped 0x%h without PSLVERR", addr));
    if (v !== 32'h0) fail($sformatf("read of unmapped 0x%h returned 0x%h", addr, v));
    u_apb.write(addr, 32'hFFFF_FFFF, err);
    if (!err) fail($sformatf("write of unmapped 0x%h without PSLVERR", addr));
  endtask

  // reset values, read-write behaviour and PSLVERR of the register map
  task automatic t_apb_regs();
    logic [11:0] unmapped[$];
    logic [11:0] tenant_unmapped[$];
    longint transfers0;
    longint waits0;
    bit err;
    transfers0 = u_apb.transfers;
    waits0 = u_apb.wait_states;
    expect_reg(REG_ID, 32'h5742_4C32, "ID");
    expect_reg(REG_VERSION, 32'h0001_0000, "VERSION");
    expect_reg(REG_PARAMS, 32'h2008_0810, "PARAMS");
    expect_reg(REG_TAG_BASE_LO, 32'h0, "TAG_BASE_LO");
    expect_reg(REG_TAG_BASE_HI, 32'h0, "TAG_BASE_HI");
    expect_reg(REG_ERR_STATUS, 32'h0, "ERR_STATUS");
    expect_reg(REG_ERR_ADDR_LO, 32'h0, "ERR_ADDR_LO");
    expect_reg(REG_ERR_ADDR_HI, 32'h0, "ERR_ADDR_HI");
    expect_reg(REG_FAULT_PENDING, 32'h0, "FAULT_PENDING");
    for (int t = 0; t < 8; t++) begin
      expect_reg(treg(t, TREG_CHECK_MODE), 32'h0, $sformatf("CHECK_MODE[%0d]", t));
      expect_reg(treg(t, TREG_SYS_BASE_LO), 32'hFFFF_FF80, $sformatf("SYS_BASE_LO[%0d]", t));
      expect_reg(treg(t, TREG_SYS_BASE_HI), 32'h0000_00FF, $sformatf("SYS_BASE_HI[%0d]", t));
      expect_reg(treg(t, TREG_SYS_LIMIT_LO), 32'h0, $sformatf("SYS_LIMIT_LO[%0d]", t));
      expect_reg(treg(t, TREG_SYS_LIMIT_HI), 32'h0, $sformatf("SYS_LIMIT_HI[%0d]", t));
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
    end

    // writable fields, clamps and read-only registers
    apb_write(REG_TAG_BASE_LO, 32'hFFFF_FFFF);
    apb_write(REG_TAG_BASE_HI, 32'hFFFF_FFFF);
    expect_reg(REG_TAG_BASE_LO, 32'hFFFF_FFC0, "TAG_BASE_LO written");
    expect_reg(REG_TAG_BASE_HI, 32'h0000_001F, "TAG_BASE_HI written");
    apb_write(REG_TAG_BASE_LO, 32'h0);
    apb_write(REG_TAG_BASE_HI, 32'h0);
    apb_write(REG_ID, 32'h0);
    expect_reg(REG_ID, 32'h5742_4C32, "ID after a write");
    for (int t = 0; t < 8; t += 7) begin
      apb_write(treg(t, TREG_CHECK_MODE), 32'd2);
      apb_write(treg(t, TREG_CHECK_MODE), 32'd3);
      expect_reg(treg(t, TREG_CHECK_MODE), 32'd2, "CHECK_MODE after a write of 3");
      apb_write(treg(t, TREG_CHECK_MODE), 32'd0);
      apb_write(treg(t, TREG_WEIGHT + 12'h50), 32'd0);
      expect_reg(treg(t, TREG_WEIGHT + 12'h50), 32'd1, "SHADOW_WEIGHT after a write of 0");
      apb_write(treg(t, TREG_WEIGHT + 12'h50), 32'd16);
      apb_write(treg(t, TREG_QUOTA + 12'h50), 32'd2);
      expect_reg(treg(t, TREG_QUOTA + 12'h50), 32'd4, "SHADOW_QUOTA after a write of 2");
      apb_write(treg(t, TREG_QUOTA + 12'h50), 32'd100);
      expect_reg(treg(t, TREG_QUOTA + 12'h50), 32'd68, "SHADOW_QUOTA after a write of 100");
      apb_write(treg(t, TREG_QUOTA), 32'd5);
      expect_reg(treg(t, TREG_QUOTA), 32'd68, "QUOTA is read-only");
      apb_write(treg(t, TREG_SYS_BASE_LO), 32'h1234_56FF);
      expect_reg(treg(t, TREG_SYS_BASE_LO), 32'h1234_5680, "SYS_BASE_LO written");
      apb_write(treg(t, TREG_SYS_BASE_LO), 32'hFFFF_FFFF);
      apb_write(treg(t, TREG_WAY_MASK + 12'h50), 32'hFFFF_00F0);
      expect_reg(treg(t, TREG_WAY_MASK + 12'h50), 32'h0000_00F0, "SHADOW_WAY_MASK written");
      apb_write(treg(t, TREG_WAY_MASK + 12'h50), 32'h0000_FFFF);
      apb_write(treg(t, TREG_HIT_LO), 32'h55);
      expect_reg(treg(t, TREG_HIT_LO), 32'h0, "HIT_LO after a write");
    end

    // unmapped offsets
    unmapped = '{12'h00C, 12'h018, 12'h01C, 12'h02C, 12'h034, 12'h048, 12'h0FC, 12'h11C, 12'h3FC,
                 12'h800, 12'hFFC};
    tenant_unmapped = '{12'h04, 12'h18, 12'h1C, 12'h2C, 12'h48, 12'h4C, 12'h68, 12'h6C, 12'h7C};
    foreach (unmapped[i]) expect_unmapped(unmapped[i]);
    for (int t = 0; t < 8; t++) foreach (tenant_unmapped[i]) expect_unmapped(treg(t, tenant_unmapped[i]));
    expect_reg(REG_ID, 32'h5742_4C32, "ID after unmapped writes");
    maint_apb_regs();
    if (u_apb.wait_states - waits0 < u_apb.transfers - transfers0)
      fail($sformatf("%0d wait states in %0d transfers, expected at least one each",
                     u_apb.wait_states - waits0, u_apb.transfers - transfers0));

    // the block still works
    for (int k = 0; k < 4; k++) push(k, stim.rq_load(0, 0, stim.ln(k, REGION + 30'hC100 + 30'(k))));
    wait_idle();
  endtask

  // hit, miss and fault counters, fault queue and irq_fault
  task automatic t_counters_faults();
    logic [31:0] v;
    logic [15:0] tags;
    logic [32:0] l;
    wbl_rsp_t rsp;
    for (int k = 0; k < 16; k++) do_req(5, stim.rq_load(5, 0, stim.ln(k % 8, REGION + 30'hC200 + 30'(k))), rsp);
    for (int k = 0; k < 16; k++) do_req(6, stim.rq_load(5, 0, stim.ln(k % 8, REGION + 30'hC200 + 30'(k))), rsp);
    repeat (10) @(posedge clk);
    expect_reg(treg(5, TREG_MISS_LO), 32'd16, "MISS_LO[5]");
    expect_reg(treg(5, TREG_MISS_HI), 32'd0, "MISS_HI[5]");
    expect_reg(treg(5, TREG_HIT_LO), 32'd16, "HIT_LO[5]");
    expect_reg(treg(4, TREG_HIT_LO), 32'd0, "HIT_LO[4]");

    set_check_mode(5, MODE_SYNC);
    l = stim.ln(2, REGION + 30'hC300);
    tags = model.expected_tags(l);
    do_req(7, stim.rq_load(5, 9, l, 4'b0110, SEM_RELAXED, SCOPE_CTA, tags[7:4] ^ 4'h1), rsp);
    if (rsp.status != ST_TAG_FAULT) fail($sformatf("wrong-tag load: status %0d", rsp.status));
    for (int k = 0; k < 20 && !irq_fault[5]; k++) @(posedge clk);
    if (irq_fault != 8'b0010_0000) fail($sformatf("irq_fault 0x%h after one fault of tenant 5", irq_fault));
    expect_reg(REG_FAULT_PENDING, 32'h20, "FAULT_PENDING");
    expect_reg(treg(5, TREG_FQ_STATUS), 32'd1, "FQ_STATUS[5]");
    expect_reg(treg(5, TREG_FQ_HEAD_ADDR_LO), {l[24:0], 2'd1, 5'b0}, "FQ_HEAD_ADDR_LO[5]");
    expect_reg(treg(5, TREG_FQ_HEAD_ADDR_HI), 32'(l[32:25]), "FQ_HEAD_ADDR_HI[5]");
    expect_reg(treg(5, TREG_FQ_HEAD_INFO),
               {1'b0, 3'(OP_LOAD), tags[7:4], tags[7:4] ^ 4'h1, 2'b0, 2'(SCOPE_CTA), 2'b0, 6'd9,
                1'b1, 3'b0, 4'd7}, "FQ_HEAD_INFO[5]");
    expect_reg(treg(5, TREG_FAULT_LO), 32'd1, "FAULT_LO[5]");
    apb_write(treg(5, TREG_FQ_POP), 32'h0);
    repeat (2) @(posedge clk);
    if (irq_fault != 8'h0) fail($sformatf("irq_fault 0x%h after the queue was emptied", irq_fault));
    expect_reg(treg(5, TREG_FQ_STATUS), 32'd0, "FQ_STATUS[5] after pop");

    // overflow: 40 faults into a 32-entry queue
    for (int k = 0; k < 40; k++) begin
      do_req(8 + k % 4, stim.rq_load(5, k % 48, l, 4'b0010, SEM_RELAXED, SCOPE_CTA, tags[7:4] ^ 4'h2), rsp);
      repeat (20) @(posedge clk);
    end
    wait_idle();
    repeat (50) @(posedge clk);
    expect_reg(treg(5, TREG_FQ_STATUS), 32'd32, "FQ_STATUS[5] full");
    expect_reg(treg(5, TREG_FQ_OVERFLOW), 32'd8, "FQ_OVERFLOW[5]");
    expect_reg(treg(5, TREG_FAULT_LO), 32'd41, "FAULT_LO[5] after overflow");
    set_check_mode(5, MODE_OFF);
  endtask

  // memory contents of a line, read behind the AXI port
  function automatic logic [1023:0] mem_line(input logic [32:0] line);
    logic [36:0] a;
    logic [1023:0] d;
    a = data_addr_of(line);
    case (slice_of(line))
      0: d = {g_mem[0].u_mem.peek(a + 37'd64), g_mem[0].u_mem.peek(a)};
      1: d = {g_mem[1].u_mem.peek(a + 37'd64), g_mem[1].u_mem.peek(a)};
      2: d = {g_mem[2].u_mem.peek(a + 37'd64), g_mem[2].u_mem.peek(a)};
      3: d = {g_mem[3].u_mem.peek(a + 37'd64), g_mem[3].u_mem.peek(a)};
      4: d = {g_mem[4].u_mem.peek(a + 37'd64), g_mem[4].u_mem.peek(a)};
      5: d = {g_mem[5].u_mem.peek(a + 37'd64), g_mem[5].u_mem.peek(a)};
      6: d = {g_mem[6].u_mem.peek(a + 37'd64), g_mem[6].u_mem.peek(a)};
      default: d = {g_mem[7].u_mem.peek(a + 37'd64), g_mem[7].u_mem.peek(a)};
    endcase
    return d;
  endfunction

  // stores to lines in a tenant's system window are written through to memory
  task automatic t_sys_window();
    logic [32:0] first;
    logic [32:0] last;
    first = stim.ln(0, REGION + 30'h3_C000);
    last = first + 33'd63;
    apb_write(treg(4, TREG_SYS_BASE_LO), {first[24:0], 7'b0});
    apb_write(treg(4, TREG_SYS_BASE_HI), 32'(first[32:25]));
    apb_write(treg(4, TREG_SYS_LIMIT_LO), {last[24:0], 7'b0});
    apb_write(treg(4, TREG_SYS_LIMIT_HI), 32'(last[32:25]));
    for (int k = 0; k < 64; k++) begin
      automatic logic [32:0] l = first + 33'(k);
      automatic logic [127:0] be = (k % 2) ? '1 : stim.sector_be(4'(1 + k % 15));
      push(k % 4, stim.rq_load(4, k % 48, l));
      push(k % 4, stim.rq_store(4, k % 48, l, be, stim.random_line()), 1);
      push(k % 4, stim.rq_load(4, k % 48, l, 4'hf, SEM_ACQUIRE, SCOPE_SYS));
    end
    wait_idle();
    repeat (1000) @(posedge clk);
    for (int k = 0; k < 64; k++) begin
      automatic logic [32:0] l = first + 33'(k);
      if (mem_line(l) !== model.expected_data(l))
        fail($sformatf("system line 0x%h not written through to memory", l));
    end
  endtask

  // a programmed TAG_BASE moves every tag-line access
  task automatic t_tag_base();
    int tenant_of[NSM];
    foreach (tenant_of[s]) tenant_of[s] = 0;
    set_tag_base(37'h1_0000_0000);
    traffic_private(60, 16, tenant_of, REGION + 30'h30_0000, 1);
    wait_idle();
    if (tag_reads_below_base != 0)
      fail($sformatf("%0d tag-line reads below TAG_BASE", tag_reads_below_base));
    if (sum8(axi_rd_tag_bursts) == 0) fail("no tag-line read seen");
  endtask

  task automatic t_reset_mid_traffic();
    int tenant_of[NSM];
    foreach (tenant_of[s]) tenant_of[s] = 0;
    mem_set_stall(20);
    traffic_private(150, 24, tenant_of, REGION + 30'h20_0000, 1);
    repeat (1500) @(posedge clk);
    reset_block(8, 1);
    wait_idle();
    traffic_private(100, 24, tenant_of, REGION + 30'h20_0000, 1);
    traffic_private(60, 24, tenant_of, REGION + 30'h28_0000, 1);
    wait_idle();
  endtask

  // not built yet in the design: expected to fail until they are
  task automatic t_atomics();
    for (int k = 0; k < 8; k++) begin
      automatic logic [32:0] l = stim.ln(k, REGION + 30'hF000 + 30'(k));
      automatic wbl_rsp_t rsp;
      do_req(k, stim.rq_atomic(0, 0, l, AMO_ADD, 0, 4 * k, 64'd5, 64'd0), rsp);
      do_req(k, stim.rq_atomic(0, 0, l, AMO_CAS, 1, 64 + 8 * k, 64'h1111, 64'h0), rsp);
      do_req(k, stim.rq_atomic(0, 0, l, AMO_FADD, 0, 32, 64'h3f80_0000, 64'h0), rsp);
      do_req(k, stim.rq_atomic(0, 0, l, AMO_UMAX, 1, 96, 64'hffff_0000_0000_0000, 64'h0), rsp);
      do_req(k, stim.rq_load(0, 1, l), rsp);
    end
    wait_idle();
  endtask

  task automatic t_fences();
    wbl_rsp_t rsp;
    do_req(0, stim.rq_fence(0, 0, SEM_RELEASE, SCOPE_GPU), rsp);
    do_req(0, stim.rq_fence(0, 0, SEM_ACQUIRE, SCOPE_GPU), rsp);
    do_req(0, stim.rq_fence(0, 0, SEM_ACQ_REL, SCOPE_SYS), rsp);
    do_req(1, stim.rq_load(0, 0, stim.ln(1, REGION + 30'hF100), 4'hf, SEM_ACQUIRE, SCOPE_SYS), rsp);
    wait_idle();
  endtask

  // figures
  task automatic t_fig_l1_hit();
    wbl_rsp_t rsp;
    longint lat;
    logic [32:0] l;
    l = stim.ln(0, REGION + 30'h1_0000);
    do_req(0, stim.rq_load(0, 0, l), rsp);
    repeat (20) @(posedge clk);
    do_req(0, stim.rq_load(0, 0, l), rsp);
    lat = agents[0].last_latency;
    $display("FIGURE l1_hit_latency_cycles %0d", lat);
    if (lat > 6) fail($sformatf("l1 hit latency %0d above the 6-cycle target", lat));
    wait_idle();
  endtask

  task automatic t_fig_l2_hit();
    wbl_rsp_t rsp;
    longint lat;
    longint worst_acquire;
    longint worst_relaxed;
    worst_acquire = 0;
    worst_relaxed = 0;
    for (int k = 0; k < 8; k++) begin
      automatic logic [32:0] l = stim.ln(k, REGION + 30'h1_0100 + 30'(k));
      do_req(0, stim.rq_load(0, 0, l), rsp);
      repeat (50) @(posedge clk);
      do_req(1 + k, stim.rq_load(0, 0, l, 4'hf, SEM_ACQUIRE, SCOPE_GPU), rsp);
      lat = agents[1 + k].last_latency;
      $display("INFO l2 hit latency slice %0d, gpu acquire load: %0d", k, lat);
      if (lat > worst_acquire) worst_acquire = lat;
      repeat (50) @(posedge clk);
      do_req(9 + (k % 7), stim.rq_load(0, 0, l), rsp);
      lat = agents[9 + (k % 7)].last_latency;
      $display("INFO l2 hit latency slice %0d, relaxed load missing the l1: %0d", k, lat);
      if (lat > worst_relaxed) worst_relaxed = lat;
      repeat (50) @(posedge clk);
    end
    $display("FIGURE l2_hit_latency_cycles %0d", worst_acquire);
    $display("FIGURE l2_hit_latency_relaxed_cycles %0d", worst_relaxed);
    if (worst_acquire > 36) fail($sformatf("l2 hit latency %0d above the 36-cycle target", worst_acquire));
    if (worst_relaxed > 36) fail($sformatf("relaxed l2 hit latency %0d above the 36-cycle target", worst_relaxed));
    wait_idle();
  endtask

  // line k of a tenant's warm set; a slice gets 128 consecutive local lines of each tenant,
  // so eight tenants place four lines in each of its 256 sets
  function automatic logic [32:0] hit_bw_line(input int tenant, input int k);
    return stim.ln(k % 8, REGION + 30'h10_0000 + 30'(tenant * 4096 + (tenant % 2) * 128 + k / 8));
  endfunction

  function automatic longint axi_reads();
    return sum8(axi_rd_data_bursts) + sum8(axi_rd_tag_bursts);
  endfunction

  // every sm streams full-line loads over a warm set larger than its l1
  task automatic t_fig_hit_bw(input int tenants);
    longint reads0;
    int set_lines;
    int passes;
    longint start;
    longint cycles;
    longint bytes;
    longint b;
    real pct;
    set_lines = 1024;
    passes = 2;
    // warm the l2, each tenant's lines split among its own sms
    for (int s = 0; s < NSM; s++) begin
      automatic int t = (tenants == 1) ? 0 : s / 2;
      automatic int group = (tenants == 1) ? NSM : 2;
      automatic int index = (tenants == 1) ? s : s % 2;
      for (int k = index; k < set_lines; k += group)
        push(s, stim.rq_load(t, k % 48, hit_bw_line(t, k)));
    end
    wait_idle();
    for (int s = 0; s < NSM; s++) begin
      automatic int t = (tenants == 1) ? 0 : s / 2;
      for (int p = 0; p < passes; p++)
        for (int k = 0; k < set_lines; k++) begin
          automatic int kk = (k + s * 67) % set_lines;
          push(s, stim.rq_load(t, k % 48, hit_bw_line(t, kk)));
        end
    end
    // measure between 25% and 75% of the run, from responses slower than an l1 hit
    repeat (200) @(posedge clk);
    for (int s = 0; s < NSM; s++) begin
      agents[s].clear_stats();
      agents[s].window_min_latency = 8;
      agents[s].window_on = 1;
    end
    start = cycle;
    reads0 = axi_reads();
    repeat (3000) @(posedge clk);
    cycles = cycle - start;
    if (axi_reads() != reads0)
      fail($sformatf("%0d AXI reads inside the hit window, so it measured misses", axi_reads() - reads0));
    bytes = 0;
    for (int s = 0; s < NSM; s++) begin
      b = agents[s].window_bytes;
      bytes += b;
      agents[s].window_on = 0;
    end
    pct = 100.0 * real'(bytes) / real'(cycles) / 8.0 / 64.0;
    $display("FIGURE hit_bw_%0dtenant_pct %0.1f", tenants, pct);
    $display("INFO hit bandwidth: %0d bytes in %0d cycles over 8 slices (L1 hits included)", bytes, cycles);
    if (pct < 85.0) fail($sformatf("hit bandwidth %0.1f%% below the 85%% target", pct));
    wait_idle(2_000_000);
  endtask

  // All slices at once count data-line beats only, and the window must end with every SM still
  // streaming; the trace gives the occupancy of each stage in the window.
  task automatic t_fig_miss_bw(input bit one_slice);
    longint start;
    longint beats0;
    longint beats1;
    longint data0[NSLICE];
    longint tags0;
    longint answers;
    longint latency_sum;
    real gbps;
    mem_set_latency(173, 173, 173);
    for (int s = 0; s < NSM; s++)
      for (int k = 0; k < 1000; k++) begin
        automatic int n = s * 1000 + k;
        if (one_slice) push(s, stim.rq_load(0, k % 48, stim.ln(0, REGION + 30'h40_0000 + 30'(n))));
        else push(s, stim.rq_load(0, k % 48, stim.ln(n % 8, REGION + 30'h40_0000 + 30'(n / 8))));
      end
    repeat (1500) @(posedge clk);
    beats0 = one_slice ? axi_rd_beats[0] : sum8(axi_rd_beats);
    data0 = mbw_data_beats;
    tags0 = mbw_sum(mbw_tag_beats);
    if (!one_slice) begin
      mbw_clear();
      for (int s = 0; s < NSM; s++) begin
        agents[s].clear_stats();
        agents[s].window_min_latency = 8;
        agents[s].window_on = 1;
      end
      mbw_on = 1;
    end
    start = cycle;
    repeat (3000) @(posedge clk);
    beats1 = one_slice ? axi_rd_beats[0] : sum8(axi_rd_beats);
    if (one_slice) begin
      gbps = real'(beats1 - beats0) * 64.0 / real'(cycle - start) * real'(CLOCK_MHZ) / 1000.0;
      $display("FIGURE miss_bw_one_slice_gbps %0.2f", gbps);
      if (gbps < 25.6) fail($sformatf("miss bandwidth %0.2f GB/s of one slice below 25.6", gbps));
    end else begin
      mbw_on = 0;
      answers = 0;
      latency_sum = 0;
      for (int s = 0; s < NSM; s++) begin
        agents[s].window_on = 0;
        answers += agents[s].window_answers;
        latency_sum += agents[s].window_latency_sum;
        if (agents[s].queued == 0) fail($sformatf("sm %0d ran out of loads inside the window", s));
      end
      for (int c = 0; c < NSLICE; c++)
        $display("INFO slice %0d: %0d data-line beats, %0.2f GB/s", c, mbw_data_beats[c] - data0[c],
                 real'(mbw_data_beats[c] - data0[c]) * 64.0 / real'(cycle - start) *
                     real'(CLOCK_MHZ) / 1000.0);
      $display("INFO %0d beats in the window, %0d of them tag lines", beats1 - beats0,
               mbw_sum(mbw_tag_beats) - tags0);
      gbps = real'(mbw_sum(mbw_data_beats) - mbw_sum(data0)) * 64.0 / real'(cycle - start) / 8.0 *
          real'(CLOCK_MHZ) / 1000.0;
      mbw_report(answers, latency_sum);
      $display("FIGURE miss_bw_per_slice_all_slices_gbps %0.2f", gbps);
      if (gbps < 25.6) fail($sformatf("miss bandwidth %0.2f GB/s per slice with all slices below 25.6", gbps));
    end
    wait_idle(2_000_000);
  endtask

  // Full-line stores allocate dirty lines without a fetch, and 64 lines per set evict 48. SM s
  // sends its k-th store to slice (s + k) mod 8, so the SMs start on different slices and do not
  // queue behind one crossbar output.
  task automatic t_fig_wb_bw();
    longint start;
    longint first;
    longint beats0[NSLICE];
    real gbps;
    real worst;
    real total;
    bit all_writing;
    longint answers;
    longint latency_sum;
    mem_set_latency(173, 173, 173);
    first = cycle;
    for (int s = 0; s < NSM; s++)
      for (int k = 0; k < 512; k++) begin
        automatic int n = s * 512 + k;
        automatic int sl = (s + k) % 8;
        automatic int set = (n / 8) % 16;
        automatic int way = n / 128;
        push(s, stim.rq_store(0, k % 48, stim.ln(sl, REGION + 30'h60_0000 + 30'(way * 256 + set)), '1, stim.random_line()));
      end

    // the window opens once every slice writes back data lines; single beats before that are
    // tag-line write-backs
    while (cycle - first < 40_000) begin
      all_writing = 1;
      for (int c = 0; c < NSLICE; c++) if (axi_wr_beats[c] < 128) all_writing = 0;
      if (all_writing) break;
      @(posedge clk);
    end
    repeat (200) @(posedge clk);
    for (int c = 0; c < NSLICE; c++) beats0[c] = axi_wr_beats[c];
    mbw_clear();
    for (int s = 0; s < NSM; s++) begin
      agents[s].clear_stats();
      agents[s].window_on = 1;
    end
    mbw_on = 1;
    start = cycle;
    repeat (1500) @(posedge clk);
    mbw_on = 0;
    answers = 0;
    latency_sum = 0;
    for (int s = 0; s < NSM; s++) begin
      agents[s].window_on = 0;
      answers += agents[s].window_answers;
      latency_sum += agents[s].window_latency_sum;
    end
    mbw_report(answers, latency_sum);
    if (all_idle()) fail("the store stream ended inside the write-back window");
    worst = 1.0e9;
    total = 0.0;
    for (int c = 0; c < NSLICE; c++) begin
      gbps = real'(axi_wr_beats[c] - beats0[c]) * 64.0 / real'(cycle - start) * real'(CLOCK_MHZ) / 1000.0;
      $display("INFO slice %0d: %0d write beats, %0.2f GB/s", c, axi_wr_beats[c] - beats0[c], gbps);
      if (gbps < worst) worst = gbps;
      total += gbps;
    end
    $display("FIGURE writeback_bw_per_slice_gbps %0.2f", total / 8.0);
    $display("FIGURE writeback_bw_min_slice_gbps %0.2f", worst);
    if (worst == 0.0) fail("a slice wrote nothing back in the measurement window");
    wait_idle(400_000);
    $display("INFO %0d full-line stores done in %0d cycles", NSM * 512, cycle - first);
  endtask

  // the tag cache is seen at the ports as tag-line reads against data-line reads
  task automatic t_fig_tag_cache();
    longint d0;
    longint t0;
    real rate;
    d0 = sum8(axi_rd_data_bursts);
    t0 = sum8(axi_rd_tag_bursts);
    for (int s = 0; s < NSM; s++)
      for (int k = 0; k < 256; k++) begin
        automatic int n = s * 256 + k;
        push(s, stim.rq_load(0, k % 48, stim.ln(n % 8, REGION + 30'h50_0000 + 30'(n / 8))));
      end
    wait_idle();
    if (sum8(axi_rd_data_bursts) == d0) begin
      fail("no data-line read seen");
      return;
    end
    rate = 100.0 * (1.0 - real'(sum8(axi_rd_tag_bursts) - t0) / real'(sum8(axi_rd_data_bursts) - d0));
    $display("INFO tag cache: %0d data-line reads, %0d tag-line reads", sum8(axi_rd_data_bursts) - d0,
             sum8(axi_rd_tag_bursts) - t0);
    $display("FIGURE tag_cache_hit_rate_pct %0.1f", rate);
    if (rate < 95.0) fail($sformatf("tag cache hit rate %0.1f%% below 95%%", rate));
  endtask

  initial begin
    int seed;
    int ops;
    test_failures = 0;
    seed = 1;
    ops = 200;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("ops=%d", ops));
    stim = new(seed);
    tag_base_value = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke_one_sm";
    rst_n = 1'b0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    ->mem_apply;
    $display("test %s", test_name);
    // Every test runs in a fork of its own, because Verilator inlines tasks and makes each fork a
    // coroutine of its own. Called directly, all the tests became one function of 38 MB of C++,
    // which one compile job had to build on its own.
    case (test_name)
      "smoke_one_sm": fork t_smoke_one_sm(); join
      "all_sm_slices": fork t_all_sm_slices(); join
      "rand_private": fork t_rand_private(ops); join
      "rand_shared": fork t_rand_shared(ops, 16); join
      "same_line_seq": fork t_same_line_seq(); join
      "msg_pass": fork t_msg_pass(0, 3); join
      "msg_pass_release": fork t_msg_pass(1, 2); join
      "evict_wb": fork t_evict_wb(); join
      "write_around": fork t_write_around(); join
      "merge": fork t_merge(); join
      "dr1_stale_entry":
      fork
        begin
          t_dr1_stale_entry(0);
          t_dr1_stale_entry(1);
        end
      join
      "dr5_tag_miss": fork t_dr5_tag_miss(); join
      "pm_tag_store_shared_tag_line": fork t_pm_tag_store_shared_tag_line(); join
      "pm_same_set_misses": fork t_pm_same_set_misses(); join
      "pm_fill_meets_parking_load": fork t_pm_fill_meets_parking_load(); join
      "dr6_wrong_tag_absent": fork t_dr6_wrong_tag_absent(); join
      "tag_modes": fork t_tag_modes(); join
      "rand_tags": fork t_rand_tags(ops); join
      "dr8_tenant_switch": fork t_dr8_tenant_switch(); join
      "malformed": fork t_malformed(); join
      "mem_read_error": fork t_mem_read_error(); join
      "mem_write_error": fork t_mem_write_error(); join
      "apb_regs": fork t_apb_regs(); join
      "counters_faults": fork t_counters_faults(); join
      "tag_base": fork t_tag_base(); join
      "sys_window": fork t_sys_window(); join
      "reset_mid_traffic": fork t_reset_mid_traffic(); join
      "atomics": fork t_atomics(); join
      "fences": fork t_fences(); join
      "fig_l1_hit": fork t_fig_l1_hit(); join
      "fig_l2_hit": fork t_fig_l2_hit(); join
      "fig_hit_bw_1tenant": fork t_fig_hit_bw(1); join
      "fig_hit_bw_8tenant": fork t_fig_hit_bw(8); join
      "fig_miss_bw": fork t_fig_miss_bw(1); join
      "fig_miss_bw_all_slices": fork t_fig_miss_bw(0); join
      "fig_wb_bw": fork t_fig_wb_bw(); join
      "fig_tag_cache": fork t_fig_tag_cache(); join
      "long_rand_shared": fork t_rand_shared(ops, 64); join
      "long_rand_private": fork t_rand_private(ops); join
      default: begin
        bit found;
        fork scope_test(test_name, found); join
        if (!found) fork perf_test(test_name, found); join
        if (!found) fork memside_test(test_name, found); join
        if (!found) fork admit_test(test_name, found); join
        if (!found) fork amo_test(test_name, found); join
        if (!found) fork review_test(test_name, found); join
        if (!found) fork progress_test(test_name, found); join
        if (!found) fork random_test(test_name, found); join
        if (!found) fork race_test(test_name, found); join
        if (!found) fork bound_test(test_name, found); join
        if (!found) fork model_test(test_name, found); join
        if (!found) fork verify_test(test_name, found); join
        if (!found) fork port_rule_test(test_name, found); join
        if (!found) fork port_case_test(test_name, found); join
        if (!found) fork stress_test(test_name, found); join
        if (!found) fork share_test(test_name, found); join
        if (!found && probe_test_known(test_name)) begin
          fork run_probe_test(test_name); join
          found = 1;
        end
        if (!found && maint_test_known(test_name)) begin
          fork run_maint_test(test_name); join
          found = 1;
        end
        if (!found) begin
          $display("TEST FAILED: unknown test %s", test_name);
          $fatal(1, "unknown test");
        end
      end
    endcase
    finish_test();
  end
