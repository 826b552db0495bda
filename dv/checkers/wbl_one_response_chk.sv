module wbl_one_response_chk #(
    parameter SM = 16
) (
    input wire            clk,
    input wire            rst_n,
    input wire [  SM-1:0] s_sm_req_valid,
    input wire [  SM-1:0] s_sm_req_ready,
    input wire [SM*8-1:0] s_sm_req_id,
    input wire [  SM-1:0] m_sm_rsp_valid,
    input wire [SM*8-1:0] m_sm_rsp_id
);

  logic [255:0] outstanding[SM];
  logic [SM-1:0] unrequested;
  logic [SM-1:0] reused;

  // a response leaves its id free for a request of the same cycle
  always_comb begin
    for (int s = 0; s < SM; s++) begin
      automatic logic [7:0] rsp_id = m_sm_rsp_id[8*s+:8];
      automatic logic [7:0] req_id = s_sm_req_id[8*s+:8];
      unrequested[s] = m_sm_rsp_valid[s] && !outstanding[s][rsp_id];
      reused[s] = s_sm_req_valid[s] && s_sm_req_ready[s] && outstanding[s][req_id]
          && !(m_sm_rsp_valid[s] && rsp_id == req_id);
    end
  end

  always @(posedge clk) begin
    for (int s = 0; s < SM; s++) begin
      if (!rst_n) begin
        outstanding[s] <= '0;
      end else begin
        automatic logic [255:0] next = outstanding[s];
        if (m_sm_rsp_valid[s]) next[m_sm_rsp_id[8*s+:8]] = 1'b0;
        if (s_sm_req_valid[s] && s_sm_req_ready[s]) next[s_sm_req_id[8*s+:8]] = 1'b1;
        outstanding[s] <= next;
      end
    end
  end

  // every response answers one outstanding request, and no request is answered twice
  a_response_requested :
  assert property (@(posedge clk) disable iff (!rst_n) unrequested == '0)
  else $error("response for an id with no request outstanding (sms %b)", unrequested);

  a_id_not_reused :
  assert property (@(posedge clk) disable iff (!rst_n) reused == '0)
  else $error("request id reused before its response (sms %b)", reused);

endmodule

bind wbl_top wbl_one_response_chk u_wbl_one_response_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_sm_req_valid(s_sm_req_valid),
    .s_sm_req_ready(s_sm_req_ready),
    .s_sm_req_id   (s_sm_req_id),
    .m_sm_rsp_valid(m_sm_rsp_valid),
    .m_sm_rsp_id   (m_sm_rsp_id)
);
