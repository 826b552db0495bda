module wbl_rr_arb_chk #(
    parameter N = 4
) (
    input wire         clk,
    input wire         rst_n,
    input wire [N-1:0] req,
    input wire         advance,
    input wire [N-1:0] grant
);

  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("grant not one-hot: %b", grant);

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0)
  else $error("grant without request");

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) (|req) |-> (|grant))
  else $error("requests pending but no grant");

  // a requester that keeps asking is served within N advances
  genvar i;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_fair
      int unsigned passed;
      always @(posedge clk) begin
        if (!rst_n || !req[i] || grant[i]) begin
          passed <= 0;
        end else if (advance && (|grant)) begin
          passed <= passed + 1;
        end
      end

      a_fair :
      assert property (@(posedge clk) disable iff (!rst_n) passed < N)
      else $error("requester %0d passed over %0d times", i, passed);
    end
  endgenerate

endmodule

bind wbl_rr_arb wbl_rr_arb_chk #(
    .N(N)
) u_wbl_rr_arb_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .req    (req),
    .advance(advance),
    .grant  (grant)
);
