module wbl_credit_counter_chk #(
    parameter WIDTH  = 4,
    parameter INIT   = 10,
    parameter STEP_W = 2
) (
    input wire              clk,
    input wire              rst_n,
    input wire [STEP_W-1:0] take,
    input wire [STEP_W-1:0] give,
    input wire [ WIDTH-1:0] count
);

  // no underflow, no return of credits never taken
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) int'(take) <= int'(count) + int'(give))
  else $error("credit underflow: count %0d take %0d give %0d", count, take, give);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) + int'(give) - int'(take) <= INIT)
  else $error("credit overflow past %0d", INIT);

endmodule

bind wbl_credit_counter wbl_credit_counter_chk #(
    .WIDTH (WIDTH),
    .INIT  (INIT),
    .STEP_W(STEP_W)
) u_wbl_credit_counter_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .take (take),
    .give (give),
    .count(count)
);
