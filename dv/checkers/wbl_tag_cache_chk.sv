module wbl_tag_cache_chk (
    input wire         clk,
    input wire         rst_n,
    input wire         s_tcu_valid,
    input wire         u_enqueue,
    input wire         u_redirect,
    input wire         s_tca_valid,
    input wire [  7:0] a_present,
    input wire [  7:0] a_waiting,
    input wire [  3:0] a_victim,
    input wire         a_join,
    input wire         a_dirty_victim,
    input wire         fill_done,
    input wire [  6:0] fill_index,
    input wire [127:0] pending_reg,
    input wire [127:0] valid_reg,
    input wire         lookup_read,
    input wire         op_port,
    input wire         fill_write,
    input wire         tcf_imm,
    input wire         a_alloc
);

  // a tag store only goes to a present tag line
  a_store_present :
  assert property (@(posedge clk) disable iff (!rst_n) s_tcu_valid |-> u_enqueue || u_redirect)
  else $error("tag store to a tag line that is not present");

  // an allocation always finds a way (or the line)
  a_alloc_way :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_tca_valid |-> (|a_present) || (|a_waiting) || a_victim[3])
  else $error("tag allocation without a way");

  a_one_op :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {u_enqueue, u_redirect, a_dirty_victim}
  ))
  else $error("tag store and victim in one cycle");

  // a redirected tag store and an allocation never share a cycle, so one way hold is set at a time
  a_store_or_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) !(s_tcu_valid && s_tca_valid))
  else $error("tag store and tag allocation in one cycle");

  a_fill_pending :
  assert property (@(posedge clk) disable iff (!rst_n) fill_done |-> pending_reg[fill_index])
  else $error("tag fill for a line that is not pending");

  a_state_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (valid_reg & pending_reg) == 128'd0)
  else $error("line both valid and pending");

  // one ram access per cycle
  a_ram_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({lookup_read, op_port, fill_write}))
  else $error("two tag ram accesses in one cycle");

  c_join :
  cover property (@(posedge clk) disable iff (!rst_n) a_join);
  c_imm :
  cover property (@(posedge clk) disable iff (!rst_n) tcf_imm);
  c_redirect :
  cover property (@(posedge clk) disable iff (!rst_n) u_redirect);
  cp_dirty_tag_evicted :
  cover property (@(posedge clk) disable iff (!rst_n) a_alloc && a_dirty_victim);

endmodule

bind wbl_tag_cache wbl_tag_cache_chk u_wbl_tag_cache_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_tcu_valid   (s_tcu_valid),
    .u_enqueue     (u_enqueue),
    .u_redirect    (u_redirect),
    .s_tca_valid   (s_tca_valid),
    .a_present     (a_present),
    .a_waiting     (a_waiting),
    .a_victim      (a_victim),
    .a_join        (a_join),
    .a_dirty_victim(a_dirty_victim),
    .fill_done     (fill_done),
    .fill_index    (fill_index),
    .pending_reg   (pending_reg),
    .valid_reg     (valid_reg),
    .lookup_read   (lookup_read),
    .op_port       (op_port),
    .fill_write    (fill_write),
    .tcf_imm       (tcf_imm),
    .a_alloc       (a_alloc)
);
