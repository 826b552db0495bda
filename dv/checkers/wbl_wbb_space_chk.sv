module wbl_wbb_space_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       s_reserve_valid,
    input wire [2:0] s_reserve_tenant,
    input wire [7:0] m_space_ok,
    input wire [4:0] buf_shared_next,
    input wire [6:0] tt_shared_next,
    input wire       s_tag_take,
    input wire [4:0] s_tag_take_pool,
    input wire [7:0] slot_busy_reg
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

  // a tenant's victim slot holds one write-back at a time
  a_slot_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_tag_take && s_tag_take_pool[4] |-> !slot_busy_reg[s_tag_take_pool[2:0]])
  else $error("second write-back in the victim slot of tenant %0d", s_tag_take_pool[2:0]);

  c_slot_take :
  cover property (@(posedge clk) disable iff (!rst_n) s_tag_take && s_tag_take_pool[4]);

endmodule

bind wbl_wbb_space wbl_wbb_space_chk u_wbl_wbb_space_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_reserve_valid (s_reserve_valid),
    .s_reserve_tenant(s_reserve_tenant),
    .m_space_ok      (m_space_ok),
    .buf_shared_next (buf_shared_next),
    .tt_shared_next  (tt_shared_next),
    .s_tag_take      (s_tag_take),
    .s_tag_take_pool (s_tag_take_pool),
    .slot_busy_reg   (slot_busy_reg)
);
