module wbl_tag_joins_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       s_join_valid,
    input wire [3:0] join_valid_reg
);

  a_join_room :
  assert property (@(posedge clk) disable iff (!rst_n) s_join_valid |-> !(&join_valid_reg))
  else $error("join table full");

endmodule

bind wbl_tag_joins wbl_tag_joins_chk u_wbl_tag_joins_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_join_valid  (s_join_valid),
    .join_valid_reg(join_valid_reg)
);
