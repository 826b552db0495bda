typedef struct {
  int tenant;
  int src;
  int rid;
  int warp;
  logic [2:0] op;
  logic [1:0] sem;
  logic [1:0] scope;
  logic [3:0] amo;
  logic amow;
  logic [29:0] local_line;
  logic [32:0] line;
  logic [3:0] sect;
  logic [127:0] be;
  logic [1023:0] data;
  logic [3:0] ptag;
  bit check_data;
  logic [1:0] exp_status;
  bit exp_async;
  logic [1023:0] exp_data;
  logic [15:0] exp_atags;
  logic [1:0] exp_fsect;
  logic [3:0] exp_fatag;
  longint t_issue;
  longint t_first;
  longint t_in;
  int next_half;
  int ref_handle;
  logic [1023:0] rsp_data;
  logic [15:0] rsp_atags;
  logic [1:0] rsp_fsect;
  logic [3:0] rsp_fatag;
  bit rsp_async;
  logic [63:0] rsp_old;
} req_t;

// expected-value model of one slice: architectural data and allocation tags per local
// line, applied in channel order; never-written lines take the memory's initial content
class slice_model;
  logic [36:0] tag_base;
  int channel;
  logic [1:0] mode[8];
  logic [1023:0] data[logic [29:0]];
  logic [15:0] tags[logic [29:0]];
  int force_status;

  function new(input logic [36:0] base, input int ch);
    tag_base = base;
    channel = ch;
    force_status = -1;
    foreach (mode[t]) mode[t] = 2'd0;
  endfunction

  function logic [63:0] init_word(input logic [36:0] a);
    logic [63:0] k;
    logic [63:0] w;
    k = (64'(channel) << 37) | 64'(a);
    w = k * 64'h9E37_79B9_7F4A_7C15;
    return w ^ (w >> 29);
  endfunction

  function logic [1023:0] get_data(input logic [29:0] ll);
    logic [1023:0] d;
    if (data.exists(ll)) return data[ll];
    for (int j = 0; j < 16; j++) d[64*j+:64] = init_word({ll, 7'b0} + 37'(8 * j));
    return d;
  endfunction

  function logic [15:0] get_tags(input logic [29:0] ll);
    logic [36:0] a;
    logic [63:0] w;
    if (tags.exists(ll)) return tags[ll];
    a = tag_base + {ll[29:5], 6'b0} + 37'(8 * (ll[4:0] / 4));
    w = init_word(a);
    return w[16*(ll[4:0]%4)+:16];
  endfunction

  function void set_line(input logic [29:0] ll, input logic [1023:0] d, input logic [15:0] t);
    data[ll] = d;
    tags[ll] = t;
  endfunction

  function logic [3:0] mismatch(input logic [29:0] ll, input logic [3:0] sect,
                                input logic [3:0] ptag);
    logic [15:0] t = get_tags(ll);
    logic [ 3:0] m;
    for (int s = 0; s < 4; s++) m[s] = sect[s] && t[4*s+:4] != ptag;
    return m;
  endfunction

  function void set_fault(ref req_t r, input logic [3:0] m);
    logic [15:0] t = get_tags(r.local_line);
    r.exp_status = `WBL_ST_TAG_FAULT;
    for (int s = 3; s >= 0; s--) begin
      if (m[s]) begin
        r.exp_fsect = 2'(s);
        r.exp_fatag = t[4*s+:4];
      end
    end
  endfunction

  function void apply(ref req_t r);
    logic [1023:0] d = get_data(r.local_line);
    logic [15:0] t = get_tags(r.local_line);
    logic [3:0] m;
    r.exp_status = `WBL_ST_OKAY;
    r.exp_async  = 0;
    r.exp_data   = d;
    r.exp_atags  = t;
    r.exp_fsect  = 0;
    r.exp_fatag  = 0;
    case (r.op)
      `WBL_OP_LOAD: begin
        if (r.sem == `WBL_SEM_ACQUIRE && r.scope != `WBL_SCOPE_CTA && mode[r.tenant] != 2'd0) begin
          m = mismatch(r.local_line, r.sect, r.ptag);
          if (m != 0) set_fault(r, m);
        end
      end
      `WBL_OP_STORE: begin
        bit perform = 1;
        if (mode[r.tenant] != 2'd0) begin
          m = mismatch(r.local_line, r.sect, r.ptag);
          if (m != 0) begin
            set_fault(r, m);
            perform = (mode[r.tenant] == 2'd2);
            r.exp_async = perform;
          end
        end
        if (perform && force_status < 0) begin
          for (int b = 0; b < 128; b++) if (r.be[b]) d[8*b+:8] = r.data[8*b+:8];
          data[r.local_line] = d;
        end
      end
      `WBL_OP_ATOMIC: begin
        int offset = 0;
        int bytes = r.amow ? 8 : 4;
        logic [63:0] old = '0;
        logic [63:0] result;
        for (int b = 127; b >= 0; b--) if (r.be[b]) offset = b;
        for (int b = 0; b < bytes; b++) old[8*b+:8] = d[8*(offset+b)+:8];
        r.exp_data = '0;
        r.exp_data[63:0] = old;
        m = (mode[r.tenant] != 2'd0) ? mismatch(r.local_line, r.sect, r.ptag) : 4'b0;
        if (m != 0) begin
          set_fault(r, m);
        end else if (force_status < 0) begin
          result = wbl_ref_model_pkg::amo_result(r.amo, r.amow, old, r.data[63:0], r.data[127:64]);
          for (int b = 0; b < bytes; b++) d[8*(offset+b)+:8] = result[8*b+:8];
          data[r.local_line] = d;
        end
      end
      `WBL_OP_TAG_STORE: begin
        if (force_status < 0) begin
          for (int s = 0; s < 4; s++) if (r.sect[s]) t[4*s+:4] = r.ptag;
          tags[r.local_line] = t;
        end
      end
      default: ;
    endcase
    if (force_status >= 0) begin
      r.exp_status = 2'(force_status);
      r.exp_async  = 0;
    end
  endfunction
endclass
