module wbl_wbb_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        push,
    input wire        push_tag,
    input wire        s_push_valid,
    input wire        s_tag_push_valid,
    input wire [23:0] wb_valid_reg,
    input wire        read_valid_reg,
    input wire        unused_beat_ready,
    input wire        issue,
    input wire        cmd_ready,
    input wire        job_ready,
    input wire [ 1:0] stage_valid_reg,
    input wire [ 1:0] forced,
    input wire [ 1:0] stage_write,
    input wire        s_reserve_valid,
    input wire        s_tag_push_ready,
    input wire        w_done,
    input wire [23:0] eligible
);

  // reservations guarantee a buffer entry for every push
  a_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !(&wb_valid_reg))
  else $error("push with a full write-back buffer");

  // the beat queue always has room for a ram read
  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid_reg |-> unused_beat_ready)
  else $error("beat queue overflow");

  a_issue_room :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> cmd_ready && job_ready)
  else $error("issue without queue room");

  // a staged half is written before the next push replaces it
  a_stage_written :
  assert property (@(posedge clk) disable iff (!rst_n) forced != 2'b00 |-> stage_write == forced)
  else $error("staged half lost");

  a_tag_push_alone :
  assert property (@(posedge clk) disable iff (!rst_n) push_tag |-> !s_push_valid)
  else $error("tag write-back pushed with a pipeline push");

  a_tag_push_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(s_tag_push_ready))
  else $error("tag push ready unknown");

  // coverage of the interesting cases
  c_tag_push_waits :
  cover property (@(posedge clk) disable iff (!rst_n) s_tag_push_valid && !s_tag_push_ready);
  c_reserve_and_done :
  cover property (@(posedge clk) disable iff (!rst_n) s_reserve_valid && w_done);
  c_stage_both :
  cover property (@(posedge clk) disable iff (!rst_n) stage_valid_reg == 2'b11 && !push);
  c_blocked_chain :
  cover property (@(posedge clk) disable iff (!rst_n) eligible == 24'd0 && wb_valid_reg != 24'd0);

  // every entry that is not a victim slot
  cp_wbb_full :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(wb_valid_reg) == 16);

endmodule

bind wbl_wbb wbl_wbb_chk u_wbl_wbb_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .push             (push),
    .push_tag         (push_tag),
    .s_push_valid     (s_push_valid),
    .s_tag_push_valid (s_tag_push_valid),
    .wb_valid_reg     (wb_valid_reg),
    .read_valid_reg   (read_valid_reg),
    .unused_beat_ready(unused_beat_ready),
    .issue            (issue),
    .cmd_ready        (cmd_ready),
    .job_ready        (job_ready),
    .stage_valid_reg  (stage_valid_reg),
    .forced           (forced),
    .stage_write      (stage_write),
    .s_reserve_valid  (s_reserve_valid),
    .s_tag_push_ready (s_tag_push_ready),
    .w_done           (w_done),
    .eligible         (eligible)
);
