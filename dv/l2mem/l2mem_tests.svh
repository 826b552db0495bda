// directed and random tests, selected with +test=<name>

localparam logic [36:0] TAG_BASE = 37'h1f_8000_0000;

function automatic logic [127:0] full_strb();
  return {128{1'b1}};
endfunction

function automatic logic [127:0] random_strb();
  logic [127:0] value;
  for (int k = 0; k < 4; k++) value[k*32+:32] = $urandom;
  return value;
endfunction

// line reads of one and two beats
task automatic test_read_basic();
  for (int k = 0; k < 48; k++) begin
    logic [1:0] halves;
    halves = (k % 3 == 0) ? 2'b01 : (k % 3 == 1) ? 2'b10 : 2'b11;
    read_line(7'(k), 30'(1000 + 7 * k), halves, 3'(k % 8));
  end
  wait_reads_idle();
  if (reads_done != 48) fail("not every read completed");
endtask

// fills under pipeline refusals, random ready on axi, interleaved and reordered r beats
task automatic test_read_pressure();
  fill_ready_pct   = 30;
  set_ready_pct(60);
  u_mem.set_interleave(1'b1);
  for (int k = 0; k < 400; k++) begin
    read_line(7'($urandom_range(95)), 30'($urandom_range(1 << 20)), 2'($urandom_range(1, 3)),
              3'($urandom_range(7)));
  end
  wait_reads_idle(60000);
  $display("reads %0d, rready low cycles %0d", reads_done, u_mem.rready_low_cycles);
endtask

// a read waits behind a buffered or outstanding write of its line
task automatic test_read_after_write();
  set_fixed_latency(300);
  for (int k = 0; k < 16; k++) begin
    logic [29:0] local_line;
    local_line = 30'(5000 + 3 * k);
    write_line(3'(k % 8), local_line, random_line(), (k % 2) ? full_strb() : random_strb(), 1'b0);
  end
  // the pushes land before the reads are issued
  while (wr_q.size() > 0 || push_q.size() > 0) @(posedge clk);
  @(posedge clk);
  for (int k = 0; k < 16; k++) begin
    read_line(7'(k), 30'(5000 + 3 * k), 2'b11, 3'(k % 8));
  end
  // the write tracking check of the pipeline reports the lines busy
  @(posedge clk);
  s_wt_check_local <= 30'(5000);
  @(negedge clk);
  @(negedge clk);
  if (!m_wt_busy) fail("m_wt_busy low for a line with an outstanding write");
  s_wt_check_local <= 30'(4999);
  @(negedge clk);
  @(negedge clk);
  if (m_wt_busy) fail("m_wt_busy high for a line without writes");
  wait_reads_idle();
  wait_writes_idle();
  check_memory();
endtask

// reads held behind writes of their lines do not hold up reads of other lines
task automatic test_read_hold_isolation();
  longint start;
  set_fixed_latency(400);
  for (int k = 0; k < 20; k++) write_line(3'd0, 30'(90000 + k), random_line(), full_strb(), 1'b0);
  while (wr_q.size() > 0 || push_q.size() > 0) @(posedge clk);
  @(posedge clk);
  for (int k = 0; k < 20; k++) read_line(7'(k), 30'(90000 + k), 2'b11, 3'd0);
  start = cycle;
  set_fixed_latency(150);
  for (int k = 0; k < 20; k++) read_line(7'(40 + k), 30'(95000 + k), 2'b11, 3'd1);
  while (reads_done < 20 && cycle < start + 2000) @(posedge clk);
  for (int k = 0; k < 20; k++) begin
    if (exp_active[40+k]) fail($sformatf("tenant 1 read %0d waited behind tenant 0 writes", k));
    if (!exp_active[k] && exp_issue[k] != 0 && m_tenant_busy[0]) begin
      fail("tenant 0 read finished before its write");
    end
  end
  $display("tenant 1 reads done %0d cycles after issue, tenant 0 writes busy %0d", cycle - start,
           m_tenant_busy[0]);
  wait_reads_idle();
  wait_writes_idle();
  check_memory();
endtask

// evictions and write-arounds with byte strobes, one or two beats each
task automatic test_write_strobes();
  set_ready_pct(70);
  for (int k = 0; k < 200; k++) begin
    logic [127:0] strb;
    case (k % 4)
      0: strb = full_strb();
      1: strb = {64'd0, random_strb() [63:0]};
      2: strb = {random_strb() [63:0], 64'd0};
      default: strb = random_strb();
    endcase
    // repeated lines exercise the per-line write chain
    write_line(3'($urandom_range(7)), 30'(8000 + $urandom_range(40)), random_line(), strb, 1'b0);
  end
  wait_writes_idle(60000);
  check_memory();
endtask

// system write-throughs keep acceptance order on one id per tenant
task automatic test_sys_order();
  int seen[TENANTS];
  u_mem.set_interleave(1'b1);
  for (int k = 0; k < 160; k++) begin
    logic [2:0] tenant;
    tenant = 3'($urandom_range(3));
    write_line(tenant, 30'(20000 + $urandom_range(60)), random_line(),
               (k % 3 == 0) ? {random_strb() [63:0], 64'd0} : random_strb(), 1'b1);
    if (k % 5 == 0) write_line(tenant, 30'(30000 + k), random_line(), full_strb(), 1'b0);
  end
  // the accepted counter follows the pushes and done never passes it
  for (int c = 0; c < 3000; c++) begin
    @(negedge clk);
    for (int t = 0; t < 4; t++) begin
      if (8'(sys_done_seq[t*8+:8] - sys_accepted_seq[t*8+:8]) < 8'd128
          && sys_done_seq[t*8+:8] != sys_accepted_seq[t*8+:8]) begin
        fail($sformatf("tenant %0d done count ahead of accepted", t));
      end
    end
  end
  wait_writes_idle(60000);
  for (int t = 0; t < 4; t++) begin
    if (sys_accepted_seq[t*8+:8] != 8'(sys_pushed[t])) fail("accepted count wrong");
    if (sys_done_seq[t*8+:8] != 8'(sys_pushed[t])) fail("done count wrong");
  end
  // aw order of every system id equals push order
  foreach (aw_log_id[k]) begin
    if (aw_log_id[k][7]) begin
      int t;
      t = int'(aw_log_id[k][2:0]);
      if (aw_log_id[k][6:3] != 4'd0) fail("system write with a bad id");
      if (seen[t] >= sys_order[t].size()) begin
        fail("more system writes than pushes");
      end else if (aw_log_addr[k] != sys_order[t][seen[t]]) begin
        fail($sformatf("tenant %0d system write %0d out of order", t, seen[t]));
      end
      seen[t]++;
    end
  end
  for (int t = 0; t < 4; t++) begin
    if (seen[t] != sys_order[t].size()) fail("system writes missing");
  end
  check_memory();
endtask

// write responses with slverr raise m_error_valid with the write address
task automatic test_write_error();
  u_mem.set_write_error(line_addr(30'(40000)), line_addr(30'(40009)) + 37'd127, 0);
  for (int k = 0; k < 30; k++) begin
    write_line(3'(k % 8), 30'(39990 + k), random_line(),
               (k % 2) ? full_strb() : {random_strb() [63:0], 64'd0}, 1'b0);
  end
  wait_writes_idle();
  if (error_reports != 10) fail($sformatf("%0d error reports, expected 10", error_reports));
  foreach (error_addrs[k]) begin
    if (!in_write_error(error_addrs[k])) fail($sformatf("error address %h", error_addrs[k]));
  end
  check_memory();
endtask

// tag line allocate, fetch, complete, then hits with the right tags and a tag store
task automatic test_tag_basic();
  logic [15:0] tags;
  bit          was_hit;
  bit          hit;
  bit          pending;
  bit          alloc_ok;
  for (int k = 0; k < 40; k++) begin
    logic [29:0] local_line;
    local_line = 30'(64 * k + 3);
    tc_lookup(3'(k % 8), local_line, hit, pending, alloc_ok, tags);
    if (hit || pending || !alloc_ok) fail("first lookup of a tag line should allocate");
    tc_alloc(3'(k % 8), local_line, 7'(k));
    // the pending line is seen as pending
    tc_lookup(3'((k + 1) % 8), local_line + 30'd1, hit, pending, alloc_ok, tags);
    if (!pending || hit) fail("pending tag line not reported");
    wait_tcf(7'(k));
    if (tcf_err[k]) fail("unexpected tag read error");
    tc_get(3'(k % 8), local_line, 7'(k), tags, was_hit);
    if (!was_hit) fail("tag line not present after completion");
    if (tags !== ref_tags(local_line))
      fail($sformatf("tags %h expected %h", tags, ref_tags(local_line)));
    tc_store(local_line, 4'b0101, 4'(k));
    tc_get(3'(k % 8), local_line, 7'(k), tags, was_hit);
    if (tags !== ref_tags(local_line))
      fail($sformatf("stored tags %h expected %h", tags, ref_tags(local_line)));
    tc_get(3'(k % 8), local_line + 30'd5, 7'(k), tags, was_hit);
    if (!was_hit || tags !== ref_tags(local_line + 30'd5)) fail("neighbour tags wrong");
  end
endtask

// tag-line numbers 4096 apart share a tag-cache set, because the set index folds bits 0 to 11
function automatic int same_set_tln(input int first, input int k);
  return first + 4096 * k;
endfunction

// a tenant holds at most one pending tag line per set
task automatic test_tag_pending_rule();
  logic [15:0] tags;
  bit hit;
  bit pending;
  bit alloc_ok;
  int wakes;
  set_fixed_latency(400);
  // set 2: tag lines 2, 4098, 8194 ...
  tc_lookup(3'd1, 30'(2 * 32), hit, pending, alloc_ok, tags);
  if (!alloc_ok) fail("first allocation refused");
  tc_alloc(3'd1, 30'(2 * 32), 7'd10);
  repeat (3) @(posedge clk);
  tc_lookup(3'd1, 30'(same_set_tln(2, 1) * 32), hit, pending, alloc_ok, tags);
  if (alloc_ok) fail("second pending line of one tenant in one set allowed");
  // every other tenant can still take a way of the set
  for (int t = 0; t < 8; t++) begin
    if (t == 1) continue;
    tc_lookup(3'(t), 30'(same_set_tln(2, 2 + t) * 32), hit, pending, alloc_ok, tags);
    if (!alloc_ok) fail($sformatf("tenant %0d refused in a set with one pending line", t));
    tc_alloc(3'(t), 30'(same_set_tln(2, 2 + t) * 32), 7'(20 + t));
  end
  // seven lines pending; tenant 1 still refused, its own line keeps a way free for the others
  tc_lookup(3'd1, 30'(same_set_tln(2, 1) * 32), hit, pending, alloc_ok, tags);
  if (alloc_ok) fail("tenant 1 allowed while its line is pending");
  wakes = wake_pulses[1];
  wait_tcf(7'd10);
  repeat (2) @(posedge clk);
  if (wake_pulses[1] == wakes) fail("no wake on tag completion");
  // the filled line is kept for its request, whose lookup hits it
  tc_lookup(3'd1, 30'(same_set_tln(2, 1) * 32), hit, pending, alloc_ok, tags);
  if (alloc_ok) fail("tenant 1 allowed to take a way beside its line filled and not yet used");
  tc_lookup(3'd1, 30'(2 * 32), hit, pending, alloc_ok, tags);
  if (!hit) fail("filled line not present");
  tc_lookup(3'd1, 30'(same_set_tln(2, 1) * 32), hit, pending, alloc_ok, tags);
  if (!alloc_ok) fail("tenant 1 still refused after its line completed and was used");
  for (int t = 0; t < 8; t++) begin
    if (t != 1) wait_tcf(7'(20 + t));
  end
endtask

// a dirty tag line is evicted and fetched again at once; the refetch waits for the write
task automatic test_tag_dirty_refetch();
  logic [15:0] tags;
  bit was_hit;
  bit hit;
  bit pending;
  bit alloc_ok;
  set_fixed_latency(300);
  // writes answered well after a read, so a refetch that passed the write would read old tags
  u_mem.set_write_delay(600);
  for (int round = 0; round < 4; round++) begin
    logic [29:0] target;
    int added;
    target = 30'(same_set_tln(5, round) * 32 + 7);
    tc_get(3'd2, target, 7'd1, tags, was_hit);
    tc_store(target, 4'b1111, 4'(round + 9));
    tc_store(target + 30'd1, 4'b0011, 4'(round + 3));
    // Victims are clean ways, so the set is filled with lines that are dirtied at once until the
    // target has been written back and evicted.
    added = 0;
    hit = 1'b1;
    while (hit && added < 32) begin
      logic [29:0] other;
      added++;
      other = 30'(same_set_tln(5, 100 * round + added + 10) * 32);
      tc_get(3'(added % 8), other, 7'(added % 64 + 2), tags, was_hit);
      tc_store(other, 4'b0001, 4'(added));
      tc_lookup(3'd2, target, hit, pending, alloc_ok, tags);
    end
    if (hit) fail("target not evicted after 32 dirty lines of its set");
    tc_get(3'd2, target, 7'd1, tags, was_hit);
    if (tags !== ref_tags(target))
      fail($sformatf("refetched tags %h expected %h", tags, ref_tags(target)));
    tc_get(3'd2, target + 30'd1, 7'd1, tags, was_hit);
    if (tags !== ref_tags(target + 30'd1)) fail("refetched neighbour tags wrong");
  end
  u_mem.set_write_delay(0);
endtask

// a failed tag-line read completes with an error and leaves the line invalid
task automatic test_tag_read_error();
  logic [15:0] tags;
  bit hit;
  bit pending;
  bit alloc_ok;
  bit was_hit;
  logic [29:0] local_line;
  local_line = 30'(77 * 32);
  u_mem.set_read_error(tag_addr(local_line), tag_addr(local_line) + 37'd63, 0);
  tc_lookup(3'd3, local_line, hit, pending, alloc_ok, tags);
  tc_alloc(3'd3, local_line, 7'd50);
  wait_tcf(7'd50);
  if (!tcf_err[50]) fail("tag read error not reported");
  tc_lookup(3'd3, local_line, hit, pending, alloc_ok, tags);
  if (hit || pending) fail("failed tag line left present");
  u_mem.set_read_error('1, '0, 0);
  tc_get(3'd3, local_line, 7'd51, tags, was_hit);
  if (tags !== ref_tags(local_line)) fail("tags after retry wrong");
endtask

// tracking quotas: one tenant at its maximum, every other tenant keeps its reserved entries
task automatic test_wt_quota();
  set_fixed_latency(400);
  set_quota_all(68);
  cfg_quota[0+:7] = 7'd20;
  for (int k = 0; k < 40; k++) write_line(3'd0, 30'(50000 + k), random_line(), full_strb(), 1'b0);
  repeat (150) @(posedge clk);
  if (m_tenant_busy[0] != 1'b1) fail("tenant 0 not busy");
  if (reserves_done[0] != 20) fail($sformatf("tenant 0 reserved %0d, quota 20", reserves_done[0]));
  if (m_wbb_space_ok[0]) fail("tenant 0 space_ok above its quota");
  if (m_wbb_space_ok[7:1] != 7'h7f) fail("other tenants lost space");
  wait_writes_idle();
  // six tenants at quota 68 fill the shared 64; the last two still get their four
  cfg_quota[0+:7] = 7'd68;
  for (int t = 0; t < TENANTS; t++) reserves_done[t] = 0;
  for (int t = 0; t < 6; t++) begin
    for (int k = 0; k < 20; k++)
    write_line(3'(t), 30'(60000 + 100 * t + k), random_line(), full_strb(), 1'b0);
  end
  repeat (300) @(posedge clk);
  begin
    int total;
    total = 0;
    for (int t = 0; t < 6; t++) total += reserves_done[t];
    if (total != 64 + 24) fail($sformatf("%0d entries for six tenants, expected 88", total));
  end
  for (int t = 6; t < 8; t++) begin
    if (!m_wbb_space_ok[t]) fail($sformatf("tenant %0d lost its reserved entries", t));
    for (int k = 0; k < 4; k++)
    write_line(3'(t), 30'(70000 + 100 * t + k), random_line(), full_strb(), 1'b0);
  end
  repeat (20) @(posedge clk);
  if (reserves_done[6] != 4 || reserves_done[7] != 4) fail("reserved entries not granted");
  wait_writes_idle(20000);
  check_memory();
endtask

// refused fills that wait for a tag line never stop rready
task automatic test_fill_hang();
  logic [15:0] tags;
  bit hit;
  bit pending;
  bit alloc_ok;
  logic [29:0] tag_line;
  set_fixed_latency(160);
  u_mem.set_tag_read_delay(1400);
  watchdog_limit = 20000;
  tag_line = 30'(900 * 32);
  tc_lookup(3'd0, tag_line, hit, pending, alloc_ok, tags);
  tc_alloc(3'd0, tag_line, 7'd0);
  // tenant 0 fills wait for that tag line, so the pipeline refuses them
  fill_any_block = 1'b1;
  for (int k = 0; k < 90; k++) begin
    fill_block[k] = 1'b1;
    read_line(7'(k), 30'(900 * 32 + k), 2'b11, 3'd0);
  end
  // tenant 5 keeps its own line of the fill buffer, so its reads go on one after the other
  for (int k = 0; k < 6; k++) read_line(7'(100 + k), 30'(300000 + k), 2'b11, 3'd5);
  repeat (1300) @(posedge clk);
  if (reads_done != 6) fail($sformatf("tenant 5 reads done %0d of 6", reads_done));
  if (tcf_seen[0]) fail("tag line arrived before the check");
  wait_tcf(7'd0, 2000);
  // change the acceptance policy away from the clock edge that samples it
  @(negedge clk) fill_any_block = 1'b0;
  wait_reads_idle();
  if (reads_done != 96) fail("blocked fills not delivered");
endtask

// read error of a data line reaches every beat of the fill
task automatic test_read_error();
  u_mem.set_read_error(line_addr(30'(12000)), line_addr(30'(12010)), 0);
  for (int k = 0; k < 30; k++) read_line(7'(k), 30'(11995 + k), 2'($urandom_range(1, 3)), 3'd2);
  wait_reads_idle();
endtask

// one tenant streaming line reads at a fixed 300 ns latency
task automatic test_miss_bw();
  longint start_cycle;
  longint start_bytes;
  real    gbps;
  int     next_line;
  set_fixed_latency(173);
  next_line = 0;
  for (int k = 0; k < 68; k++) begin
    read_line(7'(k), 30'(next_line), 2'b11, 3'd4);
    next_line++;
  end
  repeat (1000) @(posedge clk);
  start_cycle = cycle;
  start_bytes = fill_bytes;
  while (cycle < start_cycle + 4000) begin
    @(posedge clk);
    for (int k = 0; k < 68; k++) begin
      if (!exp_active[k] && rd_q.size() < 4) begin
        bit queued;
        queued = 1'b0;
        foreach (rd_q[j]) if (rd_q[j].id == 7'(k)) queued = 1'b1;
        if (!queued) begin
          read_line(7'(k), 30'(next_line), 2'b11, 3'd4);
          next_line++;
        end
      end
    end
  end
  gbps = real'(fill_bytes - start_bytes) / real'(cycle - start_cycle) * CLOCK_GHZ;
  $display("mean read latency %0.1f cycles", real'(read_latency_sum) / real'(reads_done));
  $display("FIGURE miss_bw_gbps %0.2f", gbps);
  if (gbps < 25.6) fail($sformatf("miss bandwidth %0.2f GB/s below 25.6", gbps));
  wait_reads_idle();
endtask

// a stream of dirty evictions at a fixed 300 ns latency
task automatic test_wb_bw();
  longint start_cycle;
  longint start_beats;
  real    gbps;
  set_fixed_latency(173);
  for (int k = 0; k < 3000; k++)
    write_line(3'd3, 30'(100000 + k), random_line(), full_strb(), 1'b0);
  repeat (1000) @(posedge clk);
  start_cycle = cycle;
  start_beats = u_mem.write_beats;
  repeat (3000) @(posedge clk);
  gbps = real'(u_mem.write_beats - start_beats) * 64.0 / real'(cycle - start_cycle) * CLOCK_GHZ;
  $display("FIGURE wb_bw_gbps %0.2f", gbps);
  wait_writes_idle(40000);
  check_memory();
endtask

// evictions spread over four tenants, bounded by the w channel rather than one quota
task automatic test_wb_bw_all();
  longint start_cycle;
  longint start_beats;
  real    gbps;
  set_fixed_latency(173);
  for (int k = 0; k < 4000; k++)
    write_line(3'(k % 4), 30'(200000 + k), random_line(), full_strb(), 1'b0);
  repeat (1000) @(posedge clk);
  start_cycle = cycle;
  start_beats = u_mem.write_beats;
  repeat (3000) @(posedge clk);
  gbps = real'(u_mem.write_beats - start_beats) * 64.0 / real'(cycle - start_cycle) * CLOCK_GHZ;
  $display("FIGURE wb_bw_all_gbps %0.2f", gbps);
  wait_writes_idle(40000);
  check_memory();
endtask

// reset in the middle of reads, writes and tag fetches, then traffic from the first cycle
task automatic test_reset_mid_traffic();
  logic [15:0] tags;
  bit was_hit;
  bit hit;
  bit pending;
  bit alloc_ok;
  set_ready_pct(80);
  for (int k = 0; k < 60; k++) begin
    read_line(7'(k), 30'(400000 + k), 2'($urandom_range(1, 3)), 3'(k % 8));
    write_line(3'(k % 8), 30'(410000 + k), random_line(), random_strb(), k % 3 == 0);
  end
  tc_lookup(3'd1, 30'(4000 * 32), hit, pending, alloc_ok, tags);
  tc_alloc(3'd1, 30'(4000 * 32), 7'd3);
  repeat (220) @(posedge clk);
  if (reads_done == 0 || reads_done == 60) fail("reset not in the middle of the reads");
  rst_n <= 1'b0;
  repeat (4) @(posedge clk);
  // writes cut by the reset leave their lines undefined; they are not checked again
  rd_q.delete();
  wr_q.delete();
  push_q.delete();
  for (int k = 0; k < 128; k++) begin
    exp_active[k] = 1'b0;
    tcf_seen[k]   = 1'b0;
  end
  reads_issued = 0;
  reads_done   = 0;
  ref_mem.delete();
  for (int t = 0; t < TENANTS; t++) begin
    sys_pushed[t] = 0;
    sys_order[t].delete();
  end
  @(negedge clk);
  if (s_rd_ready || m_fill_valid || m_tcf_valid || m_wbb_space_ok != 8'd0 || m_tenant_busy != 8'd0
      || m_error_valid) begin
    fail("outputs active in reset");
  end
  // access in the first cycle after reset
  read_line(7'd0, 30'(420000), 2'b11, 3'd2);
  @(posedge clk);
  rst_n <= 1'b1;
  begin
    longint release_cycle;
    release_cycle = cycle;
    @(posedge clk);
    @(negedge clk);
    if (reads_issued != 1 || exp_issue[0] != release_cycle + 1) begin
      fail("read not accepted in the first cycle after reset");
    end
  end
  for (int k = 1; k < 40; k++) begin
    read_line(7'(k), 30'(420000 + k), 2'($urandom_range(1, 3)), 3'(k % 8));
    write_line(3'(k % 8), 30'(430000 + k), random_line(), random_strb(), k % 3 == 0);
  end
  tc_get(3'd1, 30'(4000 * 32), 7'd4, tags, was_hit);
  if (was_hit) fail("tag line survived reset");
  if (tags !== ref_tags(30'(4000 * 32))) fail("tags after reset wrong");
  wait_reads_idle();
  wait_writes_idle();
  if (sys_accepted_seq[1*8+:8] != 8'(sys_pushed[1])) fail("sequence counter not reset");
  check_memory();
endtask

// back-to-back lookups of eight tenants on four sets, with allocations, tag stores and
// evictions decided in s4 as the pipeline would; races between neighbours are intended
task automatic test_tag_stress();
  logic [ 2:0] l_tenant[  4];
  logic [29:0] l_line  [  4];
  bit          l_valid [  4];
  bit          l_hit   [  4];
  bit          l_pend  [  4];
  bit          l_ok    [  4];
  bit          id_busy [128];
  int          next_id;
  int          allocs;
  int          stores;
  int          checked;
  int          refused;
  logic [15:0] tags;
  bit          was_hit;
  u_mem.set_latency(40, 120, 0);
  next_id = 0;
  allocs = 0;
  stores = 0;
  checked = 0;
  refused = 0;
  for (int k = 0; k < 4; k++) l_valid[k] = 1'b0;
  for (int c = 0; c < 6000; c++) begin
    @(negedge clk);
    // completions free their ids
    for (int k = 0; k < 128; k++) begin
      if (id_busy[k] && tcf_seen[k]) begin
        id_busy[k] = 1'b0;
        if (tcf_err[k]) fail($sformatf("tag read error for id %0d", k));
      end
    end
    // s3 of the lookup issued two cycles ago, against stores committed before this cycle
    if (l_valid[1] && l_hit[1]) begin
      if (m_tcl_tags !== ref_tags(l_line[1])) begin
        fail($sformatf(
             "tags of %h: %h expected %h", line_addr(l_line[1]), m_tcl_tags, ref_tags(l_line[1])));
      end
      checked++;
    end
    // s2 of the lookup issued one cycle ago
    if (l_valid[0]) begin
      l_hit[0]  = m_tcl_hit;
      l_pend[0] = m_tcl_pending;
      l_ok[0]   = m_tcl_alloc_ok;
      if ((l_hit[0] && l_pend[0]) || (l_ok[0] && (l_hit[0] || l_pend[0]))) begin
        fail("inconsistent lookup result");
      end
      if (!l_hit[0] && !l_pend[0] && !l_ok[0]) refused++;
    end
    // s4 of the lookup issued three cycles ago
    s_tca_valid = 1'b0;
    s_tcu_valid = 1'b0;
    if (l_valid[2] && l_ok[2] && !id_busy[next_id]) begin
      id_busy[next_id]  = 1'b1;
      tcf_seen[next_id] = 1'b0;
      s_tca_valid       = 1'b1;
      s_tca_local       = l_line[2];
      s_tca_tenant      = l_tenant[2];
      s_tca_id          = 7'(next_id);
      next_id           = (next_id + 1) % 128;
      allocs++;
    end else if (l_valid[2] && l_hit[2] && $urandom_range(2) == 0) begin
      logic [ 3:0] sectors;
      logic [ 3:0] tag;
      logic [15:0] value;
      sectors = 4'($urandom_range(1, 15));
      tag     = 4'($urandom);
      value   = ref_tags(l_line[2]);
      for (int k = 0; k < 4; k++) if (sectors[k]) value[k*4+:4] = tag;
      ref_tag_store[l_line[2]] = value;
      s_tcu_valid              = 1'b1;
      s_tcu_local              = l_line[2];
      s_tcu_sectors            = sectors;
      s_tcu_tag                = tag;
      stores++;
    end
    // s1 of a new lookup
    for (int k = 3; k > 0; k--) begin
      l_valid[k]  = l_valid[k-1];
      l_tenant[k] = l_tenant[k-1];
      l_line[k]   = l_line[k-1];
      l_hit[k]    = l_hit[k-1];
      l_pend[k]   = l_pend[k-1];
      l_ok[k]     = l_ok[k-1];
    end
    l_valid[0] = (c < 5800) && ($urandom_range(3) != 0);
    l_tenant[0] = 3'($urandom_range(7));
    l_line[0] = 30'(same_set_tln($urandom_range(3), $urandom_range(15)) * 32 + $urandom_range(31));
    s_tcl_valid = l_valid[0];
    s_tcl_local = l_line[0];
    s_tcl_tenant = l_tenant[0];
  end
  @(negedge clk);
  s_tcl_valid = 1'b0;
  s_tca_valid = 1'b0;
  s_tcu_valid = 1'b0;
  for (int k = 0; k < 128; k++) begin
    if (id_busy[k]) wait_tcf(7'(k), 3000);
  end
  $display("tag stress: %0d allocations, %0d stores, %0d tag checks, %0d refusals", allocs, stores,
           checked, refused);
  // lines filled for requests that never install stay fresh for at most 1024 cycles
  repeat (1100) @(posedge clk);
  // every line stored to reads back its tags, through evictions and refetches
  foreach (ref_tag_store[ll]) begin
    tc_get(3'(ll % 8), ll, 7'd0, tags, was_hit);
    if (tags !== ref_tags(ll))
      fail($sformatf("tags of %h after the run: %h expected %h", line_addr(ll), tags, ref_tags(ll)
           ));
  end
endtask

// lookups that hit every cycle leave the data ram to a waiting tag store after eight cycles
task automatic test_tag_starve();
  logic [15:0] tags;
  bit          was_hit;
  int          refusals;
  int          wakes;
  logic [29:0] target;
  target = 30'(123 * 32 + 4);
  tc_get(3'd2, target, 7'd9, tags, was_hit);
  tc_store(target, 4'b1001, 4'hc);
  wakes = wake_pulses[2];
  refusals = 0;
  for (int c = 0; c < 40; c++) begin
    @(negedge clk);
    if (c > 1 && !m_tcl_hit && !m_tcl_pending && !m_tcl_alloc_ok) refusals++;
    s_tcl_valid  = 1'b1;
    s_tcl_local  = target + 30'(c % 3);
    s_tcl_tenant = 3'd2;
  end
  @(negedge clk);
  s_tcl_valid = 1'b0;
  repeat (10) @(posedge clk);
  if (refusals == 0) fail("lookups never gave the ram to the waiting tag store");
  if (wake_pulses[2] == wakes) fail("no wake after a refusal");
  tc_get(3'd2, target, 7'd9, tags, was_hit);
  if (tags !== ref_tags(target)) fail($sformatf("tags %h expected %h", tags, ref_tags(target)));
  $display("refusals %0d", refusals);
endtask

// buffered reads, of which the pipeline collects two chosen lines first and refuses the
// first beats of all others until both are complete
task automatic test_fill_collect();
  fill_collect = 1'b1;
  for (int round = 0; round < 40; round++) begin
    int count;
    int base;
    int first;
    int second;
    int waited;
    count = $urandom_range(4, 16);
    base = (round % 2) * 64;
    first = $urandom_range(count - 1);
    second = (first + $urandom_range(1, count - 1)) % count;
    for (int k = 0; k < 128; k++) fill_pick[k] = 1'b0;
    fill_collect_hold = 1'b1;
    for (int k = 0; k < count; k++) begin
      read_line(7'(base + k), 30'(50000 + round * 32 + k), 2'b11, 3'(k % 8));
    end
    repeat (600) @(posedge clk);
    @(negedge clk);
    fill_pick[base+first]  = 1'b1;
    fill_pick[base+second] = 1'b1;
    fill_collect_hold = 1'b0;
    waited = 0;
    while ((exp_active[base+first] || exp_active[base+second]) && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 2000) begin
      fail($sformatf("round %0d: lines %0d and %0d of %0d not collected", round, first, second,
                     count));
    end
    @(negedge clk);
    for (int k = 0; k < 128; k++) fill_pick[k] = 1'b1;
    wait_reads_idle(4000);
    repeat (2) @(posedge clk);
    if (fill_held != 0) fail($sformatf("round %0d: %0d reads left half taken", round, fill_held));
    if (errors > 0) break;
  end
  $display("reads %0d of %0d", reads_done, reads_issued);
endtask

// sequential stream through the tag cache
task automatic test_tag_hit_rate();
  logic [15:0] tags;
  bit was_hit;
  real rate;
  int primary;
  primary = 0;
  set_fixed_latency(173);
  for (int k = 0; k < 2048; k++) begin
    logic [29:0] local_line;
    bit hit;
    bit pending;
    bit alloc_ok;
    local_line = 30'(4096 + k);
    tc_lookup(3'd6, local_line, hit, pending, alloc_ok, tags);
    if (alloc_ok) begin
      tc_alloc(3'd6, local_line, 7'(k % 96));
      primary++;
    end else if (!hit && !pending) begin
      fail("sequential lookup refused");
    end
  end
  rate = real'(tc_hits) / real'(tc_lookups);
  $display("tag cache: %0d lookups, %0d hits, %0d fetches", tc_lookups, tc_hits, primary);
  // every lookup that allocated was a miss, every other one a hit
  if (tc_lookups != 32'd2048 || tc_hits != 32'(2048 - primary)) begin
    fail($sformatf("tag cache counters %0d/%0d, expected 2048/%0d", tc_hits, tc_lookups,
                   2048 - primary));
  end
  $display("FIGURE tag_hit_rate %0.4f", rate);
  if (rate < 0.95) fail($sformatf("tag hit rate %0.4f below 0.95", rate));
endtask

// Background work that waits for the data ram from cycle w is served by refusing the lookup in
// s1 in cycle w+8. A tag store committed in cycle t is queued in s5 and waits from t+2, so that
// lookup is in t+10.
task automatic test_tag_starve_count();
  logic [15:0] tags;
  logic [15:0] value;
  bit          was_hit;
  logic [29:0] target;
  int          first_refused;
  int          store_cycle;
  target = 30'(321 * 32 + 4);
  tc_get(3'd4, target, 7'd12, tags, was_hit);
  repeat (10) @(posedge clk);
  first_refused = -1;
  store_cycle = 5;
  for (int c = 0; c < 30; c++) begin
    @(negedge clk);
    if (c > 0 && first_refused < 0 && !m_tcl_hit && !m_tcl_pending && !m_tcl_alloc_ok) begin
      first_refused = c - 1;
    end
    s_tcl_valid  = 1'b1;
    s_tcl_local  = target + 30'(c % 3);
    s_tcl_tenant = 3'd4;
    s_tcu_valid  = (c == store_cycle);
    if (c == store_cycle) begin
      value = ref_tags(target + 30'd2);
      value[7:4] = 4'h9;
      value[11:8] = 4'h9;
      ref_tag_store[target+30'd2] = value;
      s_tcu_local   = target + 30'd2;
      s_tcu_sectors = 4'b0110;
      s_tcu_tag     = 4'h9;
    end
  end
  @(negedge clk);
  s_tcl_valid = 1'b0;
  s_tcu_valid = 1'b0;
  repeat (10) @(posedge clk);
  $display("FIGURE tag_starve_first_refusal_after_store %0d", first_refused - store_cycle);
  if (first_refused != store_cycle + 10) begin
    fail($sformatf("first refused lookup %0d cycles after the tag store, expected 10",
                   first_refused - store_cycle));
  end
  tc_get(3'd4, target + 30'd2, 7'd12, tags, was_hit);
  if (tags !== ref_tags(target + 30'd2)) fail($sformatf("tags %h expected %h", tags, ref_tags(target + 30'd2)));
endtask

// random reads and writes of all tenants on a small set of lines
task automatic test_random_mix();
  int next_id;
  set_ready_pct(70);
  u_mem.set_interleave(1'b1);
  fill_ready_pct = 60;
  next_id = 0;
  for (int k = 0; k < 600; k++) begin
    if ($urandom_range(2) == 0) begin
      write_line(3'($urandom_range(7)), 30'(7000 + $urandom_range(63)), random_line(),
                 random_strb(), $urandom_range(3) == 0);
    end else begin
      // a read of a line is issued only after the queued writes are pushed
      while (wr_q.size() > 0 || push_q.size() > 0) @(posedge clk);
      read_line(7'(next_id), 30'(7000 + $urandom_range(63)), 2'($urandom_range(1, 3)),
                3'($urandom_range(7)));
      next_id = (next_id + 1) % 96;
    end
    if ($urandom_range(3) == 0) @(posedge clk);
  end
  wait_reads_idle(60000);
  wait_writes_idle(60000);
  check_memory();
endtask

// tag lines in memory match the reference once the writes have drained
function automatic bit tag_line_written(input int tln);
  logic [511:0] beat;
  beat = u_mem.peek(tag_addr(30'(tln * 32)));
  for (int k = 0; k < 32; k++) begin
    if (beat[k*16+:16] !== ref_tags(30'(tln * 32 + k))) return 1'b0;
  end
  return 1'b1;
endfunction

task automatic tc_clean(input bit range, input int first, input int last, output int cycles);
  int waited = 0;
  @(posedge clk);
  s_tag_clean_start <= 1'b1;
  s_tag_clean_range <= range;
  s_tag_clean_first <= 25'(first);
  s_tag_clean_last  <= 25'(last);
  @(posedge clk);
  s_tag_clean_start <= 1'b0;
  while (!m_tag_clean_done && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  cycles = waited;
  if (!m_tag_clean_done) fail("tag clean not done");
endtask

task automatic wait_memory_idle(input int limit = 20000);
  int waited = 0;
  while (!u_mem.idle() && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  repeat (3) @(posedge clk);
  if (!u_mem.idle()) fail("memory writes did not drain");
endtask

// a flush clean writes back the dirty tag lines of its range, or every dirty line, and leaves them
// present; stores after it make them dirty again
task automatic test_tag_clean();
  logic [15:0] tags;
  bit was_hit;
  int cycles;
  set_fixed_latency(200);
  for (int n = 0; n < 6; n++) begin
    tc_get(3'(n), 30'((100 + n) * 32 + 3), 7'(n), tags, was_hit);
    tc_store(30'((100 + n) * 32 + 3), 4'b1111, 4'(n + 1));
    tc_store(30'((100 + n) * 32 + 17), 4'b0110, 4'(n + 9));
  end
  // a clean line is not written
  tc_get(3'd6, 30'(120 * 32), 7'd6, tags, was_hit);
  repeat (20) @(posedge clk);
  for (int n = 0; n < 6; n++) if (tag_line_written(100 + n)) fail("tag line written before the clean");

  tc_clean(1'b1, 101, 103, cycles);
  $display("INFO tag_clean: range clean done after %0d cycles", cycles);
  wait_memory_idle();
  for (int n = 0; n < 6; n++) begin
    if ((n >= 1 && n <= 3) != tag_line_written(100 + n))
      fail($sformatf("tag line %0d written %0d after the range clean", 100 + n,
                     tag_line_written(100 + n)));
  end

  // lines stay present and dirty again after a store
  tc_get(3'd1, 30'(101 * 32 + 3), 7'd1, tags, was_hit);
  if (!was_hit || tags !== ref_tags(30'(101 * 32 + 3))) fail("cleaned line not present");
  tc_store(30'(101 * 32 + 4), 4'b1000, 4'hd);
  tc_clean(1'b0, 0, 0, cycles);
  wait_memory_idle();
  for (int n = 0; n < 6; n++) if (!tag_line_written(100 + n)) fail("tag line not written by the clean");
  if (aw_log_addr.size() != 3 + 4) fail($sformatf("%0d tag-line writes, expected 7", aw_log_addr.size()));

  // nothing dirty, nothing written
  tc_clean(1'b0, 0, 0, cycles);
  wait_memory_idle();
  if (aw_log_addr.size() != 7) fail("a clean without dirty lines wrote");
endtask

// the tag-cache sets among first to last whose ways are all dirty or pending
function automatic void sets_without_clean(input int first, input int last, ref int found[$]);
  found.delete();
  for (int set = first; set <= last; set++) begin
    int clean = 0;
    for (int w = 0; w < 8; w++) begin
      if (!dut.u_tag_cache.pending_reg[set*8+w] &&
          !(dut.u_tag_cache.valid_reg[set*8+w] && dut.u_tag_cache.dirty_reg[set*8+w]))
        clean++;
    end
    if (clean == 0) found.push_back(set);
  end
endfunction

// A dirty victim goes out through its tenant's slot and waits for no write response. With write
// responses 3000 cycles late and the shared tag pool full of clean write-backs, fetches over dirty
// victims of seven tenants complete at the read latency and the op queue empties. A tenant whose
// slot is held may not take a dirty way while another tenant may, and it is woken when its slot
// is free again.
task automatic test_tag_pool_bound();
  logic [15:0] tags;
  bit was_hit;
  bit hit;
  bit pending;
  bit alloc_ok;
  longint start;
  longint worst;
  int cycles;
  int wakes;
  int waited;
  int full[$];
  set_fixed_latency(200);
  for (int set = 9; set <= 13; set++) begin
    for (int k = 0; k < 8; k++) begin
      tc_get(3'(k), 30'(same_set_tln(set, k) * 32), 7'(k), tags, was_hit);
      tc_store(30'(same_set_tln(set, k) * 32), 4'b0011, 4'(k + 2));
    end
  end
  repeat (1500) @(posedge clk);
  wait_memory_idle();

  // the lines cleaned ahead of need are dirtied again while their write-backs are slow, so the
  // shared pool fills and some sets keep no clean way
  u_mem.set_write_delay(3000);
  for (int set = 9; set <= 13; set++) begin
    for (int k = 0; k < 8; k++) begin
      tc_store(30'(same_set_tln(set, k) * 32 + 1), 4'b0100, 4'(k + 5));
      repeat (4) @(posedge clk);
    end
  end
  repeat (50) @(posedge clk);
  sets_without_clean(9, 13, full);
  if (full.size() < 2) fail($sformatf("%0d sets left without a clean way, expected two", full.size()));

  start = cycle;
  tc_lookup(3'd1, 30'(same_set_tln(full[0], 20) * 32), hit, pending, alloc_ok, tags);
  if (!alloc_ok) fail("allocation over a dirty way refused with the slot free");
  tc_alloc(3'd1, 30'(same_set_tln(full[0], 20) * 32), 7'd21);
  repeat (2) @(posedge clk);
  if (!dut.u_tag_cache.slot_busy[1]) fail("dirty victim took no slot");
  tc_lookup(3'd1, 30'(same_set_tln(full[1], 20) * 32), hit, pending, alloc_ok, tags);
  if (alloc_ok) fail("tenant allowed a second dirty victim while its slot is held");
  for (int t = 2; t < 8; t++) begin
    int set = (t == 2) ? full[1] : full[0];
    tc_lookup(3'(t), 30'(same_set_tln(set, 20 + t) * 32), hit, pending, alloc_ok, tags);
    if (!alloc_ok) fail($sformatf("tenant %0d refused beside another tenant's held slot", t));
    tc_alloc(3'(t), 30'(same_set_tln(set, 20 + t) * 32), 7'(20 + t));
  end
  repeat (30) @(posedge clk);
  if (dut.u_tag_cache.op_count != 0) fail("a dirty victim waits in the op queue");
  if (dut.u_tag_cache.slot_busy[7:1] != 7'h7f) fail("a dirty victim left no slot held");

  // every fetch waits for the read only, with the write responses still out
  worst = 0;
  for (int t = 1; t < 8; t++) begin
    wait_tcf(7'(20 + t), 1000);
    if (cycle - start > worst) worst = cycle - start;
  end
  $display("FIGURE tag_pool_victim_fetch_cycles %0d", worst);
  tc_lookup(3'd0, 30'(same_set_tln(3, 1) * 32), hit, pending, alloc_ok, tags);
  if (!alloc_ok) fail("allocation in another set refused");
  tc_alloc(3'd0, 30'(same_set_tln(3, 1) * 32), 7'd40);
  wait_tcf(7'd40, 1000);

  // the held tenant is woken once its write response frees the slot
  wakes = wake_pulses[1];
  waited = 0;
  while (dut.u_tag_cache.slot_busy[1] && waited < 6000) begin
    @(posedge clk);
    waited++;
  end
  repeat (2) @(posedge clk);
  if (dut.u_tag_cache.slot_busy[1]) fail("slot not freed by the write response");
  if (wake_pulses[1] == wakes) fail("no wake when the slot was freed");
  tc_lookup(3'd1, 30'(same_set_tln(full[1], 20) * 32), hit, pending, alloc_ok, tags);
  if (!alloc_ok) fail("tenant refused after its slot was freed");
  tc_alloc(3'd1, 30'(same_set_tln(full[1], 20) * 32), 7'd41);
  wait_tcf(7'd41, 1000);

  u_mem.set_write_delay(0);
  tc_clean(1'b0, 0, 0, cycles);
  wait_memory_idle();
  for (int set = 9; set <= 13; set++) begin
    for (int k = 0; k < 8; k++) begin
      if (!tag_line_written(same_set_tln(set, k)))
        fail($sformatf("dirty tag line %0d of set %0d not in memory", k, set));
      tc_get(3'(k), 30'(same_set_tln(set, k) * 32), 7'(k), tags, was_hit);
      if (tags !== ref_tags(30'(same_set_tln(set, k) * 32))) fail("tags after refetch wrong");
    end
  end
endtask

// op-queue room is claimed in rounds: with the queue at its refusal level, a tenant refused for
// room is let in before a tenant that asks only once room has come back
task automatic test_tag_room_claim();
  logic [15:0] tags;
  bit was_hit;
  bit hit;
  bit pending;
  bit alloc_ok;
  int waited;
  set_fixed_latency(200);
  for (int k = 0; k < 8; k++) tc_get(3'(k), 30'(same_set_tln(9, k) * 32), 7'(k), tags, was_hit);

  // Eight tag stores in eight cycles outpace the read-modify-writes of the op queue, and the
  // lookup right behind them finds it at its refusal level. They go to six of the eight lines,
  // so the set keeps two clean ways and no clean op refuses the lookups below.
  for (int k = 0; k < 8; k++) begin
    logic [15:0] value;
    value = ref_tags(30'(same_set_tln(9, k % 6) * 32));
    value[7:4] = 4'(k + 3);
    ref_tag_store[30'(same_set_tln(9, k % 6) * 32)] = value;
    @(posedge clk);
    s_tcu_valid   <= 1'b1;
    s_tcu_local   <= 30'(same_set_tln(9, k % 6) * 32);
    s_tcu_sectors <= 4'b0010;
    s_tcu_tag     <= 4'(k + 3);
  end
  @(posedge clk);
  s_tcu_valid  <= 1'b0;
  s_tcl_valid  <= 1'b1;
  s_tcl_local  <= 30'(same_set_tln(3, 1) * 32);
  s_tcl_tenant <= 3'd0;
  @(posedge clk);
  s_tcl_valid <= 1'b0;
  @(negedge clk);
  if (m_tcl_alloc_ok || m_tcl_hit || m_tcl_pending) fail("lookup accepted with a full op queue");

  waited = 0;
  while (dut.u_tag_cache.op_count >= 5 && waited < 1000) begin
    @(posedge clk);
    waited++;
  end
  tc_lookup(3'd5, 30'(same_set_tln(4, 1) * 32), hit, pending, alloc_ok, tags);
  if (alloc_ok) fail("a tenant without a claim went ahead of the claimant");
  tc_lookup(3'd0, 30'(same_set_tln(3, 1) * 32), hit, pending, alloc_ok, tags);
  if (!alloc_ok) fail("claimant refused once room came back");
  tc_lookup(3'd5, 30'(same_set_tln(4, 1) * 32), hit, pending, alloc_ok, tags);
  if (!alloc_ok) fail("second claimant refused after the first was served");
  for (int k = 0; k < 8; k++) begin
    tc_get(3'(k), 30'(same_set_tln(9, k) * 32), 7'(k), tags, was_hit);
    if (tags !== ref_tags(30'(same_set_tln(9, k) * 32))) fail("tags after the stores wrong");
  end
endtask

// A tag store whose lookup in S1 meets the allocation in S4 that evicts its line is applied to
// the old copy and written back through the shared tag pool. With that pool held by slow clean
// write-backs, the allocation's fetch over the clean way must still start at the read latency,
// so the store may not sit at the head of the op queue waiting for a pool entry.
task automatic test_tag_redirect_room();
  logic [15:0] tags;
  logic [15:0] value;
  bit was_hit;
  bit hit;
  bit pending;
  bit alloc_ok;
  bit store_hit;
  int cycles;
  int waited;
  logic [29:0] x;
  logic [29:0] fresh_line;
  x = 30'(same_set_tln(3, 0) * 32 + 5);
  fresh_line = 30'(same_set_tln(3, 20) * 32);
  set_fixed_latency(200);
  for (int k = 0; k < 8; k++) tc_get(3'd0, 30'(same_set_tln(3, k) * 32), 7'(k), tags, was_hit);
  for (int set = 9; set <= 10; set++) begin
    for (int k = 0; k < 8; k++) begin
      tc_get(3'(k), 30'(same_set_tln(set, k) * 32), 7'(10 + k), tags, was_hit);
      tc_store(30'(same_set_tln(set, k) * 32), 4'b0011, 4'(k + 2));
    end
  end
  repeat (1500) @(posedge clk);
  wait_memory_idle();

  // slow clean write-backs hold every shared tag entry
  u_mem.set_write_delay(3000);
  for (int set = 9; set <= 10; set++) begin
    for (int k = 0; k < 8; k++) begin
      tc_store(30'(same_set_tln(set, k) * 32 + 1), 4'b0100, 4'(k + 5));
      repeat (4) @(posedge clk);
    end
  end
  waited = 0;
  while (dut.u_tag_cache.s_wb_track_free != 0 && waited < 500) begin
    @(posedge clk);
    waited++;
  end
  if (dut.u_tag_cache.s_wb_track_free != 0) fail("shared tag entries not all held");

  // set 3 keeps one clean way, the line of x, which the next allocation there takes
  for (int k = 1; k < 8; k++) tc_store(30'(same_set_tln(3, k) * 32), 4'b1000, 4'(k));
  repeat (20) @(posedge clk);
  tc_lookup(3'd0, x, hit, pending, alloc_ok, tags);
  if (!hit) fail("line of x not present");

  // the lookup of x in S1 beside the allocation in S4, and its tag store three cycles later
  tc_lookup(3'd1, fresh_line, hit, pending, alloc_ok, tags);
  if (!alloc_ok) fail("allocation in set 3 refused");
  @(posedge clk);
  tcf_seen[40]  = 1'b0;
  s_tca_valid  <= 1'b1;
  s_tca_local  <= fresh_line;
  s_tca_tenant <= 3'd1;
  s_tca_id     <= 7'd40;
  s_tcl_valid  <= 1'b1;
  s_tcl_local  <= x;
  s_tcl_tenant <= 3'd0;
  @(posedge clk);
  s_tca_valid <= 1'b0;
  s_tcl_valid <= 1'b0;
  @(negedge clk);
  store_hit = m_tcl_hit;
  @(posedge clk);
  @(posedge clk);
  if (store_hit) begin
    value = ref_tags(x);
    value[3:0] = 4'hc;
    ref_tag_store[x] = value;
    s_tcu_valid   <= 1'b1;
    s_tcu_local   <= x;
    s_tcu_sectors <= 4'b0001;
    s_tcu_tag     <= 4'hc;
    @(posedge clk);
    s_tcu_valid <= 1'b0;
  end
  wait_tcf(7'd40, 600);
  $display("INFO tag_redirect_room: lookup of x %s", store_hit ? "hit" : "refused");

  // a refused store finds its line again once the pool has room
  if (!store_hit) begin
    tc_get(3'd0, x, 7'd41, tags, was_hit);
    tc_store(x, 4'b0001, 4'hc);
  end
  u_mem.set_write_delay(0);
  wait_memory_idle(10000);
  tc_clean(1'b0, 0, 0, cycles);
  wait_memory_idle();
  if (!tag_line_written(int'(x[29:5]))) fail("tag line of x not in memory after the clean");
  tc_get(3'd0, x, 7'd42, tags, was_hit);
  if (tags !== ref_tags(x)) fail("tags of x wrong after refetch");
endtask

// every buffer entry taken with the W channel stalled: the eight tenant entries, the six shared
// ones and both tag-line entries; further writes and the third dirty tag line wait for W beats
task automatic test_wbb_full();
  logic [15:0] tags;
  bit was_hit;
  bit clean_done;
  int waited;
  set_fixed_latency(200);

  // three dirty tag lines
  for (int n = 0; n < 3; n++) begin
    tc_get(3'(n), 30'((300 + n) * 32), 7'(n), tags, was_hit);
    tc_store(30'((300 + n) * 32 + 1), 4'b0101, 4'(n + 3));
  end

  // tenant 0 is queued first, so it takes its own entry and the six shared ones
  set_ready_pct(0);
  for (int k = 0; k < 8; k++) write_line(3'd0, 30'(80000 + k), random_line(), full_strb(), 1'b0);
  for (int t = 1; t < TENANTS; t++) begin
    for (int k = 0; k < 2; k++)
    write_line(3'(t), 30'(81000 + 100 * t + k), random_line(), random_strb(), 1'b0);
  end
  repeat (100) @(posedge clk);
  if (reserves_done[0] != 7)
    fail($sformatf("tenant 0 reserved %0d entries, expected 7", reserves_done[0]));
  for (int t = 1; t < TENANTS; t++) begin
    if (reserves_done[t] != 1)
      fail($sformatf("tenant %0d reserved %0d entries, expected 1", t, reserves_done[t]));
  end
  if (m_wbb_space_ok != 8'h00)
    fail($sformatf("space_ok %b with every data entry taken", m_wbb_space_ok));

  // the clean fills the two tag-line entries and cannot finish
  @(posedge clk);
  s_tag_clean_start <= 1'b1;
  s_tag_clean_range <= 1'b0;
  @(posedge clk);
  s_tag_clean_start <= 1'b0;
  clean_done = 1'b0;
  repeat (400) begin
    @(posedge clk);
    if (m_tag_clean_done) clean_done = 1'b1;
  end
  if (clean_done) fail("tag clean done with a dirty tag line outside the full buffer");
  if (dut.u_wbb.wb_valid_reg != 16'hffff)
    fail($sformatf("buffer entries %b, expected all sixteen", dut.u_wbb.wb_valid_reg));
  if (aw_log_addr.size() != 0) fail("write command accepted while stalled");

  // everything drains once W moves
  set_ready_pct(100);
  waited = 0;
  while (!clean_done && waited < 20000) begin
    @(posedge clk);
    if (m_tag_clean_done) clean_done = 1'b1;
    waited++;
  end
  if (!clean_done) fail("tag clean not done after the stall");
  wait_writes_idle();
  wait_memory_idle();
  if (reserves_done[0] != 8) fail("tenant 0 writes lost");
  for (int t = 1; t < TENANTS; t++) begin
    if (reserves_done[t] != 2) fail($sformatf("tenant %0d writes lost", t));
  end
  check_memory();
  for (int n = 0; n < 3; n++) begin
    if (!tag_line_written(300 + n)) fail($sformatf("tag line %0d not in memory", 300 + n));
  end
endtask

// every fill-buffer line taken: the four own lines of each tenant and the 68 shared ones, with a
// slow memory holding the read data back; later reads of every tenant wait until lines free
task automatic test_fill_buffer_full();
  int counts[TENANTS];
  int id;
  int full_cycles;
  set_fixed_latency(1500);

  // 13 reads for tenants 0 to 3 and 12 for tenants 4 to 7, interleaved
  id = 0;
  for (int round = 0; round < 13; round++) begin
    for (int t = 0; t < TENANTS; t++) begin
      if (round < 12 || t < 4) begin
        read_line(7'(id), 30'(400000 + 5 * id), (id % 5 == 0) ? 2'b01 : 2'b11, 3'(t));
        id++;
      end
    end
  end
  for (int k = 0; k < 2 * TENANTS; k++)
    read_line(7'(100 + k), 30'(410000 + 3 * k), 2'b11, 3'(k % TENANTS));

  while (reads_issued < 100 && cycle < 1000) @(posedge clk);
  repeat (20) @(posedge clk);
  for (int t = 0; t < TENANTS; t++) counts[t] = dut.u_axi_mgr.fill_count_reg[t];
  for (int t = 0; t < TENANTS; t++) begin
    if (counts[t] != ((t < 4) ? 13 : 12))
      fail($sformatf("tenant %0d holds %0d fill-buffer lines, expected %0d", t, counts[t],
                     (t < 4) ? 13 : 12));
  end

  // the buffer stays full until the first read data return
  full_cycles = 0;
  while (reads_done == 0 && cycle < 3000) begin
    @(negedge clk);
    if (&dut.u_axi_mgr.slot_busy_reg) begin
      full_cycles++;
      if (m_rd_space_ok != 8'h00)
        fail($sformatf("space_ok %b with every fill-buffer line taken", m_rd_space_ok));
    end
  end
  $display("fill buffer full for %0d cycles, %0d reads waiting", full_cycles, rd_q.size());
  if (full_cycles < 1000) fail($sformatf("fill buffer full for only %0d cycles", full_cycles));
  if (reads_issued != 100)
    fail($sformatf("%0d reads accepted before any data returned, expected 100", reads_issued));

  // the later reads take the freed lines and complete with the rest
  wait_reads_idle(10000);
  if (reads_done != 100 + 2 * TENANTS)
    fail($sformatf("%0d reads done, expected %0d", reads_done, 100 + 2 * TENANTS));
  repeat (4) @(posedge clk);
  if (dut.u_axi_mgr.slot_busy_reg != '0) fail("fill-buffer lines still busy after every read");
endtask

initial begin
  string name;
  cfg_tag_base = TAG_BASE;
  set_quota_all(68);
  if (!$value$plusargs("test=%s", name)) name = "read_basic";
  $display("test %s", name);
  reset_dut();
  case (name)
    "read_basic":          test_read_basic();
    "read_pressure":       test_read_pressure();
    "read_after_write":    test_read_after_write();
    "read_hold_isolation": test_read_hold_isolation();
    "write_strobes":       test_write_strobes();
    "sys_order":           test_sys_order();
    "write_error":         test_write_error();
    "tag_basic":           test_tag_basic();
    "tag_pending_rule":    test_tag_pending_rule();
    "tag_dirty_refetch":   test_tag_dirty_refetch();
    "tag_read_error":      test_tag_read_error();
    "wt_quota":            test_wt_quota();
    "fill_hang":           test_fill_hang();
    "read_error":          test_read_error();
    "miss_bw":             test_miss_bw();
    "wb_bw":               test_wb_bw();
    "tag_hit_rate":        test_tag_hit_rate();
    "wb_bw_all":           test_wb_bw_all();
    "tag_stress":          test_tag_stress();
    "tag_starve":          test_tag_starve();
    "reset_mid_traffic":   test_reset_mid_traffic();
    "tag_starve_count":    test_tag_starve_count();
    "random_mix":          test_random_mix();
    "fill_collect":        test_fill_collect();
    "tag_clean":           test_tag_clean();
    "tag_pool_bound":      test_tag_pool_bound();
    "tag_room_claim":      test_tag_room_claim();
    "wbb_full":            test_wbb_full();
    "tag_redirect_room":   test_tag_redirect_room();
    "fill_buffer_full":    test_fill_buffer_full();
    default:               fail($sformatf("unknown test %s", name));
  endcase
  repeat (10) @(posedge clk);
  finish_test();
end
