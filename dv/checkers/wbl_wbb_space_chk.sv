module wbl_wbb_space_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       s_reserve_valid,
    input wire [2:0] s_reserve_tenant,
    input wire [7:0] m_space_ok,
    input wire [4:0] buf_shared_next,
    input wire [6:0] tt_shared_next
);

  a_reserve_space :
  assert property (@(posedge clk) disable iff (!rst_n) s_reserve_valid |-> m_space_ok[s_reserve_tenant])
  else $error("write-back entry reserved without space for tenant %0d", s_reserve_tenant);

  // the late count of a reservation never lets the shared pools be overdrawn
  a_buf_shared :
  assert property (@(posedge clk) disable iff (!rst_n) buf_shared_next <= 5'd6)
  else $error("shared write-back buffers overdrawn: %0d", buf_shared_next);

  a_track_shared :
  assert property (@(posedge clk) disable iff (!rst_n) tt_shared_next <= 7'd64)
  else $error("shared tracking entries overdrawn: %0d", tt_shared_next);

endmodule

bind wbl_wbb_space wbl_wbb_space_chk u_wbl_wbb_space_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_reserve_valid (s_reserve_valid),
    .s_reserve_tenant(s_reserve_tenant),
    .m_space_ok      (m_space_ok),
    .buf_shared_next (buf_shared_next),
    .tt_shared_next  (tt_shared_next)
);
