`include "wbl_defs.vh"
`include "wbl_axi_mem_ports.svh"

// testbench style: clocked blocks use blocking updates, variables start from declared values,
// task arguments reuse port names, and unused dut outputs and probe bits are left open
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off IMPLICITSTATIC */
/* verilator lint_off VARHIDDEN */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off PINCONNECTEMPTY */
/* verilator lint_off WIDTHEXPAND */
module tb_slice_smoke;

  `include "wbl_functions.vh"

  localparam logic [36:0] TAG_BASE = 37'h1F_8000_0000;
  localparam int WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // watchdog
  int cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog");
  end

  // optional traces
  bit trace = 0;
  initial trace = $test$plusargs("trace");

  // dut ports
  logic ready;
  logic req_valid = 1'b0;
  logic [`WBL_REQ_FLIT_W-1:0] req_flit = '0;
  logic credit_valid;
  logic [2:0] credit_tenant;
  logic [1:0] credit_count;
  logic [15:0] egress_nonempty;
  logic grant_valid;
  logic [3:0] grant_dst;
  logic eg_valid;
  logic [`WBL_RSP_FLIT_W-1:0] eg_flit;
  logic [15:0] check_mode;
  logic [15:0] mode_reg;
  logic [7:0] tenant_idle, hit_event, miss_event;
  logic error_valid;
  logic [36:0] error_addr;

  logic awvalid, awready, wvalid, wready, wlast, bvalid, bready, arvalid, arready, rvalid, rready, rlast;
  logic [7:0] awid, bid, arid, rid, awlen, arlen;
  logic [36:0] awaddr, araddr;
  logic [2:0] awsize, arsize, awprot, arprot;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic [3:0] awcache, arcache;
  logic [511:0] wdata, rdata;
  logic [63:0] wstrb;

  logic [8*33-1:0] sys_base, sys_limit;
  logic [8*16-1:0] way_mask;
  logic [8*7-1:0] quota = {8{7'd68}};
  assign check_mode = mode_reg;

  initial begin
    for (int t = 0; t < 8; t++) begin
      sys_base[t*33+:33] = '1;
      sys_limit[t*33+:33] = '0;
      way_mask[t*16+:16] = 16'hffff;
    end
  end

  wbl_slice u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_slice_index     (3'd0),
      .ready               (ready),
      .s_req_flit_valid    (req_valid),
      .s_req_flit          (req_flit),
      .m_req_credit_valid  (credit_valid),
      .m_req_credit_tenant (credit_tenant),
      .m_req_credit_count  (credit_count),
      .m_egress_nonempty   (egress_nonempty),
      .s_egress_grant_valid(grant_valid),
      .s_egress_grant_dst  (grant_dst),
      .m_egress_flit_valid (eg_valid),
      .m_egress_flit       (eg_flit),
      .m_axi_awvalid       (awvalid),
      .m_axi_awready       (awready),
      .m_axi_awid          (awid),
      .m_axi_awaddr        (awaddr),
      .m_axi_awlen         (awlen),
      .m_axi_awsize        (awsize),
      .m_axi_awburst       (awburst),
      .m_axi_awcache       (awcache),
      .m_axi_awprot        (awprot),
      .m_axi_wvalid        (wvalid),
      .m_axi_wready        (wready),
      .m_axi_wdata         (wdata),
      .m_axi_wstrb         (wstrb),
      .m_axi_wlast         (wlast),
      .m_axi_bvalid        (bvalid),
      .m_axi_bready        (bready),
      .m_axi_bid           (bid),
      .m_axi_bresp         (bresp),
      .m_axi_arvalid       (arvalid),
      .m_axi_arready       (arready),
      .m_axi_arid          (arid),
      .m_axi_araddr        (araddr),
      .m_axi_arlen         (arlen),
      .m_axi_arsize        (arsize),
      .m_axi_arburst       (arburst),
      .m_axi_arcache       (arcache),
      .m_axi_arprot        (arprot),
      .m_axi_rvalid        (rvalid),
      .m_axi_rready        (rready),
      .m_axi_rid           (rid),
      .m_axi_rdata         (rdata),
      .m_axi_rresp         (rresp),
      .m_axi_rlast         (rlast),
      .cfg_tag_base        (TAG_BASE),
      .cfg_check_mode      (check_mode),
      .cfg_sys_base        (sys_base),
      .cfg_sys_limit       (sys_limit),
      .cfg_way_mask        (way_mask),
      .cfg_weight          ({8{8'd16}}),
      .cfg_quota           (quota),
      .cfg_maint_weight     (8'd16),
      .s_maint_start       (1'b0),
      .s_maint_op          (1'b0),
      .s_maint_select      (2'd0),
      .s_maint_tenant      (3'd0),
      .s_maint_base        ('0),
      .s_maint_limit       ('0),
      .m_maint_done        (),
      .tenant_idle         (tenant_idle),
      .hit_event           (hit_event),
      .miss_event          (miss_event),
      .m_error_valid       (error_valid),
      .m_error_addr        (error_addr),
      .s_probe_valid       (1'b0),
      .s_probe_ready       (),
      .s_probe_id          (8'd0),
      .s_probe_local       (30'd0),
      .m_probe_done_valid  (),
      .m_probe_done_ready  (1'b1),
      .m_probe_done_id     (),
      .m_probe_done_status ()
  );

  wbl_axi_mem #(
      .CHANNEL      (0),
      .FIXED_LATENCY(40)
  ) u_mem (
      `WBL_AXI_MEM_PORTS()
  );

  // reference memory, written from the memory model's documented initial content
  function automatic logic [63:0] mem_word(input logic [36:0] a);
    logic [63:0] k, w;
    k = {27'd0, a} & 64'h1F_FFFF_FFFF;
    w = k * 64'h9E3779B97F4A7C15;
    return w ^ (w >> 29);
  endfunction

  function automatic logic [1023:0] init_data(input logic [29:0] ll);
    logic [1023:0] d;
    for (int j = 0; j < 16; j++) d[64*j+:64] = mem_word({ll, 7'b0} + 37'(8 * j));
    return d;
  endfunction

  function automatic logic [15:0] init_tags(input logic [29:0] ll);
    logic [36:0] a;
    logic [63:0] w;
    int p;
    a = TAG_BASE + {6'b0, ll[29:5], 6'b0};
    p = int'(ll[4:0]) * 16;
    w = mem_word(a + 37'(8 * (p / 64)));
    return w[p%64+:16];
  endfunction

  logic [1023:0] exp_data[logic [29:0]];
  logic [15:0] exp_tags[logic [29:0]];

  function automatic logic [1023:0] ref_data(input logic [29:0] ll);
    if (!exp_data.exists(ll)) exp_data[ll] = init_data(ll);
    return exp_data[ll];
  endfunction

  function automatic logic [15:0] ref_tags(input logic [29:0] ll);
    if (!exp_tags.exists(ll)) exp_tags[ll] = init_tags(ll);
    return exp_tags[ll];
  endfunction

  // credits
  int credits[8];
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < 8; t++) credits[t] <= `WBL_CHANNEL_FLITS;
    end else if (credit_valid) begin
      credits[credit_tenant] <= credits[credit_tenant] + int'(credit_count);
    end
  end

  // response side of the crossbar: one grant per cycle from the current nonempty bits
  int grant_hold_pct = 0;
  logic grant_hold = 1'b0;
  initial void'($value$plusargs("grant_hold=%d", grant_hold_pct));
  always @(posedge clk) grant_hold <= ($urandom_range(0, 99) < grant_hold_pct);

  always_comb begin
    grant_valid = 1'b0;
    grant_dst = 4'd0;
    for (int d = 15; d >= 0; d--) begin
      if (egress_nonempty[d] && !grant_hold) begin
        grant_valid = 1'b1;
        grant_dst = 4'(d);
      end
    end
  end

  typedef struct {
    logic [1:0] status;
    logic [3:0] sect;
    logic [1023:0] data;
    logic [15:0] atags;
    logic [1:0] fsect;
    logic [3:0] fatag;
    bit done;
  } rsp_t;

  rsp_t rsp_tab[int];
  int errors = 0;
  int flits_seen = 0;

  always @(posedge clk) begin
    if (rst_n && eg_valid) begin
      int key;
      logic half;
      key = int'(eg_flit[`WBL_RS_DST_MSB:`WBL_RS_DST_LSB]) * 128 + int'(eg_flit[`WBL_RS_RID_MSB:`WBL_RS_RID_LSB]);
      half = eg_flit[`WBL_RS_HALF];
      if (!rsp_tab.exists(key)) rsp_tab[key] = '{default: '0};
      rsp_tab[key].status = eg_flit[`WBL_RS_STATUS_MSB:`WBL_RS_STATUS_LSB];
      rsp_tab[key].sect |= eg_flit[`WBL_RS_SECT_MSB:`WBL_RS_SECT_LSB];
      rsp_tab[key].atags = eg_flit[`WBL_RS_ATAGS_MSB:`WBL_RS_ATAGS_LSB];
      rsp_tab[key].fsect = eg_flit[`WBL_RS_FSECT_MSB:`WBL_RS_FSECT_LSB];
      rsp_tab[key].fatag = eg_flit[`WBL_RS_FATAG_MSB:`WBL_RS_FATAG_LSB];
      rsp_tab[key].data[512*half+:512] = eg_flit[`WBL_RS_DATA_MSB:`WBL_RS_DATA_LSB];
      if (eg_flit[`WBL_RS_LAST]) begin
        if (rsp_tab[key].done) begin
          $display("ERROR: second response for src %0d rid %0d", key / 128, key % 128);
          errors++;
        end
        rsp_tab[key].done = 1'b1;
      end
      flits_seen++;
    end
  end

  // request side
  logic [`WBL_REQ_FLIT_W-1:0] flit_q[$];

  always @(posedge clk) begin
    if (flit_q.size() != 0) begin
      req_flit <= flit_q.pop_front();
      req_valid <= 1'b1;
    end else begin
      req_valid <= 1'b0;
    end
  end

  task automatic send_flit(input logic [`WBL_REQ_FLIT_W-1:0] f);
    flit_q.push_back(f);
  endtask

  function automatic logic [`WBL_REQ_FLIT_W-1:0] header(input int src, input int rid, input int tenant,
                                                        input logic [2:0] op, input logic [1:0] sem,
                                                        input logic [1:0] scope, input logic [32:0] line,
                                                        input logic [3:0] sect, input logic half,
                                                        input logic two, input logic [3:0] ptag);
    logic [`WBL_REQ_FLIT_W-1:0] f;
    f = '0;
    f[`WBL_RQ_SRC_MSB:`WBL_RQ_SRC_LSB] = 4'(src);
    f[`WBL_RQ_RID_MSB:`WBL_RQ_RID_LSB] = 7'(rid);
    f[`WBL_RQ_TENANT_MSB:`WBL_RQ_TENANT_LSB] = 3'(tenant);
    f[`WBL_RQ_WARP_MSB:`WBL_RQ_WARP_LSB] = 6'd1;
    f[`WBL_RQ_OP_MSB:`WBL_RQ_OP_LSB] = op;
    f[`WBL_RQ_SEM_MSB:`WBL_RQ_SEM_LSB] = sem;
    f[`WBL_RQ_SCOPE_MSB:`WBL_RQ_SCOPE_LSB] = scope;
    f[`WBL_RQ_LINE_MSB:`WBL_RQ_LINE_LSB] = line;
    f[`WBL_RQ_SECT_MSB:`WBL_RQ_SECT_LSB] = sect;
    f[`WBL_RQ_HALF] = half;
    f[`WBL_RQ_TWO] = two;
    f[`WBL_RQ_PTAG_MSB:`WBL_RQ_PTAG_LSB] = ptag;
    return f;
  endfunction

  task automatic wait_credit(input int tenant, input int n);
    int guard = 0;
    while (credits[tenant] < n) begin
      @(posedge clk);
      guard++;
      if (guard > 20000) $fatal(1, "no credit for tenant %0d", tenant);
    end
    credits[tenant] = credits[tenant] - n;
    if (trace) $display("%0d send t%0d credits %0d", cycle, tenant, credits[tenant]);
  endtask

  function automatic logic [32:0] line_of_local(input logic [29:0] ll);
    return wbl_line_of(3'd0, ll);
  endfunction

  task automatic load(input int src, input int rid, input int tenant, input logic [29:0] ll,
                      input logic [3:0] sect, input logic [1:0] sem = `WBL_SEM_RELAXED,
                      input logic [1:0] scope = `WBL_SCOPE_CTA, input logic [3:0] ptag = 4'd0);
    wait_credit(tenant, 1);
    rsp_tab.delete(src * 128 + rid);
    send_flit(header(src, rid, tenant, `WBL_OP_LOAD, sem, scope, line_of_local(ll), sect, 1'b0, 1'b0, ptag));
  endtask

  task automatic store(input int src, input int rid, input int tenant, input logic [29:0] ll,
                       input logic [127:0] be, input logic [1023:0] data, input logic [3:0] ptag = 4'd0);
    logic [3:0] sect;
    logic h0, h1;
    logic [`WBL_REQ_FLIT_W-1:0] f;
    for (int s = 0; s < 4; s++) sect[s] = |be[32*s+:32];
    h0 = |be[63:0];
    h1 = |be[127:64];
    wait_credit(tenant, int'(h0) + int'(h1));
    rsp_tab.delete(src * 128 + rid);
    if (h0) begin
      f = header(src, rid, tenant, `WBL_OP_STORE, `WBL_SEM_RELAXED, `WBL_SCOPE_CTA, line_of_local(ll), sect, 1'b0,
                 h0 && h1, ptag);
      f[`WBL_RQ_BE_MSB:`WBL_RQ_BE_LSB] = be[63:0];
      f[`WBL_RQ_DATA_MSB:`WBL_RQ_DATA_LSB] = data[511:0];
      send_flit(f);
    end
    if (h1) begin
      f = header(src, rid, tenant, `WBL_OP_STORE, `WBL_SEM_RELAXED, `WBL_SCOPE_CTA, line_of_local(ll), sect, 1'b1,
                 h0 && h1, ptag);
      f[`WBL_RQ_BE_MSB:`WBL_RQ_BE_LSB] = be[127:64];
      f[`WBL_RQ_DATA_MSB:`WBL_RQ_DATA_LSB] = data[1023:512];
      send_flit(f);
    end
  endtask

  task automatic simple(input int src, input int rid, input int tenant, input logic [2:0] op,
                        input logic [1:0] sem, input logic [1:0] scope, input logic [29:0] ll,
                        input logic [3:0] sect, input logic [3:0] ptag);
    wait_credit(tenant, 1);
    rsp_tab.delete(src * 128 + rid);
    send_flit(header(src, rid, tenant, op, sem, scope, line_of_local(ll), sect, 1'b0, 1'b0, ptag));
  endtask

  // offset is the element's byte position in the line
  task automatic atomic(input int src, input int rid, input int tenant, input logic [29:0] ll, input int offset,
                        input logic [3:0] amo, input logic wide, input logic [63:0] operand,
                        input logic [63:0] compare, input logic [3:0] ptag = 4'd0);
    logic [`WBL_REQ_FLIT_W-1:0] f;
    logic [127:0] be = (wide ? 128'hFF : 128'hF) << offset;
    logic half = offset >= 64;
    wait_credit(tenant, 1);
    rsp_tab.delete(src * 128 + rid);
    f = header(src, rid, tenant, `WBL_OP_ATOMIC, `WBL_SEM_RELAXED, `WBL_SCOPE_GPU, line_of_local(ll),
               4'(1 << (offset / 32)), half, 1'b0, ptag);
    f[`WBL_RQ_AMO_MSB:`WBL_RQ_AMO_LSB] = amo;
    f[`WBL_RQ_AMOW] = wide;
    f[`WBL_RQ_BE_MSB:`WBL_RQ_BE_LSB] = half ? be[127:64] : be[63:0];
    f[`WBL_RQ_DATA_LSB+:128] = {compare, operand};
    send_flit(f);
  endtask

  // integer atomics of the reference (no fp32 add here)
  function automatic logic [63:0] amo_ref(input logic [3:0] amo, input logic wide, input logic [63:0] a,
                                          input logic [63:0] b, input logic [63:0] c);
    logic [63:0] r;
    if (!wide) begin
      a = {32'd0, a[31:0]};
      b = {32'd0, b[31:0]};
      c = {32'd0, c[31:0]};
    end
    case (amo)
      `WBL_AMO_ADD: r = a + b;
      `WBL_AMO_SMIN: r = wide ? (($signed(a) < $signed(b)) ? a : b) : (($signed(a[31:0]) < $signed(b[31:0])) ? a : b);
      `WBL_AMO_SMAX: r = wide ? (($signed(a) > $signed(b)) ? a : b) : (($signed(a[31:0]) > $signed(b[31:0])) ? a : b);
      `WBL_AMO_UMIN: r = (a < b) ? a : b;
      `WBL_AMO_UMAX: r = (a > b) ? a : b;
      `WBL_AMO_AND: r = a & b;
      `WBL_AMO_OR: r = a | b;
      `WBL_AMO_XOR: r = a ^ b;
      `WBL_AMO_XCHG: r = b;
      `WBL_AMO_CAS: r = (a == c) ? b : a;
      default: r = a;
    endcase
    return wide ? r : {32'd0, r[31:0]};
  endfunction

  function automatic logic [63:0] ref_element(input logic [29:0] ll, input int offset, input logic wide);
    logic [1023:0] d = ref_data(ll);
    return wide ? d[8*offset+:64] : {32'd0, d[8*offset+:32]};
  endfunction

  // applies the atomic to the reference and returns the old value
  function automatic logic [63:0] ref_atomic(input logic [29:0] ll, input int offset, input logic [3:0] amo,
                                             input logic wide, input logic [63:0] operand,
                                             input logic [63:0] compare);
    logic [1023:0] d = ref_data(ll);
    logic [63:0] old = ref_element(ll, offset, wide);
    logic [63:0] result = amo_ref(amo, wide, old, operand, compare);
    if (wide) d[8*offset+:64] = result;
    else d[8*offset+:32] = result[31:0];
    exp_data[ll] = d;
    return old;
  endfunction

  task automatic check_atomic(input string what, input int src, input int rid, input int offset,
                              input logic wide, input logic [63:0] old);
    rsp_t r;
    logic [63:0] seen;
    int half = offset >= 64;
    wait_rsp(src, rid, r);
    seen = wide ? r.data[512*half+:64] : {32'd0, r.data[512*half+:32]};
    if (r.status != `WBL_ST_OKAY || r.sect != 4'd0) begin
      $display("ERROR %s: status %0d sect %h (expected OKAY, 0)", what, r.status, r.sect);
      errors++;
    end else if (seen !== old) begin
      $display("ERROR %s: old value %h expected %h", what, seen, old);
      errors++;
    end
  endtask

  task automatic wait_rsp(input int src, input int rid, output rsp_t r);
    int key = src * 128 + rid;
    int guard = 0;
    while (!(rsp_tab.exists(key) && rsp_tab[key].done)) begin
      @(posedge clk);
      guard++;
      if (guard > 20000) $fatal(1, "no response for src %0d rid %0d", src, rid);
    end
    r = rsp_tab[key];
    rsp_tab.delete(key);
  endtask

  // checks against the reference
  task automatic check_load(input string what, input int src, input int rid, input logic [29:0] ll,
                            input logic [3:0] sect);
    rsp_t r;
    logic [1023:0] d;
    logic [15:0] tg;
    wait_rsp(src, rid, r);
    d = ref_data(ll);
    tg = ref_tags(ll);
    if (r.status != `WBL_ST_OKAY || r.sect != sect) begin
      $display("ERROR %s: status %0d sect %h (expected OKAY, %h)", what, r.status, r.sect, sect);
      errors++;
      return;
    end
    for (int s = 0; s < 4; s++) begin
      if (sect[s] && r.data[256*s+:256] !== d[256*s+:256]) begin
        $display("ERROR %s: sector %0d data %h expected %h", what, s, r.data[256*s+:64], d[256*s+:64]);
        errors++;
      end
      if (sect[s] && r.atags[4*s+:4] !== tg[4*s+:4]) begin
        $display("ERROR %s: sector %0d atag %h expected %h", what, s, r.atags[4*s+:4], tg[4*s+:4]);
        errors++;
      end
    end
  endtask

  task automatic check_status(input string what, input int src, input int rid, input logic [1:0] status,
                              input logic [1:0] fsect = 2'd0, input logic [3:0] fatag = 4'd0);
    rsp_t r;
    wait_rsp(src, rid, r);
    if (r.status != status) begin
      $display("ERROR %s: status %0d expected %0d", what, r.status, status);
      errors++;
    end else if (status == `WBL_ST_TAG_FAULT && (r.fsect != fsect || r.fatag != fatag)) begin
      $display("ERROR %s: fault sector %0d tag %h expected %0d %h", what, r.fsect, r.fatag, fsect, fatag);
      errors++;
    end
  endtask

  function automatic void ref_store(input logic [29:0] ll, input logic [127:0] be, input logic [1023:0] data);
    logic [1023:0] d = ref_data(ll);
    for (int b = 0; b < 128; b++) if (be[b]) d[8*b+:8] = data[8*b+:8];
    exp_data[ll] = d;
  endfunction

  function automatic void ref_tstore(input logic [29:0] ll, input logic [3:0] sect, input logic [3:0] tag);
    logic [15:0] t = ref_tags(ll);
    for (int s = 0; s < 4; s++) if (sect[s]) t[4*s+:4] = tag;
    exp_tags[ll] = t;
  endfunction

  function automatic logic [1023:0] pattern(input int seed);
    logic [1023:0] d;
    for (int j = 0; j < 32; j++) d[32*j+:32] = 32'(seed * 32'h01000193 + j * 32'h9E3779B9);
    return d;
  endfunction

  function automatic logic [127:0] sector_be(input logic [3:0] sect);
    logic [127:0] be;
    for (int s = 0; s < 4; s++) be[32*s+:32] = {32{sect[s]}};
    return be;
  endfunction

  // optional trace of commit decisions
  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (u_dut.u_pipeline.u_back.u_commit.m_commit_valid)
        $display("%0d commit t%0d kind %0d op %0d ll %h", cycle, u_dut.u_pipeline.u_back.u_commit.tenant, u_dut.u_pipeline.u_back.u_commit.kind,
                 u_dut.u_pipeline.u_back.u_commit.op, u_dut.u_pipeline.u_back.u_commit.local_line);
      if (u_dut.u_pipeline.u_back.u_commit.m_squash_valid)
        $display("%0d squash t%0d ll %h reason %b slot %0d tc %b%b%b mhit %b tcl_wake %b", cycle, u_dut.u_pipeline.u_back.u_commit.tenant,
                 u_dut.u_pipeline.u_back.u_commit.local_line, u_dut.u_pipeline.u_back.u_commit.reason, u_dut.u_pipeline.u_back.u_commit.m_squash_slot,
                 u_dut.u_pipeline.u_back.u_commit.s4_tag_cache_hit, u_dut.u_pipeline.u_back.u_commit.s4_tag_cache_pending, u_dut.u_pipeline.u_back.u_commit.s4_tag_cache_alloc_ok,
                 u_dut.u_pipeline.u_back.u_commit.s4_mshr_hit, u_dut.tag_lookup_wake);
      if (u_dut.u_pipeline.u_back.u_commit.kind == 3'd2 || u_dut.u_pipeline.u_back.u_commit.kind == 3'd3)
        $display("%0d drain kind %0d mid %0d ll %h pop %b inst %b ok %b", cycle, u_dut.u_pipeline.u_back.u_commit.kind,
                 u_dut.u_pipeline.u_back.u_commit.s4_mshr_id, u_dut.u_pipeline.u_back.u_commit.local_line, u_dut.u_pipeline.u_back.u_commit.mshr_pop_valid,
                 u_dut.u_pipeline.u_back.u_commit.mshr_install_valid, u_dut.u_pipeline.u_back.u_commit.mshr_install_ok);
      if (u_dut.pick_valid || req_valid)
        $display("%0d s0 pick_valid %b ready %b tenant %0d | flit in %b t%0d | s1 kind %0d s4 kind %0d",
                 cycle, u_dut.pick_valid, u_dut.pick_ready, u_dut.pick_tenant, req_valid,
                 req_flit[639:637], u_dut.u_pipeline.u_lookup.u_front.s1_kind, u_dut.u_pipeline.u_back.u_commit.kind);
      if (u_dut.fill_valid)
        $display("%0d fill id %0d half %b last %b ready %b | fb full %b collect %b id %0d", cycle, u_dut.fill_id,
                 u_dut.fill_half, u_dut.fill_last, u_dut.fill_ready, u_dut.u_pipeline.u_lookup.u_mshr.u_fill.full_reg[0],
                 u_dut.u_pipeline.u_lookup.u_mshr.u_fill.collect_reg[0], u_dut.u_pipeline.u_lookup.u_mshr.u_fill.id_reg[0]);
      if (eg_valid) $display("%0d egress out", cycle);
      if (rvalid) $display("%0d R id %0d last %b ready %b", cycle, rid, rlast, rready);
      if (u_dut.tag_fill_valid) $display("%0d tcf id %0d err %b", cycle, u_dut.tag_fill_id, u_dut.tag_fill_error);
      if (u_dut.tag_alloc_valid) $display("%0d tca id %0d", cycle, u_dut.tag_alloc_id);
      if (u_dut.rd_valid && u_dut.rd_ready) $display("%0d rd id %0d halves %b", cycle, u_dut.rd_id, u_dut.rd_halves);
      if (|u_dut.u_pipeline.u_back.u_commit.m_wake) $display("%0d wake %b", cycle, u_dut.u_pipeline.u_back.u_commit.m_wake);
    end
  end

  // occupancy probe
  bit probe = 0;
  initial probe = $test$plusargs("probe");
  int rd_count = 0;
  int ar_count = 0;
  always @(posedge clk) begin
    if (u_dut.rd_valid && u_dut.rd_ready) rd_count++;
    if (arvalid && arready) ar_count++;
    if (probe && cycle % 100 == 0)
      $display("%0d mshrs %0d reads %0d ar %0d fb %b/%b fill v%b r%b", cycle, $countones(u_dut.u_pipeline.u_lookup.u_mshr.valid_reg),
               rd_count, ar_count, u_dut.u_pipeline.u_lookup.u_mshr.u_fill.collect_reg, u_dut.u_pipeline.u_lookup.u_mshr.u_fill.full_reg, u_dut.fill_valid,
               u_dut.fill_ready);
  end

  longint occ_sum = 0;
  int occ_n = 0;
  always @(posedge clk) if (probe && rst_n && $countones(u_dut.u_pipeline.u_lookup.u_mshr.valid_reg) != 0) begin
    occ_sum += $countones(u_dut.u_pipeline.u_lookup.u_mshr.valid_reg);
    occ_n++;
  end
  final if (probe && occ_n > 0) $display("average mshrs in use %0d over %0d cycles", occ_sum / occ_n, occ_n);
  // why tenant 0 is below its quota while misses wait in its channel
  int below_asleep = 0, below_blocked = 0, below_nopick = 0, below_pickflow = 0;
  always @(posedge clk) begin
    if (probe && rst_n && u_dut.u_pipeline.u_lookup.u_mshr.u_tenants.owned_reg[0] < 7'd68 && u_dut.u_ingress.waiting[0]) begin
      if (u_dut.u_ingress.asleep_reg[0]) below_asleep++;
      else if (u_dut.pick_valid && !u_dut.pick_ready) below_blocked++;
      else if (!u_dut.pick_valid) below_nopick++;
      else below_pickflow++;
    end
  end
  final if (probe)
    $display("below quota with work: asleep %0d pick blocked %0d no pick %0d picking %0d", below_asleep,
             below_blocked, below_nopick, below_pickflow);
  bit trace_occ = 0;
  initial trace_occ = $test$plusargs("trace_occ");
  always @(posedge clk) begin
    if (trace_occ && rst_n)
      $display("%0d occ owned %0d asleep %b read %0d visible %0d pv %b pr %b dv %b dk %0d wr %0d s1 %0d s4 %0d sq %b free %b wake %b",
               cycle, u_dut.u_pipeline.u_lookup.u_mshr.u_tenants.owned_reg[0], u_dut.u_ingress.asleep_reg[0], u_dut.u_ingress.read_reg[0], u_dut.u_ingress.visible_reg[0],
               u_dut.pick_valid, u_dut.pick_ready, u_dut.u_pipeline.u_lookup.drain_valid, u_dut.u_pipeline.u_lookup.drain_kind, u_dut.u_pipeline.u_lookup.u_front.wr_valid_reg,
               u_dut.u_pipeline.u_lookup.u_front.s1_kind, u_dut.u_pipeline.u_back.u_commit.kind, u_dut.squash_valid, u_dut.u_pipeline.free_now, u_dut.wake[0]);
  end
  bit trace_eg = 0;
  initial trace_eg = $test$plusargs("trace_eg");
  always @(posedge clk) begin
    if (trace_eg && rst_n)
      $display("%0d eg s0 %0d s4 %0d commit %b squash %b rsv %b/%0d push %b/%b space %b pend %0d mask %b nonempty %h grant %b out %b",
               cycle, u_dut.u_pipeline.u_lookup.u_front.s1_kind, u_dut.u_pipeline.u_back.u_commit.kind, u_dut.commit_valid, u_dut.squash_valid,
               u_dut.reserve_valid, u_dut.reserve_flits, u_dut.push_valid, u_dut.push_two, u_dut.egress_space_ok[2],
               u_dut.u_egress.pending_count_reg, u_dut.u_egress.mask_reg, egress_nonempty, grant_valid, eg_valid);
  end
  int kind_count[16];
  always @(posedge clk) if (probe && rst_n) kind_count[u_dut.u_pipeline.u_lookup.u_front.s1_kind]++;
  final if (probe)
    $display("s1 slots: none %0d pick %0d install %0d answer %0d gap %0d tag alloc %0d", kind_count[0],
             kind_count[1], kind_count[2], kind_count[3], kind_count[5], kind_count[9]);

  // load hit and miss events per tenant
  int hits[8];
  int misses[8];
  // the event outputs are registers, so they are counted only after reset
  always @(posedge clk) begin
    if (rst_n) begin
      for (int t = 0; t < 8; t++) begin
        if (hit_event[t]) hits[t]++;
        if (miss_event[t]) misses[t]++;
      end
    end
  end

  // scenarios
  task automatic basic();
    logic [29:0] a = 30'h100;
    logic [29:0] b = 30'h235;
    logic [127:0] be;
    logic [1023:0] d;

    // miss, then hit
    load(1, 1, 0, a, 4'hf);
    check_load("miss full line", 1, 1, a, 4'hf);
    load(1, 2, 0, a, 4'h2);
    check_load("hit one sector", 1, 2, a, 4'h2);

    // whole-sector store, read back
    d = pattern(1);
    be = sector_be(4'h2);
    store(2, 3, 0, a, be, d);
    ref_store(a, be, d);
    check_status("full-sector store", 2, 3, `WBL_ST_OKAY);
    load(2, 4, 0, a, 4'hf);
    check_load("after full store", 2, 4, a, 4'hf);

    // partial store to a valid sector
    d = pattern(2);
    be = 128'h0 | (128'hF0F0 << 64);
    store(2, 5, 0, a, be, d);
    ref_store(a, be, d);
    check_status("partial store hit", 2, 5, `WBL_ST_OKAY);
    load(3, 6, 0, a, 4'hc);
    check_load("after partial store", 3, 6, a, 4'hc);

    // partial store to an absent line is written around
    d = pattern(3);
    be = 128'h00FF_0000_0000_0000_0000_0000_0000_FF00;
    store(3, 7, 0, b, be, d);
    ref_store(b, be, d);
    check_status("write-around", 3, 7, `WBL_ST_OKAY);
    load(3, 8, 0, b, 4'hf);
    check_load("after write-around", 3, 8, b, 4'hf);

    // tag store on a present line
    simple(4, 9, 0, `WBL_OP_TAG_STORE, `WBL_SEM_RELAXED, `WBL_SCOPE_CTA, a, 4'h3, 4'h5);
    ref_tstore(a, 4'h3, 4'h5);
    check_status("tag store", 4, 9, `WBL_ST_OKAY);
    load(4, 10, 0, a, 4'hf);
    check_load("after tag store", 4, 10, a, 4'hf);

    // marker and atomic
    simple(5, 11, 0, `WBL_OP_MARKER, `WBL_SEM_RELEASE, `WBL_SCOPE_GPU, 30'd0, 4'h0, 4'h0);
    check_status("gpu release marker", 5, 11, `WBL_ST_OKAY);

    // atomics on a present line, each followed at once by a load of the line
    begin
      logic [63:0] old;
      atomic(5, 12, 0, a, 68, `WBL_AMO_ADD, 1'b0, 64'h1_0000_0001, 64'h0);
      old = ref_atomic(a, 68, `WBL_AMO_ADD, 1'b0, 64'h1_0000_0001, 64'h0);
      load(5, 13, 0, a, 4'hf);
      check_atomic("atomic add", 5, 12, 68, 1'b0, old);
      check_load("load behind atomic add", 5, 13, a, 4'hf);
      atomic(5, 14, 0, a, 8, `WBL_AMO_CAS, 1'b1, 64'h0123_4567_89ab_cdef, ref_element(a, 8, 1'b1));
      old = ref_atomic(a, 8, `WBL_AMO_CAS, 1'b1, 64'h0123_4567_89ab_cdef, ref_element(a, 8, 1'b1));
      atomic(5, 15, 0, a, 8, `WBL_AMO_CAS, 1'b1, 64'h5, 64'h6);
      load(5, 16, 0, a, 4'h1);
      check_atomic("atomic cas", 5, 14, 8, 1'b1, old);
      old = ref_atomic(a, 8, `WBL_AMO_CAS, 1'b1, 64'h5, 64'h6);
      check_atomic("failing cas", 5, 15, 8, 1'b1, old);
      check_load("load behind cas", 5, 16, a, 4'h1);
      // a miss fetches the line and then performs
      atomic(5, 17, 0, b + 30'h40, 124, `WBL_AMO_XOR, 1'b0, 64'hffff, 64'h0);
      old = ref_atomic(b + 30'h40, 124, `WBL_AMO_XOR, 1'b0, 64'hffff, 64'h0);
      check_atomic("atomic miss", 5, 17, 124, 1'b0, old);
      load(5, 18, 0, b + 30'h40, 4'hf);
      check_load("after atomic miss", 5, 18, b + 30'h40, 4'hf);
    end
  endtask

  task automatic tag_checks();
    logic [29:0] a = 30'h100;
    logic [29:0] c = 30'h3F1;
    logic [127:0] be;
    logic [1023:0] d;
    logic [15:0] tg;

    mode_reg[1:0] = `WBL_MODE_SYNC;
    repeat (2) @(posedge clk);

    // sync store with a wrong tag is not performed
    d = pattern(4);
    be = sector_be(4'h1);
    tg = ref_tags(a);
    store(6, 20, 0, a, be, d, tg[3:0] ^ 4'h9);
    check_status("sync store fault", 6, 20, `WBL_ST_TAG_FAULT, 2'd0, tg[3:0]);
    store(6, 21, 0, a, be, d, tg[3:0]);
    ref_store(a, be, d);
    check_status("sync store match", 6, 21, `WBL_ST_OKAY);
    load(6, 22, 0, a, 4'hf);
    check_load("after sync stores", 6, 22, a, 4'hf);

    // gpu acquire load against the slice tags
    load(6, 23, 0, a, 4'h4, `WBL_SEM_ACQUIRE, `WBL_SCOPE_GPU, tg[11:8] ^ 4'h3);
    check_status("acquire fault", 6, 23, `WBL_ST_TAG_FAULT, 2'd2, tg[11:8]);
    load(6, 27, 0, a, 4'h4, `WBL_SEM_ACQUIRE, `WBL_SCOPE_GPU, tg[11:8]);
    check_load("acquire match", 6, 27, a, 4'h4);

    // sync store to an absent line is checked against the tag cache
    tg = ref_tags(c);
    store(7, 24, 0, c, sector_be(4'h8), pattern(5), tg[15:12] ^ 4'h1);
    check_status("absent line fault", 7, 24, `WBL_ST_TAG_FAULT, 2'd3, tg[15:12]);
    store(7, 25, 0, c, sector_be(4'h8), pattern(6), tg[15:12]);
    ref_store(c, sector_be(4'h8), pattern(6));
    check_status("absent line match", 7, 25, `WBL_ST_OKAY);
    load(7, 26, 0, c, 4'hf);
    check_load("after absent store", 7, 26, c, 4'hf);

    mode_reg[1:0] = `WBL_MODE_OFF;
    repeat (2) @(posedge clk);
  endtask

  // seventeen lines of one set force evictions of dirty lines
  task automatic evictions();
    logic [29:0] ll;
    for (int i = 0; i < 18; i++) begin
      ll = {22'(i + 64), 8'h42};
      store(8, 30 + i, 1, ll, sector_be(4'h5), pattern(100 + i));
      ref_store(ll, sector_be(4'h5), pattern(100 + i));
      check_status("dirty fill", 8, 30 + i, `WBL_ST_OKAY);
    end
    for (int i = 0; i < 18; i++) begin
      ll = {22'(i + 64), 8'h42};
      load(9, 60 + i, 1, ll, 4'hf);
      check_load("refetch after eviction", 9, 60 + i, ll, 4'hf);
    end
  endtask

  // loads in flight together: parked targets, hits under a miss, two tenants
  task automatic concurrent();
    logic [29:0] ll;
    for (int i = 0; i < 8; i++) begin
      ll = 30'h2000 + 30'(i / 2);
      load(10 + (i % 4), 80 + i, i % 2, ll, (i % 3 == 0) ? 4'hf : 4'h3);
    end
    for (int i = 0; i < 8; i++) begin
      ll = 30'h2000 + 30'(i / 2);
      check_load("concurrent", 10 + (i % 4), 80 + i, ll, (i % 3 == 0) ? 4'hf : 4'h3);
    end
  endtask

  // a stream of distinct misses and then hits, for a throughput figure
  task automatic stream();
    logic [29:0] ll;
    int start;
    int base;
    int first_out;
    int last_out;
    for (int i = 0; i < 40; i++) begin
      ll = 30'h4000 + 30'(i);
      load(12, i, 2, ll, 4'hf);
    end
    for (int i = 0; i < 40; i++) check_load("stream miss", 12, i, 30'h4000 + 30'(i), 4'hf);
    if (misses[2] != 40 || hits[2] != 0) begin
      $display("ERROR stream: %0d misses and %0d hits counted, expected 40 and 0", misses[2], hits[2]);
      errors++;
    end
    start = cycle;
    base = flits_seen;
    fork
      begin
        while (flits_seen == base) @(posedge clk);
        first_out = cycle;
        while (flits_seen - base < 80) @(posedge clk);
        last_out = cycle;
      end
    join_none
    for (int i = 0; i < 40; i++) begin
      ll = 30'h4000 + 30'(i);
      load(13, i, 2, ll, 4'hf);
    end
    for (int i = 0; i < 40; i++) check_load("stream hit", 13, i, 30'h4000 + 30'(i), 4'hf);
    wait fork;
    $display("40 full-line hits in %0d cycles", cycle - start);
    $display("FIGURE slice_hit_stream_flits_per_cycle %0.3f", real'(79) / real'(last_out - first_out));
    if (misses[2] != 40 || hits[2] != 40) begin
      $display("ERROR stream: %0d misses and %0d hits counted, expected 40 and 40", misses[2], hits[2]);
      errors++;
    end
  endtask

  // no qualifying way, read error, system window, async mode, tag store to an uncached tag line
  task automatic corners();
    logic [29:0] ll;
    logic [15:0] tg;
    rsp_t r;

    // tenant 3 with an empty way mask is served without allocation, twice
    way_mask[3*16+:16] = 16'h0000;
    ll = 30'h5123;
    load(1, 40, 3, ll, 4'hf);
    load(2, 41, 3, ll, 4'h4);
    check_load("no-allocate miss", 1, 40, ll, 4'hf);
    check_load("no-allocate parked", 2, 41, ll, 4'h4);
    load(1, 42, 3, ll, 4'h1);
    check_load("no-allocate again", 1, 42, ll, 4'h1);
    way_mask[3*16+:16] = 16'hffff;

    // a read error answers every parked load with a bus error and installs nothing
    ll = 30'h6200;
    u_mem.set_read_error({ll, 7'd0}, {ll, 7'd127}, 0);
    load(3, 43, 4, ll, 4'hf);
    load(4, 44, 4, ll, 4'h2);
    check_status("read error", 3, 43, `WBL_ST_BUS_ERROR);
    check_status("read error parked", 4, 44, `WBL_ST_BUS_ERROR);
    u_mem.set_read_error(37'h1, 37'h0, 0);
    load(3, 45, 4, ll, 4'hf);
    check_load("after read error", 3, 45, ll, 4'hf);

    // system window: stores are written through and the line stays clean
    ll = 30'h7300;
    sys_base[5*33+:33] = line_of_local(ll);
    sys_limit[5*33+:33] = line_of_local(ll);
    load(5, 46, 5, ll, 4'hf);
    check_load("system line load", 5, 46, ll, 4'hf);
    store(5, 47, 5, ll, sector_be(4'h2), pattern(50));
    ref_store(ll, sector_be(4'h2), pattern(50));
    check_status("system store", 5, 47, `WBL_ST_OKAY);
    load(5, 48, 5, ll, 4'hf);
    check_load("system line after store", 5, 48, ll, 4'hf);
    load(5, 49, 5, ll, 4'h2, `WBL_SEM_ACQUIRE, `WBL_SCOPE_SYS, 4'(ref_tags(ll) >> 4));
    check_load("system acquire rereads", 5, 49, ll, 4'h2);
    repeat (100) @(posedge clk);
    begin
      logic [511:0] beat;
      logic [1023:0] d = ref_data(ll);
      beat = u_mem.peek({ll, 7'd0});
      if (beat[511:256] !== d[511:256]) begin
        $display("ERROR system write-through not in memory");
        errors++;
      end
    end
    sys_base[5*33+:33] = '1;
    sys_limit[5*33+:33] = '0;

    // async mode: a mismatching store is performed and answered TAG_FAULT
    mode_reg[2*6+:2] = `WBL_MODE_ASYNC;
    ll = 30'h100;
    tg = ref_tags(ll);
    store(6, 50, 6, ll, sector_be(4'h8), pattern(60), tg[15:12] ^ 4'h6);
    ref_store(ll, sector_be(4'h8), pattern(60));
    check_status("async store", 6, 50, `WBL_ST_TAG_FAULT, 2'd3, tg[15:12]);
    load(6, 51, 6, ll, 4'hf);
    check_load("after async store", 6, 51, ll, 4'hf);
    // an atomic with a wrong tag is not performed in either mode
    tg = ref_tags(ll);
    atomic(6, 56, 6, ll, 36, `WBL_AMO_ADD, 1'b0, 64'h7, 64'h0, tg[7:4] ^ 4'h2);
    check_status("async atomic fault", 6, 56, `WBL_ST_TAG_FAULT, 2'd1, tg[7:4]);
    mode_reg[2*6+:2] = `WBL_MODE_SYNC;
    repeat (2) @(posedge clk);
    atomic(6, 57, 6, ll, 40, `WBL_AMO_XCHG, 1'b1, 64'h7, 64'h0, tg[7:4] ^ 4'h4);
    check_status("sync atomic fault", 6, 57, `WBL_ST_TAG_FAULT, 2'd1, tg[7:4]);
    load(6, 58, 6, ll, 4'hf);
    check_load("after atomic faults", 6, 58, ll, 4'hf);
    mode_reg[2*6+:2] = `WBL_MODE_OFF;

    // tag store to a line whose tag line is not cached, then a load sees it
    ll = 30'h19_0040;
    simple(7, 52, 7, `WBL_OP_TAG_STORE, `WBL_SEM_RELAXED, `WBL_SCOPE_CTA, ll, 4'h6, 4'hb);
    ref_tstore(ll, 4'h6, 4'hb);
    check_status("uncached tag store", 7, 52, `WBL_ST_OKAY);
    load(7, 53, 7, ll, 4'hf);
    check_load("after uncached tag store", 7, 53, ll, 4'hf);

    // a tag store whose tag line cannot be read is answered with a bus error and changes nothing
    ll = 30'h1A_0040;
    begin
      logic [36:0] ta = TAG_BASE + {6'b0, ll[29:5], 6'b0};
      u_mem.set_read_error(ta, ta + 37'd63, 0);
      simple(7, 56, 7, `WBL_OP_TAG_STORE, `WBL_SEM_RELAXED, `WBL_SCOPE_CTA, ll, 4'h1, 4'h3);
      check_status("tag store, tag read error", 7, 56, `WBL_ST_BUS_ERROR);
      load(7, 57, 7, ll + 30'd1, 4'hf);
      check_status("load miss, tag read error", 7, 57, `WBL_ST_BUS_ERROR);
      u_mem.set_read_error(37'h1, 37'h0, 0);
      load(7, 58, 7, ll, 4'hf);
      check_load("after tag read error", 7, 58, ll, 4'hf);
    end

    // a full-line two-flit store allocates without a fetch
    ll = 30'h19_0041;
    store(8, 54, 7, ll, {128{1'b1}}, pattern(70));
    ref_store(ll, {128{1'b1}}, pattern(70));
    check_status("full-line store", 8, 54, `WBL_ST_OKAY);
    load(8, 55, 7, ll, 4'hf);
    check_load("after full-line store", 8, 55, ll, 4'hf);
  endtask

  // random traffic from all tenants on lines that share a few sets
  typedef struct {
    int kind;
    logic [29:0] ll;
    logic [3:0] sect;
    logic [1:0] status;
    logic [1:0] fsect;
    logic [3:0] fatag;
    logic [1023:0] data;
    logic [15:0] tags;
  } pend_t;

  pend_t pend_tab[int];

  function automatic logic [29:0] rand_line(input int tenant);
    int idx = $urandom_range(0, 11);
    logic [7:0] set = 8'h80 + 8'($urandom_range(0, 3));
    return {22'(tenant * 16 + idx + 22'h100), set};
  endfunction

  task automatic check_pending(input int key, input rsp_t r);
    pend_t p = pend_tab[key];
    pend_tab.delete(key);
    if (r.status != p.status) begin
      $display("ERROR random kind %0d ll %h: status %0d expected %0d", p.kind, p.ll, r.status, p.status);
      errors++;
      return;
    end
    if (p.status == `WBL_ST_TAG_FAULT && (r.fsect != p.fsect || r.fatag != p.fatag)) begin
      $display("ERROR random ll %h: fault %0d/%h expected %0d/%h", p.ll, r.fsect, r.fatag, p.fsect, p.fatag);
      errors++;
    end
    if (p.kind == 0 && p.status == `WBL_ST_OKAY) begin
      if (r.sect != p.sect) begin
        $display("ERROR random load ll %h: sect %h expected %h", p.ll, r.sect, p.sect);
        errors++;
      end
      for (int s = 0; s < 4; s++) begin
        if (p.sect[s] && (r.data[256*s+:256] !== p.data[256*s+:256] || r.atags[4*s+:4] !== p.tags[4*s+:4])) begin
          $display("ERROR random load ll %h sector %0d: data %h tag %h expected %h %h", p.ll, s,
                   r.data[256*s+:32], r.atags[4*s+:4], p.data[256*s+:32], p.tags[4*s+:4]);
          errors++;
        end
      end
    end
  endtask

  task automatic random_traffic(input int count);
    int issued = 0;
    int amo_rejected = 0;
    int rid_next[8];
    int done = 0;
    way_mask[4*16+:16] = 16'h00ff;
    way_mask[5*16+:16] = 16'hff00;
    way_mask[6*16+:16] = 16'h000f;
    way_mask[7*16+:16] = 16'h0000;
    mode_reg[2*1+:2] = `WBL_MODE_SYNC;
    mode_reg[2*2+:2] = `WBL_MODE_ASYNC;
    if ($test$plusargs("slow_mem")) u_mem.set_latency(150, 400, 0);
    else u_mem.set_latency(20, 90, 0);
    if ($test$plusargs("small_quota")) quota = {7'd4, 7'd4, 7'd8, 7'd4, 7'd68, 7'd4, 7'd6, 7'd4};
    for (int t = 0; t < 8; t++) rid_next[t] = 0;
    while (issued < count || pend_tab.size() != 0) begin
      // collect answers
      foreach (rsp_tab[key]) begin
        if (rsp_tab[key].done && pend_tab.exists(key)) begin
          rsp_t r = rsp_tab[key];
          rsp_tab.delete(key);
          check_pending(key, r);
          done++;
        end
      end
      if (issued < count && $urandom_range(0, 2) != 0) begin
        int t = $urandom_range(0, 7);
        int key = t * 128 + rid_next[t];
        if (!pend_tab.exists(key) && credits[t] >= 2) begin
          pend_t p;
          int pick = $urandom_range(0, 99);
          logic [15:0] tg;
          logic [3:0] mm;
          logic [1:0] mode = mode_reg[2*t+:2];
          p.ll = rand_line(t);
          p.fsect = 2'd0;
          p.fatag = 4'd0;
          p.status = `WBL_ST_OKAY;
          tg = ref_tags(p.ll);
          if (pick < 50) begin
            logic acq = (mode != `WBL_MODE_OFF) && ($urandom_range(0, 4) == 0);
            logic [3:0] ptag = $urandom_range(0, 3) == 0 ? 4'($urandom) : tg[3:0];
            p.kind = 0;
            p.sect = 4'($urandom_range(1, 15));
            for (int s = 0; s < 4; s++) mm[s] = p.sect[s] && (tg[4*s+:4] != ptag);
            if (acq && mm != 4'd0) begin
              p.status = `WBL_ST_TAG_FAULT;
              p.fsect = mm[0] ? 2'd0 : mm[1] ? 2'd1 : mm[2] ? 2'd2 : 2'd3;
              p.fatag = tg[4*p.fsect+:4];
            end
            p.data = ref_data(p.ll);
            p.tags = tg;
            load(t, rid_next[t], t, p.ll, p.sect, acq ? `WBL_SEM_ACQUIRE : `WBL_SEM_RELAXED,
                 acq ? `WBL_SCOPE_GPU : `WBL_SCOPE_CTA, ptag);
          end else if (pick < 80) begin
            logic [127:0] be;
            logic [1023:0] d = pattern($urandom);
            logic [3:0] ptag;
            int shape = $urandom_range(0, 3);
            for (int s = 0; s < 4; s++) begin
              logic use_s = 1'($urandom_range(0, 1));
              be[32*s+:32] = !use_s ? 32'd0 : (shape == 0) ? 32'hffff_ffff : 32'($urandom) | 32'h1;
            end
            if (be == '0) be[31:0] = 32'h0000_00f0;
            if (shape == 3) be = {128{1'b1}};
            p.kind = 1;
            for (int s = 0; s < 4; s++) p.sect[s] = |be[32*s+:32];
            ptag = $urandom_range(0, 3) == 0 ? 4'($urandom) : tg[4*(p.sect[0] ? 0 : p.sect[1] ? 1 : p.sect[2] ? 2 : 3)+:4];
            for (int s = 0; s < 4; s++) mm[s] = p.sect[s] && (tg[4*s+:4] != ptag);
            if (mode != `WBL_MODE_OFF && mm != 4'd0) begin
              p.status = `WBL_ST_TAG_FAULT;
              p.fsect = mm[0] ? 2'd0 : mm[1] ? 2'd1 : mm[2] ? 2'd2 : 2'd3;
              p.fatag = tg[4*p.fsect+:4];
            end
            if (mode != `WBL_MODE_SYNC || mm == 4'd0) ref_store(p.ll, be, d);
            store(t, rid_next[t], t, p.ll, be, d, ptag);
          end else if (pick < 90) begin
            logic [3:0] ptag = 4'($urandom);
            p.kind = 2;
            p.sect = 4'($urandom_range(1, 15));
            ref_tstore(p.ll, p.sect, ptag);
            simple(t, rid_next[t], t, `WBL_OP_TAG_STORE, `WBL_SEM_RELAXED, `WBL_SCOPE_CTA, p.ll, p.sect, ptag);
          end else if (pick < 95) begin
            p.kind = 3;
            simple(t, rid_next[t], t, `WBL_OP_MARKER, `WBL_SEM_RELEASE, `WBL_SCOPE_GPU, 30'd0, 4'd0, 4'd0);
          end else begin
            // an atomic is answered before the next request is issued, because an absent line
            // without a qualifying way is answered REQ_ERROR and leaves the line unchanged
            logic wide = 1'($urandom_range(0, 1));
            int offset = (wide ? 8 : 4) * $urandom_range(0, wide ? 15 : 31);
            logic [3:0] amo = 4'($urandom_range(0, 9));
            logic [63:0] operand = {$urandom, $urandom};
            logic [63:0] compare = ($urandom_range(0, 1) != 0) ? ref_element(p.ll, offset, wide) : operand;
            int sector = offset / 32;
            logic [3:0] ptag = $urandom_range(0, 3) == 0 ? 4'($urandom) : tg[4*sector+:4];
            logic fault = (mode != `WBL_MODE_OFF) && (tg[4*sector+:4] != ptag);
            logic [63:0] old = ref_element(p.ll, offset, wide);
            logic [63:0] seen;
            rsp_t r;
            p.kind = 4;
            atomic(t, rid_next[t], t, p.ll, offset, amo, wide, operand, compare, ptag);
            wait_rsp(t, rid_next[t], r);
            seen = wide ? r.data[512*(offset/64)+:64] : {32'd0, r.data[512*(offset/64)+:32]};
            if (r.status == `WBL_ST_REQ_ERROR) begin
              amo_rejected++;
            end else if (fault) begin
              if (r.status != `WBL_ST_TAG_FAULT || r.fsect != 2'(sector) || r.fatag != tg[4*sector+:4]) begin
                $display("ERROR random atomic ll %h: status %0d fault %0d/%h expected TAG_FAULT %0d/%h", p.ll,
                         r.status, r.fsect, r.fatag, sector, tg[4*sector+:4]);
                errors++;
              end
            end else if (r.status != `WBL_ST_OKAY || seen !== old) begin
              $display("ERROR random atomic ll %h amo %0d wide %0b: status %0d old %h expected OKAY %h", p.ll, amo,
                       wide, r.status, seen, old);
              errors++;
            end
            if (r.status == `WBL_ST_OKAY) void'(ref_atomic(p.ll, offset, amo, wide, operand, compare));
            done++;
          end
          if (p.kind != 4) pend_tab[key] = p;
          rid_next[t] = (rid_next[t] + 1) % 128;
          issued++;
        end
      end
      @(posedge clk);
      if (cycle > WATCHDOG - 1000) begin
        $display("ERROR random: %0d requests unanswered", pend_tab.size());
        foreach (pend_tab[key]) $display("  pending src %0d rid %0d kind %0d ll %h", key / 128, key % 128,
                                         pend_tab[key].kind, pend_tab[key].ll);
        for (int m = 0; m < 96; m++) begin
          if (u_dut.u_pipeline.u_lookup.u_mshr.valid_reg[m])
            $display("  mshr %0d t%0d ll %h alloc %b tonly %b tag ok/own/for/err %b%b%b%b rd %b dataerr %b written %b inst %b done %b infl %b count %0d",
                     m, u_dut.u_pipeline.u_lookup.u_mshr.tenant_reg[m], u_dut.u_pipeline.u_lookup.u_mshr.local_reg[m], u_dut.u_pipeline.u_lookup.u_mshr.alloc_reg[m],
                     u_dut.u_pipeline.u_lookup.u_mshr.tag_only_reg[m], u_dut.u_pipeline.u_lookup.u_mshr.tag_ok_reg[m], u_dut.u_pipeline.u_lookup.u_mshr.tag_own_reg[m],
                     u_dut.u_pipeline.u_lookup.u_mshr.tag_foreign_reg[m], u_dut.u_pipeline.u_lookup.u_mshr.tag_err_reg[m], u_dut.u_pipeline.u_lookup.u_mshr.rd_pend_reg[m],
                     u_dut.u_pipeline.u_lookup.u_mshr.data_err_reg[m], u_dut.u_pipeline.u_lookup.u_mshr.written_reg[m], u_dut.u_pipeline.u_lookup.u_mshr.installed_reg[m],
                     u_dut.u_pipeline.u_lookup.u_mshr.done_reg[m], u_dut.u_pipeline.u_lookup.u_mshr.inflight_reg[m], u_dut.u_pipeline.u_lookup.u_mshr.count_reg[m]);
        end
        for (int e = 0; e < 4; e++)
          $display("  fb %0d collect %b full %b id %0d", e, u_dut.u_pipeline.u_lookup.u_mshr.u_fill.collect_reg[e], u_dut.u_pipeline.u_lookup.u_mshr.u_fill.full_reg[e],
                   u_dut.u_pipeline.u_lookup.u_mshr.u_fill.id_reg[e]);
        $display("  egress space %b fill valid %b id %0d", u_dut.egress_space_ok, u_dut.fill_valid, u_dut.fill_id);
        $fatal(1, "random traffic stalled");
      end
    end
    $display("random traffic: %0d requests answered, %0d atomics rejected", done, amo_rejected);
  endtask

  // miss bandwidth of one tenant at a fixed memory latency of 300 ns (173 cycles at 575 MHz)
  int checked;

  task automatic miss_bandwidth();
    int start;
    int lines = 1024;
    int window_first = 2 * 128;
    int window_last = 2 * (1024 - 128);
    int flits_base;
    int win_start;
    int win_end;
    longint busy_sum;
    real whole_bpc;
    real window_bpc;
    u_mem.set_latency(0, 0, 173);
    start = cycle;
    checked = 0;
    flits_base = flits_seen;
    busy_sum = 0;
    fork
      for (int i = 0; i < lines; i++) begin
        while (i - checked >= 500) @(posedge clk);
        load(8 + (i / 128) % 8, i % 128, 0, 30'h8_0000 + 30'(i), 4'hf);
      end
      for (int i = 0; i < lines; i++) begin
        check_load("miss bandwidth", 8 + (i / 128) % 8, i % 128, 30'h8_0000 + 30'(i), 4'hf);
        checked++;
      end
      begin
        while (flits_seen - flits_base < window_first) @(posedge clk);
        win_start = cycle;
        while (flits_seen - flits_base < window_last) begin
          @(posedge clk);
          busy_sum += longint'(u_dut.u_pipeline.u_lookup.u_mshr.u_tenants.owned_reg[0]);
        end
        win_end = cycle;
      end
    join
    whole_bpc = real'(lines * 128) / real'(cycle - start);
    window_bpc = real'((window_last - window_first) * 64) / real'(win_end - win_start);
    $display("%0d full-line misses in %0d cycles: %0.2f bytes per cycle", lines, cycle - start, whole_bpc);
    $display("steady window: %0.2f bytes per cycle, %0.1f mshrs in use on average", window_bpc,
             real'(busy_sum) / real'(win_end - win_start));
    $display("FIGURE slice_miss_bw_gbps %0.2f", window_bpc * 0.575);
    $display("FIGURE slice_miss_bw_whole_run_gbps %0.2f", whole_bpc * 0.575);
    if (window_bpc * 0.575 < 25.6) begin
      $display("ERROR miss bandwidth %0.2f GB/s in the steady window, below 25.6", window_bpc * 0.575);
      errors++;
    end
  endtask

  task automatic latency();
    logic [29:0] ll = 30'h100;
    int start;
    rsp_t r;
    load(14, 1, 3, ll, 4'hf);
    wait_rsp(14, 1, r);
    repeat (20) @(posedge clk);
    load(14, 2, 3, ll, 4'hf);
    start = cycle;
    wait_rsp(14, 2, r);
    $display("unloaded hit: flit in to last flit out %0d cycles", cycle - start);
  endtask

  initial begin
    string name;
    mode_reg = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait (ready);
    @(posedge clk);
    if (!$value$plusargs("test=%s", name)) name = "all";
    $display("start %s at cycle %0d", name, cycle);
    if (name == "all" || name == "basic") basic();
    if (name == "all" || name == "tags") tag_checks();
    if (name == "all" || name == "evict") evictions();
    if (name == "all" || name == "concurrent") concurrent();
    if (name == "all" || name == "stream") stream();
    if (name == "all" || name == "corners") corners();
    if (name == "all" || name == "latency") latency();
    if (name == "random") random_traffic(3000);
    if (name == "missbw") miss_bandwidth();
    repeat (50) @(posedge clk);
    begin
      static int guard = 0;
      while (tenant_idle != 8'hff && guard < 5000) begin
        @(posedge clk);
        guard++;
      end
      if (tenant_idle != 8'hff) begin
        $display("ERROR tenants not idle at the end: %b", tenant_idle);
        errors++;
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
