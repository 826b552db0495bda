// testbench state, drivers and monitors, included in tb_l2mem

int     errors = 0;
longint cycle = 0;
int     watchdog_limit = 400000;

always @(posedge clk) begin
  cycle <= cycle + 1;
  if (cycle > watchdog_limit) begin
    $display("watchdog: %0d cycles", cycle);
    $fatal(1, "TEST FAILED (watchdog)");
  end
end

task automatic fail(string msg);
  errors++;
  $display("%0t ERROR: %s", $time, msg);
  if (errors > 20) $fatal(1, "TEST FAILED (too many errors)");
endtask

// reference memory, updated when a write is pushed
logic [511:0] ref_mem[logic [30:0]];

function automatic logic [511:0] ref_peek(logic [30:0] beat);
  if (ref_mem.exists(beat)) return ref_mem[beat];
  return u_mem.init_beat({beat, 6'b0});
endfunction

function automatic bit in_write_error(logic [36:0] addr);
  return (addr >= u_mem.write_error_lo) && (addr <= u_mem.write_error_hi);
endfunction

function automatic bit in_read_error(logic [36:0] addr);
  return (addr >= u_mem.read_error_lo) && (addr <= u_mem.read_error_hi);
endfunction

function automatic void set_fixed_latency(int cycles);
  u_mem.set_latency(u_mem.latency_min, u_mem.latency_max, cycles);
endfunction

function automatic void set_ready_pct(int pct);
  u_mem.set_stall(100 - pct);
endfunction

// write addresses in acceptance order
logic [36:0] aw_log_addr[$];
logic [ 7:0] aw_log_id  [$];

always @(posedge clk) begin
  if (rst_n && awvalid && awready) begin
    aw_log_addr.push_back(awaddr);
    aw_log_id.push_back(awid);
  end
end

function automatic logic [36:0] line_addr(logic [29:0] local_line);
  return {local_line, 7'b0};
endfunction

// ---------------------------------------------------------------- read state

typedef struct {
  logic [6:0]  id;
  logic [29:0] local_line;
  logic [1:0]  halves;
  logic [2:0]  tenant;
} rd_t;

rd_t             rd_q                  [  $];
bit              exp_active            [128];
logic   [  29:0] exp_local             [128];
logic   [   1:0] exp_halves            [128];
logic   [   1:0] exp_got               [128];
logic   [1023:0] exp_data              [128];
bit              exp_error             [128];
longint          exp_issue             [128];
int              reads_issued = 0;
int              reads_done = 0;
int              fill_beats = 0;
longint          fill_bytes = 0;
int              fill_ready_pct = 100;
bit              fill_block            [128];
bit              fill_any_block = 1'b0;
longint          read_latency_sum = 0;

// ---------------------------------------------------------------- write driver

typedef struct {
  logic [2:0]    tenant;
  logic [29:0]   local_line;
  logic [1023:0] data;
  logic [127:0]  strb;
  bit            sys;
  longint        due;
} wr_t;

wr_t           wr_q              [      $];
wr_t           push_q            [      $];
int            push_delay = 2;
int            reserves_done     [TENANTS];
int            pushes_done = 0;
longint        sys_pushed        [TENANTS];
logic   [36:0] sys_order         [TENANTS] [$];
int            error_reports = 0;
logic   [36:0] error_addrs       [      $];
bit            reserve_hold      [TENANTS];

task automatic write_line(input logic [2:0] tenant, input logic [29:0] local_line,
                          input logic [1023:0] data, input logic [127:0] strb, input bit sys);
  wr_t w;
  w.tenant     = tenant;
  w.local_line = local_line;
  w.data       = data;
  w.strb       = strb;
  w.sys        = sys;
  w.due        = 0;
  wr_q.push_back(w);
endtask

function automatic logic [1023:0] random_line();
  logic [1023:0] value;
  for (int k = 0; k < 32; k++) value[k*32+:32] = $urandom;
  return value;
endfunction

// the pipeline never writes a line while a read of it is outstanding
function automatic bit line_has_read(logic [29:0] local_line);
  for (int k = 0; k < 128; k++) begin
    if (exp_active[k] && exp_local[k] == local_line) return 1'b1;
  end
  foreach (rd_q[k]) begin
    if (rd_q[k].local_line == local_line) return 1'b1;
  end
  return 1'b0;
endfunction

// reserve in the cycle in which space_ok allows it, push push_delay cycles later
always @(negedge clk) begin
  s_wbb_reserve_valid = 1'b0;
  if (rst_n) begin
    for (int k = 0; k < wr_q.size(); k++) begin
      if (m_wbb_space_ok[wr_q[k].tenant] && !reserve_hold[wr_q[k].tenant] && !line_has_read(
              wr_q[k].local_line
          )) begin
        wr_t w;
        w = wr_q[k];
        w.due = cycle + push_delay;
        s_wbb_reserve_valid = 1'b1;
        s_wbb_reserve_tenant = w.tenant;
        reserves_done[w.tenant]++;
        push_q.push_back(w);
        wr_q.delete(k);
        break;
      end
    end
  end
end

always @(posedge clk) begin
  if (!rst_n) begin
    s_wbb_push_valid <= 1'b0;
  end else begin
    s_wbb_push_valid <= 1'b0;
    if (push_q.size() > 0 && push_q[0].due <= cycle) begin
      wr_t w;
      w = push_q.pop_front();
      s_wbb_push_valid  <= 1'b1;
      s_wbb_push_tenant <= w.tenant;
      s_wbb_push_local  <= w.local_line;
      s_wbb_push_data   <= w.data;
      s_wbb_push_strb   <= w.strb;
      s_wbb_push_sys    <= w.sys;
      pushes_done++;
      for (int h = 0; h < 2; h++) begin
        logic [36:0] addr;
        addr = {w.local_line, h[0], 6'b0};
        if (|w.strb[h*64+:64] && !in_write_error(line_addr(w.local_line))) begin
          logic [511:0] value;
          value = ref_peek(addr[36:6]);
          for (int b = 0; b < 64; b++) begin
            if (w.strb[h*64+b]) value[b*8+:8] = w.data[h*512+b*8+:8];
          end
          ref_mem[addr[36:6]] = value;
        end
      end
      if (w.sys) begin
        sys_pushed[w.tenant]++;
        sys_order[w.tenant].push_back(
            {w.local_line, (w.strb[63:0] == 64'd0) && (w.strb[127:64] != 64'd0), 6'b0});
      end
    end
  end
end

// write errors reported by the dut
always @(posedge clk) begin
  if (rst_n && m_error_valid) begin
    error_reports++;
    error_addrs.push_back(m_error_addr);
  end
end

task automatic wait_writes_idle(int limit = 20000);
  int waited = 0;
  while ((wr_q.size() > 0 || push_q.size() > 0 || m_tenant_busy != 8'd0) && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  // the last write response and its error pulse land in the cycle after busy drops
  repeat (3) @(posedge clk);
  if (waited >= limit) begin
    fail("writes did not drain");
    $display("wr_q %0d push_q %0d busy %b valid %b issued %b pred %b spred %b tt_valid %h",
             wr_q.size(), push_q.size(), m_tenant_busy, dut.u_wbb.wb_valid_reg,
             dut.u_wbb.wb_issued_reg, dut.u_wbb.wb_pred_valid_reg, dut.u_wbb.wb_spred_valid_reg,
             dut.u_wbb.u_track.tt_valid_reg);
    for (int e = 0; e < 24; e++) begin
      if (dut.u_wbb.wb_valid_reg[e])
        $display(
            "entry %0d track %0d pred %0d line %h",
            e,
            dut.u_wbb.wb_track_reg[e],
            dut.u_wbb.wb_pred_reg[e],
            dut.u_wbb.wb_line_reg[e]
        );
    end
    for (int e = 0; e < 108; e++) begin
      if (dut.u_wbb.u_track.tt_valid_reg[e])
        $display(
            "track %0d line %h succ %0d pool %0d",
            e,
            dut.u_wbb.u_track.tt_line_reg[e],
            dut.u_wbb.u_track.tt_succ_reg[e],
            dut.u_wbb.u_track.tt_pool_reg[e]
        );
    end
    $display("memory aw %0d w %0d b %0d", u_mem.aw_queue.size(), u_mem.w_queue.size(),
             u_mem.b_queue.size());
  end
endtask

// every beat written through the dut matches the reference
task automatic check_memory();
  int checked = 0;
  foreach (ref_mem[beat]) begin
    if (u_mem.peek({beat, 6'b0}) !== ref_mem[beat]) begin
      fail($sformatf("memory beat %h differs from the reference", {beat, 6'b0}));
    end
    checked++;
  end
  $display("memory check: %0d beats compared", checked);
endtask

// ---------------------------------------------------------------- read driver

task automatic read_line(input logic [6:0] id, input logic [29:0] local_line,
                         input logic [1:0] halves, input logic [2:0] tenant);
  rd_t r;
  r.id         = id;
  r.local_line = local_line;
  r.halves     = halves;
  r.tenant     = tenant;
  rd_q.push_back(r);
endtask

// a read is accepted at the posedge; the next one is chosen at the negedge among reads whose
// tenant has fill-buffer space and whose id is free, as the pipeline would
int rd_pick = -1;
always @(posedge clk) begin
  if (rst_n && s_rd_valid && s_rd_ready) begin
    logic [6:0] id;
    id = s_rd_id;
    exp_active[id] = 1'b1;
    exp_local[id]  = s_rd_local;
    exp_halves[id] = s_rd_halves;
    exp_got[id]    = 2'b00;
    exp_issue[id]  = cycle;
    exp_data[id]   = {ref_peek({s_rd_local, 1'b1}), ref_peek({s_rd_local, 1'b0})};
    exp_error[id]  = in_read_error({s_rd_local, s_rd_halves == 2'b10, 6'b0});
    reads_issued++;
    rd_q.delete(rd_pick);
  end
end

always @(negedge clk) begin
  s_rd_valid = 1'b0;
  rd_pick = -1;
  if (rst_n) begin
    for (int k = 0; k < rd_q.size(); k++) begin
      if (!exp_active[rd_q[k].id] && m_rd_space_ok[rd_q[k].tenant]) begin
        bool_earlier : begin
          // reads of one id keep their order
          for (int j = 0; j < k; j++) begin
            if (rd_q[j].id == rd_q[k].id) disable bool_earlier;
          end
          rd_pick     = k;
          s_rd_valid  = 1'b1;
          s_rd_id     = rd_q[k].id;
          s_rd_local  = rd_q[k].local_line;
          s_rd_halves = rd_q[k].halves;
          s_rd_tenant = rd_q[k].tenant;
        end
        if (rd_pick >= 0) break;
      end
    end
  end
end

// fill acceptance policy
logic fill_random;
always @(posedge clk) fill_random <= ($urandom_range(99) < fill_ready_pct);

// collecting pipeline: holds at most fill_collect_lines half-taken two-beat reads, always
// takes a second beat, and takes first beats only of ids in fill_pick while it has room
bit fill_collect = 1'b0;
bit fill_collect_hold = 1'b0;
bit fill_pick[128];
int fill_collect_lines = 2;
int fill_held = 0;
logic collect_ready;

int fill_collect_bound = 32;
longint first_taken[128];
always @(posedge clk) begin
  if (m_fill_valid && m_fill_ready && exp_halves[m_fill_id] == 2'b11) begin
    fill_held <= fill_held + (m_fill_half ? -1 : 1);
    first_taken[m_fill_id] <= cycle;
  end
end

// a buffered second beat of a half-taken read must come within the bound
always @(negedge clk) begin
  if (fill_collect && rst_n) begin
    for (int k = 0; k < 128; k++) begin
      if (exp_active[k] && exp_got[k] == 2'b01 && cycle - first_taken[k] == fill_collect_bound)
        fail($sformatf("id %0d half 1 not offered %0d cycles after half 0", k, fill_collect_bound));
    end
  end
end

assign collect_ready = m_fill_half
    || (!fill_collect_hold && fill_pick[m_fill_id] && (fill_held < fill_collect_lines));
assign m_fill_ready = fill_collect ? collect_ready
    : (fill_random && !(fill_any_block && fill_block[m_fill_id]));

// fill checks
always @(negedge clk) begin
  if (rst_n && m_fill_valid && m_fill_ready) begin
    logic [6:0] id;
    logic [1:0] bit_half;
    id = m_fill_id;
    bit_half = m_fill_half ? 2'b10 : 2'b01;
    if (!exp_active[id]) begin
      fail($sformatf("fill for inactive id %0d", id));
    end else begin
      if (!(exp_halves[id] & bit_half) || (exp_got[id] & bit_half)) begin
        fail($sformatf("fill id %0d half %0d unexpected", id, m_fill_half));
      end
      if (m_fill_half && exp_halves[id][0] && !exp_got[id][0]) begin
        fail($sformatf("fill id %0d half 1 before half 0", id));
      end
      if (m_fill_last != ((exp_got[id] | bit_half) == exp_halves[id])) begin
        fail($sformatf("fill id %0d last flag wrong", id));
      end
      if (m_fill_error != exp_error[id]) begin
        fail($sformatf("fill id %0d error flag %0d, expected %0d", id, m_fill_error, exp_error[id]
             ));
      end else if (!exp_error[id] && m_fill_data !== exp_data[id][m_fill_half*512+:512]) begin
        fail($sformatf(
             "fill id %0d half %0d data mismatch (line %h)",
             id,
             m_fill_half,
             line_addr(
                 exp_local[id]
             )
             ));
      end
      exp_got[id] = exp_got[id] | bit_half;
      fill_beats++;
      fill_bytes += 64;
      if (exp_got[id] == exp_halves[id]) begin
        exp_active[id] = 1'b0;
        reads_done++;
        read_latency_sum += cycle - exp_issue[id];
      end
    end
  end
end

task automatic wait_reads_idle(int limit = 20000);
  int waited = 0;
  while ((rd_q.size() > 0 || reads_done != reads_issued) && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= limit)
    fail($sformatf("reads did not finish (%0d of %0d)", reads_done, reads_issued));
endtask

// rready never waits on the pipeline
bit check_rready = 1'b1;
int since_reset = 0;
always @(posedge clk) since_reset <= rst_n ? since_reset + 1 : 0;
always @(negedge clk) begin
  if (rst_n && since_reset > 1 && check_rready && !rready) fail("rready low after reset");
end

// ---------------------------------------------------------------- tag cache driver

bit          tcf_seen      [    128];
bit          tcf_err       [    128];
int          tcf_count = 0;
logic [15:0] ref_tag_store [logic     [29:0]];
int          wake_pulses   [TENANTS];

always @(posedge clk) begin
  if (rst_n && m_tcf_valid) begin
    if (tcf_seen[m_tcf_id]) fail($sformatf("second completion for tag id %0d", m_tcf_id));
    tcf_seen[m_tcf_id] <= 1'b1;
    tcf_err[m_tcf_id]  <= m_tcf_error;
    tcf_count++;
  end
  if (rst_n) begin
    for (int t = 0; t < TENANTS; t++) begin
      if (m_tcl_wake[t]) wake_pulses[t]++;
    end
  end
end

function automatic logic [36:0] tag_addr(logic [29:0] local_line);
  return cfg_tag_base + {local_line[29:5], 6'b0};
endfunction

// expected 16 tag bits of a local line: the latest tag store, else memory
function automatic logic [15:0] ref_tags(logic [29:0] local_line);
  logic [511:0] beat;
  if (ref_tag_store.exists(local_line)) return ref_tag_store[local_line];
  beat = ref_peek(tag_addr(local_line) >> 6);
  return beat[local_line[4:0]*16+:16];
endfunction

initial begin
  s_tcl_valid = 1'b0;
  s_tcu_valid = 1'b0;
  s_tca_valid = 1'b0;
  s_tcl_local = '0;
  s_tcl_tenant = '0;
  s_tcu_local = '0;
  s_tcu_sectors = '0;
  s_tcu_tag = '0;
  s_tca_local = '0;
  s_tca_tenant = '0;
  s_tca_id = '0;
  s_wt_check_local = '0;
  s_wbb_reserve_tenant = '0;
  s_wbb_push_tenant = '0;
  s_wbb_push_local = '0;
  s_wbb_push_data = '0;
  s_wbb_push_strb = '0;
  s_wbb_push_sys = 1'b0;
  s_rd_id = '0;
  s_rd_local = '0;
  s_rd_halves = 2'b11;
  s_rd_tenant = '0;
end

// one lookup in s1; results sampled in s2 and s3; returns at the start of s4
task automatic tc_lookup(input logic [2:0] tenant, input logic [29:0] local_line, output bit hit,
                         output bit pending, output bit alloc_ok, output logic [15:0] tags);
  @(posedge clk);
  s_tcl_valid  <= 1'b1;
  s_tcl_local  <= local_line;
  s_tcl_tenant <= tenant;
  @(posedge clk);
  s_tcl_valid <= 1'b0;
  @(negedge clk);
  hit      = m_tcl_hit;
  pending  = m_tcl_pending;
  alloc_ok = m_tcl_alloc_ok;
  @(negedge clk);
  tags = m_tcl_tags;
endtask

// commit actions, driven for the next cycle
task automatic tc_alloc(input logic [2:0] tenant, input logic [29:0] local_line,
                        input logic [6:0] id);
  @(posedge clk);
  tcf_seen[id] = 1'b0;
  s_tca_valid  <= 1'b1;
  s_tca_local  <= local_line;
  s_tca_tenant <= tenant;
  s_tca_id     <= id;
  @(posedge clk);
  s_tca_valid <= 1'b0;
endtask

task automatic tc_store(input logic [29:0] local_line, input logic [3:0] sectors,
                        input logic [3:0] tag);
  logic [15:0] value;
  value = ref_tags(local_line);
  for (int k = 0; k < 4; k++) begin
    if (sectors[k]) value[k*4+:4] = tag;
  end
  ref_tag_store[local_line] = value;
  @(posedge clk);
  s_tcu_valid   <= 1'b1;
  s_tcu_local   <= local_line;
  s_tcu_sectors <= sectors;
  s_tcu_tag     <= tag;
  @(posedge clk);
  s_tcu_valid <= 1'b0;
endtask

task automatic wait_tcf(input logic [6:0] id, input int limit = 5000);
  int waited = 0;
  while (!tcf_seen[id] && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (!tcf_seen[id]) fail($sformatf("no tag completion for id %0d", id));
endtask

// look up a line, allocating it when absent, until its tags are in hand
task automatic tc_get(input logic [2:0] tenant, input logic [29:0] local_line, input logic [6:0] id,
                      output logic [15:0] tags, output bit was_hit);
  bit hit;
  bit pending;
  bit alloc_ok;
  int tries = 0;
  was_hit = 1'b0;
  forever begin
    tc_lookup(tenant, local_line, hit, pending, alloc_ok, tags);
    if (hit) begin
      if (tries == 0) was_hit = 1'b1;
      break;
    end
    if (alloc_ok) begin
      tc_alloc(tenant, local_line, id);
      wait_tcf(id);
    end else begin
      repeat (8) @(posedge clk);
    end
    tries++;
    if (tries > 50) begin
      fail($sformatf("tag line of %h never became present", line_addr(local_line)));
      break;
    end
  end
endtask

// ---------------------------------------------------------------- common setup

task automatic reset_dut();
  rst_n = 1'b0;
  repeat (5) @(posedge clk);
  rst_n <= 1'b1;
  repeat (2) @(posedge clk);
endtask

task automatic set_quota_all(int quota);
  for (int t = 0; t < TENANTS; t++) cfg_quota[t*7+:7] = 7'(quota);
endtask

task automatic finish_test();
  if (errors == 0) begin
    $display("TEST PASSED");
  end else begin
    $display("TEST FAILED (%0d errors)", errors);
  end
  $finish;
endtask

// event trace with +trace
bit  trace = 1'b0;
wire trace_fetch = dut.u_tag_cache.m_trd_valid && dut.u_tag_cache.m_trd_ready;
initial trace = $test$plusargs("trace");
always @(posedge clk) begin
  if (trace && rst_n) begin
    if (awvalid && awready) $display("%0d AW id %h addr %h len %0d", cycle, awid, awaddr, awlen);
    if (wvalid && wready) $display("%0d W last %0d", cycle, wlast);
    if (bvalid && bready) $display("%0d B id %h", cycle, bid);
    if (s_wbb_push_valid)
      $display(
          "%0d PUSH t%0d line %h -> entry %0d track %0d pred %0d/%0d",
          cycle,
          s_wbb_push_tenant,
          s_wbb_push_local,
          dut.u_wbb.free_entry,
          dut.u_wbb.free_track,
          dut.u_wbb.tail_valid,
          dut.u_wbb.tail_index
      );
    if (dut.u_wbb.b_free) $display("%0d FREE track %0d", cycle, dut.u_wbb.b_track);
    if (dut.u_wbb.issue) $display("%0d ISSUE entry %0d", cycle, dut.u_wbb.issue_entry);
  end
end
always @(posedge clk) begin
  if (trace && rst_n) begin
    if (arvalid && arready) $display("%0d AR id %h addr %h", cycle, arid, araddr);
    if (rvalid && rready) $display("%0d R id %h last %0d", cycle, rid, rlast);
    if (s_rd_valid && s_rd_ready) $display("%0d RD id %h", cycle, s_rd_id);
    if (m_fill_valid && m_fill_ready)
      $display("%0d FILL id %h half %0d", cycle, m_fill_id, m_fill_half);
  end
end
always @(posedge clk) begin
  if (trace && rst_n && m_error_valid) $display("%0d ERR %h", cycle, m_error_addr);
  if (trace && rst_n && bvalid && bready && bresp != 0) $display("%0d BERR id %h", cycle, bid);
end
always @(posedge clk) begin
  if (trace && rst_n) begin
    if (s_tca_valid)
      $display("%0d TCA id %0d t%0d line %h tln %h", cycle, s_tca_id, s_tca_tenant, s_tca_local,
               s_tca_local[29:5]);
    if (dut.u_tag_cache.q_valid)
      $display(
          "%0d   s5 imm %0d join %0d alloc %0d idx %0d",
          cycle,
          dut.u_tag_cache.tcf_imm,
          dut.u_tag_cache.a_join,
          dut.u_tag_cache.a_alloc,
          dut.u_tag_cache.a_index
      );
    if (m_tcf_valid) $display("%0d TCF id %0d err %0d", cycle, m_tcf_id, m_tcf_error);
    if (dut.u_tag_cache.fill_done) $display("%0d TFILL idx %0d", cycle, dut.u_tag_cache.fill_index);
    if (trace_fetch) $display("%0d TRD idx %0d", cycle, dut.u_tag_cache.m_trd_line);
  end
end
always @(posedge clk) begin
  if (trace && rst_n && dut.u_tag_cache.u_valid_reg)
    $display("%0d TCU line %h present %b", cycle, dut.u_tag_cache.u_local_reg,
             dut.u_tag_cache.u_store.present);
  if (trace && rst_n && s_tca_valid)
    $display(
        "%0d   victim_free %h any %h protect %b pending %b",
        cycle,
        dut.u_tag_cache.u_alloc.u_victim.victim_free,
        dut.u_tag_cache.u_alloc.u_victim.victim_any,
        dut.u_tag_cache.a_protect,
        dut.u_tag_cache.a_pending
    );
end
