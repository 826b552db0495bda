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

  // ids may repeat, so the requests of each id are counted
  int unsigned open_count[SM][256];
  logic [SM-1:0] unrequested;

  always_comb begin
    for (int s = 0; s < SM; s++) begin
      unrequested[s] = m_sm_rsp_valid[s] && (open_count[s][m_sm_rsp_id[8*s+:8]] == 0);
    end
  end

  always @(posedge clk) begin
    for (int s = 0; s < SM; s++) begin
      if (!rst_n) begin
        for (int k = 0; k < 256; k++) open_count[s][k] <= 0;
      end else begin
        automatic logic [7:0] rsp_id = m_sm_rsp_id[8*s+:8];
        automatic logic [7:0] req_id = s_sm_req_id[8*s+:8];
        automatic bit answered = m_sm_rsp_valid[s] && !unrequested[s];
        automatic bit taken = s_sm_req_valid[s] && s_sm_req_ready[s];
        if (answered) open_count[s][rsp_id] <= open_count[s][rsp_id] - 1;
        if (taken) begin
          open_count[s][req_id] <= open_count[s][req_id] + 1 - int'(answered && (rsp_id == req_id));
        end
      end
    end
  end

  // every response answers an outstanding request of its id
  a_response_requested :
  assert property (@(posedge clk) disable iff (!rst_n) unrequested == '0)
  else $error("response for an id with no request outstanding (sms %b)", unrequested);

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
