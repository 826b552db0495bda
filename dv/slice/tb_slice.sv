`timescale 1ns / 1ps
`include "wbl_defs.vh"
`include "wbl_axi_mem_ports.svh"

module tb_slice;

  import wbl_ref_model_pkg::*;

  localparam int SLICE = 5;
  localparam int NT = `WBL_NUM_TENANT;
  localparam int CREDITS = `WBL_CHANNEL_FLITS;
  localparam logic [36:0] TAG_BASE = 37'h10_0000_0000;
  localparam real CLOCK_MHZ = 575.0;

  `include "wbl_functions.vh"

  // clock and reset
  logic clk = 0;
  logic rst_n = 0;
  always #0.87 clk = ~clk;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // slice ports
  logic ready;
  logic s_req_flit_valid;
  logic [`WBL_REQ_FLIT_W-1:0] s_req_flit;
  logic drive_valid;
  logic [`WBL_REQ_FLIT_W-1:0] drive_flit;
  bit early_armed = 0;
  logic [`WBL_REQ_FLIT_W-1:0] early_flit;

  // a flit armed during reset goes out in the first cycle that ready is high
  assign s_req_flit_valid = drive_valid || (early_armed && rst_n && ready === 1'b1);
  assign s_req_flit = (early_armed && ready === 1'b1) ? early_flit : drive_flit;
  logic m_req_credit_valid;
  logic [2:0] m_req_credit_tenant;
  logic [1:0] m_req_credit_count;
  logic [15:0] m_egress_nonempty;
  logic s_egress_grant_valid;
  logic [3:0] s_egress_grant_dst;
  logic m_egress_flit_valid;
  logic [`WBL_RSP_FLIT_W-1:0] m_egress_flit;

  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [7:0] m_axi_awid;
  logic [36:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [511:0] m_axi_wdata;
  logic [63:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [7:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [7:0] m_axi_arid;
  logic [36:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [7:0] m_axi_rid;
  logic [511:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;

  logic [36:0] cfg_tag_base;
  logic [15:0] mode_shadow;
  logic [8*16-1:0] mask_shadow;
  logic [8*7-1:0] quota_shadow;
  logic [15:0] cfg_check_mode;
  logic [8*33-1:0] cfg_sys_base;
  logic [8*33-1:0] cfg_sys_limit;
  logic [8*16-1:0] cfg_way_mask;
  logic [8*8-1:0] cfg_weight;
  logic [8*7-1:0] cfg_quota;
  logic [7:0] tenant_idle;
  logic [7:0] hit_event;
  logic [7:0] miss_event;
  logic m_error_valid;
  logic [36:0] m_error_addr;
  logic s_probe_valid;
  logic [7:0] s_probe_id;
  logic [29:0] s_probe_local;
  logic s_probe_ready;
  logic m_probe_done_valid;
  logic [7:0] m_probe_done_id;
  logic [1:0] m_probe_done_status;
  logic maint_start;
  logic maint_op;
  logic [1:0] maint_select;
  logic [2:0] maint_tenant;
  logic [32:0] maint_base;
  logic [32:0] maint_limit;
  logic maint_done;

  wbl_slice u_slice (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_slice_index     (3'(SLICE)),
      .ready               (ready),
      .s_req_flit_valid    (s_req_flit_valid),
      .s_req_flit          (s_req_flit),
      .m_req_credit_valid  (m_req_credit_valid),
      .m_req_credit_tenant (m_req_credit_tenant),
      .m_req_credit_count  (m_req_credit_count),
      .m_egress_nonempty   (m_egress_nonempty),
      .s_egress_grant_valid(s_egress_grant_valid),
      .s_egress_grant_dst  (s_egress_grant_dst),
      .m_egress_flit_valid (m_egress_flit_valid),
      .m_egress_flit       (m_egress_flit),
      .m_axi_awvalid       (m_axi_awvalid),
      .m_axi_awready       (m_axi_awready),
      .m_axi_awid          (m_axi_awid),
      .m_axi_awaddr        (m_axi_awaddr),
      .m_axi_awlen         (m_axi_awlen),
      .m_axi_awsize        (m_axi_awsize),
      .m_axi_awburst       (m_axi_awburst),
      .m_axi_awcache       (m_axi_awcache),
      .m_axi_awprot        (m_axi_awprot),
      .m_axi_wvalid        (m_axi_wvalid),
      .m_axi_wready        (m_axi_wready),
      .m_axi_wdata         (m_axi_wdata),
      .m_axi_wstrb         (m_axi_wstrb),
      .m_axi_wlast         (m_axi_wlast),
      .m_axi_bvalid        (m_axi_bvalid),
      .m_axi_bready        (m_axi_bready),
      .m_axi_bid           (m_axi_bid),
      .m_axi_bresp         (m_axi_bresp),
      .m_axi_arvalid       (m_axi_arvalid),
      .m_axi_arready       (m_axi_arready),
      .m_axi_arid          (m_axi_arid),
      .m_axi_araddr        (m_axi_araddr),
      .m_axi_arlen         (m_axi_arlen),
      .m_axi_arsize        (m_axi_arsize),
      .m_axi_arburst       (m_axi_arburst),
      .m_axi_arcache       (m_axi_arcache),
      .m_axi_arprot        (m_axi_arprot),
      .m_axi_rvalid        (m_axi_rvalid),
      .m_axi_rready        (m_axi_rready),
      .m_axi_rid           (m_axi_rid),
      .m_axi_rdata         (m_axi_rdata),
      .m_axi_rresp         (m_axi_rresp),
      .m_axi_rlast         (m_axi_rlast),
      .cfg_tag_base        (cfg_tag_base),
      .cfg_check_mode      (cfg_check_mode),
      .cfg_sys_base        (cfg_sys_base),
      .cfg_sys_limit       (cfg_sys_limit),
      .cfg_way_mask        (cfg_way_mask),
      .cfg_weight          (cfg_weight),
      .cfg_quota           (cfg_quota),
      .cfg_maint_weight     (8'd16),
      .s_maint_start       (maint_start),
      .s_maint_op          (maint_op),
      .s_maint_select      (maint_select),
      .s_maint_tenant      (maint_tenant),
      .s_maint_base        (maint_base),
      .s_maint_limit       (maint_limit),
      .m_maint_done        (maint_done),
      .tenant_idle         (tenant_idle),
      .hit_event           (hit_event),
      .miss_event          (miss_event),
      .m_error_valid       (m_error_valid),
      .m_error_addr        (m_error_addr),
      .s_probe_valid       (s_probe_valid),
      .s_probe_ready       (s_probe_ready),
      .s_probe_id          (s_probe_id),
      .s_probe_local       (s_probe_local),
      .m_probe_done_valid  (m_probe_done_valid),
      .m_probe_done_ready  (1'b1),
      .m_probe_done_id     (m_probe_done_id),
      .m_probe_done_status (m_probe_done_status)
  );

  wbl_axi_mem #(
      .CHANNEL(SLICE),
      .SEED   (1)
  ) u_mem (
      `WBL_AXI_MEM_PORTS(m_axi_)
  );

  // reference model and bookkeeping

  `include "slice_model.svh"
  `include "slice_env.svh"

slice_model model;
  slice_env env;
  wbl_ref_model ref_model;

  string test_name;
  string test_case;
  int seed = 1;
  int inject_pct = 100;
  bit second_pending = 0;
  logic [`WBL_REQ_FLIT_W-1:0] second_flit;
  int rr_tenant = 0;
  longint hit_count[NT];
  longint miss_count[NT];
  int error_pulses = 0;
  logic [36:0] error_addrs[$];

  // egress grants
  int grant_pct = 100;
  bit grant_hold = 0;
  bit grant_hold_q = 0;
  logic [15:0] grant_block = '0;
  logic [15:0] grant_block_q = '0;
  int grant_rr = 0;
  logic [3:0] grant_dst_pipe[2];
  bit grant_valid_pipe[2];

  always @(posedge clk) if (env != null) env.cycle = cycle + 1;

  function automatic void fail(input string msg);
    env.fail(msg);
  endfunction

  function automatic logic [29:0] ll(input int set, input int tag);
    return {22'(tag), 8'(set)};
  endfunction

  task automatic issue(
      input int tenant, input logic [2:0] op, input logic [29:0] local_line, input logic [3:0] sect,
      input logic [127:0] be = '0, input logic [1023:0] data = '0, input logic [3:0] ptag = 0,
      input logic [1:0] sem = `WBL_SEM_RELAXED, input logic [1:0] scope = `WBL_SCOPE_GPU,
      input bit early = 0, input logic [3:0] amo = 0, input bit amow = 0);
    while (!env.try_issue(
        tenant, op, local_line, sect, be, data, ptag, sem, scope, early, amo, amow
    ))
      @(posedge clk);
    if (early) early_flit = env.early_flit;
  endtask

  task automatic issue_early(input int tenant, input logic [29:0] local_line);
    issue(tenant, `WBL_OP_LOAD, local_line, 4'hF, '0, '0, 0, `WBL_SEM_RELAXED, `WBL_SCOPE_GPU, 1);
  endtask

  task automatic load(input int tenant, input logic [29:0] local_line,
                      input logic [3:0] sect = 4'hF, input logic [1:0] sem = `WBL_SEM_RELAXED,
                      input logic [3:0] ptag = 0, input logic [1:0] scope = `WBL_SCOPE_GPU);
    issue(tenant, `WBL_OP_LOAD, local_line, sect, '0, '0, ptag, sem, scope);
  endtask

  task automatic store(input int tenant, input logic [29:0] local_line, input logic [127:0] be,
                       input logic [3:0] ptag = 0, input logic [1:0] sem = `WBL_SEM_RELAXED);
    issue(tenant, `WBL_OP_STORE, local_line, slice_env::sectors_of(be), be,
          slice_env::random_line(), ptag, sem);
  endtask

  task automatic tag_store(input int tenant, input logic [29:0] local_line, input logic [3:0] sect,
                           input logic [3:0] ptag);
    issue(tenant, `WBL_OP_TAG_STORE, local_line, sect, '0, '0, ptag);
  endtask

  // one aligned element at byte offset, operand and compare value in data[127:0]
  task automatic atomic(input int tenant, input logic [29:0] local_line, input int offset,
                        input logic [3:0] amo, input bit wide, input logic [63:0] operand,
                        input logic [63:0] compare = 0, input logic [3:0] ptag = 0);
    logic [ 127:0] be = '0;
    logic [1023:0] data = '0;
    for (int b = 0; b < (wide ? 8 : 4); b++) be[offset+b] = 1;
    data[63:0]   = operand;
    data[127:64] = compare;
    issue(tenant, `WBL_OP_ATOMIC, local_line, 4'(1 << (offset / 32)), be, data, ptag,
          `WBL_SEM_RELAXED, `WBL_SCOPE_GPU, 0, amo, wide);
  endtask

  task automatic marker(input int tenant, input logic [1:0] sem, input logic [1:0] scope);
    issue(tenant, `WBL_OP_MARKER, 30'd0, 4'b0, '0, '0, 0, sem, scope);
  endtask

  function automatic logic [127:0] sector_be(input logic [3:0] sect);
    return slice_env::sector_be(sect);
  endfunction

  // request driver: one flit per cycle, per-tenant credits, round robin over tenants

  always @(posedge clk) begin
    if (!rst_n) begin
      drive_valid <= 0;
      drive_flit <= '0;
      second_pending <= 0;
    end else begin
      drive_valid <= 0;
      if (early_armed && ready === 1'b1) early_armed <= 0;
      if (second_pending) begin
        drive_valid <= 1;
        drive_flit <= second_flit;
        second_pending <= 0;
      end else if (ready === 1'b1 && ($urandom_range(99) < inject_pct)) begin
        for (int k = 0; k < NT; k++) begin
          automatic int t = (rr_tenant + k) % NT;
          if (!env.tenant_hold[t] && env.send_queue[t].size() > 0 && env.credits[t] >= env.send_queue[t][0].flits)
          begin
            automatic pending_t p = env.send_queue[t].pop_front();
            env.credits[t] -= p.flits;
            drive_valid <= 1;
            drive_flit  <= p.flit;
            if (p.flits == 2) begin
              second_pending <= 1;
              second_flit <= p.flit1;
            end
            rr_tenant <= (t + 1) % NT;
            break;
          end
        end
      end
    end
  end

  // credits
  always @(posedge clk) begin
    if (rst_n && m_req_credit_valid) begin
      env.credits[m_req_credit_tenant] += int'(m_req_credit_count);
      if (m_req_credit_count == 0 || m_req_credit_count > 2)
        fail($sformatf("credit count %0d", m_req_credit_count));
      if (env.credits[m_req_credit_tenant] > CREDITS)
        fail($sformatf("tenant %0d credits above %0d", m_req_credit_tenant, CREDITS));
    end
  end

  // egress grants and response flits

  bit grant_allow = 0;

  always_comb begin
    s_egress_grant_valid = 0;
    s_egress_grant_dst   = 0;
    if (rst_n && grant_allow && !grant_hold_q) begin
      for (int k = 15; k >= 0; k--) begin
        if (m_egress_nonempty[(grant_rr+k)%16] === 1'b1 && !grant_block_q[(grant_rr+k)%16]) begin
          s_egress_grant_valid = 1;
          s_egress_grant_dst   = 4'((grant_rr + k) % 16);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      grant_valid_pipe[0] <= 0;
      grant_valid_pipe[1] <= 0;
      grant_allow <= 0;
    end else begin
      grant_allow <= ($urandom_range(99) < grant_pct);
      grant_hold_q <= grant_hold;
      grant_block_q <= grant_block;
      if (env.trace && s_egress_grant_valid)
        $display("[%0d] grant dst %0d nonempty %b", cycle + 1, s_egress_grant_dst, m_egress_nonempty);
      if (s_egress_grant_valid) grant_rr <= (int'(s_egress_grant_dst) + 1) % 16;
      // the flit of a grant seen at edge t is due at edge t + 2
      grant_valid_pipe[0] <= s_egress_grant_valid;
      grant_dst_pipe[0]   <= s_egress_grant_dst;
      grant_valid_pipe[1] <= grant_valid_pipe[0];
      grant_dst_pipe[1]   <= grant_dst_pipe[0];
    end
  end

  // configuration changes land on a clock edge like a register write
  always @(posedge clk) begin
    cfg_check_mode <= mode_shadow;
    cfg_way_mask <= mask_shadow;
    cfg_quota <= quota_shadow;
  end

  // request flit arrival times
  always @(posedge clk) begin
    if (rst_n && s_req_flit_valid) begin
      env.flit_in(int'(s_req_flit[`WBL_RQ_SRC_MSB:`WBL_RQ_SRC_LSB]),
                  int'(s_req_flit[`WBL_RQ_RID_MSB:`WBL_RQ_RID_LSB]));
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (grant_valid_pipe[1] !== m_egress_flit_valid && !$isunknown(grant_valid_pipe[1]))
        fail($sformatf(
             "egress flit valid %0b, expected %0b (two cycles after grant)",
             m_egress_flit_valid,
             grant_valid_pipe[1]
             ));
      if (m_egress_flit_valid === 1'b1 && grant_valid_pipe[1] === 1'b1) begin
        if (m_egress_flit[`WBL_RS_DST_MSB:`WBL_RS_DST_LSB] != grant_dst_pipe[1])
          fail($sformatf(
               "egress flit dst %0d, granted %0d",
               m_egress_flit[`WBL_RS_DST_MSB:`WBL_RS_DST_LSB],
               grant_dst_pipe[1]
               ));
        env.check_flit(m_egress_flit);
      end
      if (ready !== 1'b1 && (m_egress_nonempty !== 16'h0 || m_req_credit_valid === 1'b1))
        fail("egress nonempty or credit while not ready");
    end
  end

  // events
  always @(posedge clk) begin
    if (rst_n) begin
      for (int t = 0; t < NT; t++) begin
        if (hit_event[t] === 1'b1) hit_count[t]++;
        if (miss_event[t] === 1'b1) miss_count[t]++;
      end
      if (m_error_valid === 1'b1) begin
        error_pulses++;
        error_addrs.push_back(m_error_addr);
      end
    end
  end

  // test helpers

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic int queued();
    return env.queued();
  endfunction

  // every request answered, then the slice and memory idle
  task automatic drain(input int limit = 200000);
    longint start = cycle;
    while ((queued() > 0 || env.outstanding.size() > 0 || second_pending) && cycle - start < limit)
      @(posedge clk);
    if (env.outstanding.size() > 0 || queued() > 0) begin
      $display("stuck: egress nonempty %b, tenant_idle %b, credits %p, memory idle %0b",
               m_egress_nonempty, tenant_idle, env.credits, u_mem.idle());
      env.report_stuck(limit);
      return;
    end
    start = cycle;
    while ((tenant_idle !== 8'hFF || !u_mem.idle()) && cycle - start < 20000) @(posedge clk);
    if (tenant_idle !== 8'hFF) fail($sformatf("tenant_idle %b after drain", tenant_idle));
    wait_cycles(4);
  endtask

  // memory holds the model's data (and tags) of a line the slice no longer holds dirty
  task automatic check_memory_line(input logic [29:0] local_line);
    logic [1023:0] mem;
    logic [1023:0] want;
    mem[511:0] = u_mem.peek({local_line, 7'b0});
    mem[1023:512] = u_mem.peek({local_line, 7'b0} + 37'd64);
    want = model.get_data(local_line);
    if (mem != want)
      fail($sformatf("memory line %h: %h..., model %h...", local_line, mem[63:0], want[63:0]));
  endtask

  function automatic logic [15:0] memory_tags(input logic [29:0] local_line);
    logic [511:0] beat = u_mem.peek(wbl_tag_line_addr(TAG_BASE, local_line));
    return beat[16*local_line[4:0]+:16];
  endfunction

  task automatic check_memory_tags(input logic [29:0] local_line);
    logic [15:0] mem_tags = memory_tags(local_line);
    if (mem_tags != model.get_tags(local_line))
      fail($sformatf(
           "memory tags of line %h: %h, model %h", local_line, mem_tags, model.get_tags(local_line)
           ));
  endtask

  task automatic set_mode(input int tenant, input logic [1:0] mode);
    mode_shadow[2*tenant+:2] = mode;
    model.mode[tenant] = mode;
    ref_model.set_check_mode(tenant, mode);
  endtask

  task automatic clear_state();
    env.clear();
  endtask

  task automatic set_read_error(input logic [36:0] lo, input logic [36:0] hi, input int pct);
    u_mem.set_read_error(lo, hi, pct);
    ref_model.set_read_error(SLICE, lo, hi, pct);
  endtask

  task automatic wait_ready();
    longint start = cycle;
    while (ready !== 1'b1 && cycle - start < 5000) @(posedge clk);
    if (ready !== 1'b1) $fatal(1, "TEST FAILED: ready never rose");
  endtask

  // host probes: the answer cycle and status of every id
  longint probe_done_at[256];
  logic [1:0] probe_status[256];
  bit probe_clean_at_done[256];
  logic [29:0] s_probe_local_of[256];

  always @(posedge clk) begin
    if (rst_n && m_probe_done_valid) begin
      probe_done_at[m_probe_done_id] = cycle;
      probe_status[m_probe_done_id] = m_probe_done_status;
      probe_clean_at_done[m_probe_done_id] = !u_mem.write_outstanding({s_probe_local_of[m_probe_done_id], 7'b0}, 1);
    end
  end

  // probes are presented from a queue by a clocked block, so the handshake is seen as the slice sees it
  int probes_queued = 0;
  int probes_taken = 0;
  logic [37:0] probe_queue[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      s_probe_valid <= 0;
    end else begin
      if (s_probe_valid && s_probe_ready) begin
        probes_taken <= probes_taken + 1;
        s_probe_valid <= 0;
      end
      if ((!s_probe_valid || s_probe_ready) && probe_queue.size() > 0) begin
        {s_probe_id, s_probe_local} <= probe_queue.pop_front();
        s_probe_valid <= 1;
      end
    end
  end

  task automatic probe_start(input logic [7:0] id, input logic [29:0] local_line);
    int ticket;
    probe_done_at[id] = -1;
    s_probe_local_of[id] = local_line;
    probes_queued++;
    ticket = probes_queued;
    probe_queue.push_back({id, local_line});
    while (probes_taken < ticket) @(posedge clk);
  endtask

  task automatic probe_finish(input logic [7:0] id, input int limit = 20000);
    longint start = cycle;
    while (probe_done_at[id] < 0 && cycle - start < limit) @(posedge clk);
    if (probe_done_at[id] < 0) fail($sformatf("probe %0d not answered", id));
    else if (!probe_clean_at_done[id]) fail($sformatf("probe %0d answered with a write of its line outstanding", id));
  endtask

  // maintenance commands, one at a time
  longint maint_done_at = -1;

  always @(posedge clk) begin
    if (rst_n && maint_done === 1'b1) maint_done_at = cycle;
  end

  task automatic maint_run(input logic op, input logic [1:0] select, input int tenant,
                           input logic [32:0] base, input logic [32:0] limit,
                           output longint t_done, input int max_cycles = 50000);
    longint start;
    maint_done_at = -1;
    @(posedge clk);
    maint_op <= op;
    maint_select <= select;
    maint_tenant <= 3'(tenant);
    maint_base <= base;
    maint_limit <= limit;
    maint_start <= 1'b1;
    @(posedge clk);
    maint_start <= 1'b0;
    start = cycle;
    while (maint_done_at < 0 && cycle - start < max_cycles) @(posedge clk);
    t_done = maint_done_at;
  endtask

  `include "slice_tests.svh"

  // main

  longint watchdog_limit = 2000000;

  always @(posedge clk) begin
    if (cycle > watchdog_limit) $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle);
  end

  // A slice that stops answering fails the test once no response flit has come for stall_limit
  // cycles with requests in flight, long before the cycle watchdog. The longest wait that a test
  // makes on purpose is a few thousand cycles.
  longint stall_limit = 100000;
  longint last_progress = 0;
  int flits_seen = 0;

  always @(posedge clk) begin
    if (env != null) begin
      if (!rst_n || env.outstanding.size() == 0 || env.rsp_flits != flits_seen)
        last_progress = cycle;
      flits_seen = env.rsp_flits;
      if (cycle - last_progress > stall_limit) begin
        env.report_stuck(int'(stall_limit));
        $fatal(1, "TEST FAILED: no response for %0d cycles", stall_limit);
      end
    end
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("case=%s", test_case)) test_case = test_name;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("watchdog=%d", watchdog_limit));
    void'($value$plusargs("stall=%d", stall_limit));
    void'($urandom(seed));
    foreach (hit_count[t]) begin
      hit_count[t] = 0;
      miss_count[t] = 0;
    end
    model = new(TAG_BASE, SLICE);
    ref_model = new();
    ref_model.set_tag_base(TAG_BASE);
    env = new(model, ref_model, SLICE, test_name);
    cfg_tag_base <= TAG_BASE;
    mode_shadow = '0;
    cfg_sys_base <= {8{33'h1_FFFF_FFFF}};
    cfg_sys_limit <= '0;
    mask_shadow = '1;
    cfg_weight <= {8{8'd16}};
    quota_shadow = {8{7'd68}};
    maint_start = 1'b0;
    maint_op = `WBL_MAINT_OP_FLUSH;
    maint_select = `WBL_MAINT_SEL_ALL;
    maint_tenant = '0;
    maint_base = '0;
    maint_limit = '0;
    clear_state();
    rst_n = 0;
    wait_cycles(8);
    rst_n <= 1;
    wait_ready();
    run_test(test_case);
    $display("%s: %0d requests answered, %0d response flits, %0d cycles", test_name,
             env.done_log.size(), env.rsp_flits, cycle);
    if (!ref_model.quiet()) begin
      ref_model.dump_inflight(4);
      fail("reference model has requests without a completed check");
    end
    if (ref_model.errors != 0)
      fail($sformatf("reference model reported %0d errors", ref_model.errors));
    if (env.errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s (%0d errors)", test_name, env.errors);
    $finish;
  end


  // +trace_line=<local line in hex>: commits, reads and fills of one line
  logic [29:0] trace_line = '1;
  int trace_id = -1;
  initial void'($value$plusargs("trace_line=%h", trace_line));
  initial void'($value$plusargs("trace_id=%d", trace_id));
  always @(posedge clk) begin
    if (rst_n && trace_line != '1) begin
      if (u_slice.u_pipeline.u_back.u_commit.local_line == trace_line && u_slice.u_pipeline.u_back.u_commit.kind != 0)
        $display("[%0d] TL s4 kind %0d t%0d commit %b squash %b mid %0d alloc %b id %0d way %b/%0d ts %0d park %b rearm %b/%0d inst %b ok %b pop %b free %b tw %b ways %h ent %h tc hit %b pend %b aok %b same %b",
                 cycle, u_slice.u_pipeline.u_back.u_commit.kind, u_slice.u_pipeline.u_back.u_commit.tenant,
                 u_slice.u_pipeline.u_back.u_commit.commit, u_slice.u_pipeline.u_back.u_commit.squash,
                 u_slice.u_pipeline.u_back.u_commit.s4_mshr_id, u_slice.u_pipeline.u_back.u_commit.mshr_alloc_valid,
                 u_slice.u_pipeline.u_back.u_commit.alloc_id, u_slice.u_pipeline.u_back.u_commit.mshr_alloc_way_valid,
                 u_slice.u_pipeline.u_back.u_commit.mshr_alloc_way, u_slice.u_pipeline.u_back.u_commit.mshr_alloc_tag_state,
                 u_slice.u_pipeline.u_back.u_commit.mshr_park_valid, u_slice.u_pipeline.u_back.u_commit.mshr_rearm_valid,
                 u_slice.u_pipeline.u_back.u_commit.mshr_rearm_tag_state, u_slice.u_pipeline.u_back.u_commit.mshr_install_valid,
                 u_slice.u_pipeline.u_back.u_commit.mshr_install_ok, u_slice.u_pipeline.u_back.u_commit.mshr_pop_valid,
                 u_slice.u_pipeline.u_back.u_commit.mshr_free_valid, u_slice.u_pipeline.u_back.u_commit.tag_write_valid,
                 u_slice.u_pipeline.u_back.u_commit.tag_write_ways, u_slice.u_pipeline.u_back.u_commit.tag_write_entry,
                 u_slice.u_pipeline.u_back.u_commit.s4_tag_cache_hit, u_slice.u_pipeline.u_back.u_commit.s4_tag_cache_pending,
                 u_slice.u_pipeline.u_back.u_commit.s4_tag_cache_alloc_ok, u_slice.u_pipeline.u_back.u_commit.s4_tag_cache_same);
      else if (u_slice.u_pipeline.u_back.u_commit.set == trace_line[7:0] && u_slice.u_pipeline.u_back.u_commit.tag_write_valid)
        $display("[%0d] TL set write kind %0d local %h ways %h ent %h", cycle, u_slice.u_pipeline.u_back.u_commit.kind,
                 u_slice.u_pipeline.u_back.u_commit.local_line, u_slice.u_pipeline.u_back.u_commit.tag_write_ways,
                 u_slice.u_pipeline.u_back.u_commit.tag_write_entry);
      if (u_slice.u_pipeline.s_tag_fill_valid && u_slice.u_pipeline.s_tag_fill_id == trace_id)
        $display("[%0d] TL tcf id %0d err %b", cycle, trace_id, u_slice.u_pipeline.s_tag_fill_error);
      if (u_slice.u_pipeline.s_fill_valid && u_slice.u_pipeline.s_fill_id == trace_id)
        $display("[%0d] TL fill offer id %0d ready %b", cycle, trace_id, u_slice.u_pipeline.s_fill_ready);
      if (u_slice.u_pipeline.m_rd_valid && u_slice.u_pipeline.m_rd_ready && u_slice.u_pipeline.m_rd_local == trace_line)
        $display("[%0d] TL read id %0d halves %b", cycle, u_slice.u_pipeline.m_rd_id, u_slice.u_pipeline.m_rd_halves);
    end
  end

endmodule
