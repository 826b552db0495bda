`include "wbl_defs.vh"

module wbl_xbar_rsp_chk (
    input wire                                      clk,
    input wire                                      rst_n,
    input wire [    `WBL_NUM_SLICE*`WBL_NUM_SM-1:0] s_egress_nonempty,
    input wire [    `WBL_NUM_SLICE*`WBL_NUM_SM-1:0] s_egress_multiple,
    input wire [                `WBL_NUM_SLICE-1:0] m_egress_grant_valid,
    input wire [      `WBL_NUM_SLICE*`WBL_SM_W-1:0] m_egress_grant_dst,
    input wire [                `WBL_NUM_SLICE-1:0] s_egress_flit_valid,
    input wire [`WBL_NUM_SLICE*`WBL_RSP_FLIT_W-1:0] s_egress_flit,
    input wire [                   `WBL_NUM_SM-1:0] m_flit_valid
);

  localparam int SM = `WBL_NUM_SM;
  localparam int SLICES = `WBL_NUM_SLICE;
  localparam int W = `WBL_RSP_FLIT_W;

  logic [SM-1:0] granted_dst;

  always_comb begin
    granted_dst = '0;
    for (int s = 0; s < SLICES; s++) begin
      if (m_egress_grant_valid[s]) granted_dst |= (SM'(1) << m_egress_grant_dst[s*4+:4]);
    end
  end

  // a destination is matched to at most one slice per cycle
  a_dst_once :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      granted_dst
  ) == $countones(
      m_egress_grant_valid
  ))
  else $error("xbar_rsp: one destination granted to two slices");

  // every flit that enters leaves to the l1s two cycles later
  a_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) ##2 $countones(
      m_flit_valid
  ) == $past(
      $countones(s_egress_flit_valid), 2
  ))
  else $error("xbar_rsp: flit lost or duplicated in the switch");

  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    wire  [  3:0] dst = m_egress_grant_dst[s*4+:4];
    wire  [W-1:0] flit = s_egress_flit[s*W+:W];
    logic [  3:0] dst_d1;
    logic [  3:0] dst_d2;
    logic [ SM-1:0] nonempty_d1;
    logic [ SM-1:0] multiple_d1;

    always @(posedge clk) begin
      dst_d1 <= dst;
      dst_d2 <= dst_d1;
      nonempty_d1 <= s_egress_nonempty[s*SM+:SM];
      multiple_d1 <= s_egress_multiple[s*SM+:SM];
    end

    // the grant is registered, so it answers the flags of the cycle before
    a_grant_nonempty :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_egress_grant_valid[s] |-> nonempty_d1[dst])
    else $error("xbar_rsp: slice %0d granted an empty destination", s);

    // a queue seen with one flit may be emptied by the grant already on its way
    a_grant_spaced :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_egress_grant_valid[s] && $past(m_egress_grant_valid[s]) && (dst == dst_d1)
        |-> multiple_d1[dst])
    else $error("xbar_rsp: slice %0d granted destination %0d again with one flit queued", s, dst);

    a_flit_timing :
    assert property (@(posedge clk) disable iff (!rst_n) ##2 s_egress_flit_valid[s] == $past(
        m_egress_grant_valid[s], 2
    ))
    else $error("xbar_rsp: slice %0d flit not two cycles after its grant", s);

    a_flit_dst :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_egress_flit_valid[s] |-> (flit[`WBL_RS_DST_MSB:`WBL_RS_DST_LSB] == dst_d2))
    else $error("xbar_rsp: slice %0d flit for another destination than granted", s);
  end

endmodule

bind wbl_xbar_rsp wbl_xbar_rsp_chk u_wbl_xbar_rsp_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s_egress_nonempty   (s_egress_nonempty),
    .s_egress_multiple   (s_egress_multiple),
    .m_egress_grant_valid(m_egress_grant_valid),
    .m_egress_grant_dst  (m_egress_grant_dst),
    .s_egress_flit_valid (s_egress_flit_valid),
    .s_egress_flit       (s_egress_flit),
    .m_flit_valid        (m_flit_valid)
);
