// request builders
logic [2:0] cur_tenant = 3'd0;
int next_id = 0;

function automatic req_t blank();
  req_t r;
  r = '{default: '0};
  r.tenant = cur_tenant;
  return r;
endfunction

function automatic line_t mkline(int tag, int set);
  return line_t'((tag << 7) | set);
endfunction

function automatic req_t ld(line_t line, logic [3:0] sectors, int warp = 0);
  req_t r = blank();
  r.op = `WBL_OP_LOAD;
  r.line = line;
  r.sectors = sectors;
  r.warp = 6'(warp);
  r.ptag = ref_tag(line, first_bit(sectors));
  return r;
endfunction

function automatic req_t acq(line_t line, logic [3:0] sectors, int warp, logic [1:0] scope);
  req_t r = ld(line, sectors, warp);
  r.sem = `WBL_SEM_ACQUIRE;
  r.scope = scope;
  return r;
endfunction

function automatic req_t st(line_t line, logic [127:0] be, data_t data, int warp = 0);
  req_t r = blank();
  r.op = `WBL_OP_STORE;
  r.line = line;
  r.be = be;
  r.data = data;
  r.warp = 6'(warp);
  for (int s = 0; s < 4; s++) r.sectors[s] = |be[s*32+:32];
  r.ptag = ref_tag(line, first_bit(r.sectors));
  return r;
endfunction

function automatic req_t tst(line_t line, logic [3:0] sectors, logic [3:0] ptag, int warp = 0);
  req_t r = blank();
  r.op = `WBL_OP_TAG_STORE;
  r.line = line;
  r.sectors = sectors;
  r.ptag = ptag;
  r.warp = 6'(warp);
  return r;
endfunction

function automatic req_t fence(logic [1:0] sem, logic [1:0] scope, int warp);
  req_t r = blank();
  r.op = `WBL_OP_FENCE;
  r.sem = sem;
  r.scope = scope;
  r.warp = 6'(warp);
  return r;
endfunction

function automatic req_t amo(line_t line, int byte_at, logic [3:0] op, bit wide,
                             logic [63:0] operand, logic [63:0] compare, int warp = 0);
  req_t r = blank();
  r.op = `WBL_OP_ATOMIC;
  r.line = line;
  r.amo = op;
  r.amow = wide;
  r.be = (wide ? 128'hff : 128'hf) << byte_at;
  r.sectors = 4'(1 << (byte_at / 32));
  r.data[63:0] = operand;
  r.data[127:64] = compare;
  r.warp = 6'(warp);
  r.ptag = ref_tag(line, byte_at / 32);
  return r;
endfunction

function automatic data_t rand_data();
  data_t d;
  for (int k = 0; k < 32; k++) d[k*32+:32] = $urandom();
  return d;
endfunction

task automatic send(req_t r, bit hit = 0);
  while (id_busy[next_id]) begin
    next_id = (next_id + 1) % 256;
    if (id_busy[next_id]) @(posedge clk);
  end
  r.id = 8'(next_id);
  id_busy[next_id] = 1;
  expect_hit[next_id] = hit;
  next_id = (next_id + 1) % 256;
  if (r.sem != `WBL_SEM_RELAXED || r.op == `WBL_OP_FENCE) warp_blocked[r.warp] = 1;
  sm_q.push_back(r);
endtask

task automatic wait_quiet(int settle = 12);
  int idle = 0;
  while (idle < settle) begin
    @(posedge clk);
    if (sm_q.size() == 0 && !s_req_valid && outstanding == 0 && pend.size() == 0 && !m_fault_valid)
      idle++;
    else idle = 0;
  end
endtask

task automatic wait_flits(int count);
  int target = load_flits + count;
  while (load_flits < target) @(posedge clk);
endtask

task automatic start();
  enable = 1'b0;
  rst_n = 1'b0;
  repeat (4) @(posedge clk);
  rst_n <= 1'b1;
  enable <= 1'b1;
  @(posedge clk);
endtask

