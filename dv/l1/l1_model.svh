// slice-side memory image, written when a flit reaches the crossbar model
data_t mem_data[line_t];
logic [15:0] mem_tags[line_t];

// reference image, written in sm port order
data_t ref_data[line_t];
logic [15:0] ref_tags[line_t];
data_t ref_alt[line_t];
logic [3:0] ref_alt_valid[line_t];
logic [2:0] ref_tenant = 3'd0;

function automatic data_t init_data(line_t line);
  data_t d;
  for (int k = 0; k < 32; k++) begin
    d[k*32+:32] = {line[23:0], 8'(k)} ^ 32'h5a00_0000;
  end
  return d;
endfunction

function automatic logic [15:0] init_tags(line_t line);
  logic [3:0] t = line[3:0] ^ line[7:4];
  return {4{t}};
endfunction

// lines with bit 32 set answer every load with BUS_ERROR
function automatic bit error_line(line_t line);
  return line[32];
endfunction

// lines whose load reads fail in the slice, answered as the slice does with one flit of
// BUS_ERROR and no sectors; a load that hits every sector is still answered OKAY
bit fail_lines[line_t];
bit error_flit = 0;
initial error_flit = $test$plusargs("error_flit");

function automatic bit read_fails(line_t line);
  return fail_lines.exists(line) || (error_flit && error_line(line));
endfunction

function automatic data_t mem_get(line_t line);
  if (!mem_data.exists(line)) mem_data[line] = init_data(line);
  return mem_data[line];
endfunction

function automatic logic [15:0] mem_tag_get(line_t line);
  if (!mem_tags.exists(line)) mem_tags[line] = init_tags(line);
  return mem_tags[line];
endfunction

function automatic data_t ref_get(line_t line);
  if (!ref_data.exists(line)) ref_data[line] = init_data(line);
  return ref_data[line];
endfunction

function automatic logic [15:0] ref_tag_get(line_t line);
  if (!ref_tags.exists(line)) ref_tags[line] = init_tags(line);
  return ref_tags[line];
endfunction

function automatic logic [3:0] ref_tag(line_t line, int s);
  logic [15:0] t = ref_tag_get(line);
  return t[s*4+:4];
endfunction

function automatic data_t sector_mask(logic [3:0] sectors);
  data_t m;
  for (int s = 0; s < 4; s++) m[s*256+:256] = {256{sectors[s]}};
  return m;
endfunction

function automatic logic [15:0] nibble_mask(logic [3:0] sectors);
  logic [15:0] m;
  for (int s = 0; s < 4; s++) m[s*4+:4] = {4{sectors[s]}};
  return m;
endfunction

function automatic int mode_of(logic [2:0] tenant);
  return int'(cfg_check_mode[tenant*2+:2]);
endfunction

// a write by another sm: the l1 may still return the old value until an acquire
task automatic backdoor_write(line_t line, logic [3:0] sectors, data_t value);
  data_t m = sector_mask(sectors);
  data_t old = ref_get(line);
  logic [3:0] av;
  if (!ref_alt_valid.exists(line)) ref_alt_valid[line] = 4'd0;
  av = ref_alt_valid[line];
  if (!ref_alt.exists(line)) ref_alt[line] = old;
  for (int s = 0; s < 4; s++) begin
    if (sectors[s] && !av[s]) begin
      ref_alt[line][s*256+:256] = old[s*256+:256];
    end
  end
  ref_alt_valid[line] = av | sectors;
  ref_data[line] = (old & ~m) | (value & m);
  mem_data[line] = (mem_get(line) & ~m) | (value & m);
endtask

task automatic clear_alt();
  ref_alt_valid.delete();
endtask

// malformed rules of the sm port
function automatic bit malformed(req_t r);
  logic [127:0] in_sectors;
  bit write_sem_bad = (r.sem == `WBL_SEM_ACQUIRE) || (r.sem == `WBL_SEM_ACQ_REL);
  for (int s = 0; s < 4; s++) in_sectors[s*32+:32] = {32{r.sectors[s]}};
  if (r.op > 3'd4) return 1;
  if (r.scope == 2'd3) return 1;
  case (r.op)
    `WBL_OP_LOAD: begin
      if (r.sectors == 0) return 1;
      if ((r.be & ~in_sectors) != 0) return 1;
      if (r.sem == `WBL_SEM_RELEASE || r.sem == `WBL_SEM_ACQ_REL) return 1;
    end
    `WBL_OP_STORE: begin
      if (r.be == 0) return 1;
      if ((r.be & ~in_sectors) != 0) return 1;
      if (write_sem_bad) return 1;
    end
    `WBL_OP_TAG_STORE: begin
      if (r.sectors == 0) return 1;
      if (write_sem_bad) return 1;
    end
    `WBL_OP_ATOMIC: begin
      int first = -1;
      int bytes = r.amow ? 8 : 4;
      logic [127:0] element = '0;
      if (r.amo > `WBL_AMO_FADD) return 1;
      if (r.amo == `WBL_AMO_FADD && r.amow) return 1;
      for (int b = 127; b >= 0; b--) if (r.be[b]) first = b;
      if (first < 0 || first % bytes != 0) return 1;
      for (int b = 0; b < bytes; b++) element[first+b] = 1'b1;
      if (r.be != element) return 1;
      if (r.sectors != (4'b1 << (first / 32))) return 1;
    end
    `WBL_OP_FENCE: begin
      if (r.sem == `WBL_SEM_RELAXED) return 1;
    end
    default: return 1;
  endcase
  return 0;
endfunction

// value written by an atomic, from the encoding table
function automatic logic [63:0] amo_result(logic [3:0] op, bit wide, logic [63:0] old,
                                           logic [63:0] operand, logic [63:0] compare);
  logic [63:0] a = wide ? old : {32'd0, old[31:0]};
  logic [63:0] b = wide ? operand : {32'd0, operand[31:0]};
  logic [63:0] c = wide ? compare : {32'd0, compare[31:0]};
  logic [63:0] r;
  bit less_signed = wide ? ($signed(a) < $signed(b)) : ($signed(a[31:0]) < $signed(b[31:0]));
  case (op)
    `WBL_AMO_ADD: r = a + b;
    `WBL_AMO_SMIN: r = less_signed ? a : b;
    `WBL_AMO_SMAX: r = less_signed ? b : a;
    `WBL_AMO_UMIN: r = (a < b) ? a : b;
    `WBL_AMO_UMAX: r = (a < b) ? b : a;
    `WBL_AMO_AND: r = a & b;
    `WBL_AMO_OR: r = a | b;
    `WBL_AMO_XOR: r = a ^ b;
    `WBL_AMO_XCHG: r = b;
    `WBL_AMO_CAS: r = (a == c) ? b : a;
    default: r = {32'd0, $shortrealtobits($bitstoshortreal(a[31:0]) + $bitstoshortreal(b[31:0]))};
  endcase
  return wide ? r : {32'd0, r[31:0]};
endfunction

function automatic int element_byte(logic [127:0] be);
  for (int b = 0; b < 128; b++) if (be[b]) return b;
  return 0;
endfunction

function automatic logic [2:0] slice_of(line_t line);
  return line[2:0] ^ line[5:3] ^ line[8:6] ^ line[11:9] ^ line[14:12];
endfunction

exp_t exp_rsp[256];
bit id_busy[256];
bit expect_hit[256];
rec_t exp_rec[$];
bit warp_blocked[64];
int outstanding = 0;
int warp_open[64];

// release bookkeeping of the slice model, per warp
int warp_writes[64];
logic [7:0] mark_seen[64];
logic [7:0] mark_acked[64];
logic [1:0] mark_scope[64];
logic [7:0] acq_seen[64];
logic [7:0] acq_acked[64];
bit acq_answered[64];
logic [1:0] acq_mark_status = `WBL_ST_OKAY;
int acq_markers = 0;
longint last_acq_ack = 0;
int markers = 0;
longint last_mark_ack = 0;
longint release_done = 0;

function automatic int first_bit(logic [3:0] v);
  for (int s = 0; s < 4; s++) if (v[s]) return s;
  return 0;
endfunction

// expected response of a request, from the reference image at acceptance
task automatic ref_accept(req_t r);
  exp_t e;
  int mode = mode_of(r.tenant);
  data_t d;
  logic [15:0] t;
  logic [3:0] mism;
  bit bypass;
  e = '{default: '0};
  e.valid = 1;
  e.accepted = cycle;
  e.warp = r.warp;
  e.blocking = (r.sem != `WBL_SEM_RELAXED) || (r.op == `WBL_OP_FENCE);
  if (r.tenant != ref_tenant && !malformed(r)) begin
    if (outstanding != 0) fail("new tenant accepted with requests outstanding");
    if (m_fault_valid) fail("new tenant accepted with a fault record pending");
    clear_alt();
    ref_tenant = r.tenant;
  end
  if (malformed(r)) begin
    e.status = `WBL_ST_REQ_ERROR;
  end else if (r.op == `WBL_OP_FENCE) begin
    e.status = `WBL_ST_OKAY;
    e.fence = 1;
    e.acquire = (r.scope != `WBL_SCOPE_CTA) && (r.sem == `WBL_SEM_ACQUIRE || r.sem == `WBL_SEM_ACQ_REL);
    e.sys_acquire = (r.scope == `WBL_SCOPE_SYS) && (r.sem == `WBL_SEM_ACQUIRE || r.sem == `WBL_SEM_ACQ_REL);
    if (e.sys_acquire) e.status = acq_mark_status;
    e.releasing = (r.scope != `WBL_SCOPE_CTA) && (r.sem == `WBL_SEM_RELEASE || r.sem == `WBL_SEM_ACQ_REL);
    e.scope = r.scope;
  end else if (r.op == `WBL_OP_LOAD) begin
    bypass = (r.sem == `WBL_SEM_ACQUIRE) && (r.scope != `WBL_SCOPE_CTA);
    // acquires always behave as in sync mode
    if (r.sem == `WBL_SEM_ACQUIRE && mode == `WBL_MODE_ASYNC) mode = `WBL_MODE_SYNC;
    e.acquire = bypass;
    d = ref_get(r.line);
    t = ref_tag_get(r.line);
    for (int s = 0; s < 4; s++) mism[s] = r.sectors[s] && (t[s*4+:4] != r.ptag);
    if (bypass && mode != `WBL_MODE_OFF && mism != 0) begin
      e.no_markers = (r.scope == `WBL_SCOPE_SYS);
      e.status = `WBL_ST_TAG_FAULT;
      e.fault_addr = {r.line, 2'(first_bit(mism)), 5'b0};
      e.fault_scope = r.scope;
      e.fault_ptag = r.ptag;
      e.fault_atag = t[first_bit(mism)*4+:4];
      exp_rec.push_back('{r.tenant, r.warp, e.fault_addr, r.scope, r.ptag, e.fault_atag,
                          `WBL_OP_LOAD, 1'b0});
    end else if (error_line(r.line) || (fail_lines.exists(r.line) && !expect_hit[r.id])) begin
      e.status = `WBL_ST_BUS_ERROR;
      e.no_markers = bypass && (r.scope == `WBL_SCOPE_SYS);
    end else if (!bypass && mode == `WBL_MODE_SYNC && mism != 0) begin
      e.status = `WBL_ST_TAG_FAULT;
      e.fault_addr = {r.line, 2'(first_bit(mism)), 5'b0};
      e.fault_scope = r.scope;
      e.fault_ptag = r.ptag;
      e.fault_atag = t[first_bit(mism)*4+:4];
      exp_rec.push_back('{r.tenant, r.warp, e.fault_addr, r.scope, r.ptag, e.fault_atag,
                          `WBL_OP_LOAD, 1'b0});
    end else if (bypass && r.scope == `WBL_SCOPE_SYS && acq_mark_status != `WBL_ST_OKAY) begin
      e.status = acq_mark_status;
      e.sys_acquire = 1;
    end else begin
      e.status = `WBL_ST_OKAY;
      e.sys_acquire = bypass && (r.scope == `WBL_SCOPE_SYS);
      e.sectors = r.sectors;
      e.data = d & sector_mask(r.sectors);
      e.atags = t & nibble_mask(r.sectors);
      if (!bypass && ref_alt_valid.exists(r.line)) begin
        e.alt = ref_alt[r.line] & sector_mask(r.sectors);
        e.alt_sectors = ref_alt_valid[r.line] & r.sectors;
      end
      if (!bypass && mode == `WBL_MODE_ASYNC && mism != 0) begin
        exp_rec.push_back('{r.tenant, r.warp, {r.line, 2'(first_bit(mism)), 5'b0}, r.scope,
                            r.ptag, t[first_bit(mism)*4+:4], `WBL_OP_LOAD, 1'b1});
      end
    end
  end else if (r.op == `WBL_OP_STORE) begin
    // the slice checks the sectors with an enabled byte; async faults are performed
    t = ref_tag_get(r.line);
    for (int s = 0; s < 4; s++) mism[s] = (|r.be[s*32+:32]) && (t[s*4+:4] != r.ptag);
    if (mode == `WBL_MODE_OFF) mism = 4'd0;
    e.status = `WBL_ST_OKAY;
    if (mism != 0) begin
      exp_rec.push_back('{r.tenant, r.warp, {r.line, 2'(first_bit(mism)), 5'b0}, r.scope,
                          r.ptag, t[first_bit(mism)*4+:4], `WBL_OP_STORE,
                          1'(mode == `WBL_MODE_ASYNC)});
    end
    if (mism != 0 && mode == `WBL_MODE_SYNC) begin
      e.status = `WBL_ST_TAG_FAULT;
      e.fault_addr = {r.line, 2'(first_bit(mism)), 5'b0};
      e.fault_scope = r.scope;
      e.fault_ptag = r.ptag;
      e.fault_atag = t[first_bit(mism)*4+:4];
    end else begin
      d = ref_get(r.line);
      for (int b = 0; b < 128; b++) if (r.be[b]) d[b*8+:8] = r.data[b*8+:8];
      ref_data[r.line] = d;
    end
    if (ref_alt_valid.exists(r.line)) ref_alt_valid[r.line] &= ~r.sectors;
  end else if (r.op == `WBL_OP_ATOMIC) begin
    // checked by the slice in sync and async mode alike, and never latched as async
    int first = element_byte(r.be);
    int s = first / 32;
    logic [63:0] old;
    logic [63:0] result;
    t = ref_tag_get(r.line);
    d = ref_get(r.line);
    old = r.amow ? d[first*8+:64] : {32'd0, d[first*8+:32]};
    e.acquire = r.sem[0] && (r.scope != `WBL_SCOPE_CTA);
    if (mode != `WBL_MODE_OFF && t[s*4+:4] != r.ptag) begin
      e.status = `WBL_ST_TAG_FAULT;
      e.fault_addr = {r.line, 2'(s), 5'b0};
      e.fault_scope = r.scope;
      e.fault_ptag = r.ptag;
      e.fault_atag = t[s*4+:4];
      e.no_markers = e.acquire && (r.scope == `WBL_SCOPE_SYS);
      exp_rec.push_back('{r.tenant, r.warp, e.fault_addr, r.scope, r.ptag, e.fault_atag,
                          `WBL_OP_ATOMIC, 1'b0});
    end else if (error_line(r.line)) begin
      e.status = `WBL_ST_BUS_ERROR;
      e.no_markers = e.acquire && (r.scope == `WBL_SCOPE_SYS);
    end else begin
      result = amo_result(r.amo, r.amow, old, r.data[63:0], r.data[127:64]);
      if (r.amow) d[first*8+:64] = result;
      else d[first*8+:32] = result[31:0];
      ref_data[r.line] = d;
      e.sys_acquire = e.acquire && (r.scope == `WBL_SCOPE_SYS);
      e.status = e.sys_acquire ? acq_mark_status : `WBL_ST_OKAY;
      e.sectors = r.sectors;
      e.data = '0;
      e.data[63:0] = old;
      e.atags = t & nibble_mask(r.sectors);
    end
    if (ref_alt_valid.exists(r.line)) ref_alt_valid[r.line] &= ~r.sectors;
  end else begin
    t = ref_tag_get(r.line);
    for (int s = 0; s < 4; s++) if (r.sectors[s]) t[s*4+:4] = r.ptag;
    ref_tags[r.line] = t;
    if (ref_alt_valid.exists(r.line)) ref_alt_valid[r.line] &= ~r.sectors;
    e.status = `WBL_ST_OKAY;
  end
  if (exp_rsp[r.id].valid) fail($sformatf("id %0d reused while outstanding", r.id));
  exp_rsp[r.id] = e;
  warp_open[r.warp]++;
  outstanding++;
  accepted++;
endtask

// response checker
task automatic check_response();
  exp_t e = exp_rsp[m_rsp_id];
  int lat;
  responses++;
  if (!e.valid) begin
    fail($sformatf("response for id %0d with no request", m_rsp_id));
    return;
  end
  lat = int'(cycle - e.accepted);
  if (m_rsp_warp !== e.warp) fail($sformatf("id %0d warp %0d, expected %0d", m_rsp_id, m_rsp_warp, e.warp));
  if (m_rsp_status !== e.status) begin
    fail($sformatf("id %0d status %0d, expected %0d", m_rsp_id, m_rsp_status, e.status));
  end else if (e.status == `WBL_ST_OKAY) begin
    if (m_rsp_sectors !== e.sectors) fail($sformatf("id %0d sectors %h, expected %h", m_rsp_id, m_rsp_sectors, e.sectors));
    if (m_rsp_atags !== e.atags) fail($sformatf("id %0d atags %h, expected %h", m_rsp_id, m_rsp_atags, e.atags));
    for (int s = 0; s < 4; s++) begin
      if (m_rsp_data[s*256+:256] !== e.data[s*256+:256] &&
          !(e.alt_sectors[s] && m_rsp_data[s*256+:256] === e.alt[s*256+:256])) begin
        fail($sformatf("id %0d sector %0d data wrong: %h expected %h", m_rsp_id, s,
                       m_rsp_data[s*256+:32], e.data[s*256+:32]));
      end
    end
  end else if (e.status == `WBL_ST_TAG_FAULT) begin
    if (m_rsp_fault_addr !== e.fault_addr || m_rsp_fault_scope !== e.fault_scope ||
        m_rsp_fault_ptag !== e.fault_ptag || m_rsp_fault_atag !== e.fault_atag) begin
      fail($sformatf("id %0d fault fields %h/%0d/%h/%h, expected %h/%0d/%h/%h", m_rsp_id,
                     m_rsp_fault_addr, m_rsp_fault_scope, m_rsp_fault_ptag, m_rsp_fault_atag,
                     e.fault_addr, e.fault_scope, e.fault_ptag, e.fault_atag));
    end
    if (m_rsp_sectors !== 4'd0) fail("fault response carries sectors");
  end else begin
    if (m_rsp_sectors !== 4'd0) fail("error response carries sectors");
  end
  if (expect_hit[m_rsp_id] && lat != 6) fail($sformatf("id %0d hit latency %0d", m_rsp_id, lat));
  if (measure_hits) begin
    hit_count++;
    if (lat < hit_lat_min) hit_lat_min = lat;
    if (lat > hit_lat_max) hit_lat_max = lat;
  end
  // a cta or acquire fence is answered after every earlier request of its warp, and a gpu
  // release after all eight marker acknowledgments
  if (e.fence && !e.releasing && warp_open[e.warp] != 1) fail($sformatf("fence id %0d answered before earlier requests of warp %0d", m_rsp_id, e.warp));
  if (e.releasing) begin
    if (mark_acked[e.warp] !== 8'hff) fail($sformatf("release fence id %0d answered with markers acknowledged %b", m_rsp_id, mark_acked[e.warp]));
    if (mark_scope[e.warp] !== e.scope) fail($sformatf("release fence id %0d of scope %0d sent markers of scope %0d", m_rsp_id, e.scope, mark_scope[e.warp]));
    mark_seen[e.warp] = 8'd0;
    mark_acked[e.warp] = 8'd0;
    release_done = cycle;
  end
  // a system acquire is answered after eight acknowledged system-acquire markers, and one that
  // failed at the slice sends none
  if (e.sys_acquire) begin
    if (acq_acked[e.warp] !== 8'hff) fail($sformatf("system acquire id %0d answered with acquire markers acknowledged %b", m_rsp_id, acq_acked[e.warp]));
    acq_seen[e.warp] = 8'd0;
    acq_acked[e.warp] = 8'd0;
    acq_answered[e.warp] = 0;
  end else if (e.no_markers && acq_seen[e.warp] != 0) begin
    fail($sformatf("id %0d of warp %0d answered with acquire markers %b sent", m_rsp_id, e.warp, acq_seen[e.warp]));
  end
  warp_open[e.warp]--;
  if (e.acquire && m_rsp_status == `WBL_ST_OKAY) clear_alt();
  if (e.blocking) warp_blocked[e.warp] = 0;
  exp_rsp[m_rsp_id].valid = 0;
  id_busy[m_rsp_id] = 0;
  expect_hit[m_rsp_id] = 0;
  outstanding--;
endtask

// sm driver
req_t sm_q[$];
int gap_max = 0;
int gap_count = 0;
bit first_after_reset = 0;
longint ready_low_cycles = 0;

req_t arm_req;
bit arm_valid = 0;
bit first_taken = 0;

always @(posedge clk) begin
  if (!rst_n) begin
    s_req_valid <= arm_valid;
    if (arm_valid) drive <= arm_req;
    first_taken = 0;
    gap_count = 0;
  end else begin
    if (m_rsp_valid) check_response();
    if (s_req_valid && s_req_ready) begin
      if (arm_valid) first_taken = 1;
      ref_accept(drive);
      s_req_valid <= 1'b0;
    end
    if (s_req_valid && !s_req_ready) ready_low_cycles++;
    if (!s_req_valid || s_req_ready) begin
      if (gap_count > 0) begin
        gap_count--;
      end else if (sm_q.size() > 0) begin
        drive <= sm_q.pop_front();
        s_req_valid <= 1'b1;
        gap_count = (gap_max > 0) ? $urandom_range(0, gap_max) : 0;
      end
    end
  end
end

// crossbar and slice model
pend_t pend[$];
int ready_pct = 100;
int delay_min = 8;
int delay_max = 30;
int forced_delay[$];
logic [3:0] rid_sectors[128];
logic [`WBL_REQ_FLIT_W-1:0] half_flit;
bit half_held = 0;

function automatic logic [`WBL_RSP_FLIT_W-1:0] rsp_flit(logic [6:0] rid, logic [1:0] status,
                                                       bit half, bit last, logic [3:0] sect,
                                                       logic [15:0] atags, logic [1:0] fsect,
                                                       logic [3:0] fatag, logic [511:0] data,
                                                       bit async = 0);
  logic [`WBL_RSP_FLIT_W-1:0] f = '0;
  f[`WBL_RS_DST_MSB:`WBL_RS_DST_LSB] = 4'(SM);
  f[`WBL_RS_RID_MSB:`WBL_RS_RID_LSB] = rid;
  f[`WBL_RS_STATUS_MSB:`WBL_RS_STATUS_LSB] = status;
  f[`WBL_RS_ASYNC] = async;
  f[`WBL_RS_HALF] = half;
  f[`WBL_RS_LAST] = last;
  f[`WBL_RS_SECT_MSB:`WBL_RS_SECT_LSB] = sect;
  f[`WBL_RS_ATAGS_MSB:`WBL_RS_ATAGS_LSB] = atags;
  f[`WBL_RS_FSECT_MSB:`WBL_RS_FSECT_LSB] = fsect;
  f[`WBL_RS_FATAG_MSB:`WBL_RS_FATAG_LSB] = fatag;
  f[`WBL_RS_DATA_MSB:`WBL_RS_DATA_LSB] = data;
  return f;
endfunction

function automatic int pick_delay();
  if (forced_delay.size() > 0) return forced_delay.pop_front();
  return $urandom_range(delay_min, delay_max);
endfunction

task automatic xbar_receive(logic [`WBL_REQ_FLIT_W-1:0] f);
  logic [6:0] rid = f[`WBL_RQ_RID_MSB:`WBL_RQ_RID_LSB];
  logic [2:0] op = f[`WBL_RQ_OP_MSB:`WBL_RQ_OP_LSB];
  logic [1:0] sem = f[`WBL_RQ_SEM_MSB:`WBL_RQ_SEM_LSB];
  logic [2:0] tenant = f[`WBL_RQ_TENANT_MSB:`WBL_RQ_TENANT_LSB];
  line_t line = f[`WBL_RQ_LINE_MSB:`WBL_RQ_LINE_LSB];
  logic [3:0] sect = f[`WBL_RQ_SECT_MSB:`WBL_RQ_SECT_LSB];
  logic half = f[`WBL_RQ_HALF];
  logic two = f[`WBL_RQ_TWO];
  logic [3:0] ptag = f[`WBL_RQ_PTAG_MSB:`WBL_RQ_PTAG_LSB];
  logic [63:0] be = f[`WBL_RQ_BE_MSB:`WBL_RQ_BE_LSB];
  logic [511:0] wdata = f[`WBL_RQ_DATA_MSB:`WBL_RQ_DATA_LSB];
  pend_t p;
  data_t d;
  logic [15:0] t;
  logic [3:0] mism;
  flits_sent++;
  if (f[`WBL_RQ_SRC_MSB:`WBL_RQ_SRC_LSB] != 4'(SM)) fail("request flit with wrong source");
  if (cfg_tenant_hold[tenant] && !(two && half)) fail("flit issued while its tenant is held");
  p.due = cycle + pick_delay();
  p.sect = sect;
  p.next = 0;
  p.warp = int'(f[`WBL_RQ_WARP_MSB:`WBL_RQ_WARP_LSB]);
  p.write = (op == `WBL_OP_STORE || op == `WBL_OP_TAG_STORE || op == `WBL_OP_ATOMIC);
  p.marker = (op == `WBL_OP_MARKER);
  p.acquire_marker = p.marker && (sem == `WBL_SEM_ACQUIRE);
  p.sys_answer = 0;
  if (p.write && !(two && !half)) begin
    warp_writes[p.warp]++;
    if ((op == `WBL_OP_ATOMIC) ? sem[1] : (sem == `WBL_SEM_RELEASE)) begin
      if (f[`WBL_RQ_SCOPE_MSB:`WBL_RQ_SCOPE_LSB] != `WBL_SCOPE_CTA) begin
        if (mark_acked[p.warp] !== 8'hff) fail($sformatf("release write of warp %0d issued with markers acknowledged %b", p.warp, mark_acked[p.warp]));
        if (mark_scope[p.warp] !== f[`WBL_RQ_SCOPE_MSB:`WBL_RQ_SCOPE_LSB]) fail($sformatf("release write of warp %0d after markers of scope %0d", p.warp, mark_scope[p.warp]));
        mark_seen[p.warp] = 8'd0;
        mark_acked[p.warp] = 8'd0;
        release_done = cycle;
      end
    end
  end
  case (op)
    `WBL_OP_LOAD: begin
      load_flits++;
      if (sect == 0) fail("load flit without sectors");
      if (half || two || be != 0) fail("load flit format");
      if ((rid_sectors[rid] & sect) != 0) fail($sformatf("rid %0d fetches sector %h twice", rid, sect));
      rid_sectors[rid] |= sect;
      d = mem_get(line);
      t = mem_tag_get(line);
      for (int s = 0; s < 4; s++) mism[s] = sect[s] && (t[s*4+:4] != ptag);
      p.sys_answer = (sem == `WBL_SEM_ACQUIRE) &&
          (f[`WBL_RQ_SCOPE_MSB:`WBL_RQ_SCOPE_LSB] == `WBL_SCOPE_SYS) && !read_fails(line) &&
          !error_line(line) && !(mode_of(tenant) != `WBL_MODE_OFF && mism != 0);
      if (sem == `WBL_SEM_ACQUIRE && mode_of(tenant) != `WBL_MODE_OFF && mism != 0) begin
        p.count = 1;
        p.flit[0] = rsp_flit(rid, `WBL_ST_TAG_FAULT, 0, 1, 4'd0, 16'd0, 2'(first_bit(mism)),
                             t[first_bit(mism)*4+:4], '0);
      end else if (read_fails(line)) begin
        p.count = 1;
        p.flit[0] = rsp_flit(rid, `WBL_ST_BUS_ERROR, 0, 1, 4'd0, 16'd0, 2'd0, 4'd0, '0);
      end else begin
        logic [1:0] st = error_line(line) ? `WBL_ST_BUS_ERROR : `WBL_ST_OKAY;
        p.count = 0;
        if (sect[1:0] != 0) begin
          p.flit[p.count] = rsp_flit(rid, st, 0, sect[3:2] == 0, {2'b00, sect[1:0]},
                                     t & nibble_mask({2'b00, sect[1:0]}), 2'd0, 4'd0, d[511:0]);
          p.count++;
        end
        if (sect[3:2] != 0) begin
          p.flit[p.count] = rsp_flit(rid, st, 1, 1, {sect[3:2], 2'b00},
                                     t & nibble_mask({sect[3:2], 2'b00}), 2'd0, 4'd0, d[1023:512]);
          p.count++;
        end
      end
      pend.push_back(p);
    end
    `WBL_OP_STORE: begin
      if (rid[6:5] != 2'b01) fail("store with a load rid");
      if (two && half && !half_held) fail("second store flit without the first");
      if (two && !half) begin
        half_held = 1;
        half_flit = f;
      end
      if (two && half) begin
        if (half_flit[`WBL_RQ_RID_MSB:`WBL_RQ_RID_LSB] != rid) fail("store halves from two requests");
        half_held = 0;
      end
      // the whole store is checked and applied with its last flit
      if (!two || half) begin
        logic [127:0] lbe = '0;
        data_t ldata = '0;
        logic [1:0] status = `WBL_ST_OKAY;
        bit perform = 1;
        lbe[half*64+:64] = be;
        ldata[half*512+:512] = wdata;
        if (two) begin
          lbe[63:0] = half_flit[`WBL_RQ_BE_MSB:`WBL_RQ_BE_LSB];
          ldata[511:0] = half_flit[`WBL_RQ_DATA_MSB:`WBL_RQ_DATA_LSB];
        end
        t = mem_tag_get(line);
        for (int s = 0; s < 4; s++) mism[s] = (|lbe[s*32+:32]) && (t[s*4+:4] != ptag);
        if (mode_of(tenant) != `WBL_MODE_OFF && mism != 0) begin
          status = `WBL_ST_TAG_FAULT;
          perform = (mode_of(tenant) == `WBL_MODE_ASYNC);
        end
        if (perform) begin
          d = mem_get(line);
          for (int b = 0; b < 128; b++) if (lbe[b]) d[b*8+:8] = ldata[b*8+:8];
          mem_data[line] = d;
        end
        p.count = 1;
        p.flit[0] = rsp_flit(rid, status, 0, 1, 4'd0, 16'd0,
                             (status == `WBL_ST_TAG_FAULT) ? 2'(first_bit(mism)) : 2'd0,
                             (status == `WBL_ST_TAG_FAULT) ? t[first_bit(mism)*4+:4] : 4'd0, '0,
                             (status == `WBL_ST_TAG_FAULT) && perform);
        pend.push_back(p);
      end
    end
    `WBL_OP_TAG_STORE: begin
      t = mem_tag_get(line);
      for (int s = 0; s < 4; s++) if (sect[s]) t[s*4+:4] = ptag;
      mem_tags[line] = t;
      p.count = 1;
      p.flit[0] = rsp_flit(rid, `WBL_ST_OKAY, 0, 1, 4'd0, 16'd0, 2'd0, 4'd0, '0);
      pend.push_back(p);
    end
    `WBL_OP_ATOMIC: begin
      int first;
      int s;
      logic [63:0] old;
      logic [127:0] lbe = '0;
      logic [1:0] status = `WBL_ST_OKAY;
      if (rid[6:5] != 2'b01) fail("atomic with a load rid");
      if (two) fail("atomic sent as two flits");
      lbe[half*64+:64] = be;
      first = element_byte(lbe);
      s = first / 32;
      if (sect != 4'(1 << s)) fail($sformatf("atomic flit sectors %b for byte %0d", sect, first));
      d = mem_get(line);
      t = mem_tag_get(line);
      old = f[`WBL_RQ_AMOW] ? d[first*8+:64] : {32'd0, d[first*8+:32]};
      if (mode_of(tenant) != `WBL_MODE_OFF && t[s*4+:4] != ptag) begin
        status = `WBL_ST_TAG_FAULT;
      end else if (error_line(line)) begin
        status = `WBL_ST_BUS_ERROR;
      end else begin
        logic [63:0] result = amo_result(f[`WBL_RQ_AMO_MSB:`WBL_RQ_AMO_LSB], f[`WBL_RQ_AMOW],
                                         old, wdata[63:0], wdata[127:64]);
        if (f[`WBL_RQ_AMOW]) d[first*8+:64] = result;
        else d[first*8+:32] = result[31:0];
        mem_data[line] = d;
      end
      p.sys_answer = (status == `WBL_ST_OKAY) && sem[0] &&
          (f[`WBL_RQ_SCOPE_MSB:`WBL_RQ_SCOPE_LSB] == `WBL_SCOPE_SYS);
      p.count = 1;
      p.flit[0] = rsp_flit(rid, status, half, 1, 4'd0,
                           (status == `WBL_ST_OKAY) ? (t & nibble_mask(sect)) : 16'd0,
                           (status == `WBL_ST_TAG_FAULT) ? 2'(s) : 2'd0,
                           (status == `WBL_ST_TAG_FAULT) ? t[s*4+:4] : 4'd0,
                           (status == `WBL_ST_OKAY) ? {448'd0, old} : '0);
      pend.push_back(p);
    end
    `WBL_OP_MARKER: begin
      markers++;
      if (sem == `WBL_SEM_ACQUIRE) begin
        acq_markers++;
        markers--;
        if (f[`WBL_RQ_SCOPE_MSB:`WBL_RQ_SCOPE_LSB] != `WBL_SCOPE_SYS) fail("acquire marker of a scope other than system");
        if (rid[6:4] != 3'b100) fail($sformatf("acquire marker with rid %h", rid));
        if (rid[3] && !acq_answered[p.warp]) fail($sformatf("acquire marker of warp %0d before its acquire was answered OKAY", p.warp));
        if (acq_seen[p.warp][slice_of(line)]) fail($sformatf("second acquire marker to slice %0d", slice_of(line)));
        acq_seen[p.warp][slice_of(line)] = 1'b1;
        p.slice = int'(slice_of(line));
        p.count = 1;
        p.flit[0] = rsp_flit(rid, acq_mark_status, 0, 1, 4'd0, 16'd0, 2'd0, 4'd0, '0);
        pend.push_back(p);
      end else begin
      if (sem != `WBL_SEM_RELEASE || f[`WBL_RQ_SCOPE_MSB:`WBL_RQ_SCOPE_LSB] == `WBL_SCOPE_CTA)
        fail("marker other than a gpu or system release marker");
      if (mark_seen[p.warp] != 0 && mark_scope[p.warp] != f[`WBL_RQ_SCOPE_MSB:`WBL_RQ_SCOPE_LSB])
        fail("markers of one release with two scopes");
      mark_scope[p.warp] = f[`WBL_RQ_SCOPE_MSB:`WBL_RQ_SCOPE_LSB];
      if (rid[6:5] != 2'b10) fail($sformatf("marker with rid %h", rid));
      if (warp_writes[p.warp] != 0) fail($sformatf("marker of warp %0d before its writes were acknowledged", p.warp));
      if (mark_seen[p.warp][slice_of(line)]) fail($sformatf("second marker to slice %0d", slice_of(line)));
      mark_seen[p.warp][slice_of(line)] = 1'b1;
      p.slice = int'(slice_of(line));
      p.count = 1;
      p.flit[0] = rsp_flit(rid, `WBL_ST_OKAY, 0, 1, 4'd0, 16'd0, 2'd0, 4'd0, '0);
      pend.push_back(p);
      end
    end
    default: fail($sformatf("unexpected request op %0d", op));
  endcase
  if (half_held && !(two && !half) && op != `WBL_OP_STORE) fail("store halves not back to back");
endtask

always @(posedge clk) begin
  int ready_idx[$];
  int k;
  if (!rst_n) begin
    pend.delete();
    half_held = 0;
    for (int w = 0; w < 64; w++) begin
      warp_writes[w] = 0;
      mark_seen[w] = 8'd0;
      mark_acked[w] = 8'd0;
      acq_seen[w] = 8'd0;
      acq_acked[w] = 8'd0;
      acq_answered[w] = 0;
    end
    s_xrsp_valid <= 1'b0;
    m_xreq_ready <= 1'b0;
    for (int r = 0; r < 128; r++) rid_sectors[r] = 4'd0;
  end else begin
    if (m_xreq_valid && m_xreq_ready) xbar_receive(m_xreq_flit);
    m_xreq_ready <= ($urandom_range(0, 99) < ready_pct);
    ready_idx = {};
    foreach (pend[i]) if (pend[i].due <= cycle) ready_idx.push_back(i);
    if (ready_idx.size() > 0) begin
      k = ready_idx[$urandom_range(0, ready_idx.size() - 1)];
      s_xrsp_valid <= 1'b1;
      s_xrsp_flit <= pend[k].flit[pend[k].next];
      begin
        logic [`WBL_RSP_FLIT_W-1:0] f;
        logic [6:0] rid;
        f = pend[k].flit[pend[k].next];
        rid = f[`WBL_RS_RID_MSB:`WBL_RS_RID_LSB];
        rid_sectors[rid] &= ~f[`WBL_RS_SECT_MSB:`WBL_RS_SECT_LSB];
        if (pend[k].write) warp_writes[pend[k].warp]--;
        if (pend[k].acquire_marker) begin
          acq_acked[pend[k].warp][pend[k].slice] = 1'b1;
          last_acq_ack = cycle;
        end else if (pend[k].marker) begin
          mark_acked[pend[k].warp][pend[k].slice] = 1'b1;
          last_mark_ack = cycle;
        end
        if (pend[k].sys_answer && pend[k].next == pend[k].count - 1) acq_answered[pend[k].warp] = 1;
        if (f[`WBL_RS_STATUS_MSB:`WBL_RS_STATUS_LSB] == `WBL_ST_TAG_FAULT) rid_sectors[rid] = 4'd0;
        if (f[`WBL_RS_STATUS_MSB:`WBL_RS_STATUS_LSB] == `WBL_ST_BUS_ERROR &&
            f[`WBL_RS_SECT_MSB:`WBL_RS_SECT_LSB] == 4'd0)
          rid_sectors[rid] &= ~pend[k].sect;
      end
      pend[k].next++;
      if (pend[k].next == pend[k].count) begin
        pend.delete(k);
      end else begin
        pend[k].due = cycle + $urandom_range(1, 4);
      end
    end else begin
      s_xrsp_valid <= 1'b0;
    end
  end
end

// fault unit model, drains a record within sixteen cycles
int fault_wait = 0;

always @(posedge clk) begin
  rec_t got;
  int found;
  if (!rst_n) begin
    m_fault_ready <= 1'b0;
    fault_wait = 0;
  end else begin
    if (m_fault_valid && m_fault_ready) begin
      got.tenant = m_fault_rec[`WBL_FR_TENANT_MSB:`WBL_FR_TENANT_LSB];
      got.warp = m_fault_rec[`WBL_FR_WARP_MSB:`WBL_FR_WARP_LSB];
      got.addr = m_fault_rec[`WBL_FR_ADDR_MSB:`WBL_FR_ADDR_LSB];
      got.scope = m_fault_rec[`WBL_FR_SCOPE_MSB:`WBL_FR_SCOPE_LSB];
      got.ptag = m_fault_rec[`WBL_FR_PTAG_MSB:`WBL_FR_PTAG_LSB];
      got.atag = m_fault_rec[`WBL_FR_ATAG_MSB:`WBL_FR_ATAG_LSB];
      got.op = m_fault_rec[`WBL_FR_OP_MSB:`WBL_FR_OP_LSB];
      got.async = m_fault_rec[`WBL_FR_ASYNC];
      if (m_fault_rec[`WBL_FR_SM_MSB:`WBL_FR_SM_LSB] != 4'(SM)) fail("fault record with wrong sm");
      found = -1;
      foreach (exp_rec[i]) if (found < 0 && exp_rec[i] == got) found = i;
      if (found < 0) begin
        fail($sformatf("unexpected fault record warp %0d addr %h ptag %h atag %h async %0d",
                       got.warp, got.addr, got.ptag, got.atag, got.async));
      end else begin
        exp_rec.delete(found);
      end
    end
    fault_wait = m_fault_valid && !m_fault_ready ? fault_wait + 1 : 0;
    m_fault_ready <= ($urandom_range(0, 3) == 0) || (fault_wait >= 12);
  end
end

// monitors
int stalls = 0;
int copies = 0;
int merges = 0;
int installs = 0;
int flashes = 0;
int records = 0;
bit trace = 0;
initial trace = $test$plusargs("trace");

always @(posedge clk) begin
  if (trace && rst_n) begin
    if (s_req_valid && s_req_ready)
      $display("%0d accept id %0d warp %0d op %0d sem %0d scope %0d line %h sect %h", cycle, drive.id, drive.warp, drive.op, drive.sem, drive.scope, drive.line, drive.sectors);
    if (m_rsp_valid) $display("%0d response id %0d status %0d", cycle, m_rsp_id, m_rsp_status);
    if (m_xreq_valid && m_xreq_ready)
      $display("%0d flit rid %h op %0d line %h sect %h", cycle, m_xreq_flit[`WBL_RQ_RID_MSB:`WBL_RQ_RID_LSB],
               m_xreq_flit[`WBL_RQ_OP_MSB:`WBL_RQ_OP_LSB], m_xreq_flit[`WBL_RQ_LINE_MSB:`WBL_RQ_LINE_LSB],
               m_xreq_flit[`WBL_RQ_SECT_MSB:`WBL_RQ_SECT_LSB]);
    if (s_xrsp_valid)
      $display("%0d fill rid %h sect %h last %0d", cycle, s_xrsp_flit[`WBL_RS_RID_MSB:`WBL_RS_RID_LSB],
               s_xrsp_flit[`WBL_RS_SECT_MSB:`WBL_RS_SECT_LSB], s_xrsp_flit[`WBL_RS_LAST]);
  end
end

always @(posedge clk) begin
  if (rst_n && dut.flash && s_xrsp_valid && s_xrsp_flit[`WBL_RS_RID_MSB-:2] == 2'b00) coincide++;
  if (rst_n && dut.waiting) contention++;
  if (rst_n && dut.u_lookup.stall) stalls++;
  if (rst_n && dut.copy_valid) copies++;
  if (rst_n && dut.merge_valid) merges++;
  if (rst_n && dut.u_lookup.ins_valid) installs++;
  if (rst_n && dut.flash) flashes++;
  if (rst_n && m_fault_valid && m_fault_ready) records++;
end
