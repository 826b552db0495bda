module wbl_wbb_track_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        s_push_valid,
    input wire [107:0] tt_valid_reg,
    input wire [107:0] tail_match,
    input wire         b_valid_reg,
    input wire         b_found,
    input wire         m_resp_free,
    input wire [  6:0] m_resp_track
);

  // reservations guarantee a tracking entry for every push
  a_track_free :
  assert property (@(posedge clk) disable iff (!rst_n) s_push_valid |-> !(&tt_valid_reg))
  else $error("push with a full tracking table");

  // at most one write of a line is the tail of its chain
  a_one_tail :
  assert property (@(posedge clk) disable iff (!rst_n) s_push_valid |-> $onehot0(tail_match))
  else $error("two chain tails for one line");

  // every write response belongs to a tracked write
  a_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid_reg |-> b_found)
  else $error("write response without a tracked write");

  // a registered response frees an entry that is still valid
  a_free_valid :
  assert property (@(posedge clk) disable iff (!rst_n) m_resp_free |-> tt_valid_reg[m_resp_track])
  else $error("write response frees an idle tracking entry");

endmodule

bind wbl_wbb_track wbl_wbb_track_chk u_wbl_wbb_track_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_push_valid(s_push_valid),
    .tt_valid_reg(tt_valid_reg),
    .tail_match  (s_push_pipe ? tail_pipe : tail_tag),
    .b_valid_reg (b_valid_reg),
    .b_found     (b_found),
    .m_resp_free (m_resp_free),
    .m_resp_track(m_resp_track)
);
