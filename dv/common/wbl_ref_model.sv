package wbl_ref_model_pkg;

  localparam int NUM_SM = 16;
  localparam int NUM_WARP = 48;
  localparam int NUM_TENANT = 8;
  localparam longint NEVER = 64'h7fff_ffff_ffff_ffff;
  localparam int HOST = -2;

  localparam logic [2:0] OP_LOAD = 3'd0;
  localparam logic [2:0] OP_STORE = 3'd1;
  localparam logic [2:0] OP_ATOMIC = 3'd2;
  localparam logic [2:0] OP_TAG_STORE = 3'd3;
  localparam logic [2:0] OP_FENCE = 3'd4;

  localparam logic [1:0] SEM_RELAXED = 2'd0;
  localparam logic [1:0] SEM_ACQUIRE = 2'd1;
  localparam logic [1:0] SEM_RELEASE = 2'd2;
  localparam logic [1:0] SEM_ACQ_REL = 2'd3;

  localparam logic [1:0] SCOPE_CTA = 2'd0;
  localparam logic [1:0] SCOPE_GPU = 2'd1;
  localparam logic [1:0] SCOPE_SYS = 2'd2;

  localparam logic [1:0] ST_OKAY = 2'd0;
  localparam logic [1:0] ST_TAG_FAULT = 2'd1;
  localparam logic [1:0] ST_BUS_ERROR = 2'd2;
  localparam logic [1:0] ST_REQ_ERROR = 2'd3;

  localparam logic [1:0] MODE_OFF = 2'd0;
  localparam logic [1:0] MODE_SYNC = 2'd1;
  localparam logic [1:0] MODE_ASYNC = 2'd2;

  localparam logic [3:0] AMO_ADD = 4'd0;
  localparam logic [3:0] AMO_SMIN = 4'd1;
  localparam logic [3:0] AMO_SMAX = 4'd2;
  localparam logic [3:0] AMO_UMIN = 4'd3;
  localparam logic [3:0] AMO_UMAX = 4'd4;
  localparam logic [3:0] AMO_AND = 4'd5;
  localparam logic [3:0] AMO_OR = 4'd6;
  localparam logic [3:0] AMO_XOR = 4'd7;
  localparam logic [3:0] AMO_XCHG = 4'd8;
  localparam logic [3:0] AMO_CAS = 4'd9;
  localparam logic [3:0] AMO_FADD = 4'd10;

  typedef struct {
    int          sm;
    logic [7:0]  id;
    logic [5:0]  warp;
    logic [2:0]  tenant;
    logic [2:0]  op;
    logic [1:0]  sem;
    logic [1:0]  scope;
    logic [3:0]  amo_op;
    logic        amo_wide;
    logic [32:0] line;
    logic [3:0]  sectors;
    logic [127:0] be;
    logic [1023:0] data;
    logic [3:0]  ptag;
  } wbl_req_t;

  typedef struct {
    logic [7:0]  id;
    logic [5:0]  warp;
    logic [1:0]  status;
    logic [3:0]  sectors;
    logic [1023:0] data;
    logic [15:0] atags;
    logic [39:0] fault_addr;
    logic [1:0]  fault_scope;
    logic [3:0]  fault_ptag;
    logic [3:0]  fault_atag;
  } wbl_rsp_t;

  // address map
  function automatic logic [2:0] slice_of(input logic [32:0] line);
    return line[2:0] ^ line[5:3] ^ line[8:6] ^ line[11:9] ^ line[14:12];
  endfunction

  function automatic logic [29:0] local_of(input logic [32:0] line);
    return line[32:3];
  endfunction

  function automatic logic [32:0] line_of(input logic [2:0] slice, input logic [29:0] local_line);
    return {local_line, slice ^ local_line[2:0] ^ local_line[5:3] ^ local_line[8:6] ^
            local_line[11:9]};
  endfunction

  function automatic logic [36:0] data_addr_of(input logic [32:0] line);
    return {line[32:3], 7'b0};
  endfunction

  function automatic logic [36:0] tag_line_addr_of(input logic [36:0] tag_base,
                                                   input logic [29:0] local_line);
    return tag_base + 37'({local_line[29:5], 6'b0});
  endfunction

  // bit position of sector s of a local line inside its 64 B tag line
  function automatic int tag_bit_of(input logic [29:0] local_line, input int s);
    return int'(local_line[4:0]) * 16 + s * 4;
  endfunction

  // contents of never-written memory: 64-bit word at channel-local byte address a (a[2:0] = 0),
  // the same function as the testbench AXI memory
  function automatic logic [63:0] init_word(input int channel, input logic [36:0] a);
    logic [63:0] k;
    logic [63:0] w;
    k = (64'(channel) << 37) | 64'(a);
    w = k * 64'h9E37_79B9_7F4A_7C15;
    return w ^ (w >> 29);
  endfunction

  function automatic logic [1023:0] init_line_data(input logic [32:0] line);
    logic [1023:0] d;
    logic [36:0] base;
    int ch;
    ch = int'(slice_of(line));
    base = data_addr_of(line);
    for (int j = 0; j < 16; j++) d[64*j+:64] = init_word(ch, base + 37'(8 * j));
    return d;
  endfunction

  function automatic logic [15:0] init_line_tags(input logic [36:0] tag_base,
                                                 input logic [32:0] line);
    logic [15:0] t;
    logic [36:0] a;
    logic [63:0] w;
    int bit_pos;
    int ch;
    ch = int'(slice_of(line));
    bit_pos = tag_bit_of(local_of(line), 0);
    a = tag_line_addr_of(tag_base, local_of(line)) + 37'(bit_pos / 64 * 8);
    w = init_word(ch, a);
    t = w[bit_pos%64+:16];
    return t;
  endfunction

  // malformed request rules of the sm port
  function automatic bit malformed(input wbl_req_t r);
    logic [127:0] sector_bytes;
    for (int s = 0; s < 4; s++) sector_bytes[32*s+:32] = {32{r.sectors[s]}};
    if (r.op > OP_FENCE) return 1;
    if (r.scope == 2'd3) return 1;
    case (r.op)
      OP_LOAD: begin
        if (r.sectors == 4'b0) return 1;
        if ((r.be & ~sector_bytes) != '0) return 1;
        if (r.sem == SEM_RELEASE || r.sem == SEM_ACQ_REL) return 1;
      end
      OP_STORE: begin
        if ((r.be & ~sector_bytes) != '0) return 1;
        if (r.be == '0) return 1;
        if (r.sem == SEM_ACQUIRE || r.sem == SEM_ACQ_REL) return 1;
      end
      OP_TAG_STORE: begin
        if (r.sectors == 4'b0) return 1;
        if (r.sem == SEM_ACQUIRE || r.sem == SEM_ACQ_REL) return 1;
      end
      OP_ATOMIC: begin
        int first;
        int bytes;
        logic [127:0] element;
        if (r.amo_op > AMO_FADD) return 1;
        if (r.amo_op == AMO_FADD && r.amo_wide) return 1;
        bytes = r.amo_wide ? 8 : 4;
        first = -1;
        for (int i = 0; i < 128; i++)
        if (r.be[i]) begin
          first = i;
          break;
        end
        if (first < 0 || first % bytes != 0) return 1;
        element = '0;
        for (int i = 0; i < bytes; i++) element[first+i] = 1'b1;
        if (r.be != element) return 1;
        if (r.sectors != (4'b1 << (first / 32))) return 1;
      end
      OP_FENCE: begin
        if (r.sem == SEM_RELAXED) return 1;
      end
      default: return 1;
    endcase
    return 0;
  endfunction

  // fp32 through double: the double sum of two floats is exact enough that one rounding to
  // float gives the round-to-nearest-even result
  function automatic real float_to_real(input logic [31:0] f);
    logic [63:0] d;
    logic [7:0] e;
    logic [22:0] m;
    int shift;
    e = f[30:23];
    m = f[22:0];
    if (e == 8'hff) d = {f[31], 11'h7ff, m, 29'b0};
    else if (e == 0 && m == 0) d = {f[31], 63'b0};
    else if (e == 0) begin
      shift = 0;
      while (!m[22]) begin
        m = m << 1;
        shift++;
      end
      m = m << 1;
      d = {f[31], 11'(1023 - 126 - 1 - shift), m, 29'b0};
    end else d = {f[31], 11'(int'(e) - 127 + 1023), m, 29'b0};
    return $bitstoreal(d);
  endfunction

  function automatic logic [31:0] real_to_float(input real x);
    logic [63:0] d;
    logic [63:0] sig;
    logic [63:0] kept;
    logic [63:0] rem;
    logic [63:0] half;
    int e;
    int shift;
    d = $realtobits(x);
    if (d[62:52] == 11'h7ff) return {d[63], 8'hff, (d[51:0] != 0) ? {1'b1, d[50:29]} : 23'b0};
    if (d[62:52] == 0) return {d[63], 31'b0};
    e = int'(d[62:52]) - 1023;
    if (e > 127) return {d[63], 8'hff, 23'b0};
    sig = {11'b0, 1'b1, d[51:0]};
    shift = (e >= -126) ? 29 : 29 + (-126 - e);
    if (shift >= 54) return {d[63], 31'b0};
    kept = sig >> shift;
    rem = sig & ((64'd1 << shift) - 1);
    half = 64'd1 << (shift - 1);
    if (rem > half || (rem == half && kept[0])) kept = kept + 1;
    if (e >= -126) kept = kept + (64'(e + 126) << 23);
    if (kept >= 64'h7f80_0000) return {d[63], 8'hff, 23'b0};
    return {d[63], kept[30:0]};
  endfunction

  function automatic bit is_nan32(input logic [31:0] f);
    return f[30:23] == 8'hff && f[22:0] != 0;
  endfunction

  // every nan result is the default nan, payloads and signs are not propagated
  function automatic logic [31:0] fadd32(input logic [31:0] a, input logic [31:0] b);
    logic [31:0] r;
    if (is_nan32(a) || is_nan32(b)) return 32'h7fc0_0000;
    r = real_to_float(float_to_real(a) + float_to_real(b));
    if (is_nan32(r)) return 32'h7fc0_0000;
    return r;
  endfunction

  // result of an atomic on its old element value
  function automatic logic [63:0] amo_result(input logic [3:0] op, input bit wide,
                                             input logic [63:0] old, input logic [63:0] operand,
                                             input logic [63:0] compare);
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] r;
    a = wide ? old : {32'b0, old[31:0]};
    b = wide ? operand : {32'b0, operand[31:0]};
    case (op)
      AMO_ADD: r = a + b;
      AMO_SMIN:
      r = wide ? (($signed(a) < $signed(b)) ? a : b) :
          (($signed(a[31:0]) < $signed(b[31:0])) ? a : b);
      AMO_SMAX:
      r = wide ? (($signed(a) > $signed(b)) ? a : b) :
          (($signed(a[31:0]) > $signed(b[31:0])) ? a : b);
      AMO_UMIN: r = (a < b) ? a : b;
      AMO_UMAX: r = (a > b) ? a : b;
      AMO_AND: r = a & b;
      AMO_OR: r = a | b;
      AMO_XOR: r = a ^ b;
      AMO_XCHG: r = b;
      AMO_CAS: r = (a == (wide ? compare : {32'b0, compare[31:0]})) ? b : a;
      AMO_FADD: begin
        r = {32'b0, fadd32(a[31:0], b[31:0])};
      end
      default: r = a;
    endcase
    return wide ? r : {32'b0, r[31:0]};
  endfunction

  // visibility horizon of one sm: every write performed before time g, every write of
  // sm x accepted before hb[x], and every host write to a system line before time sys
  typedef struct {
    longint g;
    longint sys;
    longint hb[NUM_SM];
  } horizon_t;

  function automatic horizon_t horizon_merge(input horizon_t a, input horizon_t b);
    horizon_t m;
    m.g = (a.g > b.g) ? a.g : b.g;
    m.sys = (a.sys > b.sys) ? a.sys : b.sys;
    for (int i = 0; i < NUM_SM; i++) m.hb[i] = (a.hb[i] > b.hb[i]) ? a.hb[i] : b.hb[i];
    return m;
  endfunction

  function automatic horizon_t horizon_zero();
    horizon_t h;
    h.g = 0;
    h.sys = 0;
    foreach (h.hb[i]) h.hb[i] = 0;
    return h;
  endfunction

  localparam int KIND_DATA = 0;
  localparam int KIND_TAG = 1;
  localparam int KIND_UNKNOWN = 2;

  // one write in a line's history; a request that writes data and is not yet answered is
  // kept with done = 0 and counts as a possible value
  class wbl_write;
    int kind;
    int sm;
    int warp;
    longint accepted;
    longint answered;
    bit done;
    bit dead;
    bit resolved;
    bit value_known;
    logic [127:0] be;
    logic [1023:0] data;
    logic [3:0] tag_sectors;
    logic [3:0] tag;
    bit releases;
    horizon_t release_horizon;

    // a write accepted at t; one that is performed at once (host write, reset) is also answered
    function new(input int write_kind, input int source, input int warp_index, input longint t,
                 input bit performed);
      kind = write_kind;
      sm = source;
      warp = warp_index;
      accepted = t;
      answered = performed ? t : NEVER;
      done = performed;
      dead = 0;
      resolved = performed;
      value_known = 1;
      be = '0;
      data = '0;
      tag_sectors = '0;
      tag = '0;
      releases = 0;
    endfunction
  endclass

  class wbl_line_state;
    logic [32:0] line;
    logic [1023:0] init_data;
    logic [15:0] init_tags;
    wbl_write history[$];
  endclass

  // one request in flight
  class wbl_txn;
    int handle;
    wbl_req_t req;
    longint accepted;
    longint answered;
    bit answered_flag;
    bit checked;
    wbl_rsp_t rsp;
    wbl_write write;
    bit malformed;
    bit slice_level;
    logic [1:0] mode;
  endclass

  typedef struct {
    longint from;
    horizon_t h;
  } horizon_step_t;

  class wbl_ref_model;
    logic [36:0] tag_base;
    logic [1:0] check_mode[NUM_TENANT];
    logic [36:0] read_error_lo[8];
    logic [36:0] read_error_hi[8];
    bit unknown_read_error[8];
    logic [32:0] sys_base[NUM_TENANT];
    logic [32:0] sys_limit[NUM_TENANT];

    wbl_line_state lines[logic [32:0]];
    wbl_txn txns[int];
    wbl_txn waiting[$];
    int next_handle;

    horizon_step_t sm_steps[NUM_SM][$];
    int sm_tenant[NUM_SM];
    horizon_t warp_release[NUM_SM][NUM_WARP];
    bit warp_release_valid[NUM_SM][NUM_WARP];
    horizon_t warp_observed[NUM_SM][NUM_WARP];

    int errors;
    int max_errors_printed;
    longint checked_count;
    longint status_count[4];
    bit verbose;

    function new();
      tag_base = '0;
      foreach (check_mode[t]) begin
        check_mode[t] = MODE_OFF;
        sys_base[t] = '1;
        sys_limit[t] = '0;
      end
      for (int c = 0; c < 8; c++) begin
        read_error_lo[c] = '1;
        read_error_hi[c] = '0;
        unknown_read_error[c] = 0;
      end
      next_handle = 1;
      errors = 0;
      max_errors_printed = 40;
      checked_count = 0;
      foreach (status_count[i]) status_count[i] = 0;
      verbose = 0;
      for (int s = 0; s < NUM_SM; s++) begin
        sm_tenant[s] = -1;
        for (int w = 0; w < NUM_WARP; w++) begin
          warp_release_valid[s][w] = 0;
          warp_observed[s][w] = horizon_zero();
        end
      end
    endfunction

    // configuration
    function void set_tag_base(input logic [36:0] base);
      tag_base = base;
    endfunction

    function void set_check_mode(input int tenant, input logic [1:0] mode);
      check_mode[tenant] = mode;
    endfunction

    function void set_sys_window(input int tenant, input logic [32:0] base,
                                 input logic [32:0] limit);
      sys_base[tenant] = base;
      sys_limit[tenant] = limit;
    endfunction

    function bit in_sys_window(input int tenant, input logic [32:0] line);
      if (tenant < 0) return 0;
      return sys_base[tenant] <= line && line <= sys_limit[tenant];
    endfunction

    // a host write to memory behind the block at cycle t, as done by the testbench through the
    // memory model's backdoor; it is performed at once and never dies
    function void host_write(input logic [32:0] line, input logic [127:0] be,
                             input logic [1023:0] data, input longint t);
      wbl_line_state ls;
      wbl_write w;
      ls = line_state(line);
      w = new(KIND_DATA, HOST, 0, t, 1);
      w.be = be;
      w.data = data;
      ls.history.push_back(w);
    endfunction

    // reads of channel-local bytes lo..hi fail (BUS_ERROR is then allowed for a request that
    // needs that data or tag line); pct > 0 marks the whole channel as possibly failing
    function void set_read_error(input int channel, input logic [36:0] lo,
                                 input logic [36:0] hi, input int pct);
      read_error_lo[channel] = lo;
      read_error_hi[channel] = hi;
      unknown_read_error[channel] = (pct > 0);
    endfunction

    function void report(input string msg);
      errors++;
      if (errors <= max_errors_printed) $display("REFMODEL ERROR: %s", msg);
      if (errors == max_errors_printed + 1) $display("REFMODEL: further errors not printed");
    endfunction

    function wbl_line_state line_state(input logic [32:0] line);
      if (!lines.exists(line)) begin
        wbl_line_state ls = new();
        ls.line = line;
        ls.init_data = init_line_data(line);
        ls.init_tags = init_line_tags(tag_base, line);
        lines[line] = ls;
      end
      return lines[line];
    endfunction

    // horizon of sm s for a request accepted at time t
    function horizon_t horizon_at(input int s, input longint t);
      horizon_t h;
      h = horizon_zero();
      foreach (sm_steps[s][i]) if (sm_steps[s][i].from <= t) h = horizon_merge(h, sm_steps[s][i].h);
      h.hb[s] = t;
      return h;
    endfunction

    function void add_step(input int s, input longint from, input horizon_t h);
      horizon_step_t step;
      step.from = from;
      step.h = h;
      sm_steps[s].push_back(step);
    endfunction

    function bit line_read_error(input logic [32:0] line);
      int ch;
      logic [36:0] a;
      logic [36:0] t;
      ch = int'(slice_of(line));
      if (unknown_read_error[ch]) return 1;
      a = data_addr_of(line);
      t = tag_line_addr_of(tag_base, local_of(line));
      if (read_error_lo[ch] <= read_error_hi[ch]) begin
        if (a + 37'd127 >= read_error_lo[ch] && a <= read_error_hi[ch]) return 1;
        if (t + 37'd63 >= read_error_lo[ch] && t <= read_error_hi[ch]) return 1;
      end
      return 0;
    endfunction

    // sm port events

    // a request was accepted at cycle t; returns the handle to pass to answer()
    function int accept(input wbl_req_t req, input longint t);
      wbl_txn x;
      int s;
      x = new();
      s = req.sm;
      x.handle = next_handle++;
      x.req = req;
      x.accepted = t;
      x.answered = NEVER;
      x.answered_flag = 0;
      x.checked = 0;
      x.malformed = malformed(req);
      x.mode = check_mode[req.tenant];
      x.slice_level = (req.op != OP_LOAD) ||
          ((req.sem == SEM_ACQUIRE) && (req.scope == SCOPE_GPU || req.scope == SCOPE_SYS));

      // a tenant switch flash-invalidates the l1 before the new tenant is served
      if (!x.malformed && sm_tenant[s] != int'(req.tenant)) begin
        horizon_t h;
        h = horizon_zero();
        h.g = t;
        if (sm_tenant[s] >= 0) add_step(s, t, h);
        sm_tenant[s] = int'(req.tenant);
      end

      if (!x.malformed && (req.op == OP_STORE || req.op == OP_TAG_STORE ||
                           req.op == OP_ATOMIC)) begin
        wbl_line_state ls;
        wbl_write w;
        ls = line_state(req.line);
        w = new((req.op == OP_TAG_STORE) ? KIND_TAG : KIND_DATA, s, int'(req.warp), t, 0);
        w.tag = req.ptag;
        if (req.op == OP_TAG_STORE) begin
          w.tag_sectors = req.sectors;
        end else begin
          w.be = req.be;
          w.data = req.data;
          w.value_known = (req.op != OP_ATOMIC);
        end
        if (req.sem == SEM_RELEASE || req.sem == SEM_ACQ_REL) begin
          if (req.scope != SCOPE_CTA) begin
            w.releases = 1;
            w.release_horizon = horizon_at(s, t);
          end
        end else if (warp_release_valid[s][req.warp]) begin
          w.releases = 1;
          w.release_horizon = warp_release[s][req.warp];
        end
        ls.history.push_back(w);
        x.write = w;
      end
      txns[x.handle] = x;
      return x.handle;
    endfunction

    // the response of a request arrived at cycle t; checks run once every write it could
    // depend on has been answered
    function void answer(input int handle, input wbl_rsp_t rsp, input longint t);
      wbl_txn x;
      if (!txns.exists(handle)) begin
        report($sformatf("response for unknown handle %0d", handle));
        return;
      end
      x = txns[handle];
      if (x.answered_flag) begin
        report($sformatf("second response for sm %0d id %0d", x.req.sm, x.req.id));
        return;
      end
      x.answered_flag = 1;
      x.answered = t;
      x.rsp = rsp;
      if (x.write != null) begin
        x.write.answered = t;
        x.write.done = 1;
      end
      waiting.push_back(x);
      drain();
    endfunction

    function void dump_inflight(input int limit);
      int shown;
      shown = 0;
      foreach (txns[k]) begin
        if (!txns[k].answered_flag && shown < limit) begin
          $display("  in flight: %s", who(txns[k]));
          shown++;
        end
      end
      foreach (waiting[i]) begin
        if (shown < limit) begin
          $display("  answered, check waiting: %s", who(waiting[i]));
          shown++;
        end
      end
    endfunction

    // every response in, every check done
    function bit quiet();
      return txns.size() == 0 && waiting.size() == 0;
    endfunction

    // a reset of the block drops every request in flight; the contents of every line written
    // so far become unknown because dirty data in the caches is lost
    function void reset(input longint t);
      horizon_t h;
      foreach (txns[k]) begin
        if (txns[k].write != null && !txns[k].answered_flag) txns[k].write.dead = 1;
      end
      txns.delete();
      waiting.delete();
      foreach (lines[l]) begin
        wbl_write w = new(KIND_UNKNOWN, -1, 0, t, 1);
        w.value_known = 0;
        w.be = '1;
        w.tag_sectors = '1;
        lines[l].history.push_back(w);
      end
      // registers return to their reset values
      foreach (check_mode[k]) begin
        check_mode[k] = MODE_OFF;
        sys_base[k] = '1;
        sys_limit[k] = '0;
      end
      h = horizon_zero();
      h.g = t + 1;
      h.sys = t + 1;
      for (int s = 0; s < NUM_SM; s++) begin
        sm_tenant[s] = -1;
        add_step(s, t, h);
        for (int w = 0; w < NUM_WARP; w++) warp_release_valid[s][w] = 0;
      end
    endfunction

    // value rules

    function bit visible(input wbl_write w, input int s, input horizon_t h, input bit at_slice,
                         input longint t, input bit sys_line);
      if (w.dead) return 0;
      if (w.sm == HOST) return sys_line && w.answered < h.sys;
      if (w.sm < 0) return w.answered < t || w.answered < h.g;
      if (w.done && w.answered < h.g) return 1;
      if (w.accepted < h.hb[w.sm]) return 1;
      if (w.sm == s && w.accepted < t) return 1;
      if (at_slice && w.done && w.answered < t) return 1;
      return 0;
    endfunction

    // could w have been seen by a request of sm s accepted at t and answered at u
    function bit candidate(input wbl_write w, input int s, input longint t, input longint u);
      if (w.dead) return 0;
      if (w.accepted >= u) return 0;
      if (w.sm == s && w.accepted > t) return 0;
      return 1;
    endfunction

    // w2 is ordered after w at the slice
    function bit ordered_after(input wbl_write w, input wbl_write w2);
      if (w.done && w.answered < w2.accepted) return 1;
      if (w.sm >= 0 && w.sm == w2.sm && w.accepted < w2.accepted) return 1;
      return 0;
    endfunction

    function bit covers_byte(input wbl_write w, input int b);
      if (w.kind == KIND_UNKNOWN) return w.be[b];
      return w.kind == KIND_DATA && w.be[b];
    endfunction

    function bit covers_sector(input wbl_write w, input int s);
      if (w.kind == KIND_UNKNOWN) return w.tag_sectors[s];
      return w.kind == KIND_TAG && w.tag_sectors[s];
    endfunction

    // allowed data byte b (or allocation tag of sector b when tags = 1) for a read of sm s,
    // horizon h, accepted at t and answered at u; returns 1 when value may be returned and
    // gives the earliest acceptance time of a write that can explain it
    function bit value_allowed(input wbl_line_state ls, input bit tags, input int b,
                               input logic [7:0] value, input int s, input horizon_t h,
                               input bit at_slice, input longint t, input longint u,
                               output longint source_time, output wbl_write source);
      wbl_write vis[$];
      bit any_vis;
      bit found;
      bit sys_line;
      sys_line = in_sys_window(sm_tenant[s], ls.line);
      source_time = NEVER;
      source = null;
      found = 0;
      foreach (ls.history[i]) begin
        wbl_write w = ls.history[i];
        if (!(tags ? covers_sector(w, b) : covers_byte(w, b))) continue;
        if (visible(w, s, h, at_slice, t, sys_line)) vis.push_back(w);
      end
      any_vis = vis.size() > 0;

      // initial contents
      if (!any_vis) begin
        logic [7:0] init_value;
        init_value = tags ? {4'b0, ls.init_tags[4*b+:4]} : ls.init_data[8*b+:8];
        if (init_value == value) begin
          source_time = 0;
          found = 1;
        end
      end

      foreach (ls.history[i]) begin
        wbl_write w = ls.history[i];
        bit match;
        bit superseded;
        if (!(tags ? covers_sector(w, b) : covers_byte(w, b))) continue;
        if (!candidate(w, s, t, u)) continue;
        if (w.kind == KIND_UNKNOWN || !w.value_known) match = 1;
        else if (tags) match = ({4'b0, w.tag} == value);
        else match = (w.data[8*b+:8] == value);
        if (!match) continue;
        superseded = 0;
        foreach (vis[j]) if (vis[j] != w && ordered_after(w, vis[j])) superseded = 1;
        if (superseded) continue;
        if (!found || w.accepted < source_time) begin
          source_time = w.accepted;
          source = w;
        end
        found = 1;
      end
      return found;
    endfunction

    // writes of a line that cover byte b, for error reports
    function void dump_history(input wbl_line_state ls, input int b);
      if (errors > max_errors_printed) return;
      $display("  line 0x%h byte %0d initial %h", ls.line, b, ls.init_data[8*b+:8]);
      foreach (ls.history[i]) begin
        wbl_write w = ls.history[i];
        if (!covers_byte(w, b)) continue;
        $display("  write kind %0d sm %0d warp %0d accepted %0d answered %0d dead %0d value %h",
                 w.kind, w.sm, w.warp, w.accepted, w.done ? w.answered : -1, w.dead,
                 w.data[8*b+:8]);
      end
    endfunction

    // the only value a read can return, when the rules leave exactly one (used for messages
    // and for sequential tests)
    function logic [1023:0] expected_data(input logic [32:0] line);
      wbl_line_state ls;
      logic [1023:0] d;
      ls = line_state(line);
      d = ls.init_data;
      foreach (ls.history[i]) begin
        wbl_write w = ls.history[i];
        if (w.dead || w.kind != KIND_DATA) continue;
        for (int b = 0; b < 128; b++) if (w.be[b]) d[8*b+:8] = w.data[8*b+:8];
      end
      return d;
    endfunction

    // failing write range: a dirty copy of the line may be lost from t on, so its data is unknown
    // to every read answered after t until writes ordered after the window replace it
    function wbl_write lost_data_open(input logic [32:0] line, input longint t);
      wbl_line_state ls;
      wbl_write w;
      ls = line_state(line);
      w = new(KIND_UNKNOWN, -1, 0, t, 1);
      w.value_known = 0;
      w.be = '1;
      w.answered = NEVER;
      w.done = 0;
      ls.history.push_back(w);
      return w;
    endfunction

    function void lost_data_close(input wbl_write w, input longint t);
      w.answered = t;
      w.done = 1;
    endfunction

    // memory of a quiet line: byte b (or the tag of sector b) holds a performed write that no
    // other performed write follows, or the initial value when none was performed
    function bit final_allowed(input wbl_line_state ls, input bit tags, input int b,
                               input logic [7:0] value);
      wbl_write covering[$];
      foreach (ls.history[i]) begin
        wbl_write w = ls.history[i];
        if (w.dead || !w.done) continue;
        if (tags ? covers_sector(w, b) : covers_byte(w, b)) covering.push_back(w);
      end
      if (covering.size() == 0)
        return value == (tags ? {4'b0, ls.init_tags[4*b+:4]} : ls.init_data[8*b+:8]);
      foreach (covering[i]) begin
        bit last;
        last = 1;
        foreach (covering[j]) if (j != i && ordered_after(covering[i], covering[j])) last = 0;
        if (!last) continue;
        if (covering[i].kind == KIND_UNKNOWN || !covering[i].value_known) return 1;
        if (tags ? ({4'b0, covering[i].tag} == value) : (covering[i].data[8*b+:8] == value)) return 1;
      end
      return 0;
    endfunction

    // data and tags read behind the axi port once the line is quiet and written back
    function void check_memory(input logic [32:0] line, input logic [1023:0] data,
                               input logic [15:0] tags, input bit with_tags, input string what);
      wbl_line_state ls;
      ls = line_state(line);
      for (int b = 0; b < 128; b++) begin
        if (!final_allowed(ls, 0, b, data[8*b+:8])) begin
          report($sformatf("%s: line 0x%h byte %0d in memory is %h, expected %h", what, line, b,
                           data[8*b+:8], expected_data(line)[8*b+:8]));
          dump_history(ls, b);
          break;
        end
      end
      if (!with_tags) return;
      for (int s = 0; s < 4; s++) begin
        if (!final_allowed(ls, 1, s, {4'b0, tags[4*s+:4]}))
          report($sformatf("%s: line 0x%h tag of sector %0d in memory is %h, expected %h", what,
                           line, s, tags[4*s+:4], expected_tags(line)[4*s+:4]));
      end
    endfunction

    // maintenance: an invalidate discards the cached copy of a line, so its value becomes the
    // memory contents; the testbench passes them in, read behind the AXI port once the command
    // is done and the line is quiet
    function void maint_discard(input logic [32:0] line, input logic [1023:0] mem_data,
                                input longint t);
      host_write(line, '1, mem_data, t);
    endfunction

    // maintenance: a flushed line is in memory with the value a read would return
    function bit maint_flushed(input logic [32:0] line, input logic [1023:0] mem_data);
      return mem_data === expected_data(line);
    endfunction

    // host probes: when a probe is answered, memory holds every write performed at the slice
    // before it, and the answer is BUS_ERROR when a write of the line that the probe waited for
    // (its own write-back or an earlier one) falls in a failing write range
    function logic [1023:0] probe_expected_memory(input logic [32:0] line);
      return expected_data(line);
    endfunction

    function logic [1:0] probe_expected_status(input logic [32:0] line, input bit line_written,
                                               input logic [36:0] fail_lo, input logic [36:0] fail_hi);
      logic [36:0] a;
      a = data_addr_of(line);
      if (line_written && fail_lo <= fail_hi && a + 37'd127 >= fail_lo && a <= fail_hi) return ST_BUS_ERROR;
      return ST_OKAY;
    endfunction

    function logic [15:0] expected_tags(input logic [32:0] line);
      wbl_line_state ls;
      logic [15:0] tg;
      ls = line_state(line);
      tg = ls.init_tags;
      foreach (ls.history[i]) begin
        wbl_write w = ls.history[i];
        if (w.dead || w.kind != KIND_TAG) continue;
        for (int s = 0; s < 4; s++) if (w.tag_sectors[s]) tg[4*s+:4] = w.tag;
      end
      return tg;
    endfunction

    // tag check outcome of a request against the tags it may have seen: 0 must pass,
    // 1 must fault, 2 either
    function int tag_outcome(input wbl_txn x, input wbl_line_state ls, input horizon_t h);
      int outcome;
      bit all_exact;
      bit some_miss;
      longint st;
      wbl_write src;
      all_exact = 1;
      some_miss = 0;
      for (int s = 0; s < 4; s++) begin
        if (!x.req.sectors[s]) continue;
        if (!value_allowed(ls, 1, s, {4'b0, x.req.ptag}, x.req.sm, h, x.slice_level, x.accepted,
                           x.answered, st, src))
          some_miss = 1;
        for (int v = 0; v < 16; v++) begin
          if (v == int'(x.req.ptag)) continue;
          if (value_allowed(ls, 1, s, 8'(v), x.req.sm, h, x.slice_level, x.accepted, x.answered,
                            st, src))
            all_exact = 0;
        end
      end
      if (some_miss) return 1;
      if (all_exact) return 0;
      return 2;
    endfunction

    function bit deps_done(input wbl_txn x);
      wbl_line_state ls;
      if (x.req.op == OP_FENCE || x.malformed) return 1;
      if (!lines.exists(x.req.line)) return 1;
      ls = lines[x.req.line];
      foreach (ls.history[i]) begin
        wbl_write w = ls.history[i];
        // an earlier write's own check decides whether it was performed, so it runs first;
        // later writes are never visible to x and only widen its choices
        if (w == x.write) continue;
        if (!w.dead && !w.resolved && w.accepted < x.accepted) return 0;
      end
      return 1;
    endfunction

    function void drain();
      bit progress;
      do begin
        progress = 0;
        foreach (waiting[i]) begin
          wbl_txn x = waiting[i];
          bit blocked;
          blocked = !deps_done(x);
          // an acquire of the same sm answered earlier moves that sm's horizon first
          for (int j = 0; j < i && !blocked; j++) begin
            if (waiting[j].req.sm == x.req.sm && waiting[j].answered <= x.accepted) blocked = 1;
          end
          if (!blocked) begin
            check(x);
            if (x.write != null) x.write.resolved = 1;
            waiting.delete(i);
            txns.delete(x.handle);
            progress = 1;
            break;
          end
        end
      end while (progress);
    endfunction

    function string who(input wbl_txn x);
      return $sformatf("sm %0d warp %0d id %0d op %0d sem %0d scope %0d line 0x%h sect %b (cycles %0d..%0d)",
                       x.req.sm, x.req.warp, x.req.id, x.req.op, x.req.sem, x.req.scope,
                       x.req.line, x.req.sectors, x.accepted, x.answered);
    endfunction

    function void check_fault_fields(input wbl_txn x, input wbl_line_state ls, input horizon_t h);
      int fs;
      longint st;
      wbl_write src;
      fs = int'(x.rsp.fault_addr[6:5]);
      if (x.rsp.fault_addr != {x.req.line, 2'(fs), 5'b0})
        report($sformatf("%s: fault_addr 0x%h is not a sector of the line", who(x), x.rsp.fault_addr));
      if (!x.req.sectors[fs])
        report($sformatf("%s: fault sector %0d not requested", who(x), fs));
      if (x.rsp.fault_scope != x.req.scope)
        report($sformatf("%s: fault_scope %0d", who(x), x.rsp.fault_scope));
      if (x.rsp.fault_ptag != x.req.ptag)
        report($sformatf("%s: fault_ptag %h expected %h", who(x), x.rsp.fault_ptag, x.req.ptag));
      if (x.rsp.fault_atag == x.req.ptag)
        report($sformatf("%s: fault_atag equals the pointer tag %h", who(x), x.req.ptag));
      if (!value_allowed(ls, 1, fs, {4'b0, x.rsp.fault_atag}, x.req.sm, h, x.slice_level,
                         x.accepted, x.answered, st, src))
        report($sformatf("%s: fault_atag %h not a tag the line can hold (expected %h)", who(x),
                         x.rsp.fault_atag, expected_tags(x.req.line)));
      for (int s = 0; s < fs; s++) begin
        if (x.req.sectors[s] &&
            !value_allowed(ls, 1, s, {4'b0, x.req.ptag}, x.req.sm, h, x.slice_level,
                           x.accepted, x.answered, st, src))
          report($sformatf("%s: sector %0d faults before reported sector %0d", who(x), s, fs));
      end
    endfunction

    // fields that must be zero for the response's kind
    function void check_zero_fields(input wbl_txn x);
      logic [1:0] st;
      logic [1023:0] data_mask;
      logic [15:0] tag_mask;
      st = x.rsp.status;
      if (st != ST_TAG_FAULT && (x.rsp.fault_addr != '0 || x.rsp.fault_scope != '0 ||
                                 x.rsp.fault_ptag != '0 || x.rsp.fault_atag != '0))
        report($sformatf("%s: fault fields not zero in a status %0d response", who(x), st));
      if (st != ST_OKAY) begin
        if (x.rsp.sectors != '0 || x.rsp.data != '0 || x.rsp.atags != '0)
          report($sformatf("%s: sectors, data or atags not zero in a status %0d response", who(x), st));
        return;
      end
      case (x.req.op)
        OP_LOAD: begin
          for (int s = 0; s < 4; s++) begin
            data_mask[256*s+:256] = {256{x.req.sectors[s]}};
            tag_mask[4*s+:4] = {4{x.req.sectors[s]}};
          end
          if ((x.rsp.data & ~data_mask) != '0 || (x.rsp.atags & ~tag_mask) != '0)
            report($sformatf("%s: data or atags outside the requested sectors not zero", who(x)));
        end
        OP_ATOMIC: begin
          if (x.rsp.data[1023:64] != '0 || (!x.req.amo_wide && x.rsp.data[63:32] != '0))
            report($sformatf("%s: atomic response data above the element not zero", who(x)));
          if (x.rsp.sectors != x.req.sectors)
            report($sformatf("%s: atomic response sectors %b", who(x), x.rsp.sectors));
        end
        default:
        if (x.rsp.sectors != '0 || x.rsp.data != '0 || x.rsp.atags != '0)
          report($sformatf("%s: sectors, data or atags not zero in a write or fence response", who(x)));
      endcase
    endfunction

    function void check(input wbl_txn x);
      wbl_line_state ls;
      horizon_t h;
      logic [1:0] st;
      bit may_bus_error;
      int outcome;
      checked_count++;
      st = x.rsp.status;
      status_count[st]++;
      if (x.rsp.id != x.req.id || x.rsp.warp != x.req.warp)
        report($sformatf("%s: response id %0d warp %0d", who(x), x.rsp.id, x.rsp.warp));
      check_zero_fields(x);

      if (x.malformed) begin
        if (st != ST_REQ_ERROR)
          report($sformatf("%s: malformed request answered with status %0d", who(x), st));
        return;
      end
      if (st == ST_REQ_ERROR) begin
        report($sformatf("%s: well-formed request answered REQ_ERROR", who(x)));
        if (x.write != null) x.write.dead = 1;
        return;
      end

      if (x.req.op == OP_FENCE) begin
        if (st != ST_OKAY) report($sformatf("%s: fence status %0d", who(x), st));
        fence_done(x);
        return;
      end

      ls = line_state(x.req.line);
      h = horizon_at(x.req.sm, x.accepted);
      // a system-scope acquire load of a system line reads memory
      if (x.req.op == OP_LOAD && x.req.sem == SEM_ACQUIRE && x.req.scope == SCOPE_SYS &&
          in_sys_window(int'(x.req.tenant), x.req.line) && x.accepted > h.sys)
        h.sys = x.accepted;
      may_bus_error = line_read_error(x.req.line);

      if (st == ST_BUS_ERROR) begin
        if (!may_bus_error)
          report($sformatf("%s: BUS_ERROR on a line without a read error", who(x)));
        if (x.write != null) x.write.dead = 1;
        return;
      end

      case (x.req.op)
        OP_LOAD: check_load(x, ls, h);
        OP_STORE, OP_TAG_STORE, OP_ATOMIC: check_write(x, ls, h);
        default: ;
      endcase
    endfunction

    function void check_write(input wbl_txn x, input wbl_line_state ls, input horizon_t h);
      int outcome;
      bit checked_op;
      logic [1:0] st;
      st = x.rsp.status;
      checked_op = (x.req.op != OP_TAG_STORE) && x.mode != MODE_OFF;
      outcome = checked_op ? tag_outcome(x, ls, h) : 0;
      // async mode performs a faulting store; atomics always behave as in sync mode
      if (x.req.op == OP_STORE && x.mode == MODE_ASYNC) outcome = 0;
      if (st == ST_TAG_FAULT) begin
        if (outcome == 0)
          report($sformatf("%s: TAG_FAULT, tags %h allow ptag %h (mode %0d)", who(x),
                           expected_tags(x.req.line), x.req.ptag, x.mode));
        else check_fault_fields(x, ls, h);
        x.write.dead = 1;
        return;
      end
      if (st != ST_OKAY) begin
        report($sformatf("%s: write status %0d", who(x), st));
        x.write.dead = 1;
        return;
      end
      if (outcome == 1)
        report($sformatf("%s: OKAY, expected TAG_FAULT (tags %h ptag %h mode %0d)", who(x),
                         expected_tags(x.req.line), x.req.ptag, x.mode));
      if (x.req.op == OP_ATOMIC) check_atomic(x, ls, h);
    endfunction

    function void check_atomic(input wbl_txn x, input wbl_line_state ls, input horizon_t h);
      int first;
      int bytes;
      logic [63:0] old;
      logic [63:0] result;
      longint st;
      longint observed;
      wbl_write src;
      horizon_t seen;
      bytes = x.req.amo_wide ? 8 : 4;
      observed = 0;
      seen = horizon_zero();
      first = 0;
      for (int i = 0; i < 128; i++)
      if (x.req.be[i]) begin
        first = i;
        break;
      end
      old = x.rsp.data[63:0];
      if (!x.req.amo_wide) old[63:32] = '0;
      for (int i = 0; i < bytes; i++) begin
        if (!value_allowed(ls, 0, first + i, old[8*i+:8], x.req.sm, h, 1, x.accepted,
                           x.answered, st, src)) begin
          report($sformatf("%s: atomic old value %h at byte %0d not allowed (expected %h)",
                           who(x), old, first, expected_data(x.req.line)[8*first+:64]));
          continue;
        end
        if (st != NEVER && st > observed) observed = st;
        if (src != null && src.releases) begin
          seen = horizon_merge(seen, src.release_horizon);
          if (src.sm >= 0 && src.accepted > seen.hb[src.sm]) seen.hb[src.sm] = src.accepted + 1;
        end
      end
      if (observed > seen.g) seen.g = observed;
      result = amo_result(x.req.amo_op, x.req.amo_wide, old, x.req.data[63:0],
                          x.req.data[127:64]);
      for (int i = 0; i < bytes; i++) x.write.data[8*(first+i)+:8] = result[8*i+:8];
      x.write.value_known = 1;
      if (x.req.sem == SEM_ACQUIRE || x.req.sem == SEM_ACQ_REL) acquire_done(x, seen);
    endfunction

    function void check_load(input wbl_txn x, input wbl_line_state ls, input horizon_t h);
      logic [1:0] st;
      int outcome;
      bit acquire;
      bit l1_checked;
      longint source_time;
      longint observed;
      horizon_t seen;
      wbl_write src;
      st = x.rsp.status;
      acquire = (x.req.sem == SEM_ACQUIRE);
      l1_checked = !x.slice_level;

      // status
      if (st == ST_TAG_FAULT) begin
        if (x.mode == MODE_OFF || (x.mode == MODE_ASYNC && !acquire))
          report($sformatf("%s: TAG_FAULT in mode %0d", who(x), x.mode));
        else if (tag_outcome(x, ls, h) == 0)
          report($sformatf("%s: TAG_FAULT, tags %h allow ptag %h", who(x),
                           expected_tags(x.req.line), x.req.ptag));
        else check_fault_fields(x, ls, h);
        return;
      end
      if (st != ST_OKAY) begin
        report($sformatf("%s: load status %0d", who(x), st));
        return;
      end
      if (x.rsp.sectors != x.req.sectors)
        report($sformatf("%s: response sectors %b", who(x), x.rsp.sectors));

      // allocation tags, and the check the l1 made against them
      for (int s = 0; s < 4; s++) begin
        if (!x.req.sectors[s]) continue;
        if (!value_allowed(ls, 1, s, {4'b0, x.rsp.atags[4*s+:4]}, x.req.sm, h, x.slice_level,
                           x.accepted, x.answered, source_time, src))
          report($sformatf("%s: atag %h of sector %0d not allowed (expected %h)", who(x),
                           x.rsp.atags[4*s+:4], s, expected_tags(x.req.line)[4*s+:4]));
        if ((x.mode == MODE_SYNC || (acquire && x.mode != MODE_OFF)) &&
            x.rsp.atags[4*s+:4] != x.req.ptag)
          report($sformatf("%s: OKAY with atag %h of sector %0d against ptag %h", who(x),
                           x.rsp.atags[4*s+:4], s, x.req.ptag));
      end

      // data
      observed = 0;
      seen = horizon_zero();
      for (int b = 0; b < 128; b++) begin
        if (!x.req.sectors[b/32]) continue;
        if (!value_allowed(ls, 0, b, x.rsp.data[8*b+:8], x.req.sm, h, x.slice_level, x.accepted,
                           x.answered, source_time, src)) begin
          report($sformatf("%s: byte %0d is %h, expected %h", who(x), b, x.rsp.data[8*b+:8],
                           expected_data(x.req.line)[8*b+:8]));
          dump_history(ls, b);
          break;
        end
        if (source_time != NEVER && source_time > observed) observed = source_time;
        if (src != null && src.releases) begin
          seen = horizon_merge(seen, src.release_horizon);
          if (src.sm >= 0 && src.accepted > seen.hb[src.sm]) seen.hb[src.sm] = src.accepted + 1;
        end
      end
      if (observed > seen.g) seen.g = observed;
      if (acquire && x.req.scope != SCOPE_CTA) begin
        horizon_t step;
        step = seen;
        if (x.accepted > step.g) step.g = x.accepted;
        if (x.req.scope == SCOPE_SYS && x.accepted > step.sys) step.sys = x.accepted;
        add_step(x.req.sm, x.answered, step);
      end else begin
        warp_observed[x.req.sm][x.req.warp] = horizon_merge(warp_observed[x.req.sm][x.req.warp],
                                                            seen);
      end
    endfunction

    function void acquire_done(input wbl_txn x, input horizon_t seen);
      horizon_t step;
      if (x.req.scope == SCOPE_CTA) return;
      step = seen;
      if (x.accepted > step.g) step.g = x.accepted;
      if (x.req.scope == SCOPE_SYS) step.sys = x.accepted;
      add_step(x.req.sm, x.answered, step);
    endfunction

    function void fence_done(input wbl_txn x);
      int s;
      int w;
      s = x.req.sm;
      w = int'(x.req.warp);
      if (x.req.scope == SCOPE_CTA) return;
      if (x.req.sem == SEM_RELEASE || x.req.sem == SEM_ACQ_REL) begin
        warp_release[s][w] = horizon_at(s, x.accepted);
        warp_release_valid[s][w] = 1;
      end
      if (x.req.sem == SEM_ACQUIRE || x.req.sem == SEM_ACQ_REL) begin
        horizon_t step;
        step = warp_observed[s][w];
        if (x.accepted > step.g) step.g = x.accepted;
        if (x.req.scope == SCOPE_SYS && x.accepted > step.sys) step.sys = x.accepted;
        add_step(s, x.answered, step);
      end
    endfunction

  endclass

endpackage
