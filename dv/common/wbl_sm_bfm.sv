module wbl_sm_bfm
  import wbl_ref_model_pkg::*;
  import wbl_sm_agent_pkg::*;
#(
    parameter int SM_ID = 0,
    parameter int SEED  = 1
) (
    input  logic          clk,
    input  logic          rst_n,

    output logic          m_req_valid,
    input  logic          m_req_ready,
    output logic [7:0]    m_req_id,
    output logic [5:0]    m_req_warp,
    output logic [2:0]    m_req_tenant,
    output logic [2:0]    m_req_op,
    output logic [1:0]    m_req_sem,
    output logic [1:0]    m_req_scope,
    output logic [3:0]    m_req_amo_op,
    output logic          m_req_amo_wide,
    output logic [32:0]   m_req_line,
    output logic [3:0]    m_req_sectors,
    output logic [127:0]  m_req_be,
    output logic [1023:0] m_req_data,
    output logic [3:0]    m_req_ptag,

    input  logic          s_rsp_valid,
    input  logic [7:0]    s_rsp_id,
    input  logic [5:0]    s_rsp_warp,
    input  logic [1:0]    s_rsp_status,
    input  logic [3:0]    s_rsp_sectors,
    input  logic [1023:0] s_rsp_data,
    input  logic [15:0]   s_rsp_atags,
    input  logic [39:0]   s_rsp_fault_addr,
    input  logic [1:0]    s_rsp_fault_scope,
    input  logic [3:0]    s_rsp_fault_ptag,
    input  logic [3:0]    s_rsp_fault_atag
);

  wbl_sm_agent agent;
  longint cycle;
  int reset_cycles = 0;

  always @(posedge clk) reset_cycles <= rst_n ? 0 : reset_cycles + 1;

  initial begin
    agent = new(SM_ID, SEED);
    agents[SM_ID] = agent;
    cycle = 0;
  end

  wire accept = m_req_valid && m_req_ready;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n && !agent.issue_in_reset) begin
      m_req_valid <= 0;
      agent.presenting = 0;
    end else begin
      if (rst_n && s_rsp_valid) begin
        automatic wbl_rsp_t r;
        r.id = s_rsp_id;
        r.warp = s_rsp_warp;
        r.status = s_rsp_status;
        r.sectors = s_rsp_sectors;
        r.data = s_rsp_data;
        r.atags = s_rsp_atags;
        r.fault_addr = s_rsp_fault_addr;
        r.fault_scope = s_rsp_fault_scope;
        r.fault_ptag = s_rsp_fault_ptag;
        r.fault_atag = s_rsp_fault_atag;
        agent.on_response(r, cycle);
      end
      if (rst_n && accept) agent.on_accept(cycle);
      m_req_valid <= agent.next_request();
      m_req_id <= agent.presented.id;
      m_req_warp <= agent.presented.warp;
      m_req_tenant <= agent.presented.tenant;
      m_req_op <= agent.presented.op;
      m_req_sem <= agent.presented.sem;
      m_req_scope <= agent.presented.scope;
      m_req_amo_op <= agent.presented.amo_op;
      m_req_amo_wide <= agent.presented.amo_wide;
      m_req_line <= agent.presented.line;
      m_req_sectors <= agent.presented.sectors;
      m_req_be <= agent.presented.be;
      m_req_data <= agent.presented.data;
      m_req_ptag <= agent.presented.ptag;
    end
  end

  // handshake rules and the warp rule
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_req_valid && !m_req_ready |=> m_req_valid)
  else $error("sm %0d: request valid dropped before ready", SM_ID);
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_req_valid && !m_req_ready |=>
      $stable({m_req_id, m_req_warp, m_req_op, m_req_line, m_req_sectors, m_req_be, m_req_data}))
  else $error("sm %0d: request changed while stalled", SM_ID);
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n && reset_cycles >= 1 |-> !m_req_ready && !s_rsp_valid)
  else $error("sm %0d: ready or response valid during reset", SM_ID);
  a_rsp_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(s_rsp_valid) &&
      (!s_rsp_valid || !$isunknown({s_rsp_id, s_rsp_warp, s_rsp_status})))
  else $error("sm %0d: unknown response fields", SM_ID);
  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_req_ready))
  else $error("sm %0d: unknown request ready", SM_ID);

endmodule