task automatic finish();
  wait_quiet(30);
  if (outstanding != 0) fail($sformatf("%0d requests unanswered", outstanding));
  if (exp_rec.size() != 0) fail($sformatf("%0d fault records never sent", exp_rec.size()));
  if (tenant_idle !== {NT{1'b1}}) fail("tenant not idle at the end");
  $display("requests %0d responses %0d flits %0d waits %0d", accepted, responses, flits_sent,
           contention);
  $display("stalls %0d copies %0d merges %0d installs %0d flashes %0d records %0d", stalls, copies,
           merges, installs, flashes, records);
  if (errors == 0) $display("TEST PASSED");
  else $display("TEST FAILED");
  $finish;
endtask

// hits: exactly six cycles, one per cycle
task automatic t_hit_latency();
  line_t a = mkline(1, 10);
  line_t b = mkline(2, 11);
  longint first, last;
  int base_count;
  send(ld(a, 4'hf));
  send(ld(b, 4'hf));
  wait_quiet();
  measure_hits = 1;
  base_count = accepted;
  for (int k = 0; k < 32; k++) send(ld(k[0] ? a : b, 4'(1 + k % 15), k), 1);
  @(posedge clk);
  while (accepted == base_count) @(posedge clk);
  first = cycle;
  while (accepted < base_count + 32) @(posedge clk);
  last = cycle;
  wait_quiet();
  measure_hits = 0;
  if (last - first != 31) fail($sformatf("32 hits took %0d cycles to accept", last - first + 1));
  if (hit_lat_min != 6 || hit_lat_max != 6) fail($sformatf("hit latency %0d..%0d", hit_lat_min, hit_lat_max));
  $display("L1_HIT_LATENCY %0d", hit_lat_max);
  $display("FIGURE l1_hit_latency %0d", hit_lat_max);
endtask

// sector merging into one live entry
task automatic t_merge();
  line_t x = mkline(3, 20);
  int base_count = load_flits;
  delay_min = 40;
  delay_max = 40;
  send(ld(x, 4'b0001, 1));
  send(ld(x, 4'b0010, 2));
  send(ld(x, 4'b0011, 3));
  send(ld(x, 4'b1100, 4));
  send(ld(x, 4'b1111, 5));
  send(ld(x, 4'b0001, 6));
  wait_quiet();
  if (load_flits - base_count != 3) fail($sformatf("merge sent %0d load flits, expected 3", load_flits - base_count));
  delay_min = 8;
  delay_max = 30;
  send(ld(x, 4'b1111, 7), 1);
  wait_quiet();
endtask

// hit on some sectors, miss on others, one answer
task automatic t_partial_hit();
  line_t x = mkline(4, 21);
  int base_count;
  send(ld(x, 4'b0011));
  wait_quiet();
  base_count = load_flits;
  send(ld(x, 4'b1111, 1));
  send(ld(x, 4'b0111, 2));
  wait_quiet();
  if (load_flits - base_count != 1) fail($sformatf("partial hit sent %0d load flits", load_flits - base_count));
  send(ld(x, 4'b1111, 3), 1);
  wait_quiet();
endtask

// a store right behind a partial hit, before the hit sectors land in the line buffer
task automatic t_copy_race();
  for (int k = 0; k < 4; k++) begin
    line_t x = mkline(110 + k, 33 + k);
    send(ld(x, 4'b0011));
    wait_quiet();
    forced_delay.push_back(60);
    send(ld(x, 4'b0101, 1));
    send(st(x, {96'd0, 32'hffff_ffff}, rand_data(), 2));
    send(ld(x, 4'b1001, 3));
    wait_quiet();
  end
endtask

// a write between a miss and a later load of the same sector
task automatic t_stale_write();
  line_t x = mkline(5, 22);
  line_t y = mkline(6, 22);
  int base_count = load_flits;
  cfg_check_mode[cur_tenant*2+:2] <= `WBL_MODE_SYNC;
  forced_delay.push_back(80);
  send(ld(x, 4'b0001, 3));
  send(st(x, {96'd0, 32'hffff_ffff}, rand_data(), 7));
  send(ld(x, 4'b0001, 7));
  wait_quiet();
  if (load_flits - base_count != 2) fail("load after a store merged into the earlier miss");
  send(ld(x, 4'b0001, 8));
  forced_delay.push_back(80);
  send(ld(y, 4'b0010, 3));
  send(tst(y, 4'b0010, ref_tag(y, 1) ^ 4'h5, 7));
  send(ld(y, 4'b0010, 7));
  wait_quiet();
  send(ld(y, 4'b0010, 9));
  send(ld(x, 4'b0001, 9));
  wait_quiet();
  cfg_check_mode[cur_tenant*2+:2] <= `WBL_MODE_OFF;
endtask

// acquire flash-invalidates, pending entries go stale
task automatic t_stale_acquire(logic [1:0] scope);
  line_t x = mkline(7 + 10 * scope, 30);
  line_t z = mkline(8 + 10 * scope, 31);
  line_t y = mkline(9 + 10 * scope, 32);
  send(ld(x, 4'hf));
  wait_quiet();
  forced_delay.push_back(90);
  send(ld(z, 4'b0001, 1));
  wait_flits(1);
  backdoor_write(z, 4'b0001, rand_data());
  backdoor_write(x, 4'b0001, rand_data());
  send(ld(x, 4'b0001, 2));
  send(acq(y, 4'b0001, 3, scope));
  while (warp_blocked[3]) @(posedge clk);
  send(ld(x, 4'b0001, 4));
  send(ld(z, 4'b0001, 5));
  wait_quiet();
  send(ld(z, 4'b0001, 6));
  send(ld(x, 4'b0001, 6));
  wait_quiet();
endtask

// fill flits around the flash of an acquire
task automatic t_flash_fill();
  for (int d = 4; d <= 30; d++) begin
    line_t z = mkline(100 + d, 40 + d % 8);
    line_t y = mkline(200 + d, 60 + d % 8);
    forced_delay.push_back(d);
    send(ld(z, 4'hf, 1));
    wait_flits(1);
    backdoor_write(z, 4'hf, rand_data());
    forced_delay.push_back(8);
    send(acq(y, 4'b0001, 2, `WBL_SCOPE_GPU));
    wait_quiet(4);
    send(ld(z, 4'hf, 3));
    wait_quiet(4);
  end
  if (coincide == 0) fail("no fill flit met a flash invalidate");
  $display("fill flits in a flash cycle: %0d", coincide);
endtask

// hits, fills and acknowledgments competing for the response port
task automatic t_contention();
  line_t h[4];
  for (int k = 0; k < 4; k++) begin
    h[k] = mkline(20 + k, 50 + k);
    send(ld(h[k], 4'hf));
  end
  wait_quiet();
  delay_min = 3;
  delay_max = 12;
  for (int k = 0; k < 120; k++) begin
    case (k % 4)
      0: send(ld(mkline(300 + k, k % 64), 4'(1 + k % 15), k % 48));
      1: send(st(mkline(400 + k, 90), {4{$urandom()}}, rand_data(), k % 48));
      default: send(ld(h[k % 4], 4'hf, k % 48), 1);
    endcase
  end
  wait_quiet();
  delay_min = 8;
  delay_max = 30;
  if (contention == 0) fail("response port never contended");
endtask

// one tenant at a time
task automatic t_tenant_switch();
  line_t x = mkline(30, 70);
  cfg_check_mode <= {2'd0, 2'd0, 2'd0, 2'd0, 2'd0, 2'd0, `WBL_MODE_ASYNC, `WBL_MODE_SYNC};
  send(ld(x, 4'hf));
  wait_quiet();
  backdoor_write(x, 4'hf, rand_data());
  delay_min = 30;
  delay_max = 50;
  for (int k = 0; k < 6; k++) send(ld(mkline(31 + k, 71), 4'b0001, k));
  send(st(mkline(40, 72), {32'd0, 32'hffff_ffff, 64'd0}, rand_data(), 9));
  repeat (10) @(posedge clk);
  if (tenant_idle[0] !== 1'b0) fail("tenant 0 idle with requests issued");
  if (tenant_idle[7:1] !== 7'h7f) fail("other tenants not idle");
  cur_tenant = 3'd1;
  send(ld(x, 4'hf, 20));
  send(ld(mkline(41, 73), 4'b1000, 21));
  wait_quiet();
  cur_tenant = 3'd0;
  send(ld(x, 4'hf, 22));
  send(tst(x, 4'b0100, 4'h9, 22));
  cur_tenant = 3'd1;
  send(ld(x, 4'b0100, 23));
  cur_tenant = 3'd0;
  send(ld(x, 4'b0001, 24));
  wait_quiet();
  delay_min = 8;
  delay_max = 30;
  cfg_check_mode <= '0;
endtask

// requests the l1 refuses
task automatic t_malformed();
  req_t r;
  int base_count = flits_sent;
  line_t x = mkline(50, 80);
  r = ld(x, 4'b0000);
  send(r);
  r = ld(x, 4'b0001);
  r.be = 128'h1 << 40;
  send(r);
  r = ld(x, 4'b0001);
  r.sem = `WBL_SEM_RELEASE;
  send(r);
  r = ld(x, 4'b0001);
  r.sem = `WBL_SEM_ACQ_REL;
  r.scope = `WBL_SCOPE_GPU;
  send(r);
  r = ld(x, 4'b0001);
  r.scope = 2'd3;
  send(r);
  r = st(x, 128'd0, rand_data());
  r.sectors = 4'b0001;
  send(r);
  r = st(x, 128'hff, rand_data());
  r.sectors = 4'b0010;
  send(r);
  r = st(x, 128'hff, rand_data());
  r.sem = `WBL_SEM_ACQUIRE;
  send(r);
  r = tst(x, 4'b0000, 4'h3);
  send(r);
  r = tst(x, 4'b0001, 4'h3);
  r.sem = `WBL_SEM_ACQ_REL;
  send(r);
  r = amo(x, 8, 4'd11, 0, 64'd1, 64'd0);
  send(r);
  r = amo(x, 8, 4'd15, 1, 64'd1, 64'd0);
  send(r);
  r = amo(x, 8, `WBL_AMO_FADD, 1, 64'd1, 64'd0);
  send(r);
  r = amo(x, 4, `WBL_AMO_ADD, 1, 64'd1, 64'd0);
  send(r);
  r = amo(x, 6, `WBL_AMO_ADD, 0, 64'd1, 64'd0);
  send(r);
  r = amo(x, 8, `WBL_AMO_ADD, 0, 64'd1, 64'd0);
  r.be = 128'h7 << 8;
  send(r);
  r = amo(x, 8, `WBL_AMO_ADD, 0, 64'd1, 64'd0);
  r.be = 128'hf0f;
  send(r);
  r = amo(x, 8, `WBL_AMO_ADD, 0, 64'd1, 64'd0);
  r.be = 128'd0;
  send(r);
  r = amo(x, 40, `WBL_AMO_ADD, 0, 64'd1, 64'd0);
  r.sectors = 4'b0011;
  send(r);
  r = amo(x, 40, `WBL_AMO_ADD, 0, 64'd1, 64'd0);
  r.sectors = 4'b0001;
  send(r);
  r = amo(x, 96, `WBL_AMO_ADD, 1, 64'd1, 64'd0);
  r.be = 128'hff << 92;
  send(r);
  r = amo(x, 8, `WBL_AMO_ADD, 0, 64'd1, 64'd0);
  r.scope = 2'd3;
  send(r);
  send(fence(`WBL_SEM_RELAXED, `WBL_SCOPE_GPU, 0));
  send(fence(`WBL_SEM_ACQUIRE, 2'd3, 0));
  for (int op = 5; op < 8; op++) begin
    r = ld(x, 4'b0001);
    r.op = 3'(op);
    send(r);
  end
  wait_quiet();
  if (flits_sent != base_count) fail("a malformed request reached the crossbar");
  send(ld(x, 4'b0011));
  r = ld(x, 4'b0001);
  r.sectors = 4'b0000;
  send(r);
  send(st(x, 128'hff00, rand_data()));
  wait_quiet();
endtask

// malformed releases of a warp with a store outstanding are answered REQ_ERROR at once, with no
// marker and no change to the warp's write count
task automatic t_malformed_release();
  line_t a = mkline(52, 81);
  line_t x = mkline(53, 82);
  req_t bad[4];
  int base_markers;
  int base_acq;
  int writes;
  bad[0] = st(x, 128'hff, rand_data(), 5);
  bad[0].sectors = 4'b0010;
  bad[0].sem = `WBL_SEM_RELEASE;
  bad[0].scope = `WBL_SCOPE_GPU;
  bad[1] = tst(x, 4'b0000, 4'h3, 5);
  bad[1].sem = `WBL_SEM_RELEASE;
  bad[1].scope = `WBL_SCOPE_SYS;
  bad[2] = amo(x, 8, `WBL_AMO_ADD, 0, 64'd1, 64'd0);
  bad[2].warp = 5;
  bad[2].be = 128'h7 << 8;
  bad[2].sem = `WBL_SEM_RELEASE;
  bad[2].scope = `WBL_SCOPE_GPU;
  bad[3] = amo(x, 8, 4'd11, 0, 64'd1, 64'd0);
  bad[3].warp = 5;
  bad[3].sem = `WBL_SEM_ACQ_REL;
  bad[3].scope = `WBL_SCOPE_SYS;
  forced_delay.push_back(600);
  send(st(a, {96'd0, 32'hffff_ffff}, rand_data(), 5));
  while (warp_writes[5] == 0) @(posedge clk);
  base_markers = markers;
  base_acq = acq_markers;
  writes = int'(dut.u_scope.writes_reg[5]);
  if (writes != 1) fail($sformatf("warp 5 counts %0d writes with one store outstanding", writes));
  foreach (bad[k]) begin
    send(bad[k]);
    while (warp_blocked[5]) @(posedge clk);
    if (warp_writes[5] == 0) fail($sformatf("malformed release %0d waited for the earlier store", k));
    if (int'(dut.u_scope.writes_reg[5]) != writes)
      fail($sformatf("malformed release %0d changed the warp's write count", k));
  end
  wait_quiet();
  if (markers != base_markers || acq_markers != base_acq)
    fail($sformatf("%0d markers sent for malformed requests", markers - base_markers + acq_markers - base_acq));
  if (int'(dut.u_scope.writes_reg[5]) != 0) fail("warp 5 write count not zero when quiet");
endtask

// malformed requests of other tenants are answered at once, with no drain, switch or flash
task automatic t_malformed_tenant();
  line_t x = mkline(56, 85);
  line_t y = mkline(57, 86);
  req_t bad[4];
  int base_flashes;
  int base_flits;
  int base_responses;
  longint sent_at;
  cur_tenant = 3'd1;
  send(ld(x, 4'hf));
  wait_quiet();
  bad[0] = st(y, 128'd0, rand_data(), 2);
  bad[0].tenant = 3'd5;
  bad[1] = fence(`WBL_SEM_RELAXED, `WBL_SCOPE_GPU, 3);
  bad[1].tenant = 3'd6;
  bad[2] = st(y, 128'hff, rand_data(), 4);
  bad[2].sem = `WBL_SEM_ACQ_REL;
  bad[2].scope = `WBL_SCOPE_SYS;
  bad[2].tenant = 3'd0;
  bad[3] = tst(y, 4'b0000, 4'h3, 5);
  bad[3].sem = `WBL_SEM_RELEASE;
  bad[3].scope = `WBL_SCOPE_GPU;
  bad[3].tenant = 3'd7;
  forced_delay.push_back(500);
  send(ld(y, 4'b0001, 1));
  wait_flits(1);
  base_flashes = flashes;
  base_flits = flits_sent;
  foreach (bad[k]) begin
    base_responses = responses;
    sent_at = cycle;
    send(bad[k]);
    while (responses == base_responses && cycle - sent_at < 600) @(posedge clk);
    if (cycle - sent_at > 12)
      fail($sformatf("malformed request %0d of tenant %0d answered after %0d cycles", k,
                     bad[k].tenant, cycle - sent_at));
    if (outstanding != 1) fail($sformatf("malformed request %0d waited for the held load", k));
    if (dut.tenant_reg !== 3'd1) fail($sformatf("malformed request %0d switched the tenant", k));
    if (flashes != base_flashes) fail($sformatf("malformed request %0d invalidated the l1", k));
  end
  if (tenant_idle !== 8'hfd) fail($sformatf("tenant idle %b with a load of tenant 1 outstanding", tenant_idle));
  send(ld(x, 4'hf, 6), 1);
  wait_quiet();
  if (flits_sent != base_flits) fail("a malformed request or the hit reached the crossbar");
  if (dut.tenant_reg !== 3'd1) fail("tenant changed without a request of another tenant");
endtask

// tag checks in sync and async mode, on hits and at fill time
task automatic t_tag_check(int mode);
  line_t x = mkline(60, 90);
  line_t y = mkline(61, 91);
  req_t r;
  cfg_check_mode[cur_tenant*2+:2] <= 2'(mode);
  send(ld(x, 4'hf));
  wait_quiet();
  for (int k = 0; k < 12; k++) begin
    r = ld(x, 4'(1 + k), k);
    r.ptag = r.ptag ^ 4'(1 + k % 15);
    send(r);
  end
  r = ld(y, 4'b1110, 20);
  r.ptag = r.ptag ^ 4'h3;
  send(r);
  send(tst(x, 4'b0100, 4'hc, 21));
  r = ld(x, 4'b0110, 22);
  r.ptag = 4'hc;
  send(r);
  r = ld(x, 4'b0100, 23);
  r.ptag = 4'hc;
  send(r);
  wait_quiet();
  r = ld(x, 4'b0100, 24);
  r.ptag = 4'hc;
  send(r, 1);
  wait_quiet();
  cfg_check_mode[cur_tenant*2+:2] <= `WBL_MODE_OFF;
endtask

// an acquire that faults leaves the l1 alone
task automatic t_acquire_fault();
  line_t x = mkline(70, 95);
  line_t y = mkline(71, 96);
  req_t r;
  cfg_check_mode[cur_tenant*2+:2] <= `WBL_MODE_SYNC;
  send(ld(x, 4'hf));
  wait_quiet();
  r = acq(y, 4'b0011, 5, `WBL_SCOPE_GPU);
  r.ptag = r.ptag ^ 4'h1;
  send(r);
  wait_quiet();
  send(ld(x, 4'hf, 6), 1);
  r = acq(y, 4'b0011, 7, `WBL_SCOPE_SYS);
  send(r);
  wait_quiet();
  send(ld(mkline(72, 97) | (line_t'(1) << 32), 4'b0101, 8));
  wait_quiet();
  cfg_check_mode[cur_tenant*2+:2] <= `WBL_MODE_OFF;
endtask

// stores checked by the slice: sync faults are not performed, async faults are
task automatic t_store_fault();
  line_t x = mkline(74, 98);
  line_t y = mkline(75, 99);
  req_t r;
  for (int mode = 0; mode < 3; mode++) begin
    cfg_check_mode[cur_tenant*2+:2] <= 2'(mode);
    send(ld(x, 4'hf));
    send(ld(y, 4'hf));
    wait_quiet();
    r = st(x, {32'd0, 32'hffff_0000, 32'h0000_ffff, 32'd0}, rand_data(), 1);
    r.ptag = r.ptag ^ 4'h6;
    send(r);
    send(ld(x, 4'hf, 2));
    r = st(y, {32'hffff_ffff, 64'd0, 32'h0000_00f0}, rand_data(), 3);
    send(tst(y, 4'b1000, r.ptag ^ 4'h2, 4));
    send(r);
    send(ld(y, 4'hf, 5));
    for (int k = 0; k < 6; k++) begin
      r = st(mkline(76 + k, 98), {96'd0, 32'h0f0f_0f0f}, rand_data(), 6 + k);
      r.ptag = r.ptag ^ 4'(1 + k);
      send(r);
    end
    send(tst(x, 4'b0001, 4'h7, 12));
    r = st(x, {96'd0, 32'h1}, rand_data(), 13);
    r.ptag = 4'h7;
    send(r);
    wait_quiet();
    send(ld(x, 4'hf, 14));
    send(ld(y, 4'hf, 15));
    wait_quiet();
  end
  cfg_check_mode[cur_tenant*2+:2] <= `WBL_MODE_OFF;
endtask

// a check mode written while a faulting store waits for its answer: the answer and the
// record follow the mode that the slice used
task automatic t_store_mode_flip();
  line_t x = mkline(86, 111);
  req_t r;
  int sent;
  for (int dir = 0; dir < 2; dir++) begin
    cfg_check_mode[cur_tenant*2+:2] <= dir ? `WBL_MODE_ASYNC : `WBL_MODE_SYNC;
    send(ld(x, 4'hf));
    wait_quiet();
    forced_delay.push_back(60);
    r = st(x, {64'd0, 32'h00ff_ff00, 32'h0000_0ff0}, rand_data(), 1);
    r.ptag = r.ptag ^ 4'h5;
    sent = flits_sent;
    send(r);
    while (flits_sent == sent) @(posedge clk);
    repeat (5) @(posedge clk);
    cfg_check_mode[cur_tenant*2+:2] <= dir ? `WBL_MODE_SYNC : `WBL_MODE_ASYNC;
    wait_quiet();
    send(ld(x, 4'hf, 2));
    wait_quiet();
  end
  cfg_check_mode[cur_tenant*2+:2] <= `WBL_MODE_OFF;
endtask

// acquire loads fault as in sync mode when the tenant is in async mode
task automatic t_acquire_async();
  line_t x = mkline(78, 102);
  line_t y = mkline(79, 103);
  req_t r;
  cfg_check_mode[cur_tenant*2+:2] <= `WBL_MODE_ASYNC;
  send(ld(x, 4'hf));
  wait_quiet();
  r = acq(x, 4'b0110, 1, `WBL_SCOPE_CTA);
  r.ptag = r.ptag ^ 4'h3;
  send(r);
  while (warp_blocked[1]) @(posedge clk);
  r = ld(x, 4'b0110, 2);
  r.ptag = r.ptag ^ 4'h3;
  send(r);
  r = acq(y, 4'b1100, 3, `WBL_SCOPE_CTA);
  r.ptag = r.ptag ^ 4'h5;
  send(r);
  r = acq(y, 4'b0011, 4, `WBL_SCOPE_CTA);
  send(r);
  r = acq(y, 4'b0001, 5, `WBL_SCOPE_GPU);
  r.ptag = r.ptag ^ 4'h1;
  send(r);
  wait_quiet();
  r = acq(y, 4'b1111, 6, `WBL_SCOPE_CTA);
  r.ptag = r.ptag ^ 4'h8;
  send(r, 1);
  wait_quiet();
  cfg_check_mode[cur_tenant*2+:2] <= `WBL_MODE_OFF;
endtask

// a gpu release waits for the warp's outstanding store, then for eight markers
task automatic t_release_wait();
  line_t a = mkline(120, 3);
  line_t b = mkline(121, 4);
  req_t r;
  int base_markers = markers;
  longint store_ack;
  send(ld(b, 4'hf, 1));
  wait_quiet();
  forced_delay.push_back(150);
  send(st(a, {96'd0, 32'hffff_ffff}, rand_data(), 5));
  send(ld(mkline(122, 5), 4'b0011, 6));
  r = st(b, {32'hffff_ffff, 96'd0}, rand_data(), 5);
  r.sem = `WBL_SEM_RELEASE;
  r.scope = `WBL_SCOPE_GPU;
  send(r);
  while (warp_writes[5] == 0) @(posedge clk);
  while (warp_writes[5] != 0) @(posedge clk);
  store_ack = cycle;
  if (markers != base_markers) fail("marker sent before the earlier store was acknowledged");
  while (warp_blocked[5]) @(posedge clk);
  if (markers - base_markers != 8) fail($sformatf("%0d markers for one release", markers - base_markers));
  if (release_done <= store_ack) fail("release store issued before the earlier store was acknowledged");
  send(ld(b, 4'hf, 7));
  r = tst(a, 4'b0010, 4'h6, 8);
  r.sem = `WBL_SEM_RELEASE;
  r.scope = `WBL_SCOPE_GPU;
  send(r);
  r = st(a, {32'hffff_ffff, 96'd0}, rand_data(), 9);
  r.sem = `WBL_SEM_RELEASE;
  r.scope = `WBL_SCOPE_CTA;
  send(r);
  wait_quiet();
  if (markers - base_markers != 16) fail($sformatf("%0d markers for two gpu releases", markers - base_markers));
  send(ld(a, 4'hf, 10));
  wait_quiet();
endtask

// all eight markers go out and the release completes after the last acknowledgment
task automatic t_release_markers();
  int base_markers = markers;
  line_t x = mkline(123, 6);
  send(ld(x, 4'hf, 1));
  wait_quiet();
  for (int k = 0; k < 8; k++) forced_delay.push_back(10 + 15 * ((k * 5) % 8));
  send(fence(`WBL_SEM_RELEASE, `WBL_SCOPE_GPU, 7));
  send(ld(x, 4'hf, 8), 0);
  while (warp_blocked[7]) @(posedge clk);
  if (markers - base_markers != 8) fail($sformatf("%0d markers for one release fence", markers - base_markers));
  if (release_done <= last_mark_ack) fail("release fence answered before its last marker acknowledgment");
  wait_quiet();
  for (int k = 0; k < 8; k++) forced_delay.push_back(10 + 9 * k);
  backdoor_write(x, 4'b0100, rand_data());
  send(fence(`WBL_SEM_ACQ_REL, `WBL_SCOPE_GPU, 9));
  while (warp_blocked[9]) @(posedge clk);
  if (markers - base_markers != 16) fail($sformatf("%0d markers after an acq_rel fence", markers - base_markers));
  if (release_done <= last_mark_ack) fail("acq_rel fence answered before its last marker acknowledgment");
  send(ld(x, 4'hf, 10));
  wait_quiet();
endtask

// system-scope releases drain the warp and send eight system markers
task automatic t_sys_release();
  line_t a = mkline(130, 12);
  line_t b = mkline(131, 13);
  req_t r;
  int base_markers = markers;
  longint store_ack;
  send(ld(b, 4'hf, 1));
  wait_quiet();
  forced_delay.push_back(120);
  send(st(a, {96'd0, 32'hffff_ffff}, rand_data(), 5));
  r = st(b, {32'hffff_ffff, 96'd0}, rand_data(), 5);
  r.sem = `WBL_SEM_RELEASE;
  r.scope = `WBL_SCOPE_SYS;
  send(r);
  while (warp_writes[5] == 0) @(posedge clk);
  while (warp_writes[5] != 0) @(posedge clk);
  store_ack = cycle;
  if (markers != base_markers) fail("system marker sent before the earlier store was acknowledged");
  while (warp_blocked[5]) @(posedge clk);
  if (markers - base_markers != 8) fail($sformatf("%0d markers for one system release", markers - base_markers));
  if (release_done <= store_ack) fail("system release store issued before the earlier store was acknowledged");
  send(ld(b, 4'hf, 6));
  r = tst(a, 4'b0100, 4'h9, 7);
  r.sem = `WBL_SEM_RELEASE;
  r.scope = `WBL_SCOPE_SYS;
  send(r);
  wait_quiet();
  if (markers - base_markers != 16) fail($sformatf("%0d markers after a system release tag store", markers - base_markers));
  for (int k = 0; k < 8; k++) forced_delay.push_back(12 + 11 * ((k * 3) % 8));
  send(st(a, {32'hffff_ffff, 96'd0}, rand_data(), 8));
  send(fence(`WBL_SEM_RELEASE, `WBL_SCOPE_SYS, 8));
  while (warp_blocked[8]) @(posedge clk);
  if (markers - base_markers != 24) fail($sformatf("%0d markers after a system release fence", markers - base_markers));
  if (release_done <= last_mark_ack) fail("system release fence answered before its last marker acknowledgment");
  send(ld(a, 4'hf, 9));
  wait_quiet();
endtask

// a system acquire load sends eight acquire markers after its answer, then invalidates
task automatic t_sys_acquire();
  line_t x = mkline(140, 20);
  line_t y = mkline(141, 21);
  line_t z = mkline(142, 22);
  req_t r;
  int base_acq = acq_markers;
  int base_flashes;
  send(ld(x, 4'hf, 1));
  send(ld(y, 4'hf, 1));
  wait_quiet();
  backdoor_write(x, 4'b0011, rand_data());
  forced_delay.push_back(60);
  send(ld(z, 4'b0011, 2));
  base_flashes = flashes;
  for (int k = 0; k < 9; k++) forced_delay.push_back((k == 0) ? 10 : 10 + 13 * ((k * 5) % 8));
  send(acq(y, 4'b0110, 3, `WBL_SCOPE_SYS));
  send(ld(z, 4'b1100, 4));
  while (warp_blocked[3]) @(posedge clk);
  if (acq_markers - base_acq != 8) fail($sformatf("%0d acquire markers for one system acquire load", acq_markers - base_acq));
  if (flashes != base_flashes + 1) fail("system acquire load did not invalidate the l1 once");
  send(ld(x, 4'hf, 5));
  wait_quiet();

  // a faulting system acquire sends no marker and leaves the l1 valid
  for (int mode = 1; mode <= 2; mode++) begin
    cfg_check_mode[cur_tenant*2+:2] <= 2'(mode);
    send(ld(y, 4'hf, 6));
    wait_quiet();
    base_acq = acq_markers;
    base_flashes = flashes;
    r = acq(y, 4'b0100, 7, `WBL_SCOPE_SYS);
    r.ptag = r.ptag ^ 4'h5;
    send(r);
    wait_quiet();
    if (acq_markers != base_acq) fail("faulting system acquire sent markers");
    if (flashes != base_flashes) fail("faulting system acquire invalidated the l1");
    send(ld(y, 4'hf, 8), 1);
    wait_quiet();
  end
  cfg_check_mode[cur_tenant*2+:2] <= `WBL_MODE_OFF;

  // system acquire fences, and an acq_rel fence that releases first
  send(ld(x, 4'hf, 9));
  wait_quiet();
  backdoor_write(x, 4'b1000, rand_data());
  base_acq = acq_markers;
  base_flashes = flashes;
  send(fence(`WBL_SEM_ACQUIRE, `WBL_SCOPE_SYS, 10));
  while (warp_blocked[10]) @(posedge clk);
  if (acq_markers - base_acq != 8) fail($sformatf("%0d acquire markers for a system acquire fence", acq_markers - base_acq));
  if (flashes != base_flashes + 1) fail("system acquire fence did not invalidate the l1");
  send(ld(x, 4'hf, 11));
  wait_quiet();
  begin
    int base_markers = markers;
    send(st(x, 128'hff, rand_data(), 12));
    send(fence(`WBL_SEM_ACQ_REL, `WBL_SCOPE_SYS, 12));
    while (warp_blocked[12]) @(posedge clk);
    if (markers - base_markers != 8) fail($sformatf("%0d release markers for a system acq_rel fence", markers - base_markers));
    if (acq_markers - base_acq != 16) fail($sformatf("%0d acquire markers after a system acq_rel fence", acq_markers - base_acq));
  end
  wait_quiet();
endtask

// refused system-acquire markers are passed on and invalidate nothing
task automatic t_sys_refused();
  line_t x = mkline(143, 23);
  req_t r;
  int base_flashes;
  send(ld(x, 4'hf, 1));
  wait_quiet();
  acq_mark_status = `WBL_ST_REQ_ERROR;
  base_flashes = flashes;
  send(acq(x, 4'b0001, 2, `WBL_SCOPE_SYS));
  wait_quiet();
  send(fence(`WBL_SEM_ACQUIRE, `WBL_SCOPE_SYS, 3));
  wait_quiet();
  r = amo(x, 64, `WBL_AMO_ADD, 0, 64'd3, 64'd0, 4);
  r.sem = `WBL_SEM_ACQUIRE;
  r.scope = `WBL_SCOPE_SYS;
  send(r);
  wait_quiet();
  if (flashes != base_flashes) fail("refused system acquire invalidated the l1");
  send(ld(x, 4'b1011, 5), 1);
  wait_quiet();
  acq_mark_status = `WBL_ST_OKAY;
endtask

// atomics pass through to the slice and return the old element
task automatic t_atomics();
  line_t x = mkline(150, 30);
  line_t y = mkline(151, 31);
  req_t r;
  int base_flits;
  for (int op = 0; op <= 10; op++) begin
    for (int wide = 0; wide < 2; wide++) begin
      if (op == 10 && wide == 1) continue;
      for (int at = 0; at < 2; at++) begin
        int byte_at = at ? 64 + 8 * (op % 8) : 8 * op + 4 * (1 - wide);
        logic [63:0] old = ref_get(x) >> (8 * byte_at);
        logic [63:0] operand = {$urandom(), $urandom()};
        if (op == `WBL_AMO_FADD) operand = 64'h3fc0_0000;
        send(amo(x, byte_at, 4'(op), wide[0], operand, (op == `WBL_AMO_CAS && at) ? old : 64'd0, op % 8));
      end
    end
    wait_quiet();
  end

  // the touched sector is invalidated, the others still hit
  send(ld(y, 4'hf, 1));
  wait_quiet();
  base_flits = load_flits;
  send(amo(y, 72, `WBL_AMO_XOR, 1, 64'h00ff_00ff_00ff_00ff, 64'd0, 2));
  wait_quiet();
  send(ld(y, 4'b1011, 3), 1);
  send(ld(y, 4'b0100, 4));
  wait_quiet();
  if (load_flits - base_flits != 1) fail($sformatf("%0d load flits after an atomic, expected 1", load_flits - base_flits));

  // a pending miss on the sector is made stale, so the next load is ordered behind the atomic
  forced_delay.push_back(80);
  send(ld(mkline(152, 32), 4'b0010, 5));
  send(amo(mkline(152, 32), 40, `WBL_AMO_ADD, 0, 64'd7, 64'd0, 6));
  send(ld(mkline(152, 32), 4'b0011, 7));
  wait_quiet();

  // tag faults in sync and async mode, with a fault record that is never async
  for (int mode = 1; mode <= 2; mode++) begin
    cfg_check_mode[cur_tenant*2+:2] <= 2'(mode);
    @(posedge clk);
    r = amo(y, 100, `WBL_AMO_CAS, 0, 64'd5, 64'd0, 8);
    r.ptag = r.ptag ^ 4'h3;
    send(r);
    send(amo(y, 104, `WBL_AMO_ADD, 0, 64'd5, 64'd0, 9));
    wait_quiet();
  end
  cfg_check_mode[cur_tenant*2+:2] <= `WBL_MODE_OFF;

  // bus errors pass through
  r = amo(y, 0, `WBL_AMO_OR, 0, 64'd1, 64'd0, 10);
  r.line[32] = 1'b1;
  send(r);
  wait_quiet();
endtask

// release and acquire semantics on atomics
task automatic t_atomic_order();
  line_t a = mkline(160, 40);
  line_t b = mkline(161, 41);
  req_t r;
  int base_markers = markers;
  int base_acq = acq_markers;
  int base_flashes;
  longint store_ack;
  send(ld(b, 4'hf, 1));
  wait_quiet();
  forced_delay.push_back(120);
  send(st(a, 128'hff, rand_data(), 5));
  r = amo(b, 16, `WBL_AMO_ADD, 0, 64'd1, 64'd0, 5);
  r.sem = `WBL_SEM_RELEASE;
  r.scope = `WBL_SCOPE_GPU;
  send(r);
  while (warp_writes[5] == 0) @(posedge clk);
  while (warp_writes[5] != 0) @(posedge clk);
  store_ack = cycle;
  if (markers != base_markers) fail("marker sent before the earlier store was acknowledged");
  while (warp_blocked[5]) @(posedge clk);
  if (markers - base_markers != 8) fail($sformatf("%0d markers for a release atomic", markers - base_markers));
  if (release_done <= store_ack) fail("release atomic issued before the earlier store was acknowledged");

  // gpu acquire atomic invalidates after its answer
  send(ld(a, 4'hf, 6));
  wait_quiet();
  backdoor_write(a, 4'b0010, rand_data());
  base_flashes = flashes;
  r = amo(b, 24, `WBL_AMO_XCHG, 1, 64'h1234, 64'd0, 7);
  r.sem = `WBL_SEM_ACQUIRE;
  r.scope = `WBL_SCOPE_GPU;
  send(r);
  while (warp_blocked[7]) @(posedge clk);
  if (flashes != base_flashes + 1) fail("gpu acquire atomic did not invalidate the l1");
  if (acq_markers != base_acq) fail("gpu acquire atomic sent acquire markers");
  send(ld(a, 4'hf, 8));
  wait_quiet();

  // system acq_rel atomic: release markers, the atomic, acquire markers, invalidate
  backdoor_write(a, 4'b0100, rand_data());
  base_markers = markers;
  base_flashes = flashes;
  send(st(a, 128'hff << 96, rand_data(), 9));
  r = amo(b, 32, `WBL_AMO_UMAX, 0, 64'hffff, 64'd0, 9);
  r.sem = `WBL_SEM_ACQ_REL;
  r.scope = `WBL_SCOPE_SYS;
  send(r);
  while (warp_blocked[9]) @(posedge clk);
  if (markers - base_markers != 8) fail($sformatf("%0d release markers for a system acq_rel atomic", markers - base_markers));
  if (acq_markers - base_acq != 8) fail($sformatf("%0d acquire markers for a system acq_rel atomic", acq_markers - base_acq));
  if (flashes != base_flashes + 1) fail("system acq_rel atomic did not invalidate the l1");
  send(ld(a, 4'hf, 10));
  wait_quiet();

  // a faulting acquire atomic neither sends markers nor invalidates
  cfg_check_mode[cur_tenant*2+:2] <= `WBL_MODE_SYNC;
  send(ld(a, 4'hf, 11));
  wait_quiet();
  base_flashes = flashes;
  base_acq = acq_markers;
  r = amo(b, 40, `WBL_AMO_ADD, 0, 64'd1, 64'd0, 12);
  r.sem = `WBL_SEM_ACQUIRE;
  r.scope = `WBL_SCOPE_SYS;
  r.ptag = r.ptag ^ 4'h1;
  send(r);
  wait_quiet();
  if (flashes != base_flashes || acq_markers != base_acq) fail("faulting acquire atomic acted as an acquire");
  send(ld(a, 4'hf, 13), 1);
  wait_quiet();
  cfg_check_mode[cur_tenant*2+:2] <= `WBL_MODE_OFF;
endtask

// an acquire fence invalidates the l1, a cta fence waits for its warp
task automatic t_fence_acquire();
  line_t x = mkline(124, 7);
  line_t y = mkline(125, 8);
  int base_flashes;
  int base_flits;
  send(ld(x, 4'hf, 1));
  send(ld(y, 4'hf, 1));
  wait_quiet();
  send(ld(x, 4'hf, 2), 1);
  wait_quiet();
  backdoor_write(x, 4'b0011, rand_data());
  base_flashes = flashes;
  base_flits = flits_sent;
  forced_delay.push_back(60);
  send(ld(mkline(126, 9), 4'b0001, 3));
  send(fence(`WBL_SEM_ACQUIRE, `WBL_SCOPE_CTA, 3));
  send(fence(`WBL_SEM_RELEASE, `WBL_SCOPE_CTA, 4));
  send(ld(y, 4'hf, 5), 1);
  wait_quiet();
  if (flashes != base_flashes) fail("cta fence invalidated the l1");
  if (flits_sent - base_flits != 1) fail("cta fence sent flits");
  send(fence(`WBL_SEM_ACQUIRE, `WBL_SCOPE_GPU, 6));
  while (warp_blocked[6]) @(posedge clk);
  if (flashes != base_flashes + 1) fail("gpu acquire fence did not invalidate the l1");
  send(ld(x, 4'hf, 7));
  send(ld(y, 4'hf, 8));
  wait_quiet();
  if (flits_sent - base_flits != 3) fail($sformatf("%0d flits after the acquire fence, expected 3", flits_sent - base_flits));
endtask

// tenant hold keeps new flits out of the crossbar
task automatic t_hold();
  int base_count = flits_sent;
  cfg_tenant_hold[cur_tenant] <= 1'b1;
  for (int k = 0; k < 3; k++) send(ld(mkline(80 + k, 100), 4'b0001, k));
  send(st(mkline(84, 101), {128{1'b1}}, rand_data(), 5));
  repeat (60) @(posedge clk);
  if (flits_sent != base_count) fail("flits issued while held");
  if (tenant_idle !== {NT{1'b1}}) fail("held requests counted as issued");
  cfg_tenant_hold[cur_tenant] <= 1'b0;
  wait_quiet();
  if (flits_sent - base_count != 5) fail($sformatf("%0d flits after the hold", flits_sent - base_count));
endtask

// load reads that fail in the slice
task automatic t_fill_error();
  line_t x = mkline(80, 40);
  line_t y = mkline(81, 41);
  line_t z = mkline(82, 42);
  int base_count;

  // single miss
  fail_lines[x] = 1;
  base_count = load_flits;
  send(ld(x, 4'b0011, 1));
  wait_quiet();
  if (load_flits - base_count != 1) fail($sformatf("failed miss sent %0d load flits", load_flits - base_count));

  // loads merged into one failing entry, the third adding a flit
  fail_lines[y] = 1;
  base_count = load_flits;
  delay_min = 40;
  delay_max = 40;
  send(ld(y, 4'b0011, 2));
  send(ld(y, 4'b0001, 3));
  send(ld(y, 4'b1100, 4));
  wait_quiet();
  delay_min = 8;
  delay_max = 30;
  if (load_flits - base_count != 2) fail($sformatf("merged failing loads sent %0d load flits", load_flits - base_count));

  // partial hit whose missing sectors fail, resident sectors untouched
  send(ld(z, 4'b0011, 5));
  wait_quiet();
  fail_lines[z] = 1;
  base_count = load_flits;
  send(ld(z, 4'b1111, 6));
  send(ld(z, 4'b0111, 7));
  wait_quiet();
  if (load_flits - base_count != 1) fail($sformatf("failing partial hit sent %0d load flits", load_flits - base_count));
  send(ld(z, 4'b0011, 8), 1);
  wait_quiet();

  // retries succeed and install
  fail_lines.delete();
  base_count = load_flits;
  send(ld(x, 4'b0011, 9));
  send(ld(y, 4'b1111, 10));
  send(ld(z, 4'b1111, 11));
  wait_quiet();
  if (load_flits - base_count != 3) fail($sformatf("retries sent %0d load flits", load_flits - base_count));
  send(ld(x, 4'b0011, 12), 1);
  send(ld(y, 4'b1111, 13), 1);
  send(ld(z, 4'b1111, 14), 1);
  wait_quiet();
endtask

// random traffic
int random_seed = 0;
int error_pct = -1;
bit switch_tenants = 0;

function automatic req_t rand_req();
  req_t r;
  int warp;
  int kind = $urandom_range(0, 99);
  int set_pick = $urandom_range(0, 3);
  line_t line = mkline($urandom_range(0, 5), (set_pick == 3) ? 9 : set_pick);
  logic [3:0] sectors = 4'($urandom_range(1, 15));
  logic [127:0] be;
  if (error_pct < 0) begin
    if ($urandom_range(0, 49) == 0) line[32] = 1'b1;
  end else if ($urandom_range(0, 99) < error_pct) begin
    line[32] = 1'b1;
  end
  do warp = $urandom_range(0, 47); while (warp_blocked[warp]);
  if (kind < 55) begin
    r = ld(line, sectors, warp);
    if ($urandom_range(0, 9) == 0) r.ptag = 4'($urandom());
    if ($urandom_range(0, 19) == 0) begin
      r.sem = `WBL_SEM_ACQUIRE;
      r.scope = `WBL_SCOPE_CTA;
    end
  end else if (kind < 77) begin
    for (int s = 0; s < 4; s++) be[s*32+:32] = sectors[s] ? {$urandom(), $urandom()} >> $urandom_range(0, 40) : 32'd0;
    if (be == 0) be[0] = 1'b1;
    r = st(line, be, rand_data(), warp);
    if ($urandom_range(0, 9) == 0) r.ptag = 4'($urandom());
  end else if (kind < 84) begin
    r = tst(line, sectors, 4'($urandom()), warp);
  end else if (kind < 89) begin
    r = acq(line, sectors, warp, $urandom_range(0, 1) ? `WBL_SCOPE_GPU : `WBL_SCOPE_SYS);
    if ($urandom_range(0, 4) == 0) r.ptag = 4'($urandom());
  end else if (kind < 91) begin
    r = ld(line, sectors, warp);
    r.be = 128'd1 << $urandom_range(0, 127);
    if ($urandom_range(0, 1)) r.sem = `WBL_SEM_RELEASE;
  end else if (kind < 93) begin
    logic [1:0] scope = ($urandom_range(0, 5) == 0) ? `WBL_SCOPE_SYS : 2'($urandom_range(0, 1));
    case ($urandom_range(0, 2))
      0: r = fence(2'($urandom_range(1, 3)), scope, warp);
      1: begin
        r = st(line, {4{$urandom()}} & {{32{sectors[3]}}, {32{sectors[2]}}, {32{sectors[1]}}, {32{sectors[0]}}}, rand_data(), warp);
        if (r.be == 0) r = st(line, 128'd1 << (32 * first_bit(sectors)), rand_data(), warp);
        r.sem = `WBL_SEM_RELEASE;
        r.scope = scope;
      end
      default: begin
        r = tst(line, sectors, ref_tag(line, first_bit(sectors)), warp);
        r.sem = `WBL_SEM_RELEASE;
        r.scope = scope;
      end
    endcase
  end else if (kind < 97) begin
    bit wide = $urandom_range(0, 1);
    int byte_at = $urandom_range(0, wide ? 15 : 31) * (wide ? 8 : 4);
    r = amo(line, byte_at, 4'($urandom_range(0, 10)), wide, {$urandom(), $urandom()},
            {$urandom(), $urandom()}, warp);
    if (r.amo == `WBL_AMO_FADD) r.amow = 0;
    if (r.amo == `WBL_AMO_FADD) r.be = 128'hf << byte_at;
    if ($urandom_range(0, 19) == 0) r.amo = 4'($urandom_range(11, 15));
    if ($urandom_range(0, 9) == 0) r.ptag = 4'($urandom());
    if ($urandom_range(0, 3) == 0) begin
      r.sem = 2'($urandom_range(1, 3));
      r.scope = 2'($urandom_range(0, 2));
    end
  end else begin
    r = ld(line, sectors, warp);
    r.ptag = ref_tag(line, $urandom_range(0, 3));
  end
  return r;
endfunction

task automatic t_random(int count, int reset_at);
  int sent = 0;
  ready_pct = 60;
  delay_min = 4;
  delay_max = 70;
  gap_max = 2;
  for (int t = 0; t < NT; t++) cfg_check_mode[t*2+:2] <= 2'((random_seed + t) % 3);
  while (sent < count) begin
    @(posedge clk);
    if (switch_tenants && $urandom_range(0, 299) == 0) cur_tenant = 3'($urandom_range(0, 2));
    if (reset_at > 0 && sent == reset_at) begin
      do_reset_mid();
      reset_at = 0;
    end
    if (sm_q.size() < 3) begin
      send(rand_req());
      sent++;
    end
  end
  wait_quiet();
  ready_pct = 100;
  gap_max = 0;
endtask

// reset in mid-traffic with a request in the first cycle after
task automatic do_reset_mid();
  req_t r;
  line_t x = mkline(90, 120);
  rst_n <= 1'b0;
  repeat (3) @(posedge clk);
  sm_q.delete();
  for (int k = 0; k < 256; k++) begin
    exp_rsp[k].valid = 0;
    id_busy[k] = 0;
    expect_hit[k] = 0;
  end
  for (int k = 0; k < 64; k++) begin
    warp_blocked[k] = 0;
    warp_open[k] = 0;
  end
  outstanding = 0;
  exp_rec.delete();
  ref_data = mem_data;
  ref_tags = mem_tags;
  clear_alt();
  ref_tenant = 3'd0;
  r = ld(x, 4'b0101, 1);
  r.id = 8'd0;
  id_busy[0] = 1;
  arm_req = r;
  arm_valid = 1'b1;
  @(posedge clk);
  rst_n <= 1'b1;
  @(negedge clk);
  @(negedge clk);
  arm_valid = 1'b0;
  if (!first_taken) fail("request not accepted in the first cycle after reset");
  $display("reset in traffic, first request taken at cycle %0d", cycle);
endtask

// enable gates the request port
task automatic t_enable();
  req_t r = ld(mkline(95, 5), 4'b0011, 1);
  rst_n <= 1'b0;
  enable <= 1'b0;
  repeat (3) @(posedge clk);
  rst_n <= 1'b1;
  send(r);
  repeat (20) @(posedge clk);
  if (!s_req_valid || s_req_ready) fail("request port open while enable is low");
  if (accepted != 0) fail("request accepted while enable is low");
  enable <= 1'b1;
  @(negedge clk);
  @(negedge clk);
  if (accepted != 1) fail("request not accepted in the first cycle after enable");
  wait_quiet();
endtask

initial begin
  string name;
  int seed;
  if (!$value$plusargs("test=%s", name)) name = "smoke";
  if ($value$plusargs("rseed=%d", seed)) begin
    void'($urandom(seed));
    random_seed = seed;
  end
  switch_tenants = $test$plusargs("switch");
  if (!$value$plusargs("error_pct=%d", error_pct)) error_pct = -1;
  $display("test %s", name);
  if (name == "enable") begin
    t_enable();
    finish();
  end
  start();
  case (name)
    "smoke": begin
      send(ld(mkline(1, 1), 4'b0101));
      send(st(mkline(1, 1), {32'd0, {32{1'b1}}, 64'd0}, rand_data()));
      send(ld(mkline(1, 1), 4'b1111));
      wait_quiet();
      send(ld(mkline(1, 1), 4'b1111), 1);
    end
    "hit_latency": t_hit_latency();
    "merge": t_merge();
    "partial_hit": t_partial_hit();
    "copy_race": t_copy_race();
    "stale_write": t_stale_write();
    "stale_acquire": begin
      t_stale_acquire(`WBL_SCOPE_GPU);
      t_stale_acquire(`WBL_SCOPE_SYS);
    end
    "flash_fill": t_flash_fill();
    "contention": t_contention();
    "tenant_switch": t_tenant_switch();
    "malformed": t_malformed();
    "malformed_release": t_malformed_release();
    "malformed_tenant": t_malformed_tenant();
    "tag_sync": t_tag_check(`WBL_MODE_SYNC);
    "tag_async": t_tag_check(`WBL_MODE_ASYNC);
    "acquire_fault": t_acquire_fault();
    "store_fault": t_store_fault();
    "store_mode_flip": t_store_mode_flip();
    "acquire_async": t_acquire_async();
    "release_wait": t_release_wait();
    "release_markers": t_release_markers();
    "sys_release": t_sys_release();
    "sys_acquire": t_sys_acquire();
    "sys_refused": t_sys_refused();
    "atomics": t_atomics();
    "atomic_order": t_atomic_order();
    "fence_acquire": t_fence_acquire();
    "hold": t_hold();
    "fill_error": t_fill_error();
    "reset_mid": t_random(1500, 700);
    default: begin
      if (name.substr(0, 5) == "random") begin
        int count;
        if (!$value$plusargs("count=%d", count)) count = 3000;
        t_random(count, 0);
      end
      else fail($sformatf("unknown test %s", name));
    end
  endcase
  finish();
end
