`timescale 1ns / 1ps
`include "wbl_axi_mem_ports.svh"

module tb_top;
  import wbl_ref_model_pkg::*;
  import wbl_sm_agent_pkg::*;

  localparam int NSM = 16;
  localparam int NSLICE = 8;
  localparam int AXI_ID_W = 8;

  // clock, reset, cycle count
  logic clk;
  logic rst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;
  initial cycle = 0;

  // sm ports
  logic [NSM-1:0]          sm_req_valid;
  logic [NSM-1:0]          sm_req_ready;
  logic [NSM*8-1:0]        sm_req_id;
  logic [NSM*6-1:0]        sm_req_warp;
  logic [NSM*3-1:0]        sm_req_tenant;
  logic [NSM*3-1:0]        sm_req_op;
  logic [NSM*2-1:0]        sm_req_sem;
  logic [NSM*2-1:0]        sm_req_scope;
  logic [NSM*4-1:0]        sm_req_amo_op;
  logic [NSM-1:0]          sm_req_amo_wide;
  logic [NSM*33-1:0]       sm_req_line;
  logic [NSM*4-1:0]        sm_req_sectors;
  logic [NSM*128-1:0]      sm_req_be;
  logic [NSM*1024-1:0]     sm_req_data;
  logic [NSM*4-1:0]        sm_req_ptag;
  logic [NSM-1:0]          sm_rsp_valid;
  logic [NSM*8-1:0]        sm_rsp_id;
  logic [NSM*6-1:0]        sm_rsp_warp;
  logic [NSM*2-1:0]        sm_rsp_status;
  logic [NSM*4-1:0]        sm_rsp_sectors;
  logic [NSM*1024-1:0]     sm_rsp_data;
  logic [NSM*16-1:0]       sm_rsp_atags;
  logic [NSM*40-1:0]       sm_rsp_fault_addr;
  logic [NSM*2-1:0]        sm_rsp_fault_scope;
  logic [NSM*4-1:0]        sm_rsp_fault_ptag;
  logic [NSM*4-1:0]        sm_rsp_fault_atag;

  // axi ports
  logic [NSLICE-1:0]          axi_awvalid;
  logic [NSLICE-1:0]          axi_awready;
  logic [NSLICE*AXI_ID_W-1:0] axi_awid;
  logic [NSLICE*37-1:0]       axi_awaddr;
  logic [NSLICE*8-1:0]        axi_awlen;
  logic [NSLICE*3-1:0]        axi_awsize;
  logic [NSLICE*2-1:0]        axi_awburst;
  logic [NSLICE*4-1:0]        axi_awcache;
  logic [NSLICE*3-1:0]        axi_awprot;
  logic [NSLICE-1:0]          axi_wvalid;
  logic [NSLICE-1:0]          axi_wready;
  logic [NSLICE*512-1:0]      axi_wdata;
  logic [NSLICE*64-1:0]       axi_wstrb;
  logic [NSLICE-1:0]          axi_wlast;
  logic [NSLICE-1:0]          axi_bvalid;
  logic [NSLICE-1:0]          axi_bready;
  logic [NSLICE*AXI_ID_W-1:0] axi_bid;
  logic [NSLICE*2-1:0]        axi_bresp;
  logic [NSLICE-1:0]          axi_arvalid;
  logic [NSLICE-1:0]          axi_arready;
  logic [NSLICE*AXI_ID_W-1:0] axi_arid;
  logic [NSLICE*37-1:0]       axi_araddr;
  logic [NSLICE*8-1:0]        axi_arlen;
  logic [NSLICE*3-1:0]        axi_arsize;
  logic [NSLICE*2-1:0]        axi_arburst;
  logic [NSLICE*4-1:0]        axi_arcache;
  logic [NSLICE*3-1:0]        axi_arprot;
  logic [NSLICE-1:0]          axi_rvalid;
  logic [NSLICE-1:0]          axi_rready;
  logic [NSLICE*AXI_ID_W-1:0] axi_rid;
  logic [NSLICE*512-1:0]      axi_rdata;
  logic [NSLICE*2-1:0]        axi_rresp;
  logic [NSLICE-1:0]          axi_rlast;

  // host probe, apb, interrupts
  logic        probe_req_valid;
  logic        probe_req_ready;
  logic [7:0]  probe_req_id;
  logic [32:0] probe_req_line;
  logic        probe_rsp_valid;
  logic        probe_rsp_ready;
  logic [7:0]  probe_rsp_id;
  logic [1:0]  probe_rsp_status;
  logic        apb_psel;
  logic        apb_penable;
  logic        apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0]  apb_pstrb;
  logic [2:0]  apb_pprot;
  logic        apb_pready;
  logic [31:0] apb_prdata;
  logic        apb_pslverr;
  logic [7:0]  irq_fault;
  logic        irq_error;

  wbl_top u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_sm_req_valid     (sm_req_valid),
      .s_sm_req_ready     (sm_req_ready),
      .s_sm_req_id        (sm_req_id),
      .s_sm_req_warp      (sm_req_warp),
      .s_sm_req_tenant    (sm_req_tenant),
      .s_sm_req_op        (sm_req_op),
      .s_sm_req_sem       (sm_req_sem),
      .s_sm_req_scope     (sm_req_scope),
      .s_sm_req_amo_op    (sm_req_amo_op),
      .s_sm_req_amo_wide  (sm_req_amo_wide),
      .s_sm_req_line      (sm_req_line),
      .s_sm_req_sectors   (sm_req_sectors),
      .s_sm_req_be        (sm_req_be),
      .s_sm_req_data      (sm_req_data),
      .s_sm_req_ptag      (sm_req_ptag),
      .m_sm_rsp_valid     (sm_rsp_valid),
      .m_sm_rsp_id        (sm_rsp_id),
      .m_sm_rsp_warp      (sm_rsp_warp),
      .m_sm_rsp_status    (sm_rsp_status),
      .m_sm_rsp_sectors   (sm_rsp_sectors),
      .m_sm_rsp_data      (sm_rsp_data),
      .m_sm_rsp_atags     (sm_rsp_atags),
      .m_sm_rsp_fault_addr(sm_rsp_fault_addr),
      .m_sm_rsp_fault_scope(sm_rsp_fault_scope),
      .m_sm_rsp_fault_ptag(sm_rsp_fault_ptag),
      .m_sm_rsp_fault_atag(sm_rsp_fault_atag),
      .m_axi_awvalid      (axi_awvalid),
      .m_axi_awready      (axi_awready),
      .m_axi_awid         (axi_awid),
      .m_axi_awaddr       (axi_awaddr),
      .m_axi_awlen        (axi_awlen),
      .m_axi_awsize       (axi_awsize),
      .m_axi_awburst      (axi_awburst),
      .m_axi_awcache      (axi_awcache),
      .m_axi_awprot       (axi_awprot),
      .m_axi_wvalid       (axi_wvalid),
      .m_axi_wready       (axi_wready),
      .m_axi_wdata        (axi_wdata),
      .m_axi_wstrb        (axi_wstrb),
      .m_axi_wlast        (axi_wlast),
      .m_axi_bvalid       (axi_bvalid),
      .m_axi_bready       (axi_bready),
      .m_axi_bid          (axi_bid),
      .m_axi_bresp        (axi_bresp),
      .m_axi_arvalid      (axi_arvalid),
      .m_axi_arready      (axi_arready),
      .m_axi_arid         (axi_arid),
      .m_axi_araddr       (axi_araddr),
      .m_axi_arlen        (axi_arlen),
      .m_axi_arsize       (axi_arsize),
      .m_axi_arburst      (axi_arburst),
      .m_axi_arcache      (axi_arcache),
      .m_axi_arprot       (axi_arprot),
      .m_axi_rvalid       (axi_rvalid),
      .m_axi_rready       (axi_rready),
      .m_axi_rid          (axi_rid),
      .m_axi_rdata        (axi_rdata),
      .m_axi_rresp        (axi_rresp),
      .m_axi_rlast        (axi_rlast),
      .s_probe_req_valid  (probe_req_valid),
      .s_probe_req_ready  (probe_req_ready),
      .s_probe_req_id     (probe_req_id),
      .s_probe_req_line   (probe_req_line),
      .m_probe_rsp_valid  (probe_rsp_valid),
      .m_probe_rsp_ready  (probe_rsp_ready),
      .m_probe_rsp_id     (probe_rsp_id),
      .m_probe_rsp_status (probe_rsp_status),
      .s_apb_psel         (apb_psel),
      .s_apb_penable      (apb_penable),
      .s_apb_pwrite       (apb_pwrite),
      .s_apb_paddr        (apb_paddr),
      .s_apb_pwdata       (apb_pwdata),
      .s_apb_pstrb        (apb_pstrb),
      .s_apb_pprot        (apb_pprot),
      .s_apb_pready       (apb_pready),
      .s_apb_prdata       (apb_prdata),
      .s_apb_pslverr      (apb_pslverr),
      .irq_fault          (irq_fault),
      .irq_error          (irq_error)
  );

  // sm models
  for (genvar s = 0; s < NSM; s++) begin : g_sm
    wbl_sm_bfm #(
        .SM_ID(s),
        .SEED (1)
    ) u_bfm (
        .clk              (clk),
        .rst_n            (rst_n),
        .m_req_valid      (sm_req_valid[s]),
        .m_req_ready      (sm_req_ready[s]),
        .m_req_id         (sm_req_id[8*s+:8]),
        .m_req_warp       (sm_req_warp[6*s+:6]),
        .m_req_tenant     (sm_req_tenant[3*s+:3]),
        .m_req_op         (sm_req_op[3*s+:3]),
        .m_req_sem        (sm_req_sem[2*s+:2]),
        .m_req_scope      (sm_req_scope[2*s+:2]),
        .m_req_amo_op     (sm_req_amo_op[4*s+:4]),
        .m_req_amo_wide   (sm_req_amo_wide[s]),
        .m_req_line       (sm_req_line[33*s+:33]),
        .m_req_sectors    (sm_req_sectors[4*s+:4]),
        .m_req_be         (sm_req_be[128*s+:128]),
        .m_req_data       (sm_req_data[1024*s+:1024]),
        .m_req_ptag       (sm_req_ptag[4*s+:4]),
        .s_rsp_valid      (sm_rsp_valid[s]),
        .s_rsp_id         (sm_rsp_id[8*s+:8]),
        .s_rsp_warp       (sm_rsp_warp[6*s+:6]),
        .s_rsp_status     (sm_rsp_status[2*s+:2]),
        .s_rsp_sectors    (sm_rsp_sectors[4*s+:4]),
        .s_rsp_data       (sm_rsp_data[1024*s+:1024]),
        .s_rsp_atags      (sm_rsp_atags[16*s+:16]),
        .s_rsp_fault_addr (sm_rsp_fault_addr[40*s+:40]),
        .s_rsp_fault_scope(sm_rsp_fault_scope[2*s+:2]),
        .s_rsp_fault_ptag (sm_rsp_fault_ptag[4*s+:4]),
        .s_rsp_fault_atag (sm_rsp_fault_atag[4*s+:4])
    );
  end

  // memory settings, applied to every channel on mem_apply
  int mem_lat_min = 150;
  int mem_lat_max = 400;
  int mem_lat_fixed = 0;
  int mem_rate = 0;
  int mem_stall = 0;
  logic [36:0] mem_rerr_lo[NSLICE];
  logic [36:0] mem_rerr_hi[NSLICE];
  int mem_rerr_pct[NSLICE];
  logic [36:0] mem_werr_lo[NSLICE];
  logic [36:0] mem_werr_hi[NSLICE];
  int mem_werr_pct[NSLICE];
  event mem_apply;

  initial begin
    for (int c = 0; c < NSLICE; c++) begin
      mem_rerr_lo[c] = '1;
      mem_rerr_hi[c] = '0;
      mem_rerr_pct[c] = 0;
      mem_werr_lo[c] = '1;
      mem_werr_hi[c] = '0;
      mem_werr_pct[c] = 0;
    end
  end

  // lane c of every packed axi bus
