typedef struct {
  logic [`WBL_REQ_FLIT_W-1:0] flit;
  int flits;
  logic [`WBL_REQ_FLIT_W-1:0] flit1;
} pending_t;

typedef struct {
  int tenant;
  logic [2:0] op;
  logic [29:0] local_line;
  longint t_done;
  int latency;
  logic [1:0] status;
} done_t;

// request queues, outstanding requests and response checking of the slice testbench
class slice_env;
  slice_model model;
  wbl_ref_model ref_model;
  int slice;
  string test_name;
  longint cycle;
  int errors;
  pending_t send_queue[8][$];
  int credits[8];
  bit tenant_hold[8];
  req_t outstanding[int];
  bit rid_busy[16][128];
  int next_src[8];
  done_t done_log[$];
  int rsp_flits;
  logic [`WBL_REQ_FLIT_W-1:0] early_flit;
  bit trace;
  int max_errors;
  // atomics whose order between channels the model cannot know keep their old values here
  bit amo_unordered;
  logic [63:0] amo_olds[$];
  // memory changed behind the slice: the SM-level reference model cannot follow, so requests
  // issued from then on are checked against the slice model only
  bit host_writes;

  function new(input slice_model m, input wbl_ref_model rm, input int s, input string name);
    model = m;
    ref_model = rm;
    slice = s;
    test_name = name;
    errors = 0;
    rsp_flits = 0;
    cycle = 0;
    trace = $test$plusargs("trace");
    if (!$value$plusargs("max_errors=%d", max_errors)) max_errors = 20;
    clear();
  endfunction

  function void clear();
    for (int t = 0; t < 8; t++) begin
      send_queue[t].delete();
      credits[t] = `WBL_CHANNEL_FLITS;
      next_src[t] = 0;
      tenant_hold[t] = 0;
    end
    outstanding.delete();
    amo_unordered = 0;
    amo_olds.delete();
    for (int s = 0; s < 16; s++) for (int r = 0; r < 128; r++) rid_busy[s][r] = 0;
  endfunction

  function void fail(input string msg);
    errors++;
    $display("[%0d] ERROR %s: %s", cycle, test_name, msg);
    if (errors > max_errors) $fatal(1, "TEST FAILED: too many errors");
  endfunction

  static function logic [127:0] sector_be(input logic [3:0] sect);
    logic [127:0] be;
    for (int s = 0; s < 4; s++) be[32*s+:32] = sect[s] ? '1 : '0;
    return be;
  endfunction

  static function logic [1023:0] random_line();
    logic [1023:0] d;
    for (int i = 0; i < 32; i++) d[32*i+:32] = $urandom();
    return d;
  endfunction

  static function logic [3:0] sectors_of(input logic [127:0] be);
    logic [3:0] s;
    for (int i = 0; i < 4; i++) s[i] = |be[32*i+:32];
    return s;
  endfunction

  static function string op_name(input logic [2:0] op);
    case (op)
      `WBL_OP_LOAD: return "LOAD";
      `WBL_OP_STORE: return "STORE";
      `WBL_OP_ATOMIC: return "ATOMIC";
      `WBL_OP_TAG_STORE: return "TAG_STORE";
      `WBL_OP_MARKER: return "MARKER";
      default: return "OP?";
    endcase
  endfunction

  function logic [32:0] line_of(input logic [29:0] local_line);
    logic [2:0] s = 3'(slice) ^ local_line[2:0] ^ local_line[5:3] ^ local_line[8:6] ^ local_line[11:9];
    return {local_line, s};
  endfunction

  function int key_of(input int src, input int rid);
    return src * 128 + rid;
  endfunction

  function int alloc_rid(input int tenant, output int src);
    for (int attempt = 0; attempt < 2; attempt++) begin
      src = 2 * tenant + next_src[tenant];
      next_src[tenant] ^= 1;
      for (int r = 0; r < 128; r++) begin
        if (!rid_busy[src][r]) begin
          rid_busy[src][r] = 1;
          return r;
        end
      end
    end
    return -1;
  endfunction

  function int queued();
    int n = 0;
    for (int t = 0; t < 8; t++) n += send_queue[t].size();
    return n;
  endfunction

  function logic [`WBL_REQ_FLIT_W-1:0] make_flit(input req_t r, input int half, input int two);
    logic [`WBL_REQ_FLIT_W-1:0] f;
    f = '0;
    f[`WBL_RQ_SRC_MSB:`WBL_RQ_SRC_LSB] = 4'(r.src);
    f[`WBL_RQ_RID_MSB:`WBL_RQ_RID_LSB] = 7'(r.rid);
    f[`WBL_RQ_TENANT_MSB:`WBL_RQ_TENANT_LSB] = 3'(r.tenant);
    f[`WBL_RQ_WARP_MSB:`WBL_RQ_WARP_LSB] = 6'(r.warp);
    f[`WBL_RQ_OP_MSB:`WBL_RQ_OP_LSB] = r.op;
    f[`WBL_RQ_SEM_MSB:`WBL_RQ_SEM_LSB] = r.sem;
    f[`WBL_RQ_SCOPE_MSB:`WBL_RQ_SCOPE_LSB] = r.scope;
    f[`WBL_RQ_AMO_MSB:`WBL_RQ_AMO_LSB] = r.amo;
    f[`WBL_RQ_AMOW] = r.amow;
    f[`WBL_RQ_LINE_MSB:`WBL_RQ_LINE_LSB] = r.line;
    f[`WBL_RQ_SECT_MSB:`WBL_RQ_SECT_LSB] = r.sect;
    f[`WBL_RQ_HALF] = half[0];
    f[`WBL_RQ_TWO] = two[0];
    f[`WBL_RQ_PTAG_MSB:`WBL_RQ_PTAG_LSB] = r.ptag;
    if (r.op == `WBL_OP_STORE) begin
      f[`WBL_RQ_DATA_MSB:`WBL_RQ_DATA_LSB] = r.data[512*half+:512];
      f[`WBL_RQ_BE_MSB:`WBL_RQ_BE_LSB] = r.be[64*half+:64];
    end else if (r.op == `WBL_OP_ATOMIC) begin
      f[`WBL_RQ_DATA_MSB:`WBL_RQ_DATA_LSB] = r.data[511:0];
      f[`WBL_RQ_BE_MSB:`WBL_RQ_BE_LSB] = r.be[64*half+:64];
    end
    return f;
  endfunction

  // build a request, compute its expected answer and queue its flits; 0 when no rid is free
  function bit try_issue(input int tenant, input logic [2:0] op, input logic [29:0] local_line,
                         input logic [3:0] sect, input logic [127:0] be, input logic [1023:0] data,
                         input logic [3:0] ptag, input logic [1:0] sem, input logic [1:0] scope,
                         input bit early, input logic [3:0] amo = 0, input bit amow = 0);
    req_t r;
    pending_t p;
    int src;
    int rid;
    rid = alloc_rid(tenant, src);
    if (rid < 0) return 0;
    r = '{default: '0};
    r.tenant = tenant;
    r.src = src;
    r.rid = rid;
    r.warp = rid % 48;
    r.op = op;
    r.sem = sem;
    r.scope = scope;
    r.local_line = local_line;
    r.line = line_of(local_line);
    r.sect = sect;
    r.be = be;
    r.data = data;
    r.ptag = ptag;
    r.amo = amo;
    r.amow = amow;
    r.check_data = !(amo_unordered && op == `WBL_OP_ATOMIC);
    model.apply(r);
    r.t_issue = cycle;
    r.t_first = -1;
    r.t_in = -1;
    r.next_half = 0;
    r.ref_handle = -1;
    outstanding[key_of(src, rid)] = r;
    if (trace)
      $display(
          "[%0d] issue %s t%0d local %h sect %b be %h ptag %h sem %0d scope %0d src %0d rid %0d -> status %0d atags %h fsect %0d fatag %h",
          cycle,
          op_name(
              op
          ),
          tenant,
          local_line,
          sect,
          be,
          ptag,
          sem,
          scope,
          src,
          rid,
          r.exp_status,
          r.exp_atags,
          r.exp_fsect,
          r.exp_fatag
      );
    p.flits = 1;
    p.flit1 = '0;
    if (op == `WBL_OP_STORE && |be[63:0] && |be[127:64]) begin
      p.flits = 2;
      p.flit  = make_flit(r, 0, 1);
      p.flit1 = make_flit(r, 1, 1);
    end else if (op == `WBL_OP_STORE || op == `WBL_OP_ATOMIC) begin
      p.flit = make_flit(r, |be[127:64] ? 1 : 0, 0);
    end else begin
      p.flit = make_flit(r, 0, 0);
    end
    if (early) begin
      early_flit = p.flit;
      credits[tenant] -= 1;
    end else begin
      send_queue[tenant].push_back(p);
    end
    return 1;
  endfunction

  // the request reaches the slice: the reference model sees it in channel order, with one
  // SM per tenant so that a tenant's requests are ordered as on its channel
  function void flit_in(input int src, input int rid);
    int k = key_of(src, rid);
    if (outstanding.exists(k) && outstanding[k].t_in < 0) begin
      req_t r = outstanding[k];
      wbl_req_t q;
      q.sm = r.tenant;
      q.id = {src[0], 7'(rid)};
      q.warp = 6'(r.warp);
      q.tenant = 3'(r.tenant);
      q.op = r.op;
      q.sem = r.sem;
      q.scope = r.scope;
      q.amo_op = r.amo;
      q.amo_wide = r.amow;
      q.line = r.line;
      q.sectors = r.sect;
      q.be = r.be;
      q.data = r.data;
      q.ptag = r.ptag;
      r.t_in = cycle;
      if (trace) $display("[%0d] in src %0d rid %0d", cycle, src, rid);
      // markers exist only between the L1 and the slices, so the SM-level model never sees them
      if (r.op != `WBL_OP_MARKER) r.ref_handle = host_writes ? -2 : ref_model.accept(q, cycle);
      outstanding[k] = r;
    end
  endfunction

  // the answer as the requesting L1 would hand it to its SM
  function void answer_reference(input req_t r, input logic [1:0] status);
    wbl_rsp_t a;
    logic [1:0] mode = ref_model.check_mode[r.tenant];
    bit l1_checked = (r.op == `WBL_OP_LOAD) &&
        !(r.sem == `WBL_SEM_ACQUIRE && r.scope != `WBL_SCOPE_CTA);
    a.id = {r.src[0], 7'(r.rid)};
    a.warp = 6'(r.warp);
    a.status = status;
    a.sectors = (r.op == `WBL_OP_LOAD || r.op == `WBL_OP_ATOMIC) ? r.sect : 4'b0;
    a.data = (r.op == `WBL_OP_LOAD) ? r.rsp_data : '0;
    if (r.op == `WBL_OP_ATOMIC) a.data[63:0] = r.amow ? r.rsp_old : {32'b0, r.rsp_old[31:0]};
    a.atags = (r.op == `WBL_OP_LOAD) ? r.rsp_atags : '0;
    a.fault_addr = '0;
    a.fault_scope = '0;
    a.fault_ptag = '0;
    a.fault_atag = '0;
    if (l1_checked && status == `WBL_ST_OKAY && mode == `WBL_MODE_SYNC) begin
      for (int s = 3; s >= 0; s--) begin
        if (r.sect[s] && r.rsp_atags[4*s+:4] != r.ptag) begin
          a.status = `WBL_ST_TAG_FAULT;
          a.fault_addr = {r.line, 2'(s), 5'b0};
          a.fault_atag = r.rsp_atags[4*s+:4];
        end
      end
    end else if (status == `WBL_ST_TAG_FAULT) begin
      a.fault_addr = {r.line, r.rsp_fsect, 5'b0};
      a.fault_atag = r.rsp_fatag;
    end
    if (a.status == `WBL_ST_TAG_FAULT) begin
      a.fault_scope = r.scope;
      a.fault_ptag  = r.ptag;
    end
    // the l1 answers OKAY when the slice performed the faulting store
    if (a.status == `WBL_ST_TAG_FAULT &&
        ((r.op == `WBL_OP_STORE && r.rsp_async) || (l1_checked && mode == `WBL_MODE_ASYNC)))
      a.status = `WBL_ST_OKAY;
    for (int s = 0; s < 4; s++) begin
      if (!a.sectors[s] && r.op == `WBL_OP_LOAD) begin
        a.data[256*s+:256] = '0;
        a.atags[4*s+:4] = '0;
      end
    end
    if (a.status != `WBL_ST_OKAY) begin
      a.sectors = '0;
      a.data = '0;
      a.atags = '0;
    end
    if (a.status != `WBL_ST_TAG_FAULT) begin
      a.fault_addr  = '0;
      a.fault_scope = '0;
      a.fault_ptag  = '0;
      a.fault_atag  = '0;
    end
    if (r.op == `WBL_OP_MARKER || r.ref_handle == -2) return;
    if (r.ref_handle >= 0) ref_model.answer(r.ref_handle, a, cycle);
    else fail($sformatf("%s rid %0d answered before it reached the slice", op_name(r.op), r.rid));
  endfunction

  function void report_stuck(input int limit);
    foreach (outstanding[k]) begin
      fail($sformatf(
           "no response: %s tenant %0d line %h sect %b rid %0d src %0d issued at %0d",
           op_name(
               outstanding[k].op
           ),
           outstanding[k].tenant,
           outstanding[k].line,
           outstanding[k].sect,
           outstanding[k].rid,
           outstanding[k].src,
           outstanding[k].t_issue
           ));
      break;
    end
    fail($sformatf(
         "%0d requests unanswered, %0d unsent after %0d cycles", outstanding.size(), queued(), limit
         ));
    clear();
  endfunction

  // one response flit against the expected answer
  function void check_flit(input logic [`WBL_RSP_FLIT_W-1:0] f);
    int dst = int'(f[`WBL_RS_DST_MSB:`WBL_RS_DST_LSB]);
    int rid = int'(f[`WBL_RS_RID_MSB:`WBL_RS_RID_LSB]);
    int k = key_of(dst, rid);
    logic [1:0] status = f[`WBL_RS_STATUS_MSB:`WBL_RS_STATUS_LSB];
    bit async = f[`WBL_RS_ASYNC];
    int half = int'(f[`WBL_RS_HALF]);
    bit last = f[`WBL_RS_LAST];
    logic [3:0] sect = f[`WBL_RS_SECT_MSB:`WBL_RS_SECT_LSB];
    logic [15:0] atags = f[`WBL_RS_ATAGS_MSB:`WBL_RS_ATAGS_LSB];
    logic [511:0] data = f[`WBL_RS_DATA_MSB:`WBL_RS_DATA_LSB];
    req_t r;
    string who;
    rsp_flits++;
    if (trace)
      $display(
          "[%0d] flit dst %0d rid %0d status %0d half %0d last %0b sect %b atags %h fsect %0d fatag %h data %h",
          cycle,
          dst,
          rid,
          status,
          half,
          last,
          sect,
          atags,
          f[`WBL_RS_FSECT_MSB:`WBL_RS_FSECT_LSB],
          f[`WBL_RS_FATAG_MSB:`WBL_RS_FATAG_LSB],
          data[63:0]
      );
    if (!outstanding.exists(k)) begin
      fail($sformatf("response flit for unknown dst %0d rid %0d", dst, rid));
      return;
    end
    r = outstanding[k];
    who = $sformatf(
        "%s tenant %0d line %h (local %h) sect %b ptag %h rid %0d issued at %0d",
        op_name(
            r.op
        ),
        r.tenant,
        r.line,
        r.local_line,
        r.sect,
        r.ptag,
        r.rid,
        r.t_issue
    );
    if (r.t_first < 0) r.t_first = cycle;
    r.rsp_data[512*half+:512] = data;
    for (int s = 0; s < 4; s++) if (sect[s]) r.rsp_atags[4*s+:4] = atags[4*s+:4];
    r.rsp_fsect = f[`WBL_RS_FSECT_MSB:`WBL_RS_FSECT_LSB];
    r.rsp_fatag = f[`WBL_RS_FATAG_MSB:`WBL_RS_FATAG_LSB];
    r.rsp_async = async;
    r.rsp_old   = data[63:0];
    if (status != r.exp_status)
      fail($sformatf("%s: status %0d, expected %0d", who, status, r.exp_status));
    else if (async != r.exp_async)
      fail($sformatf("%s: async %0b, expected %0b", who, async, r.exp_async));
    else if (status == `WBL_ST_TAG_FAULT) begin
      if (f[`WBL_RS_FSECT_MSB:`WBL_RS_FSECT_LSB] != r.exp_fsect ||
          f[`WBL_RS_FATAG_MSB:`WBL_RS_FATAG_LSB] != r.exp_fatag)
        fail($sformatf(
             "%s: fault sector %0d atag %h, expected sector %0d atag %h",
             who,
             f[`WBL_RS_FSECT_MSB:`WBL_RS_FSECT_LSB],
             f[`WBL_RS_FATAG_MSB:`WBL_RS_FATAG_LSB],
             r.exp_fsect,
             r.exp_fatag
             ));
    end
    if (status == `WBL_ST_OKAY && r.op == `WBL_OP_LOAD) begin
      logic [3:0] want = half ? {r.sect[3:2], 2'b00} : {2'b00, r.sect[1:0]};
      int want_half = r.next_half;
      if (want_half == 0 && r.sect[1:0] == 0) want_half = 1;
      if (half != want_half)
        fail($sformatf("%s: flit half %0d, expected %0d", who, half, want_half));
      if (sect != want) fail($sformatf("%s: flit sectors %b, expected %b", who, sect, want));
      for (int s = 0; s < 4; s++) begin
        if (want[s]) begin
          if (r.check_data && data[256*(s%2)+:256] != r.exp_data[256*s+:256])
            fail($sformatf(
                 "%s: sector %0d data %h..., expected %h...",
                 who,
                 s,
                 data[256*(s%2)+:64],
                 r.exp_data[256*s+:64]
                 ));
          if (atags[4*s+:4] != r.exp_atags[4*s+:4])
            fail($sformatf(
                 "%s: sector %0d atag %h, expected %h", who, s, atags[4*s+:4], r.exp_atags[4*s+:4]
                 ));
        end
      end
      r.next_half = half + 1;
      if (last != (half == 1 || r.sect[3:2] == 0))
        fail($sformatf("%s: last %0b on half %0d", who, last, half));
    end else if (r.op != `WBL_OP_LOAD) begin
      if (!last) fail($sformatf("%s: acknowledgment without last", who));
      if (sect != 0 && r.op != `WBL_OP_ATOMIC)
        fail($sformatf("%s: acknowledgment with sectors %b", who, sect));
      if (r.op == `WBL_OP_ATOMIC && status == `WBL_ST_OKAY) begin
        logic [63:0] want = r.amow ? r.exp_data[63:0] : {32'b0, r.exp_data[31:0]};
        logic [63:0] seen = r.amow ? data[63:0] : {32'b0, data[31:0]};
        if (!r.check_data) amo_olds.push_back(seen);
        else if (seen != want)
          fail($sformatf(
               "%s amo %0d wide %0b: old value %h, expected %h", who, r.amo, r.amow, seen, want));
        if (half != int'(|r.be[127:64])) fail($sformatf("%s: atomic response half %0d", who, half));
        for (int s = 0; s < 4; s++)
          if (atags[4*s+:4] != (r.sect[s] ? r.exp_atags[4*s+:4] : 4'h0))
            fail($sformatf("%s: atomic response atag %h in sector %0d, expected %h", who,
                           atags[4*s+:4], s, r.sect[s] ? r.exp_atags[4*s+:4] : 4'h0));
      end
    end
    if (last) begin
      done_t dn;
      dn.tenant = r.tenant;
      dn.op = r.op;
      dn.local_line = r.local_line;
      dn.t_done = cycle;
      dn.latency = int'(r.t_first - r.t_in);
      dn.status = status;
      done_log.push_back(dn);
      answer_reference(r, status);
      outstanding.delete(k);
      rid_busy[dst][rid] = 0;
    end else begin
      outstanding[k] = r;
    end
  endfunction
endclass
