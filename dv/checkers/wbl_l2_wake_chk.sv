module wbl_l2_wake_chk (
    input wire clk,
    input wire rst_n,
    input wire s_squash_valid
);

  localparam int QUIET = 4;

  int since_reset;

  always @(posedge clk) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < QUIET) since_reset <= since_reset + 1;
  end

  // The reset value of line_recent_reg is proved not to matter only under this assumption
  // (dv/formal/wake_reset.sby), so simulation checks it as well.
  a_quiet_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) (since_reset < QUIET) |-> !s_squash_valid)
  else $error("wake: squash %0d cycles after reset", since_reset);

endmodule

bind wbl_l2_wake wbl_l2_wake_chk u_wbl_l2_wake_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_squash_valid(s_squash_valid)
);
