module wbl_l2_resp_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       s6_write,
    input wire [3:0] s5_rd_mask,
    input wire [3:0] s5_wr_mask,
    input wire       m_push_valid,
    input wire       m_push_two
);

  // a store's write in s6 has the data rams alone
  a_store_write_alone :
  assert property (@(posedge clk) disable iff (!rst_n) s6_write |-> (s5_rd_mask == 4'd0) && (s5_wr_mask == 4'd0))
  else $error("data ram access in s5 under a store write in s6");

  a_push_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_push_valid) && (!m_push_valid || !$isunknown(m_push_two)))
  else $error("unknown egress push");

endmodule

bind wbl_l2_resp wbl_l2_resp_chk u_wbl_l2_resp_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .s6_write    (s6_write),
    .s5_rd_mask  (s5_rd_mask),
    .s5_wr_mask  (s5_wr_mask),
    .m_push_valid(m_push_valid),
    .m_push_two  (m_push_two)
);
