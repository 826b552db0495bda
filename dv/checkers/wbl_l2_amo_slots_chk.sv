module wbl_l2_amo_slots_chk (
    input wire       clk,
    input wire       rst_n,
    input wire [7:0] busy_reg,
    input wire       m_free_ok,
    input wire       s_write_valid,
    input wire       s_release_valid,
    input wire [2:0] s_release_slot
);

  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n) s_write_valid |-> m_free_ok)
  else $error("atomic operands parked with every slot busy");

  a_release_busy :
  assert property (@(posedge clk) disable iff (!rst_n) s_release_valid |-> busy_reg[s_release_slot])
  else $error("release of idle operand slot %0d", s_release_slot);

endmodule

bind wbl_l2_amo_slots wbl_l2_amo_slots_chk u_wbl_l2_amo_slots_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .busy_reg       (busy_reg),
    .m_free_ok      (m_free_ok),
    .s_write_valid  (s_write_valid),
    .s_release_valid(s_release_valid),
    .s_release_slot (s_release_slot)
);