`undef WBL_AXI_MEM_NET
`define WBL_AXI_MEM_NET(name) name[$bits(name) / NSLICE * c +: $bits(name) / NSLICE]

  for (genvar c = 0; c < NSLICE; c++) begin : g_mem
    wbl_axi_mem #(
        .CHANNEL(c),
        .ID_W   (AXI_ID_W),
        .ADDR_W (37),
        .SEED   (7 + c)
    ) u_mem (
        `WBL_AXI_MEM_PORTS(axi_)
    );

    always @(mem_apply) begin
      u_mem.set_latency(mem_lat_min, mem_lat_max, mem_lat_fixed);
      u_mem.set_rate(mem_rate);
      u_mem.set_stall(mem_stall);
      u_mem.set_read_error(mem_rerr_lo[c], mem_rerr_hi[c], mem_rerr_pct[c]);
      u_mem.set_write_error(mem_werr_lo[c], mem_werr_hi[c], mem_werr_pct[c]);
    end
  end

`undef WBL_AXI_MEM_NET
`define WBL_AXI_MEM_NET(name) name

  // apb and host probe
  wbl_apb_bfm u_apb (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_apb_psel   (apb_psel),
      .m_apb_penable(apb_penable),
      .m_apb_pwrite (apb_pwrite),
      .m_apb_paddr  (apb_paddr),
      .m_apb_pwdata (apb_pwdata),
      .m_apb_pstrb  (apb_pstrb),
      .m_apb_pprot  (apb_pprot),
      .s_apb_pready (apb_pready),
      .s_apb_prdata (apb_prdata),
      .s_apb_pslverr(apb_pslverr)
  );

  wbl_probe_bfm u_probe (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_probe_valid(probe_req_valid),
      .m_probe_ready(probe_req_ready),
      .m_probe_id   (probe_req_id),
      .m_probe_line (probe_req_line),
      .s_done_valid (probe_rsp_valid),
      .s_done_ready (probe_rsp_ready),
      .s_done_id    (probe_rsp_id),
      .s_done_status(probe_rsp_status)
  );

  // reference model and scoreboard
  wbl_ref_model model;
  // model handles of the requests in flight by sm and id; ids may repeat, and a response
  // takes the oldest handle of its warp
  int handles[NSM][256][$];
  longint sb_requests;
  longint sb_responses;
  longint last_response_cycle;
  int sb_inflight;
  int sb_errors;
  int max_model_errors = 20;
  logic [32:0] trace_line = '1;

  initial void'($value$plusargs("trace_line=%h", trace_line));

  initial begin
    model = new();
    sb_requests = 0;
    sb_responses = 0;
    sb_errors = 0;
    sb_inflight = 0;
    last_response_cycle = 0;
  end

  function automatic void sb_error(input string msg);
    sb_errors++;
    if (sb_errors <= 40) $display("SCOREBOARD ERROR @%0d: %s", cycle, msg);
  endfunction

  function automatic wbl_req_t port_req(input int s);
    wbl_req_t r;
    r.sm = s;
    r.id = sm_req_id[8*s+:8];
    r.warp = sm_req_warp[6*s+:6];
    r.tenant = sm_req_tenant[3*s+:3];
    r.op = sm_req_op[3*s+:3];
    r.sem = sm_req_sem[2*s+:2];
    r.scope = sm_req_scope[2*s+:2];
    r.amo_op = sm_req_amo_op[4*s+:4];
    r.amo_wide = sm_req_amo_wide[s];
    r.line = sm_req_line[33*s+:33];
    r.sectors = sm_req_sectors[4*s+:4];
    r.be = sm_req_be[128*s+:128];
    r.data = sm_req_data[1024*s+:1024];
    r.ptag = sm_req_ptag[4*s+:4];
    return r;
  endfunction

  function automatic wbl_rsp_t port_rsp(input int s);
    wbl_rsp_t p;
    p.id = sm_rsp_id[8*s+:8];
    p.warp = sm_rsp_warp[6*s+:6];
    p.status = sm_rsp_status[2*s+:2];
    p.sectors = sm_rsp_sectors[4*s+:4];
    p.data = sm_rsp_data[1024*s+:1024];
    p.atags = sm_rsp_atags[16*s+:16];
    p.fault_addr = sm_rsp_fault_addr[40*s+:40];
    p.fault_scope = sm_rsp_fault_scope[2*s+:2];
    p.fault_ptag = sm_rsp_fault_ptag[4*s+:4];
    p.fault_atag = sm_rsp_fault_atag[4*s+:4];
    return p;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < NSM; s++) begin
        if (sm_rsp_valid[s]) begin
          automatic int id = int'(sm_rsp_id[8*s+:8]);
          automatic int pick = 0;
          automatic int handle;
          sb_responses++;
          last_response_cycle = cycle;
          if (handles[s][id].size() == 0) sb_error($sformatf("sm %0d: response for id %0d with no request", s, id));
          else begin
            for (int k = 0; k < handles[s][id].size(); k++) begin
              if (model.txns.exists(handles[s][id][k]) &&
                  model.txns[handles[s][id][k]].req.warp == sm_rsp_warp[6*s+:6]) begin
                pick = k;
                break;
              end
            end
            handle = handles[s][id][pick];
            handles[s][id].delete(pick);
            if (model.txns.exists(handle) && model.txns[handle].req.line == trace_line)
              $display("TRACE @%0d answer sm %0d id %0d status %0d atags %h data[255:0] %h", cycle, s,
                       id, sm_rsp_status[2*s+:2], sm_rsp_atags[16*s+:16], sm_rsp_data[1024*s+:256]);
            sb_inflight--;
            model.answer(handle, port_rsp(s), cycle);
          end
        end
      end
      for (int s = 0; s < NSM; s++) begin
        if (sm_req_valid[s] && sm_req_ready[s]) begin
          automatic int id = int'(sm_req_id[8*s+:8]);
          sb_requests++;
          sb_inflight++;
          handles[s][id].push_back(model.accept(port_req(s), cycle));
          if (sm_req_line[33*s+:33] == trace_line)
            $display("TRACE @%0d accept sm %0d id %0d op %0d sem %0d sect %b ptag %h be %h data[255:0] %h",
                     cycle, s, id, sm_req_op[3*s+:3], sm_req_sem[2*s+:2], sm_req_sectors[4*s+:4],
                     sm_req_ptag[4*s+:4], sm_req_be[128*s+:128], sm_req_data[1024*s+:256]);
        end
      end
      if (model.errors > max_model_errors) begin
        $display("TEST FAILED: %0d reference model errors", model.errors);
        $fatal(1, "too many errors");
      end
    end
  end

  function automatic int sb_outstanding();
    return sb_inflight;
  endfunction

  // watchdogs: total cycles, and no response while requests are in flight
  longint max_cycles = 3_000_000;
  longint stall_cycles = 40_000;

  initial begin
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("stall_cycles=%d", stall_cycles));
  end

  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      dump_outstanding();
      $display("TEST FAILED: watchdog at cycle %0d, %0d requests, %0d responses, %0d in flight",
               cycle, sb_requests, sb_responses, sb_outstanding());
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
    if (rst_n && sb_outstanding() > 0 && cycle - last_response_cycle > stall_cycles) begin
      dump_outstanding();
      $display("TEST FAILED: no response for %0d cycles with %0d requests in flight",
               stall_cycles, sb_outstanding());
      $fatal(1, "watchdog: hang");
    end
  end

  function automatic void dump_outstanding();
    model.dump_inflight(20);
  endfunction

  // waits of the testbench other than sm requests, for the progress watchdog below
  longint maint_since = -1;
  logic [NUM_TENANT-1:0] apply_waiting = '0;
  longint last_progress_cycle = 0;
  longint maint_cycles = 200_000;
  longint probe_cycles = 40_000;

  initial begin
    void'($value$plusargs("maint_cycles=%d", maint_cycles));
    void'($value$plusargs("probe_cycles=%d", probe_cycles));
  end

  `include "tb_top_tests.svh"
  `include "tb_top_scope_tests.svh"
  `include "tb_top_amo_tests.svh"
  `include "tb_top_probe_tests.svh"
  `include "tb_top_maint_tests.svh"
  `include "tb_top_perf_tests.svh"
  `include "tb_top_review_tests.svh"
  `include "tb_top_memside_tests.svh"
  `include "tb_top_progress_tests.svh"
  `include "tb_top_random_tests.svh"
  `include "tb_top_bound_tests.svh"
  `include "tb_top_admit_tests.svh"
  `include "tb_top_model_tests.svh"
  `include "tb_top_verify_tests.svh"
  `include "tb_top_port_rule_tests.svh"
  `include "tb_top_port_case_tests.svh"
  `include "tb_top_stress_tests.svh"
  `include "tb_top_share_tests.svh"

  // progress watchdog over everything the testbench can wait for
  // Any handshake that moves work on counts as progress (an sm response, a probe taken or
  // answered, an AXI address, beat or response), and so does the end of a maintenance command
  // or an apply. Waiting with none of them for stall_cycles fails and lists what is outstanding.
  function automatic bit memory_busy();
    bit busy_any;
    busy_any = !(g_mem[0].u_mem.idle() && g_mem[1].u_mem.idle() && g_mem[2].u_mem.idle() &&
                 g_mem[3].u_mem.idle() && g_mem[4].u_mem.idle() && g_mem[5].u_mem.idle() &&
                 g_mem[6].u_mem.idle() && g_mem[7].u_mem.idle());
    return busy_any;
  endfunction

  function automatic int probes_waiting();
    return u_probe.queued - u_probe.taken;
  endfunction

  function automatic string outstanding_list();
    string what;
    what = "";
    if (sb_outstanding() > 0) what = {what, $sformatf(" %0d sm requests;", sb_outstanding())};
    if (probes_waiting() > 0) what = {what, $sformatf(" %0d probes at the port;", probes_waiting())};
    for (int i = 0; i < 256; i++)
      if (u_probe.busy[i])
        what = {what, $sformatf(" probe %0d of line 0x%h since %0d;", i, probe_line_of[i],
                                u_probe.start[i])};
    if (maint_since >= 0) what = {what, $sformatf(" maintenance command since %0d;", maint_since)};
    if (apply_waiting != 0) what = {what, $sformatf(" apply of tenants 0x%h;", apply_waiting)};
    if (memory_busy()) what = {what, " memory transactions;"};
    if (!model.quiet()) what = {what, " reference model checks;"};
    return what;
  endfunction

  function automatic bit waiting_on_block();
    return sb_outstanding() > 0 || probes_waiting() > 0 || u_probe.outstanding > 0 ||
        maint_since >= 0 || apply_waiting != 0 || memory_busy() || !model.quiet();
  endfunction

  function automatic void hang(input string why);
    dump_outstanding();
    $display("TEST FAILED: %s at cycle %0d, outstanding:%s", why, cycle, outstanding_list());
    $fflush();
    $fatal(1, "watchdog: hang");
  endfunction

  always @(posedge clk) begin
    if (!rst_n || (|sm_rsp_valid) || (probe_req_valid && probe_req_ready) ||
        (probe_rsp_valid && probe_rsp_ready) || (|(axi_awvalid & axi_awready)) ||
        (|(axi_wvalid & axi_wready)) || (|(axi_bvalid & axi_bready)) ||
        (|(axi_arvalid & axi_arready)) || (|(axi_rvalid & axi_rready)))
      last_progress_cycle = cycle;
  end

  // the age checks run every 256 cycles to keep the probe scan cheap
  always @(posedge clk) begin
    if (rst_n && cycle[7:0] == 8'd0) begin
      if (cycle - last_progress_cycle > stall_cycles && waiting_on_block())
        hang($sformatf("no progress for %0d cycles", stall_cycles));
      if (maint_since >= 0 && cycle - maint_since > maint_cycles)
        hang($sformatf("maintenance command not done in %0d cycles", maint_cycles));
      for (int i = 0; i < 256; i++)
        if (u_probe.busy[i] && u_probe.cycle - u_probe.start[i] > probe_cycles)
          hang($sformatf("probe %0d not answered in %0d cycles", i, probe_cycles));
    end
  end
  `include "tb_top_race_tests.svh"

endmodule
