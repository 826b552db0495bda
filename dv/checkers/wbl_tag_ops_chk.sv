module wbl_tag_ops_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       push,
    input wire       pop,
    input wire [3:0] count_reg,
    input wire       m_port_request,
    input wire       s_port_grant,
    input wire       m_wb_valid,
    input wire       m_wb_ready,
    input wire       m_find_hit
);

  // the lookup refusal level keeps room for every op in flight
  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) push && !pop |-> count_reg < 4'd8)
  else $error("op queue overflow");

  // a write-back hold names an op that is still queued
  a_find_queued :
  assert property (@(posedge clk) disable iff (!rst_n) m_find_hit |-> count_reg != 4'd0)
  else $error("write-back found in an empty queue");

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) s_port_grant |-> m_port_request)
  else $error("ram granted without a request");

  // a write-back offer is held until taken
  a_wb_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_wb_valid && !m_wb_ready |=> m_wb_valid)
  else $error("write-back offer dropped");

  c_wb_waits :
  cover property (@(posedge clk) disable iff (!rst_n) m_wb_valid && !m_wb_ready);

endmodule

bind wbl_tag_ops wbl_tag_ops_chk u_wbl_tag_ops_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .push          (push),
    .pop           (pop),
    .count_reg     (count_reg),
    .m_port_request(m_port_request),
    .s_port_grant  (s_port_grant),
    .m_wb_valid    (m_wb_valid),
    .m_wb_ready    (m_wb_ready),
    .m_find_hit    (m_find_hit)
);
