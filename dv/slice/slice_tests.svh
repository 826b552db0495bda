localparam logic [1:0] MODE_OFF = `WBL_MODE_OFF;
localparam logic [1:0] MODE_SYNC = `WBL_MODE_SYNC;
localparam logic [1:0] MODE_ASYNC = `WBL_MODE_ASYNC;

function automatic logic [3:0] tag_of(input logic [29:0] local_line, input int sector);
  logic [15:0] t = model.get_tags(local_line);
  return t[4*sector+:4];
endfunction

function automatic logic [127:0] random_partial_be(input logic [3:0] sect);
  logic [127:0] be = '0;
  for (int s = 0; s < 4; s++) begin
    if (sect[s]) begin
      int first = $urandom_range(31);
      int last = $urandom_range(31, first);
      if (first == 0 && last == 31) last = 30;
      for (int b = first; b <= last; b++) be[32*s+b] = 1;
    end
  end
  return be;
endfunction

function automatic logic [3:0] random_sect();
  logic [3:0] s = 4'($urandom_range(15));
  return s == 0 ? 4'h1 : s;
endfunction

task automatic set_way_mask(input int tenant, input logic [15:0] mask);
  mask_shadow[16*tenant+:16] = mask;
endtask

task automatic set_quota(input int tenant, input int quota);
  quota_shadow[7*tenant+:7] = 7'(quota);
endtask

// bring every dirty line of one set back to memory by loading many other lines into it
task automatic sweep_set(input int tenant, input int set, input int base_tag, input int count = 40);
  for (int i = 0; i < count; i++) load(tenant, ll(set, base_tag + i));
endtask

function automatic bit log_done_before(input logic [29:0] a, input logic [29:0] b);
  longint ta = -1;
  longint tb = -1;
  foreach (env.done_log[i]) begin
    if (env.done_log[i].local_line == a) ta = env.done_log[i].t_done;
    if (env.done_log[i].local_line == b) tb = env.done_log[i].t_done;
  end
  return ta >= 0 && tb >= 0 && ta < tb;
endfunction

// resynchronise the model with memory after a reset threw away the slice's contents
task automatic resync_model();
  logic [29:0] keys[$];
  foreach (model.data[k]) keys.push_back(k);
  foreach (model.tags[k]) keys.push_back(k);
  foreach (keys[i]) begin
    logic [1023:0] d;
    d[511:0] = u_mem.peek({keys[i], 7'b0});
    d[1023:512] = u_mem.peek({keys[i], 7'b0} + 37'd64);
    model.set_line(keys[i], d, memory_tags(keys[i]));
  end
endtask


task automatic t_smoke();
  logic [29:0] a = ll(1, 1);
  load(0, a);
  store(0, a, sector_be(4'b0011));
  load(0, a);
  tag_store(0, a, 4'b0001, 4'h3);
  load(0, a);
  store(0, a, random_partial_be(4'b0100));
  load(0, a, 4'b0110);
  drain();
endtask

task automatic t_hit_miss();
  longint h0;
  longint m0;
  logic [29:0] slow;
  u_mem.set_latency(0, 0, 200);
  h0 = hit_count[0];
  m0 = miss_count[0];
  for (int i = 0; i < 16; i++) load(0, ll(16 + i, 3));
  drain();
  if (miss_count[0] - m0 != 16)
    fail($sformatf("%0d miss events for 16 cold loads", miss_count[0] - m0));
  for (int i = 0; i < 16; i++) load(0, ll(16 + i, 3), 4'($urandom_range(1, 15)));
  drain();
  if (hit_count[0] - h0 != 16)
    fail($sformatf("%0d hit events for 16 warm loads", hit_count[0] - h0));
  // hit under miss
  slow = ll(40, 3);
  load(0, slow);
  for (int i = 0; i < 8; i++) load(0, ll(16 + i, 3));
  drain();
  for (int i = 0; i < 8; i++)
    if (!log_done_before(ll(16 + i, 3), slow))
      fail($sformatf("hit to %h did not complete under the miss to %h", ll(16 + i, 3), slow));
  // second line of a set hit while another way of the set misses
  load(0, ll(16, 4));
  load(0, ll(16, 3));
  drain();
  if (!log_done_before(ll(16, 3), ll(16, 4))) fail("same-set hit did not pass the miss");
endtask

task automatic t_same_line();
  logic [29:0] lines[8];
  int ops = 600;
  void'($value$plusargs("ops=%d", ops));
  for (int i = 0; i < 8; i++) lines[i] = ll(50 + (i % 2), 5 + i);
  set_mode(0, MODE_SYNC);
  for (int n = 0; n < ops; n++) begin
    logic [29:0] a = lines[$urandom_range(7)];
    int kind = $urandom_range(6);
    logic [3:0] s = random_sect();
    int first = 0;
    for (int k = 3; k >= 0; k--) if (s[k]) first = k;
    case (kind)
      0: load(0, a, s);
      1:
      load(0, a, s, `WBL_SEM_ACQUIRE, tag_of(a, first), ($urandom_range(1
           )) ? `WBL_SCOPE_GPU : `WBL_SCOPE_SYS);
      2: store(0, a, sector_be(s), tag_of(a, first));
      3: store(0, a, random_partial_be(s), tag_of(a, first));
      4: tag_store(0, a, s, 4'($urandom_range(15)));
      5: store(0, a, sector_be(s), 4'($urandom_range(15)));
      default: load(0, a, 4'hF);
    endcase
    if ($urandom_range(9) == 0) wait_cycles($urandom_range(30));
  end
  drain();
  set_mode(0, MODE_OFF);
  for (int i = 0; i < 8; i++) load(0, lines[i]);
  drain();
  sweep_set(0, 50, 100);
  sweep_set(0, 51, 100);
  drain();
  for (int i = 0; i < 8; i++) check_memory_line(lines[i]);
  for (int i = 0; i < 8; i++) load(0, lines[i]);
  drain();
endtask

task automatic t_evict_wb();
  logic [29:0] lines[12];
  u_mem.set_latency(150, 400, 0);
  for (int i = 0; i < 12; i++) lines[i] = ll(9, 7 + i);
  // whole-line stores to absent lines, partial stores to present ones
  for (int i = 0; i < 6; i++) store(0, lines[i], sector_be(4'hF));
  for (int i = 6; i < 12; i++) load(0, lines[i]);
  drain();
  for (int i = 6; i < 12; i++) store(0, lines[i], random_partial_be(random_sect()));
  for (int i = 0; i < 6; i++) store(0, lines[i], random_partial_be(4'b1010));
  drain();
  sweep_set(0, 9, 200);
  drain();
  for (int i = 0; i < 12; i++) check_memory_line(lines[i]);
  for (int i = 0; i < 12; i++) load(0, lines[i]);
  drain();
endtask

task automatic t_write_around();
  logic [29:0] lines[8];
  for (int i = 0; i < 8; i++) lines[i] = ll(60 + i, 9);
  for (int i = 0; i < 8; i++) store(0, lines[i], random_partial_be(random_sect()));
  drain();
  for (int i = 0; i < 8; i++) check_memory_line(lines[i]);
  // a partial store to an invalid sector of a present line
  store(0, ll(70, 9), sector_be(4'b0001));
  store(0, ll(70, 9), random_partial_be(4'b0100));
  load(0, ll(70, 9));
  for (int i = 0; i < 8; i++) load(0, lines[i]);
  drain();
  sweep_set(0, 70, 300);
  drain();
  check_memory_line(ll(70, 9));
endtask

task automatic t_victim();
  longint h;
  longint m;
  longint reads;
  int set = 20;
  set_way_mask(0, 16'h000F);
  set_way_mask(1, 16'hFFF0);
  for (int i = 0; i < 4; i++) load(0, ll(set, 10 + i));
  drain();
  for (int i = 0; i < 12; i++) load(1, ll(set, 40 + i));
  drain();
  h = hit_count[0];
  for (int i = 0; i < 4; i++) load(0, ll(set, 10 + i));
  drain();
  if (hit_count[0] - h != 4)
    fail($sformatf("way mask: %0d of 4 own lines still hit", hit_count[0] - h));
  for (int i = 12; i < 36; i++) load(1, ll(set, 40 + i));
  drain();
  h = hit_count[0];
  for (int i = 0; i < 4; i++) load(0, ll(set, 10 + i));
  drain();
  if (hit_count[0] - h != 4)
    fail($sformatf(
         "way mask: other tenant evicted %0d lines outside its mask", 4 - (hit_count[0] - h)));

  // ownership: tenant 1 may now use every way, but not tenant 0's ways in tenant 0's mask
  set_way_mask(1, 16'hFFFF);
  for (int i = 36; i < 60; i++) load(1, ll(set, 40 + i));
  drain();
  h = hit_count[0];
  for (int i = 0; i < 4; i++) load(0, ll(set, 10 + i));
  drain();
  if (hit_count[0] - h != 4)
    fail($sformatf("ownership: tenant 1 evicted %0d lines owned by tenant 0", 4 - (hit_count[0] - h)
         ));

  // no qualifying way: tenant 2 may use only ways owned by tenant 0
  set_way_mask(2, 16'h000F);
  h = hit_count[2];
  m = miss_count[2];
  reads = u_mem.read_bursts;
  load(2, ll(set, 190));
  drain();
  load(2, ll(set, 190));
  drain();
  if (hit_count[2] - h != 0 || miss_count[2] - m != 2)
    fail($sformatf(
         "no qualifying way: %0d hits %0d misses, expected 0 and 2",
         hit_count[2] - h,
         miss_count[2] - m
         ));
  if (u_mem.read_bursts - reads < 2)
    fail($sformatf(
         "no qualifying way: %0d memory reads for two loads of an unallocated line",
         u_mem.read_bursts - reads
         ));
  store(2, ll(set, 191), sector_be(4'hF));
  store(2, ll(set, 192), random_partial_be(4'b0011));
  drain();
  check_memory_line(ll(set, 191));
  check_memory_line(ll(set, 192));
  load(2, ll(set, 191));
  load(2, ll(set, 192));
  drain();
  h = hit_count[0];
  for (int i = 0; i < 4; i++) load(0, ll(set, 10 + i));
  drain();
  if (hit_count[0] - h != 4) fail("no qualifying way: tenant 0 lost lines");

  // empty mask
  set_way_mask(3, 16'h0000);
  m = miss_count[3];
  for (int i = 0; i < 3; i++) begin
    load(3, ll(21, 5));
    drain();
  end
  if (miss_count[3] - m != 3)
    fail($sformatf("empty mask: %0d misses of 3 loads", miss_count[3] - m));
  store(3, ll(21, 6), sector_be(4'hF));
  drain();
  check_memory_line(ll(21, 6));
endtask

// loads of a tenant with an empty way mask are served without allocation, many at once and
// several to one line
task automatic t_no_alloc();
  u_mem.set_latency(150, 400, 0);
  set_way_mask(3, 16'h0000);
  wait_cycles(2);
  for (int i = 0; i < 200; i++) load(3, ll(30 + i % 6, 150 + (i / 6) % 12), random_sect());
  drain();
  for (int i = 0; i < 100; i++) begin
    load(3, ll(40 + i % 3, 150 + (i / 3) % 4));
    if (i % 7 == 0) store(3, ll(40 + i % 3, 150 + (i / 3) % 4), random_partial_be(random_sect()));
  end
  drain();
  // three tenants without ways beside one that allocates, on the same sets
  for (int t = 1; t < 3; t++) set_way_mask(t, 16'h0000);
  wait_cycles(2);
  for (int t = 0; t < 4; t++)
    for (int set = 30; set < 36; set++) for (int i = 0; i < 24; i++) load(t, ll(set, 300 + 30 * t + i));
  drain();
endtask

task automatic t_squash_mshr();
  u_mem.set_latency(0, 0, 300);
  set_quota(0, 4);
  for (int i = 0; i < 48; i++) begin
    load(0, ll(i, 20));
    if (i % 3 == 0) store(0, ll(100 + i, 20), sector_be(random_sect()));
    if (i % 5 == 0) load(0, ll(i, 20), 4'b0011);
  end
  drain();
  for (int i = 0; i < 48; i++) load(0, ll(i, 20));
  drain();
  if (max_data_reads > 4)
    fail($sformatf("%0d data-line reads outstanding with a quota of 4 MSHRs", max_data_reads));
endtask

// data-line reads in memory at once, for the quota check
int max_data_reads = 0;
always @(posedge clk) begin
  if (rst_n) begin
    automatic int n = 0;
    foreach (u_mem.read_queue[i]) if (u_mem.read_queue[i].addr < TAG_BASE) n++;
    if (u_mem.r_active && u_mem.r_burst.addr < TAG_BASE) n++;
    if (n > max_data_reads) max_data_reads = n;
  end
end

task automatic t_squash_egress();
  for (int i = 0; i < 8; i++) load(0, ll(120 + i, 2));
  drain();
  grant_hold = 1;
  for (int i = 0; i < 40; i++) begin
    load(0, ll(120 + (i % 8), 2));
    load(1, ll(130 + i, 2), random_sect());
    if (i % 4 == 0) store(0, ll(120 + (i % 8), 2), sector_be(4'b1000));
  end
  wait_cycles(3000);
  if (u_slice.m_egress_nonempty == 0) fail("egress empty while grants are withheld");
  if (tenant_idle[1:0] != 2'b00 || tenant_idle[7:2] != 6'h3F)
    fail($sformatf("tenant_idle %b while tenants 0 and 1 wait on egress", tenant_idle));
  grant_hold = 0;
  drain();
  // egress withheld in bursts under a steady stream
  grant_pct = 20;
  for (int i = 0; i < 200; i++) load($urandom_range(1), ll(120 + (i % 8), 2));
  drain();
  grant_pct = 100;
endtask

task automatic t_squash_wbb();
  u_mem.set_latency(0, 0, 400);
  u_mem.set_stall(80);
  for (int set = 0; set < 4; set++)
    for (int i = 0; i < 16; i++) store(0, ll(140 + set, 30 + i), sector_be(4'hF));
  for (int set = 0; set < 4; set++)
    for (int i = 16; i < 48; i++) store(0, ll(140 + set, 30 + i), sector_be(4'hF));
  drain();
  for (int set = 0; set < 4; set++) sweep_set(0, 140 + set, 400, 20);
  drain();
  u_mem.set_stall(0);
  for (int set = 0; set < 4; set++)
    for (int i = 0; i < 48; i++) check_memory_line(ll(140 + set, 30 + i));
  for (int set = 0; set < 4; set++) for (int i = 0; i < 48; i++) load(0, ll(140 + set, 30 + i));
  drain();
endtask

task automatic tag_check_stores(input logic [1:0] mode);
  logic [29:0] present[4];
  logic [29:0] absent [4];
  for (int i = 0; i < 4; i++) begin
    present[i] = ll(150 + i, 11);
    absent[i]  = ll(160 + i, 11);
  end
  set_mode(0, mode);
  for (int i = 0; i < 4; i++) load(0, present[i]);
  tag_store(0, present[0], 4'hF, 4'h6);
  drain();
  // right tag, wrong tag, wrong tag in one sector of several
  for (int i = 0; i < 4; i++) begin
    store(0, present[i], sector_be(4'b0001), tag_of(present[i], 0));
    store(0, present[i], sector_be(4'b0010), tag_of(present[i], 1) ^ 4'h1);
    store(0, absent[i], sector_be(4'b0100), tag_of(absent[i], 2));
    store(0, absent[i], sector_be(4'b1000), tag_of(absent[i], 3) ^ 4'h8);
    store(0, absent[i], random_partial_be(4'b0001), tag_of(absent[i], 0) ^ 4'h2);
  end
  store(0, present[0], sector_be(4'b0111), 4'h6);
  tag_store(0, present[0], 4'b0100, 4'h7);
  store(0, present[0], sector_be(4'b0111), 4'h6);
  drain();
  set_mode(0, MODE_OFF);
  for (int i = 0; i < 4; i++) begin
    load(0, present[i]);
    load(0, absent[i]);
  end
  drain();
endtask

// a store right behind a tag store of the same sectors is checked against the new tag
task automatic t_tag_order();
  logic [29:0] cold = ll(240, 16);
  logic [29:0] warm = ll(241, 16);
  logic [29:0] cached_tags = ll(242, 16);
  set_mode(0, MODE_SYNC);
  load(0, warm);
  load(0, {cached_tags[29:5], 5'(cached_tags[4:0] + 5'd4)});
  drain();
  for (int round = 0; round < 2; round++) begin
    tag_store(0, cold, 4'b0100, 4'h2 + 4'(round));
    store(0, cold, sector_be(4'b0100), 4'h2 + 4'(round));
    tag_store(0, warm, 4'b0100, 4'h2 + 4'(round));
    store(0, warm, sector_be(4'b0100), 4'h2 + 4'(round));
    tag_store(0, cached_tags, 4'b0100, 4'h2 + 4'(round));
    store(0, cached_tags, sector_be(4'b0100), 4'h2 + 4'(round));
    drain();
    cold = cold + 30'h1000;
    cached_tags = cached_tags + 30'h1000;
  end
  // a faulting store between the tag stores, on a cold line
  for (int round = 0; round < 4; round++) begin
    logic [29:0] a = ll(243 + round, 16);
    tag_store(0, a, 4'b0010, 4'h7);
    store(0, a, sector_be(4'b1101), 4'h7);
    tag_store(0, a, 4'b0100, 4'h2);
    store(0, a, sector_be(4'b0110), 4'h7);
    if (round[0]) drain();
  end
  drain();
  set_mode(0, MODE_OFF);
endtask

task automatic t_tag_sync();
  tag_check_stores(MODE_SYNC);
endtask

task automatic t_tag_async();
  tag_check_stores(MODE_ASYNC);
endtask

task automatic t_acquire();
  logic [29:0] a = ll(170, 12);
  logic [29:0] b = ll(171, 12);
  for (int mode = 1; mode <= 2; mode++) begin
    set_mode(0, 2'(mode));
    load(0, a);
    drain();
    load(0, a, 4'b0001, `WBL_SEM_ACQUIRE, tag_of(a, 0));
    load(0, a, 4'b0011, `WBL_SEM_ACQUIRE, tag_of(a, 0) ^ 4'h4);
    load(0, a, 4'hF, `WBL_SEM_ACQUIRE, tag_of(a, 2), `WBL_SCOPE_SYS);
    load(0, b, 4'b1100, `WBL_SEM_ACQUIRE, tag_of(b, 3) ^ 4'h1);
    load(0, b, 4'b1000, `WBL_SEM_ACQUIRE, tag_of(b, 3));
    tag_store(0, a, 4'hF, 4'($urandom_range(15)));
    load(0, a, 4'hF, `WBL_SEM_ACQUIRE, 4'h0);
    drain();
    a = a + 30'h100;
    b = b + 30'h100;
  end
  // mode off: no check
  set_mode(0, MODE_OFF);
  load(0, a, 4'hF, `WBL_SEM_ACQUIRE, tag_of(a, 0) ^ 4'hF);
  drain();
endtask

// the k-th line whose tag line falls in the same tag-cache set as that of a; the set index is
// bits 0 to 3 of the tag-line number xor bits 4 to 7 xor bits 8 to 11, and both xors are kept
function automatic logic [29:0] same_tag_set(input logic [29:0] a, input int k);
  logic [3:0] low = 4'(k % 16);
  logic [24:0] tag_line = (a[29:5] ^ {13'd0, low, low, 4'd0}) + 25'((k / 16) * 4096);
  return {tag_line, 5'(a[4:0] + 5'(k))};
endfunction

task automatic t_tagcache_miss();
  logic [29:0] a = ll(180, 13);
  set_mode(0, MODE_SYNC);
  load(0, a);
  drain();
  for (int k = 1; k <= 12; k++) load(0, same_tag_set(a, k));
  drain();
  // data hit, tag line gone
  tag_store(0, a, 4'b0011, 4'h9);
  load(0, a, 4'hF, `WBL_SEM_ACQUIRE, 4'h9);
  store(0, a, sector_be(4'b0001), 4'h9);
  store(0, a, sector_be(4'b0100), tag_of(a, 2));
  drain();
  for (int k = 13; k <= 24; k++) load(0, same_tag_set(a, k));
  drain();
  store(0, a, sector_be(4'b0010), 4'h9);
  store(0, a, sector_be(4'b1000), tag_of(a, 3) ^ 4'h3);
  load(0, a);
  drain();
  set_mode(0, MODE_OFF);
endtask

task automatic t_dirty_tag_evict();
  logic [29:0] a = ll(190, 14);
  logic [29:0] neighbour = {a[29:5], 5'(a[4:0] + 5'd1)};
  tag_store(0, a, 4'hF, 4'hA);
  tag_store(0, neighbour, 4'b0101, 4'h3);
  drain();
  for (int k = 1; k <= 12; k++) load(0, same_tag_set(a, k));
  // refetch at once, through a line that shares the tag line and is absent
  load(0, {a[29:5], 5'(a[4:0] + 5'd2)});
  load(0, neighbour);
  load(0, a, 4'hF, `WBL_SEM_ACQUIRE, 4'hA);
  drain();
  for (int k = 13; k <= 30; k++) load(0, same_tag_set(a, k));
  drain();
  check_memory_tags(a);
  check_memory_tags(neighbour);
  // the data lines themselves out and back
  sweep_set(0, int'(a[7:0]), 500);
  sweep_set(0, int'(neighbour[7:0]), 500);
  drain();
  load(0, a);
  load(0, neighbour);
  drain();
endtask

// line reads issued on AXI for one watched line
logic [29:0] watch_line = '1;
int watch_reads = 0;
always @(posedge clk) begin
  if (rst_n && m_axi_arvalid && m_axi_arready && m_axi_araddr < TAG_BASE &&
      m_axi_araddr[36:7] == watch_line)
    watch_reads++;
end

// probes of dirty, clean, absent and written-around lines, and of a line with a fill pending
task automatic t_probe();
  logic [29:0] lines[6];
  longint misses_before;
  longint start;
  for (int i = 0; i < 6; i++) lines[i] = ll(30 + i, 4);
  store(0, lines[0], sector_be(4'hF));
  store(0, lines[1], sector_be(4'b0011));
  load(0, lines[2]);
  drain();
  for (int i = 0; i < 4; i++) probe_start(8'(i), lines[i]);
  for (int i = 0; i < 4; i++) probe_finish(8'(i));
  for (int i = 0; i < 4; i++) check_memory_line(lines[i]);
  misses_before = miss_count[0];
  for (int i = 0; i < 3; i++) load(0, lines[i]);
  drain();
  if (miss_count[0] - misses_before != 3) fail($sformatf("%0d misses after the probes, expected 3", miss_count[0] - misses_before));

  u_mem.set_write_delay(800);
  store(0, lines[4], random_partial_be(4'b0010));
  drain();
  start = cycle;
  probe_start(8'd4, lines[4]);
  probe_finish(8'd4);
  check_memory_line(lines[4]);
  u_mem.set_write_delay(0);

  u_mem.set_latency(0, 0, 400);
  watch_line  = lines[5];
  watch_reads = 0;
  load(0, lines[5]);
  wait_cycles(30);
  start = cycle;
  probe_start(8'd5, lines[5]);
  wait_cycles(10);
  load(0, lines[5]);
  probe_finish(8'd5);
  drain();
  if (probe_done_at[5] - start < 300) fail("probe answered before the pending fill");

  // the load behind the probe must miss again rather than park on the first fill
  if (watch_reads != 2) fail($sformatf("%0d line reads around the probe, expected 2", watch_reads));
  watch_line = '1;
endtask

// a probe behind a store and an atomic that reached the slice while the line's fill was pending
// is answered after both, with their writes in memory
task automatic t_probe_parked_writes();
  logic [29:0] x = ll(142, 52);
  int seen;
  longint store_done = -1;
  longint atomic_done = -1;
  u_mem.set_slow_range({x, 7'b0}, {x, 7'b0} + 37'd127, 600);
  seen = env.done_log.size();
  load(0, x);
  wait_cycles(60);
  store(0, x, sector_be(4'b0010));
  wait_cycles(20);
  atomic(0, x, 104, `WBL_AMO_ADD, 1, 64'h0101_0101_0101_0101);
  wait_cycles(40);
  probe_start(8'd20, x);
  wait_cycles(20);
  load(0, x);
  probe_finish(8'd20);
  check_memory_line(x);
  drain();
  u_mem.set_slow_range('1, '0, 0);

  for (int i = seen; i < env.done_log.size(); i++) begin
    if (env.done_log[i].op == `WBL_OP_STORE) store_done = env.done_log[i].t_done;
    if (env.done_log[i].op == `WBL_OP_ATOMIC) atomic_done = env.done_log[i].t_done;
  end
  if (store_done < 0 || atomic_done < 0) fail("store or atomic not answered");
  else if (probe_done_at[20] < store_done || probe_done_at[20] < atomic_done)
    fail($sformatf("probe answered at %0d, store at %0d, atomic at %0d", probe_done_at[20],
                   store_done, atomic_done));
  check_memory_line(x);
endtask

task automatic t_errors();
  logic [29:0] a = ll(200, 15);
  logic [29:0] b = ll(201, 15);
  logic [29:0] c = ll(202, 15);
  logic [29:0] d = ll(203, 15);
  logic [29:0] e = {30'h0001_2345 << 5};
  logic [36:0] tag_addr;
  int pulses;
  // data line read error
  set_read_error({a, 7'b0}, {a, 7'b0} + 37'd127, 0);
  model.force_status = `WBL_ST_BUS_ERROR;
  load(0, a);
  model.force_status = -1;
  drain();
  set_read_error('1, '0, 0);
  load(0, a);
  drain();
  // tag line read error, for a load miss and for a tag store that needs the tag line
  tag_addr = wbl_tag_line_addr(TAG_BASE, e);
  set_read_error(tag_addr, tag_addr + 37'd63, 0);
  model.force_status = `WBL_ST_BUS_ERROR;
  load(0, e);
  drain();
  tag_store(0, e + 30'd1, 4'b0011, 4'h5);
  drain();
  model.force_status = -1;
  set_read_error('1, '0, 0);
  load(0, e);
  load(0, e + 30'd1);
  drain();
  // write error on an eviction
  pulses = error_pulses;
  store(0, b, sector_be(4'hF));
  drain();
  u_mem.set_write_error({b, 7'b0}, {b, 7'b0} + 37'd127, 0);
  sweep_set(0, 201, 600);
  drain();
  if (error_pulses - pulses != 1)
    fail($sformatf("write error on eviction: %0d error pulses", error_pulses - pulses));
  else if (error_addrs[$][36:7] != b)
    fail($sformatf("write error address %h, expected line %h", error_addrs[$], {b, 7'b0}));
  // write error on a write-around
  pulses = error_pulses;
  u_mem.set_write_error({c, 7'b0}, {c, 7'b0} + 37'd127, 0);
  store(0, c, random_partial_be(4'b0010));
  drain();
  if (error_pulses - pulses != 1)
    fail($sformatf("write error on write-around: %0d error pulses", error_pulses - pulses));
  // write error on a dirty tag line
  pulses = error_pulses;
  tag_store(0, d, 4'hF, 4'hB);
  drain();
  tag_addr = wbl_tag_line_addr(TAG_BASE, d);
  u_mem.set_write_error(tag_addr, tag_addr + 37'd63, 0);
  for (int k = 1; k <= 16; k++) load(0, same_tag_set(d, k));
  drain();
  if (error_pulses - pulses != 1)
    fail($sformatf("write error on a tag line: %0d error pulses", error_pulses - pulses));
  else if (error_addrs[$][36:6] != tag_addr[36:6])
    fail($sformatf("tag line write error address %h, expected %h", error_addrs[$], tag_addr));
  u_mem.set_write_error('1, '0, 0);
  // failed writes are lost in memory, which neither model tracks
  resync_model();
  ref_model.reset(cycle);
  load(0, b);
  load(0, c);
  // read errors at random on data lines under traffic
  set_read_error('1, '0, 0);
  for (int i = 0; i < 20; i++) load(0, ll(210 + i, 15));
  drain();
  load(0, d);
  drain();
endtask

task automatic t_mshr_reserved();
  longint victim_done = 0;
  longint flood_done = 0;
  int victim_max = 0;
  u_mem.set_latency(0, 0, 300);
  set_quota(0, 4);
  for (int t = 1; t < NT; t++) set_quota(t, 68);
  for (int i = 0; i < 100; i++)
    for (int t = 1; t < NT; t++) load(t, ll(i + 2 * t, 1000 + 10 * t + i / 50));
  wait_cycles(400);
  for (int i = 0; i < 16; i++) load(0, ll(i * 16, 2000));
  drain();
  foreach (env.done_log[i]) begin
    if (env.done_log[i].tenant == 0 && env.done_log[i].local_line[29:8] == 22'd2000) begin
      if (env.done_log[i].t_done > victim_done) victim_done = env.done_log[i].t_done;
      if (env.done_log[i].latency > victim_max) victim_max = env.done_log[i].latency;
    end else if (env.done_log[i].tenant != 0 && env.done_log[i].t_done > flood_done)
      flood_done = env.done_log[i].t_done;
  end
  $display("reserved MSHRs: victim max latency %0d, victim done %0d, flood done %0d", victim_max,
           victim_done, flood_done);
  if (victim_max > 1800)
    fail($sformatf("tenant with reserved MSHRs waited %0d cycles for a miss", victim_max));
  if (victim_done >= flood_done) fail("tenant with reserved MSHRs finished after the flood");
endtask

task automatic t_mask_shrink();
  logic [29:0] lines[16];
  int set = 220;
  for (int i = 0; i < 16; i++) lines[i] = ll(set, 40 + i);
  for (int i = 0; i < 16; i++) store(0, lines[i], sector_be(4'hF));
  drain();
  set_way_mask(0, 16'h000F);
  set_way_mask(1, 16'hFFF0);
  for (int i = 0; i < 16; i++) load(0, lines[i]);
  drain();
  for (int i = 0; i < 16; i += 2) store(0, lines[i], random_partial_be(4'b0110));
  for (int i = 0; i < 24; i++) load(1, ll(set, 80 + i));
  drain();
  for (int i = 0; i < 16; i++) load(0, lines[i]);
  drain();
  for (int i = 0; i < 40; i++) load(1, ll(set, 110 + i));
  drain();
  set_way_mask(0, 16'h0000);
  for (int i = 0; i < 16; i++) store(0, lines[i], sector_be(4'b0001));
  drain();
  // tenant 1 owns ways in its mask, so its mask is emptied to open every way to tenant 0
  set_way_mask(0, 16'hFFFF);
  set_way_mask(1, 16'h0000);
  sweep_set(0, set, 200);
  drain();
  for (int i = 0; i < 16; i++) check_memory_line(lines[i]);
endtask

// random traffic on tenant-owned lines, used by the reset and random tests
task automatic random_ops(input int count, input int tenants, input bit tags_too);
  for (int n = 0; n < count; n++) begin
    int t = $urandom_range(tenants - 1);
    logic [29:0] a = ll(230 + $urandom_range(5), 50 * (t + 1) + $urandom_range(23));
    logic [3:0] s = random_sect();
    int first = 0;
    for (int k = 3; k >= 0; k--) if (s[k]) first = k;
    case ($urandom_range(
        tags_too ? 7 : 3
    ))
      0, 1: load(t, a, s);
      2: store(t, a, sector_be(s), tag_of(a, first));
      3: store(t, a, random_partial_be(s), tag_of(a, first));
      4: tag_store(t, a, s, 4'($urandom_range(15)));
      5:
      load(t, a, s, `WBL_SEM_ACQUIRE, $urandom_range(3) == 0 ? 4'($urandom_range(15)) : tag_of(
           a, first));
      6: store(t, a, sector_be(s), 4'($urandom_range(15)));
      default: load(t, ll($urandom_range(255), 900 + $urandom_range(3)), s);
    endcase
  end
endtask

task automatic t_reset_mid();
  logic [29:0] a = ll(5, 7777);
  for (int round = 0; round < 3; round++) begin
    u_mem.set_latency(150, 400, 0);
    random_ops(300, 4, 1);
    wait_cycles(200 + 150 * round);
    rst_n <= 0;
    wait_cycles(2);
    clear_state();
    ref_model.reset(cycle);
    wait_cycles(8);
    resync_model();
    // a request waits for the first cycle of ready
    issue_early(0, a);
    early_armed = 1;
    rst_n <= 1;
    wait_cycles(2);
    wait_ready();
    wait_cycles(2);
    if (early_armed) fail("request at the first ready cycle was not sent");
    drain();
  end
  load(0, a);
  random_ops(200, 4, 1);
  drain();
endtask

// The reference model alone, on requests of SMs that the slice testbench never uses: a store
// answered before a reset whose check still waits for an older store of its line must not hold
// the check of a load of that line after the reset.
task automatic t_model_reset_check();
  wbl_req_t req;
  wbl_rsp_t rsp;
  int newer;
  int reload;
  req = '{default: '0};
  req.tenant = 3'd7;
  req.line = 33'h1_0000_0040;
  req.sectors = 4'hF;
  req.be = '1;
  req.data = slice_env::random_line();
  rsp = '{default: '0};

  req.sm = 14;
  req.op = OP_STORE;
  void'(ref_model.accept(req, cycle));
  wait_cycles(2);
  req.sm = 15;
  newer = ref_model.accept(req, cycle);
  wait_cycles(2);
  ref_model.answer(newer, rsp, cycle);
  if (ref_model.quiet()) fail("the newer store was checked before the older one was answered");

  ref_model.reset(cycle);
  wait_cycles(2);
  req.sm = 14;
  req.op = OP_LOAD;
  req.be = '0;
  reload = ref_model.accept(req, cycle);
  wait_cycles(2);
  rsp.sectors = 4'hF;
  ref_model.answer(reload, rsp, cycle);
  if (!ref_model.quiet()) begin
    ref_model.dump_inflight(4);
    fail("the load after the reset waits for the check of a store answered before it");
  end
endtask

task automatic t_random();
  int ops = 3000;
  int modes = 3;
  void'($value$plusargs("ops=%d", ops));
  void'($value$plusargs("modes=%d", modes));
  u_mem.set_latency(150, 400, 0);
  u_mem.set_stall(25);
  grant_pct  = 60;
  inject_pct = 80;
  for (int t = 0; t < 4; t++) begin
    set_mode(t, 2'($urandom_range(modes - 1)));
    set_quota(t, $urandom_range(4, 68));
  end
  set_way_mask(2, 16'h00FF);
  set_way_mask(3, 16'hFF00);
  random_ops(ops / 2, 4, 1);
  wait_cycles(2000);
  set_read_error('1, '0, 0);
  set_way_mask(1, 16'h0F0F);
  random_ops(ops / 2, 4, 1);
  drain();
  grant_pct  = 100;
  inject_pct = 100;
  for (int t = 0; t < 4; t++) set_mode(t, MODE_OFF);
  for (int t = 0; t < 4; t++) set_way_mask(t, 16'hFFFF);
  // with the other masks empty every way is open to tenant 0, so its fills walk the whole
  // pseudo-LRU tree and evict every line of the set
  set_way_mask(0, 16'hFFFF);
  for (int t = 1; t < NT; t++) set_way_mask(t, 16'h0000);
  for (int set = 230; set < 236; set++) sweep_set(0, set, 3000, 40);
  drain();
  for (int t = 0; t < 4; t++)
    for (int set = 230; set < 236; set++)
      for (int i = 0; i < 24; i++) check_memory_line(ll(set, 50 * (t + 1) + i));
  // whatever the slice still holds must be the model's data
  for (int t = 0; t < 4; t++)
    for (int set = 230; set < 236; set++)
      for (int i = 0; i < 24; i++) load(t, ll(set, 50 * (t + 1) + i));
  drain();
endtask

// wait for the answer to the request issued last by a tenant
task automatic wait_answer(input int tenant, input logic [2:0] op, output longint t_done);
  int seen = env.done_log.size();
  longint start = cycle;
  t_done = -1;
  while (t_done < 0 && cycle - start < 20000) begin
    @(posedge clk);
    for (int i = seen; i < env.done_log.size(); i++)
      if (env.done_log[i].tenant == tenant && env.done_log[i].op == op) t_done = env.done_log[i].t_done;
    seen = env.done_log.size();
  end
endtask

// a tag store and a checked store whose tag line cannot be read are each answered BUS_ERROR once,
// within a bounded time, by the replay that finds its failed tag-only mshr
task automatic t_tonly_tag_error();
  logic [29:0] e = {30'h0002_3456 << 5};
  logic [36:0] tag_addr = wbl_tag_line_addr(TAG_BASE, e);
  longint t_done;
  set_read_error(tag_addr, tag_addr + 37'd63, 0);
  model.force_status = `WBL_ST_BUS_ERROR;
  tag_store(0, e, 4'b0001, 4'h3);
  wait_answer(0, `WBL_OP_TAG_STORE, t_done);
  if (t_done < 0) begin
    fail("tag store on a failing tag line not answered");
    return;
  end
  set_mode(0, MODE_SYNC);
  store(0, e + 30'd1, sector_be(4'b0010));
  wait_answer(0, `WBL_OP_STORE, t_done);
  if (t_done < 0) begin
    fail("checked store on a failing tag line not answered");
    return;
  end
  drain();
  model.force_status = -1;
  set_read_error('1, '0, 0);
  set_mode(0, MODE_OFF);
  load(0, e);
  load(0, e + 30'd1);
  drain();
endtask

task automatic t_markers();
  logic [29:0] sys_lines[8];
  logic [29:0] plain = ll(100, 40);
  longint t_done;
  // tenant 0's system window covers tag 41 of every set
  cfg_sys_base[0+:33] <= wbl_line_of(3'(SLICE), ll(0, 41)) & ~33'h7;
  cfg_sys_limit[0+:33] <= wbl_line_of(3'(SLICE), ll(255, 41)) | 33'h7;
  wait_cycles(2);
  u_mem.set_latency(0, 0, 400);
  for (int i = 0; i < 8; i++) sys_lines[i] = ll(100 + i, 41);
  // a GPU release is answered once earlier requests are ordered
  store(0, plain, sector_be(4'hF));
  marker(0, `WBL_SEM_RELEASE, `WBL_SCOPE_GPU);
  load(0, plain);
  drain();
  // a system release waits for every earlier system write-through of its tenant
  for (int i = 0; i < 4; i++) load(0, sys_lines[i]);
  drain();
  for (int i = 0; i < 8; i++) store(0, sys_lines[i], random_partial_be(random_sect()));
  for (int i = 0; i < 4; i++) store(0, sys_lines[i], sector_be(4'hF));
  marker(0, `WBL_SEM_RELEASE, `WBL_SCOPE_SYS);
  wait_answer(0, `WBL_OP_MARKER, t_done);
  if (t_done < 0) fail("system release marker not answered");
  else for (int i = 0; i < 8; i++) check_memory_line(sys_lines[i]);
  drain();
  // system lines are never dirty, so memory already holds them
  for (int i = 0; i < 8; i++) load(0, sys_lines[i]);
  drain();
  for (int i = 0; i < 8; i++) check_memory_line(sys_lines[i]);
  // a system release of another tenant does not wait for tenant 0's writes
  for (int i = 0; i < 8; i++) store(0, sys_lines[i], sector_be(4'b0001));
  marker(1, `WBL_SEM_RELEASE, `WBL_SCOPE_SYS);
  wait_answer(1, `WBL_OP_MARKER, t_done);
  if (t_done < 0) fail("system release marker of an idle tenant not answered");
  else if (u_mem.write_bursts == 0) fail("no write-through seen");
  drain();
  cfg_sys_base[0+:33] <= 33'h1_FFFF_FFFF;
  cfg_sys_limit[0+:33] <= 33'h0;
endtask

// the system-acquire marker flips the tenant's system epoch, so its system lines miss after it
task automatic t_sys_acquire();
  logic [29:0] sys_line = ll(110, 41);
  longint m;
  cfg_sys_base[0+:33] <= wbl_line_of(3'(SLICE), ll(0, 41)) & ~33'h7;
  cfg_sys_limit[0+:33] <= wbl_line_of(3'(SLICE), ll(255, 41)) | 33'h7;
  wait_cycles(2);
  load(0, sys_line);
  drain();
  marker(0, `WBL_SEM_ACQUIRE, `WBL_SCOPE_SYS);
  drain();
  m = miss_count[0];
  load(0, sys_line);
  drain();
  if (miss_count[0] - m != 1) fail("system line hit after a system acquire");
  cfg_sys_base[0+:33] <= 33'h1_FFFF_FFFF;
  cfg_sys_limit[0+:33] <= 33'h0;
endtask

// system window of a tenant over tag 41 of every set
task automatic open_sys_window(input int tenant);
  cfg_sys_base[33*tenant+:33] <= wbl_line_of(3'(SLICE), ll(0, 41)) & ~33'h7;
  cfg_sys_limit[33*tenant+:33] <= wbl_line_of(3'(SLICE), ll(255, 41)) | 33'h7;
  wait_cycles(2);
endtask

task automatic close_sys_window(input int tenant);
  cfg_sys_base[33*tenant+:33] <= 33'h1_FFFF_FFFF;
  cfg_sys_limit[33*tenant+:33] <= 33'h0;
endtask

// a host write to memory that the slice does not see
task automatic host_write(input logic [29:0] local_line, input logic [1023:0] data);
  model.data[local_line] = data;
  env.host_writes = 1;
endtask

task automatic host_poke(input logic [29:0] local_line, input logic [1023:0] data);
  u_mem.poke({local_line, 7'b0}, data[511:0], '1);
  u_mem.poke({local_line, 7'b0} + 37'd64, data[1023:512], '1);
endtask

// wait until the answers of a tenant's requests of one op reach a count
task automatic wait_done(input int tenant, input logic [2:0] op, input int count,
                         output longint t_done);
  longint start = cycle;
  int seen;
  t_done = -1;
  while (t_done < 0 && cycle - start < 20000) begin
    @(posedge clk);
    seen = 0;
    foreach (env.done_log[i]) begin
      if (env.done_log[i].tenant == tenant && env.done_log[i].op == op) begin
        seen++;
        if (seen == count) t_done = env.done_log[i].t_done;
      end
    end
  end
endtask

// a fill in flight across the flip answers only the loads parked before it, and a load after
// the flip waits for it and reads memory again
task automatic t_pm_dr2_stale_mshr();
  logic [29:0] x = ll(120, 41);
  logic [29:0] plain = ll(121, 40);
  logic [1023:0] host = slice_env::random_line();
  longint t_first;
  longint m;
  open_sys_window(0);
  u_mem.set_latency(0, 0, 400);
  m = miss_count[0];
  load(0, x);
  load(0, x, 4'b0011);
  load(0, plain);
  wait_cycles(30);
  host_write(x, host);
  marker(0, `WBL_SEM_ACQUIRE, `WBL_SCOPE_SYS);
  // a line outside the window keeps its mshr, which still takes targets
  load(0, plain, 4'b1100);
  load(0, x);
  // memory changes after the first fill has been read and before the second read
  wait_done(0, `WBL_OP_LOAD, 1, t_first);
  if (t_first < 0) fail("first load of the line not answered");
  host_poke(x, host);
  drain();
  if (miss_count[0] - m != 5) fail($sformatf("%0d miss events for 5 missing loads", miss_count[0] - m));
  m = miss_count[0];
  // the line read after the flip is installed and hits
  load(0, x);
  drain();
  if (miss_count[0] != m) fail("line read after the flip was not installed");
  close_sys_window(0);
endtask

// a system release marker waits for the write responses of the system write-throughs
// accepted before it, and not for the tenant's other writes
task automatic t_pm_dr3_marker_ack();
  logic [29:0] sys_line = ll(130, 41);
  logic [29:0] around[4];
  longint t_marker;
  longint t_done;
  open_sys_window(0);
  for (int i = 0; i < 4; i++) around[i] = ll(131 + i, 40);
  load(0, sys_line);
  drain();
  u_mem.set_latency(0, 0, 400);
  store(0, sys_line, sector_be(4'b0011));
  wait_cycles(150);
  // partial stores to absent lines are written around and stay outstanding longer
  for (int i = 0; i < 4; i++) store(0, around[i], 128'h0F);
  wait_cycles(20);
  t_marker = cycle;
  marker(0, `WBL_SEM_RELEASE, `WBL_SCOPE_SYS);
  wait_answer(0, `WBL_OP_MARKER, t_done);
  if (t_done < 0) fail("system release marker not answered");
  else begin
    check_memory_line(sys_line);
    if (t_done - t_marker > 350)
      fail($sformatf("system release marker answered %0d cycles after issue, behind later writes",
                     t_done - t_marker));
    if (t_done - t_marker < 150)
      fail($sformatf("system release marker answered %0d cycles after issue, before the write response",
                     t_done - t_marker));
  end
  drain();
  for (int i = 0; i < 4; i++) check_memory_line(around[i]);
  close_sys_window(0);
endtask

// the flag that stops the hit stream is static, because a forked process gets its own copy of
// the task's automatic variables in this simulator
bit hit_stream;
longint walk_picks;

// a second system-acquire marker waits for the walk of the first, whose steps are picks of
// its tenant, so busy tenants keep their share
task automatic t_pm_dr3_walk_wait();
  logic [29:0] x = ll(140, 41);
  logic [1023:0] host = slice_env::random_line();
  longint t_first;
  longint t_second;
  longint picks[4];
  longint walk_steps;
  longint m;
  longint total;
  int markers;
  open_sys_window(0);
  for (int i = 0; i < 8; i++) load(0, ll(140 + i, 41));
  for (int t = 1; t < 4; t++) load(t, ll(150 + t, 30));
  drain();
  // other tenants keep the slice busy with hits until the second marker is answered
  hit_stream = 1;
  fork
    while (hit_stream) for (int t = 1; t < 4; t++) load(t, ll(150 + t, 30), 4'b0001);
  join_none
  wait_cycles(50);

  // steps are counted over the first walk, which starts a few cycles before the first answer
  walk_picks = 0;
  fork
    begin
      while (!u_slice.u_pipeline.u_back.walk_busy[0]) @(posedge clk);
      while (u_slice.u_pipeline.u_back.walk_busy[0]) begin
        if (u_slice.pick_valid && u_slice.pick_ready && u_slice.pick_walk) walk_picks++;
        @(posedge clk);
      end
    end
  join_none
  marker(0, `WBL_SEM_ACQUIRE, `WBL_SCOPE_SYS);
  host_write(x, host);
  host_poke(x, host);
  marker(0, `WBL_SEM_ACQUIRE, `WBL_SCOPE_SYS);
  m = miss_count[0];
  load(0, x);
  wait_done(0, `WBL_OP_MARKER, 1, t_first);
  foreach (picks[t]) picks[t] = 0;
  walk_steps = 0;
  t_second = -1;
  while (t_first >= 0 && t_second < 0 && cycle - t_first < 40000) begin
    @(posedge clk);
    if (u_slice.pick_valid && u_slice.pick_ready) begin
      if (u_slice.pick_tenant < 4) picks[u_slice.pick_tenant]++;
      if (u_slice.pick_walk) begin
        walk_steps++;
        if (u_slice.pick_tenant != 0) fail("walk step picked for another tenant");
      end
    end
    markers = 0;
    foreach (env.done_log[i]) begin
      if (env.done_log[i].tenant == 0 && env.done_log[i].op == `WBL_OP_MARKER) begin
        markers++;
        if (markers == 2) t_second = env.done_log[i].t_done;
      end
    end
  end
  hit_stream = 0;
  walk_steps = walk_picks;
  drain();
  if (t_first < 0 || t_second < 0) fail("system acquire marker not answered");
  else if (t_second - t_first < 256)
    fail($sformatf("second acquire answered %0d cycles after the first, before its walk",
                   t_second - t_first));
  if (walk_steps < 256) fail($sformatf("%0d walk steps in the first walk", walk_steps));
  total = 0;
  foreach (picks[t]) total += picks[t];
  if (total == 0) total = 1;
  $display("FIGURE slice_walk_cycles %0d", t_second - t_first);
  $display("FIGURE slice_walk_pick_share_pct %0d", 100 * picks[0] / total);
  for (int t = 1; t < 4; t++)
    if (picks[t] * 5 < total)
      fail($sformatf("tenant %0d had %0d of %0d picks during the walk", t, picks[t], total));
  if (miss_count[0] - m != 1) fail("system line hit after the second acquire");
  close_sys_window(0);
endtask

// reset in the middle of a walk and of a release marker round, then an access in the first
// ready cycle
task automatic t_reset_mid_walk();
  logic [29:0] a = ll(7, 7777);
  open_sys_window(0);
  open_sys_window(1);
  for (int round = 0; round < 2; round++) begin
    u_mem.set_latency(0, 0, 600);
    for (int i = 0; i < 8; i++) load(0, ll(160 + i, 41));
    for (int i = 0; i < 4; i++) store(1, ll(170 + i, 41), sector_be(4'b0001));
    marker(1, `WBL_SEM_RELEASE, `WBL_SCOPE_SYS);
    marker(0, `WBL_SEM_ACQUIRE, `WBL_SCOPE_SYS);
    marker(0, `WBL_SEM_ACQUIRE, `WBL_SCOPE_SYS);
    random_ops(100, 4, 0);
    wait_cycles(350 + 40 * round);

    // the second acquire's walk may start a few cycles after the first one ends
    for (int k = 0; k < 32 && !u_slice.u_pipeline.u_back.walk_busy[0]; k++) wait_cycles(1);
    if (!u_slice.u_pipeline.u_back.walk_busy[0]) fail("walk already over at reset");
    rst_n <= 0;
    wait_cycles(2);
    clear_state();
    ref_model.reset(cycle);
    wait_cycles(8);
    resync_model();
    issue_early(0, a);
    early_armed = 1;
    rst_n <= 1;
    wait_cycles(2);
    wait_ready();
    wait_cycles(2);
    if (early_armed) fail("request at the first ready cycle was not sent");
    drain();
    u_mem.set_latency(0, 0, 40);
    marker(1, `WBL_SEM_RELEASE, `WBL_SCOPE_SYS);
    marker(0, `WBL_SEM_ACQUIRE, `WBL_SCOPE_SYS);
    for (int i = 0; i < 8; i++) load(0, ll(160 + i, 41));
    drain();
  end
  close_sys_window(0);
  close_sys_window(1);
endtask

function automatic logic [63:0] element_of(input logic [29:0] local_line, input int offset,
                                           input bit wide);
  logic [1023:0] d = model.get_data(local_line);
  return wide ? d[8*offset+:64] : {32'b0, d[8*offset+:32]};
endfunction

function automatic logic [31:0] random_float();
  return {1'($urandom_range(1)), 8'($urandom_range(100, 150)), 23'($urandom())};
endfunction

task automatic t_atomics();
  logic [29:0] hit_line = ll(250, 17);
  u_mem.set_latency(150, 400, 0);
  load(0, hit_line);
  drain();
  for (int round = 0; round < 3; round++) begin
    for (int op = 0; op <= 10; op++) begin
      for (int wide = 0; wide < 2; wide++) begin
        logic [29:0] cold = ll(251 + round, 100 + 2 * op + wide);
        int offset = (wide ? 8 : 4) * $urandom_range(wide ? 15 : 31);
        logic [63:0] operand = {$urandom(), $urandom()};
        logic [63:0] compare;
        if (op == 10 && wide) continue;
        if (op == 10) operand = {32'b0, random_float()};
        if (op == 10) begin
          logic [1023:0] d = '0;
          d[8*offset+:32] = random_float();
          issue(0, `WBL_OP_STORE, hit_line, 4'(1 << (offset / 32)), 128'(32'hF) << offset, d);
        end
        compare = $urandom_range(1) ? element_of(hit_line, offset, wide) : operand ^ 64'h1;
        atomic(0, hit_line, offset, 4'(op), wide[0], operand, compare);
        compare = $urandom_range(1) ? element_of(cold, offset, wide) : operand;
        atomic(0, cold, offset, 4'(op), wide[0], operand, compare);
        if (round == 2) drain();
      end
    end
    load(0, hit_line);
    drain();
  end
  // tag-checked: a mismatch makes no update in either mode
  for (int mode = 1; mode <= 2; mode++) begin
    logic [29:0] a = ll(254, 20 + mode);
    set_mode(0, 2'(mode));
    atomic(0, a, 36, `WBL_AMO_CAS, 0, 64'h1234, element_of(a, 36, 0), tag_of(a, 1) ^ 4'h5);
    atomic(0, a, 40, `WBL_AMO_ADD, 1, 64'h5, 0, tag_of(a, 1) ^ 4'h1);
    load(0, a);
    drain();
    atomic(0, a, 36, `WBL_AMO_CAS, 0, 64'h1234, element_of(a, 36, 0), tag_of(a, 1) ^ 4'h5);
    atomic(0, a, 36, `WBL_AMO_CAS, 0, 64'h5678, element_of(a, 36, 0), tag_of(a, 1));
    atomic(0, a, 104, `WBL_AMO_XOR, 1, 64'hFF, 0, tag_of(a, 3));
    load(0, a);
    drain();
  end
  set_mode(0, MODE_OFF);
endtask

// loads and atomics parked on one mshr are answered in park order, each atomic on the value left
// by the one before it
task automatic t_pm_atomic_park_order();
  logic [29:0] x = ll(120, 33);
  logic [29:0] y = ll(121, 33);
  u_mem.set_latency(0, 0, 300);
  watch_line  = x;
  watch_reads = 0;
  load(0, x, 4'b0010);
  atomic(0, x, 40, `WBL_AMO_ADD, 1, 64'h1_0000_0001);
  load(0, x, 4'b0010);
  atomic(0, x, 40, `WBL_AMO_XOR, 1, 64'hF0F0);
  drain();
  if (watch_reads != 1) fail($sformatf("%0d line reads for one mshr", watch_reads));
  load(0, x, 4'b0011);
  drain();
  // loads from one channel, an atomic from a second and loads from a third, all while pending
  watch_line  = y;
  watch_reads = 0;
  load(1, y);
  load(1, y, 4'b0001);
  wait_cycles(30);
  atomic(2, y, 8, `WBL_AMO_ADD, 0, 64'h77);
  wait_cycles(30);
  load(3, y, 4'b0001);
  load(3, y);
  drain();
  if (watch_reads != 1) fail($sformatf("%0d line reads for one mshr", watch_reads));
  watch_line = '1;
endtask

// every operation at both widths on a miss, first alone, then parked behind a load and ahead of
// another atomic on the same element
task automatic t_atomic_miss_ops();
  u_mem.set_latency(150, 400, 0);
  for (int round = 0; round < 2; round++) begin
    for (int op = 0; op <= 10; op++) begin
      for (int wide = 0; wide < 2; wide++) begin
        logic [29:0] a = ll(140 + op, 200 + 4 * round + 2 * wide);
        logic [29:0] b = ll(140 + op, 201 + 4 * round + 2 * wide);
        int offset = (wide ? 8 : 4) * $urandom_range(wide ? 15 : 31);
        logic [63:0] operand = {$urandom(), $urandom()};
        logic [63:0] compare;
        if (op == 10 && wide) continue;
        if (op == 10) operand = {32'b0, random_float()};
        compare = $urandom_range(1) ? element_of(a, offset, wide) : operand;
        atomic(0, a, offset, 4'(op), wide[0], operand, compare);
        load(1, b, 4'(1 << (offset / 32)));
        compare = $urandom_range(1) ? element_of(b, offset, wide) : operand;
        atomic(1, b, offset, 4'(op), wide[0], operand, compare);
        if (op == 10) operand = {32'b0, random_float()};
        compare = $urandom_range(1) ? element_of(b, offset, wide) : operand;
        atomic(1, b, offset, 4'(op), wide[0], operand ^ 64'h3, compare);
        load(1, b);
      end
    end
    drain();
  end
endtask

// a parked atomic whose fill fails is answered BUS_ERROR once and makes no update
task automatic t_dr4_atomic_read_error();
  logic [29:0] a = ll(160, 40);
  logic [29:0] b = {22'h3_0000, 8'd161};
  u_mem.set_latency(0, 0, 200);
  set_read_error({a, 7'b0}, {a, 7'b0} + 37'd127, 0);
  model.force_status = `WBL_ST_BUS_ERROR;
  atomic(0, a, 16, `WBL_AMO_ADD, 0, 64'h5);
  drain();
  load(0, a, 4'b0001);
  atomic(0, a, 20, `WBL_AMO_XCHG, 0, 64'h6);
  load(0, a, 4'b0001);
  drain();
  model.force_status = -1;
  set_read_error('1, '0, 0);
  load(0, a);
  drain();
  // an error on the tag line fails the parked atomic the same way
  set_read_error(wbl_tag_line_addr(TAG_BASE, b), wbl_tag_line_addr(TAG_BASE, b) + 37'd63, 0);
  model.force_status = `WBL_ST_BUS_ERROR;
  atomic(0, b, 64, `WBL_AMO_OR, 1, 64'hFF00);
  drain();
  model.force_status = -1;
  set_read_error('1, '0, 0);
  load(0, b);
  drain();
endtask

// without a way the atomic is performed on the fill data and written around, also when the tenant's
// write-back space is full of its own write-arounds
task automatic t_dr4_atomic_no_way();
  logic [29:0] a = ll(170, 50);
  u_mem.set_latency(0, 0, 250);
  set_way_mask(1, 16'h0000);
  wait_cycles(2);
  for (int op = 0; op <= 10; op++) begin
    logic [29:0] c = ll(171 + op, 50);
    if (op == 10) begin
      logic [1023:0] d = '0;
      d[8*12+:32] = random_float();
      issue(0, `WBL_OP_STORE, c, 4'b0001, 128'(32'hF) << 12, d);
    end
    drain();
    atomic(1, c, 12, 4'(op), 0, op == 10 ? {32'b0, random_float()} : {$urandom(), $urandom()},
           element_of(c, 12, 0));
  end
  drain();
  for (int op = 0; op <= 10; op++) check_memory_line(ll(171 + op, 50));
  // loads parked ahead of the atomic see the fill, later requests wait and read memory again
  load(1, a, 4'b0100);
  atomic(1, a, 72, `WBL_AMO_ADD, 1, 64'h1234_5678_9ABC);
  load(1, a, 4'b0100);
  atomic(1, a, 72, `WBL_AMO_ADD, 1, 64'h1);
  drain();
  check_memory_line(a);
  // write-back space taken by write-arounds, then an atomic miss
  for (int i = 0; i < 24; i++) store(1, ll(190, 60 + i), random_partial_be(4'b0011));
  atomic(1, ll(191, 60), 0, `WBL_AMO_UMAX, 1, 64'hFFFF_0000_0000_0000);
  drain();
  check_memory_line(ll(191, 60));
  set_way_mask(1, 16'hFFFF);
endtask

// every way of the set is owned by a tenant whose mask holds it, so the atomic takes no way
task automatic t_dr4_atomic_all_owned();
  int set = 180;
  logic [29:0] a = ll(set, 70);
  set_way_mask(0, 16'hFFFF);
  set_way_mask(1, 16'hFFFF);
  wait_cycles(2);
  for (int i = 0; i < 16; i++) load(0, ll(set, 80 + i));
  drain();
  u_mem.set_latency(0, 0, 200);
  for (int k = 0; k < 3; k++) begin
    atomic(1, a, 8 * k, `WBL_AMO_ADD, 1, 64'(k + 1));
    load(1, a, 4'b0001);
  end
  drain();
  check_memory_line(a);
  for (int i = 0; i < 16; i++) load(0, ll(set, 80 + i), 4'b0001);
  drain();
  load(1, a);
  drain();
endtask

// atomics on system lines are performed in the slice and written through, hit, miss or no way
task automatic t_atomic_sys_lines();
  logic [29:0] sys_lines[6];
  longint t_done;
  cfg_sys_base[0+:33] <= wbl_line_of(3'(SLICE), ll(0, 43)) & ~33'h7;
  cfg_sys_limit[0+:33] <= wbl_line_of(3'(SLICE), ll(255, 43)) | 33'h7;
  wait_cycles(2);
  u_mem.set_latency(0, 0, 200);
  for (int i = 0; i < 6; i++) sys_lines[i] = ll(100 + i, 43);
  load(0, sys_lines[0]);
  load(0, sys_lines[1]);
  drain();
  atomic(0, sys_lines[0], 4, `WBL_AMO_ADD, 0, 64'h11);
  load(0, sys_lines[0], 4'b0001);
  store(0, sys_lines[0], 128'hF0);
  atomic(0, sys_lines[0], 4, `WBL_AMO_SMAX, 0, 64'h7FFF_0000);
  atomic(0, sys_lines[1], 96, `WBL_AMO_CAS, 1, 64'h1, 64'h2);
  atomic(0, sys_lines[2], 32, `WBL_AMO_XCHG, 1, 64'hDEAD_BEEF_0000_0001);
  load(0, sys_lines[2], 4'b0010);
  atomic(0, sys_lines[2], 40, `WBL_AMO_AND, 0, 64'h0F0F_0F0F);
  set_way_mask(0, 16'h0000);
  wait_cycles(2);
  atomic(0, sys_lines[3], 100, `WBL_AMO_OR, 0, 64'h8000_0001);
  atomic(0, sys_lines[4], 0, `WBL_AMO_FADD, 0, {32'b0, random_float()});
  marker(0, `WBL_SEM_RELEASE, `WBL_SCOPE_SYS);
  wait_answer(0, `WBL_OP_MARKER, t_done);
  if (t_done < 0) fail("system release marker not answered");
  else for (int i = 0; i < 5; i++) check_memory_line(sys_lines[i]);
  drain();
  set_way_mask(0, 16'hFFFF);
  wait_cycles(2);
  for (int i = 0; i < 5; i++) load(0, sys_lines[i]);
  drain();
  cfg_sys_base[0+:33] <= 33'h1_FFFF_FFFF;
  cfg_sys_limit[0+:33] <= 33'h0;
endtask

// a compare-swap whose tag check fails in async mode changes nothing, checked at commit against
// the line or tag cache, and at the answer against the fill's tags when the tags were not known
task automatic t_atomic_cas_tag_async();
  logic [29:0] a = ll(200, 90);
  logic [29:0] b = {22'h2_0000, 8'd201};
  set_mode(0, MODE_ASYNC);
  u_mem.set_latency(0, 0, 200);
  load(0, a);
  drain();
  atomic(0, a, 4, `WBL_AMO_CAS, 0, 64'h1234, element_of(a, 4, 0), tag_of(a, 0) ^ 4'h3);
  load(0, a, 4'b0001);
  drain();
  atomic(0, b, 40, `WBL_AMO_CAS, 1, 64'h5678, element_of(b, 40, 1), tag_of(b, 1) ^ 4'h9);
  load(0, b, 4'b0010);
  atomic(0, b, 40, `WBL_AMO_CAS, 1, 64'h9ABC, element_of(b, 40, 1), tag_of(b, 1));
  load(0, b, 4'b0010);
  drain();
  set_mode(0, MODE_OFF);
  atomic(0, b, 40, `WBL_AMO_CAS, 1, 64'h1, element_of(b, 40, 1), tag_of(b, 1) ^ 4'h9);
  drain();
endtask

// two channels hammer one element, first parked on its mshr, then as hits: every add is applied
// once, and the old values form one chain
task automatic t_atomic_exclusion();
  logic [29:0] a = ll(210, 95);
  logic [63:0] start;
  logic [63:0] olds[$];
  int n = 0;
  u_mem.set_latency(0, 0, 200);
  start = element_of(a, 24, 1);
  env.amo_unordered = 1;
  for (int i = 0; i < 40; i++) begin
    atomic(i % 2, a, 24, `WBL_AMO_ADD, 1, 64'h1);
    n++;
    if (i == 3) wait_cycles(400);
  end
  drain();
  olds = env.amo_olds;
  olds.sort();
  foreach (olds[i])
    if (olds[i] != start + 64'(i))
      fail($sformatf("old value %0d of %0d is %h, expected %h", i, n, olds[i], start + 64'(i)));
  if (olds.size() != n) fail($sformatf("%0d old values for %0d atomics", olds.size(), n));
  env.amo_unordered = 0;
  load(0, a);
  drain();
endtask

// measurements

task automatic t_perf_hit_latency();
  int lat;
  load(0, ll(3, 3));
  drain();
  wait_cycles(50);
  load(0, ll(3, 3));
  drain();
  lat = env.done_log[$].latency;
  $display("FIGURE slice_hit_latency %0d", lat);
  load(0, ll(3, 3), 4'b0001);
  drain();
  $display("slice hit latency, one sector: %0d", env.done_log[$].latency);
endtask

task automatic t_perf_hit_tput();
  longint first = -1;
  longint last = 0;
  int base;
  int flits;
  int tenants = 8;
  real rate;
  void'($value$plusargs("tenants=%d", tenants));
  for (int t = 0; t < tenants; t++) for (int i = 0; i < 8; i++) load(t, ll(8 * t + i, 60));
  drain();
  base  = env.done_log.size();
  flits = env.rsp_flits;
  for (int n = 0; n < 1600 / tenants; n++)
    for (int t = 0; t < tenants; t++) load(t, ll(8 * t + (n % 8), 60));
  drain();
  // from the first to the last completion of the stream
  for (int i = base; i < env.done_log.size(); i++) begin
    if (first < 0 || env.done_log[i].t_done < first) first = env.done_log[i].t_done;
    if (env.done_log[i].t_done > last) last = env.done_log[i].t_done;
  end
  rate = real'(env.rsp_flits - flits - 2) / real'(last - first);
  $display("FIGURE slice_hit_flits_per_cycle %0.3f", rate);
  if (rate < 0.85) fail($sformatf("hit throughput %0.3f flits per cycle, below 0.85", rate));
endtask

// tenant 0 fills the egress toward two SMs that take no flits while tenant 1, with the
// largest weight share, streams hits beside it
task automatic t_egress_share();
  longint first = -1;
  longint last = 0;
  int base;
  int flits;
  int held;
  int sum;
  real rate;
  real share;
  cfg_weight <= {{6{8'd1}}, 8'd16, 8'd16};
  for (int i = 0; i < 8; i++) begin
    load(0, ll(200 + i, 5));
    load(1, ll(210 + i, 5));
  end
  drain();

  grant_block = 16'h0003;
  for (int i = 0; i < 16; i++) load(0, ll(200 + (i % 8), 5));
  wait_cycles(400);
  held = int'(u_slice.u_egress.used_reg[0]);
  $display("FIGURE slice_egress_aggressor_flits %0d", held);

  base  = env.done_log.size();
  flits = env.rsp_flits;
  for (int n = 0; n < 400; n++) load(1, ll(210 + (n % 8), 5));
  while (env.done_log.size() - base < 400) @(posedge clk);
  for (int i = base; i < env.done_log.size(); i++) begin
    if (first < 0 || env.done_log[i].t_done < first) first = env.done_log[i].t_done;
    if (env.done_log[i].t_done > last) last = env.done_log[i].t_done;
  end
  rate = real'(env.rsp_flits - flits - 2) / real'(last - first);
  sum  = 0;
  for (int t = 0; t < NT; t++) sum += int'(cfg_weight[t*`WBL_WEIGHT_W+:`WBL_WEIGHT_W]);
  share = real'(cfg_weight[1*`WBL_WEIGHT_W+:`WBL_WEIGHT_W]) / real'(sum);
  $display("FIGURE slice_egress_victim_flits_per_cycle %0.3f (weight share %0.3f)", rate, share);
  grant_block = '0;
  drain();
  cfg_weight <= {8{8'd16}};
  if (rate < share)
    fail($sformatf("tenant 1 receives %0.3f flits per cycle beside a full egress, below its weight share %0.3f",
                   rate, share));
endtask

task automatic t_perf_miss_bw();
  longint first = -1;
  longint last = 0;
  int n = 1500;
  int base;
  real gbps;
  void'($value$plusargs("lines=%d", n));
  u_mem.set_latency(0, 0, 173);
  set_quota(0, 68);
  base = env.done_log.size();
  for (int i = 0; i < n; i++) load(0, 30'h0010_0000 + 30'(i));
  drain();
  for (int i = base; i < env.done_log.size(); i++) begin
    if (first < 0 || env.done_log[i].t_done < first) first = env.done_log[i].t_done;
    if (env.done_log[i].t_done > last) last = env.done_log[i].t_done;
  end
  gbps = real'(n - 1) * 128.0 / real'(last - first) * CLOCK_MHZ / 1000.0;
  $display("FIGURE slice_miss_bw_gbps %0.2f", gbps);
  if (gbps < 25.6) fail($sformatf("miss bandwidth %0.2f GB/s, below 25.6", gbps));
endtask

// answer time of the last answered request of a tenant and op to one line
function automatic longint answered_at(input int tenant, input logic [2:0] op,
                                       input logic [29:0] local_line);
  longint t_done = -1;
  foreach (env.done_log[i]) begin
    if (env.done_log[i].tenant == tenant && env.done_log[i].op == op &&
        env.done_log[i].local_line == local_line)
      t_done = env.done_log[i].t_done;
  end
  return t_done;
endfunction

// A tenant flush meets a miss of that tenant still pending in its MSHR. The walk retries the set
// until the fill is in, and the command ends after the load is answered. Every dirty line of the
// tenant is then in memory and misses, and another tenant's dirty lines stay in the slice.
task automatic t_flush_tenant_pending();
  logic [29:0] dirty[8];
  logic [29:0] kept[4];
  logic [29:0] x = ll(3, 50);
  longint t_start;
  longint t_load;
  longint t_done;
  longint misses;
  longint hits;
  for (int i = 0; i < 8; i++) dirty[i] = ll(20 + i, 51);
  for (int i = 0; i < 4; i++) kept[i] = ll(20 + i, 52);

  // dirty lines of the selected tenant and of another
  for (int i = 0; i < 8; i++) store(2, dirty[i], sector_be(4'hF));
  for (int i = 0; i < 4; i++) store(3, kept[i], sector_be(4'hF));
  store(2, dirty[0], random_partial_be(4'b0110));
  drain();

  // the fill of x comes 3,000 cycles late
  u_mem.set_slow_range({x, 7'b0}, {x, 7'h7f}, 3000);
  load(2, x);
  wait_cycles(40);
  t_start = cycle;
  maint_run(`WBL_MAINT_OP_FLUSH, `WBL_MAINT_SEL_TENANT, 2, '0, '0, t_done);
  t_load = answered_at(2, `WBL_OP_LOAD, x);
  if (t_done < 0) fail("tenant flush not done");
  else if (t_load < 0 || t_load > t_done)
    fail($sformatf("flush done at cycle %0d, load of the pending line answered at %0d", t_done,
                   t_load));
  else if (t_done - t_start < 3000)
    fail($sformatf("flush done %0d cycles after its start, before the slow fill", t_done - t_start));
  u_mem.set_slow_range('1, '0, 0);
  drain();
  for (int i = 0; i < 8; i++) check_memory_line(dirty[i]);
  for (int i = 0; i < 4; i++) begin
    logic [1023:0] mem;
    mem[511:0] = u_mem.peek({kept[i], 7'b0});
    mem[1023:512] = u_mem.peek({kept[i], 7'b0} + 37'd64);
    if (mem == model.get_data(kept[i]))
      fail($sformatf("line %h of another tenant written back by the flush", kept[i]));
  end

  // flushed lines are invalid, the other tenant's still hit
  misses = miss_count[2];
  hits = hit_count[3];
  load(2, x);
  for (int i = 0; i < 8; i++) load(2, dirty[i]);
  for (int i = 0; i < 4; i++) load(3, kept[i]);
  drain();
  if (miss_count[2] - misses != 9)
    fail($sformatf("%0d of 9 loads of flushed lines missed", miss_count[2] - misses));
  if (hit_count[3] - hits != 4)
    fail($sformatf("%0d of 4 loads of the other tenant's lines hit", hit_count[3] - hits));
endtask

// A GPU release marker is answered once the requests before it are ordered, while the
// write-arounds before it still wait for their write responses. Loads of those lines then return
// the stored bytes.
task automatic t_gpu_release_writes();
  logic [29:0] around[4];
  longint t_marker;
  longint t_done;
  bit writes_open;
  for (int i = 0; i < 4; i++) around[i] = ll(150 + i, 40);
  u_mem.set_write_delay(1500);
  for (int i = 0; i < 4; i++) store(1, around[i], 128'h0F);
  wait_cycles(20);
  t_marker = cycle;
  marker(1, `WBL_SEM_RELEASE, `WBL_SCOPE_GPU);
  wait_answer(1, `WBL_OP_MARKER, t_done);
  writes_open = !u_mem.idle();
  if (t_done < 0) fail("GPU release marker not answered");
  else if (t_done - t_marker > 300)
    fail($sformatf("GPU release marker answered %0d cycles after issue", t_done - t_marker));
  if (!writes_open) fail("no write outstanding when the GPU release was answered");
  u_mem.set_write_delay(0);
  for (int i = 0; i < 4; i++) load(1, around[i]);
  drain();
  for (int i = 0; i < 4; i++) check_memory_line(around[i]);
endtask

// every load commits exactly once, as a hit or a miss of its tenant
// Requests of one set meet between tag read and commit. Tenants 0 and 1 have way 0 only: a miss
// of tenant 0 evicts clean line y while tenant 1 stores to y, and two one-sector misses of tenant 0
// both want way 0.
task automatic t_tr2_same_set_commits();
  logic [29:0] lines[$];
  set_way_mask(0, 16'h0001);
  set_way_mask(1, 16'h0001);
  for (int r = 0; r < 48; r++) begin
    int set = 96 + r % 24;
    logic [29:0] y = ll(set, 40 + r);
    logic [29:0] x = ll(set, 100 + r);
    logic [29:0] z = ll(set, 160 + r);
    logic [29:0] w = ll(set, 220 + r);
    load(0, y);
    drain();
    if (r % 2 == 0) begin
      load(0, x, 4'b0001);
      store(1, y, sector_be(4'b0001));
    end else begin
      store(1, y, sector_be(4'b0001));
      load(0, x, 4'b0001);
    end
    drain();
    load(0, z, 4'b0001);
    if (r % 3 == 0) wait_cycles(1);
    load(0, w, 4'b0010);
    drain();
    lines.push_back(y);
    lines.push_back(x);
    lines.push_back(z);
    lines.push_back(w);
  end
  set_way_mask(0, 16'hFFFF);
  set_way_mask(1, 16'hFFFF);
  foreach (lines[i]) load(0, lines[i]);
  drain();
  for (int set = 96; set < 120; set++) sweep_set(0, set, 400, 20);
  drain();
  foreach (lines[i]) check_memory_line(lines[i]);
endtask

// Tenant 1 streams misses over the tag lines of one tag-cache set, so its misses keep waiting for
// tag-line room and allocate in their own slots, while tenant 0 sends tag stores to lines whose
// tag lines sit in the same set. Every tag store must reach the line and memory.
task automatic t_tr3_tag_store_vs_allocation();
  logic [29:0] base = ll(20, 77);
  logic [29:0] stored[$];
  for (int k = 0; k < 6; k++) load(0, same_tag_set(base, k));
  drain();
  for (int n = 0; n < 240; n++) begin
    logic [29:0] t = same_tag_set(base, n % 6);
    load(1, same_tag_set(base, 6 + n), 4'b0001);
    if (n % 2 == 0) begin
      tag_store(0, t, 4'(1 << (n % 4)), 4'(n % 16));
      stored.push_back(t);
    end
    if (n % 7 == 0) wait_cycles(n % 3);
  end
  drain();
  set_mode(0, MODE_SYNC);
  foreach (stored[i]) load(0, stored[i], 4'hF, `WBL_SEM_ACQUIRE, tag_of(stored[i], 0));
  drain();
  set_mode(0, MODE_OFF);
  for (int k = 300; k < 340; k++) load(1, same_tag_set(base, k), 4'b0001);
  drain();
  foreach (stored[i]) check_memory_tags(stored[i]);
endtask

// Tenant 1 streams tag stores to eight lines whose tag lines are present. The stores fill the
// tag cache's op queue, so many of their lookups are refused and they wait on tag-only MSHRs that
// later find their tag lines present. Every store must be answered without a tag-line fetch to
// wake its channel.
task automatic t_tag_store_stream();
  logic [29:0] lines[8];
  for (int k = 0; k < 8; k++) lines[k] = ll(90, 300 + 8 * k);
  foreach (lines[k]) begin
    load(1, lines[k]);
    tag_store(1, lines[k], 4'hF, 4'h1);
  end
  drain();
  for (int n = 0; n < 400; n++) tag_store(1, lines[(n + n / 8) % 8], 4'(1 << (n % 4)), 4'(n % 16));
  drain(20000);
  set_mode(1, MODE_SYNC);
  foreach (lines[k]) begin
    for (int s = 0; s < 4; s++) load(1, lines[k], 4'(1 << s), `WBL_SEM_ACQUIRE, tag_of(lines[k], s));
  end
  drain();
  set_mode(1, MODE_OFF);
endtask

// The loads parked on the miss of x are answered from its way after the install. Grants are
// withheld, so they wait there while tenant 3, whose only way is the one x took, stores a whole
// line y of the same set. The answers must still return x.
task automatic t_answer_after_install();
  logic [29:0] x = ll(210, 20);
  logic [29:0] y = ll(210, 21);
  set_way_mask(2, 16'h0001);
  set_way_mask(3, 16'h0001);
  for (int i = 0; i < 40; i++) load(2, ll(211 + i % 40, 20));
  // a line in the tag line of y, so the store finds its tags present
  load(3, ll(200, 21));
  drain();
  grant_hold = 1;
  for (int i = 0; i < 4; i++) load(2, x);
  for (int i = 0; i < 40; i++) load(2, ll(211 + i % 40, 20));
  wait_cycles(1500);
  set_way_mask(2, 16'h0002);
  store(3, y, sector_be(4'hF));
  wait_cycles(200);
  grant_hold = 0;
  drain();
  set_way_mask(2, 16'hFFFF);
  set_way_mask(3, 16'hFFFF);
  load(2, x);
  load(3, y);
  drain();
endtask

// write responses drawn from 150 to 400 cycles while reads take 20 to 60
bit write_jitter = 0;
always @(posedge clk) if (write_jitter) u_mem.set_write_delay($urandom_range(130, 340));

// Tag stores to more tag lines than the tag cache holds, each to a new tag line of the tenant,
// so that dirty tag lines leave through the tenant's victim slot while its tag-only MSHRs wait
// for their allocations. Every store must be answered.
task automatic tag_line_stream(input int tenants, input int count, input bit acquire);
  u_mem.set_latency(20, 60, 0);
  write_jitter = 1;
  for (int k = 0; k < count; k++) begin
    for (int t = 0; t < tenants; t++) begin
      logic [29:0] a = 30'((t + 1) * 30'h100_0000 + 32 * k + $urandom_range(31));
      tag_store(t, a, 4'hF, 4'(k + t));
      if (acquire && (k % 3 == 2)) load(t, a, 4'hF, `WBL_SEM_ACQUIRE);
    end
  end
  drain(30000);
  write_jitter = 0;
  u_mem.set_write_delay(0);
  u_mem.set_latency(150, 400, 0);
endtask

task automatic t_tag_victim_wait();
  tag_line_stream(1, 200, 0);
endtask

task automatic t_tag_victim_wait_acquire();
  tag_line_stream(3, 72, 1);
endtask

task automatic check_event_counts();
  longint loads[NT];
  foreach (loads[t]) loads[t] = 0;
  foreach (env.done_log[i]) if (env.done_log[i].op == `WBL_OP_LOAD) loads[env.done_log[i].tenant]++;
  for (int t = 0; t < NT; t++)
    if (hit_count[t] + miss_count[t] != loads[t])
      fail($sformatf("tenant %0d: %0d hit and %0d miss events for %0d loads", t, hit_count[t],
                     miss_count[t], loads[t]));
endtask

task automatic run_test(input string name);
  case (name)
    "smoke": t_smoke();
    "hit_miss": t_hit_miss();
    "same_line": t_same_line();
    "evict_wb": t_evict_wb();
    "write_around": t_write_around();
    "victim": t_victim();
    "no_alloc": t_no_alloc();
    "squash_mshr": t_squash_mshr();
    "squash_egress": t_squash_egress();
    "squash_wbb": t_squash_wbb();
    "tag_sync": t_tag_sync();
    "tag_order": t_tag_order();
    "tag_async": t_tag_async();
    "acquire": t_acquire();
    "tagcache_miss": t_tagcache_miss();
    "dirty_tag_evict": t_dirty_tag_evict();
    "errors": t_errors();
    "tonly_tag_error": t_tonly_tag_error();
    "probe": t_probe();
    "probe_parked_writes": t_probe_parked_writes();
    "mshr_reserved": t_mshr_reserved();
    "mask_shrink": t_mask_shrink();
    "atomics": t_atomics();
    "pm_atomic_park_order": t_pm_atomic_park_order();
    "atomic_miss_ops": t_atomic_miss_ops();
    "dr4_atomic_read_error": t_dr4_atomic_read_error();
    "dr4_atomic_no_way": t_dr4_atomic_no_way();
    "dr4_atomic_all_owned": t_dr4_atomic_all_owned();
    "atomic_sys_lines": t_atomic_sys_lines();
    "atomic_cas_tag_async": t_atomic_cas_tag_async();
    "atomic_exclusion": t_atomic_exclusion();
    "markers": t_markers();
    "sys_acquire": t_sys_acquire();
    "pm_dr2_stale_mshr": t_pm_dr2_stale_mshr();
    "pm_dr3_marker_ack": t_pm_dr3_marker_ack();
    "pm_dr3_walk_wait": t_pm_dr3_walk_wait();
    "reset_mid_walk": t_reset_mid_walk();
    "reset_mid": t_reset_mid();
    "model_reset_check": t_model_reset_check();
    "random": t_random();
    "perf_hit_latency": t_perf_hit_latency();
    "perf_hit_tput": t_perf_hit_tput();
    "perf_miss_bw": t_perf_miss_bw();
    "egress_share": t_egress_share();
    "flush_tenant_pending": t_flush_tenant_pending();
    "gpu_release_writes": t_gpu_release_writes();
    "tr2_same_set_commits": t_tr2_same_set_commits();
    "tr3_tag_store_vs_allocation": t_tr3_tag_store_vs_allocation();
    "tag_store_stream": t_tag_store_stream();
    "answer_after_install": t_answer_after_install();
    "tag_victim_wait": t_tag_victim_wait();
    "tag_victim_wait_acquire": t_tag_victim_wait_acquire();
    default: $fatal(1, "TEST FAILED: unknown test %s", name);
  endcase
  if (name != "reset_mid" && name != "reset_mid_walk") check_event_counts();
endtask
