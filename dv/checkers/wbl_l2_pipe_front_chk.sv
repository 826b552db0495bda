`include "wbl_l2_fields.vh"

module wbl_l2_pipe_front_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       ready,
    input wire       s_pick_ready,
    input wire       sel_twrite,
    input wire       sel_bubble,
    input wire       sel_drain,
    input wire       sel_probe,
    input wire       pick_fire,
    input wire       after_store_reg,
    input wire [2:0] amo_gap_reg,
    input wire [5:0] tq_count,
    input wire [1:0] tq_push,
    input wire [1:0] tq_pop,
    input wire       tag_rd_en,
    input wire       tag_rd_bank,
    input wire [1:0] tag_wr_en,
    input wire [3:0] s1_kind,
    input wire [3:0] s4_kind
);

  // one source per slot
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({sel_twrite, sel_bubble, sel_drain, sel_probe, pick_fire}))
  else $error("two sources selected in one slot");

  a_no_pick_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !ready |-> !s_pick_ready)
  else $error("pick accepted before the reset walk finished");

  // the slot after a store stays off the data rams
  a_store_gap :
  assert property (@(posedge clk) disable iff (!rst_n) after_store_reg |-> !sel_drain && !sel_probe && !pick_fire)
  else $error("data slot right after a store");

  a_atomic_gap :
  assert property (@(posedge clk) disable iff (!rst_n) (amo_gap_reg != 3'd0) |-> !sel_drain && !sel_probe && !pick_fire)
  else $error("data slot within five slots of an atomic");

  // tag write queues, one per bank
  a_tq_bound :
  assert property (@(posedge clk) disable iff (!rst_n) (tq_count[2:0] <= 3'd4) && (tq_count[5:3] <= 3'd4))
  else $error("tag write queue count %0d/%0d", tq_count[2:0], tq_count[5:3]);

  a_tq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tq_push[0] && (tq_count[2:0] == 3'd4) |-> tq_pop[0]) and (tq_push[1] && (tq_count[5:3] == 3'd4) |-> tq_pop[1]))
  else $error("tag write queue overflow");

  a_one_push :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(tq_push))
  else $error("two tag writes queued in one cycle");

  a_tag_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(tag_rd_en && tag_wr_en[tag_rd_bank]))
  else $error("tag read and write of one bank in one cycle");

  a_write_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s1_kind == 4'd4) |-> (tq_pop == {tq_count[5:3] != 3'd0, tq_count[2:0] != 3'd0}))
  else $error("tag write slot left unused");

  // every slot reaching commit carries a defined kind
  a_commit_kind :
  assert property (@(posedge clk) disable iff (!rst_n) s4_kind <= `L2K_PROBE)
  else $error("undefined slot kind %0d at commit", s4_kind);

endmodule

bind wbl_l2_pipe_front wbl_l2_pipe_front_chk u_wbl_l2_pipe_front_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ready          (ready),
    .s_pick_ready   (s_pick_ready),
    .sel_twrite     (sel_twrite),
    .sel_bubble     (sel_bubble),
    .sel_drain      (sel_drain),
    .sel_probe      (sel_probe),
    .pick_fire      (pick_fire),
    .after_store_reg(after_store_reg),
    .amo_gap_reg    (amo_gap_reg),
    .tq_count       ({tq_count_reg[1], tq_count_reg[0]}),
    .tq_push        (tq_push),
    .tq_pop         (tq_pop),
    .tag_rd_en      (tag_rd_en),
    .tag_rd_bank    (tag_rd_set[0]),
    .tag_wr_en      (tag_wr_en),
    .s1_kind        (s1_kind),
    .s4_kind        (s4_hdr[3:0])
);
