`timescale 1ns / 1ps
`include "wbl_defs.vh"

module tb_l1;

  localparam int SM = 3;
  localparam int NT = `WBL_NUM_TENANT;
  localparam int WATCHDOG = 400000;

  typedef logic [`WBL_LINE_W-1:0] line_t;
  typedef logic [`WBL_LINE_BITS-1:0] data_t;

  typedef struct {
    logic [7:0]   id;
    logic [5:0]   warp;
    logic [2:0]   tenant;
    logic [2:0]   op;
    logic [1:0]   sem;
    logic [1:0]   scope;
    logic [3:0]   amo;
    logic         amow;
    line_t        line;
    logic [3:0]   sectors;
    logic [127:0] be;
    data_t        data;
    logic [3:0]   ptag;
  } req_t;

  typedef struct {
    bit          valid;
    longint      accepted;
    logic [5:0]  warp;
    logic [1:0]  status;
    logic [3:0]  sectors;
    data_t       data;
    data_t       alt;
    logic [3:0]  alt_sectors;
    logic [15:0] atags;
    logic [39:0] fault_addr;
    logic [1:0]  fault_scope;
    logic [3:0]  fault_ptag;
    logic [3:0]  fault_atag;
    bit          acquire;
    bit          blocking;
    bit          fence;
    bit          releasing;
    bit          sys_acquire;
    bit          no_markers;
    logic [1:0]  scope;
  } exp_t;

  typedef struct {
    logic [2:0]  tenant;
    logic [5:0]  warp;
    logic [39:0] addr;
    logic [1:0]  scope;
    logic [3:0]  ptag;
    logic [3:0]  atag;
    logic [2:0]  op;
    logic        async;
  } rec_t;

  typedef struct {
    longint due;
    logic [`WBL_RSP_FLIT_W-1:0] flit[2];
    logic [3:0] sect;
    int count;
    int next;
    int warp;
    bit write;
    bit marker;
    bit acquire_marker;
    bit sys_answer;
    int slice;
  } pend_t;

  // clock, reset
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  logic   enable = 1'b0;
  longint cycle = 0;

  always #0.87 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // dut
  logic s_req_valid = 1'b0;
  wire s_req_ready;
  req_t drive;
  wire m_rsp_valid;
  wire [7:0] m_rsp_id;
  wire [5:0] m_rsp_warp;
  wire [1:0] m_rsp_status;
  wire [3:0] m_rsp_sectors;
  wire [1023:0] m_rsp_data;
  wire [15:0] m_rsp_atags;
  wire [39:0] m_rsp_fault_addr;
  wire [1:0] m_rsp_fault_scope;
  wire [3:0] m_rsp_fault_ptag;
  wire [3:0] m_rsp_fault_atag;
  wire m_xreq_valid;
  logic m_xreq_ready = 1'b0;
  wire [`WBL_REQ_FLIT_W-1:0] m_xreq_flit;
  logic s_xrsp_valid = 1'b0;
  logic [`WBL_RSP_FLIT_W-1:0] s_xrsp_flit = '0;
  wire m_fault_valid;
  logic m_fault_ready = 1'b0;
  wire [`WBL_FAULT_REC_W-1:0] m_fault_rec;
  logic [2*NT-1:0] cfg_check_mode = '0;
  logic [NT-1:0] cfg_tenant_hold = '0;
  wire [NT-1:0] tenant_idle;

  wbl_l1 dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .enable           (enable),
      .cfg_sm_index     (4'(SM)),
      .s_req_valid      (s_req_valid),
      .s_req_ready      (s_req_ready),
      .s_req_id         (drive.id),
      .s_req_warp       (drive.warp),
      .s_req_tenant     (drive.tenant),
      .s_req_op         (drive.op),
      .s_req_sem        (drive.sem),
      .s_req_scope      (drive.scope),
      .s_req_amo_op     (drive.amo),
      .s_req_amo_wide   (drive.amow),
      .s_req_line       (drive.line),
      .s_req_sectors    (drive.sectors),
      .s_req_be         (drive.be),
      .s_req_data       (drive.data),
      .s_req_ptag       (drive.ptag),
      .m_rsp_valid      (m_rsp_valid),
      .m_rsp_id         (m_rsp_id),
      .m_rsp_warp       (m_rsp_warp),
      .m_rsp_status     (m_rsp_status),
      .m_rsp_sectors    (m_rsp_sectors),
      .m_rsp_data       (m_rsp_data),
      .m_rsp_atags      (m_rsp_atags),
      .m_rsp_fault_addr (m_rsp_fault_addr),
      .m_rsp_fault_scope(m_rsp_fault_scope),
      .m_rsp_fault_ptag (m_rsp_fault_ptag),
      .m_rsp_fault_atag (m_rsp_fault_atag),
      .m_xreq_valid     (m_xreq_valid),
      .m_xreq_ready     (m_xreq_ready),
      .m_xreq_flit      (m_xreq_flit),
      .s_xrsp_valid     (s_xrsp_valid),
      .s_xrsp_flit      (s_xrsp_flit),
      .m_fault_valid    (m_fault_valid),
      .m_fault_ready    (m_fault_ready),
      .m_fault_rec      (m_fault_rec),
      .cfg_check_mode   (cfg_check_mode),
      .cfg_tenant_hold  (cfg_tenant_hold),
      .tenant_idle      (tenant_idle)
  );

  // bookkeeping
  int errors = 0;
  int responses = 0;
  int accepted = 0;
  int flits_sent = 0;
  int load_flits = 0;
  int hit_lat_min = 1000;
  int hit_lat_max = 0;
  int hit_count = 0;
  int coincide = 0;
  int contention = 0;
  bit measure_hits = 0;

  task automatic fail(string msg);
    errors++;
    $display("ERROR %0d: %s", cycle, msg);
    if (errors > 20) begin
      $display("TEST FAILED");
      $fatal(1, "too many errors");
    end
  endtask

  `include "l1_model.svh"
  `include "l1_tests.svh"

  // watchdog
  initial begin
    #(WATCHDOG * 1.74);
    $display("TEST FAILED");
    $fatal(1, "watchdog at cycle %0d", cycle);
  end

endmodule
