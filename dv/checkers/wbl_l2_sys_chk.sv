`include "wbl_defs.vh"
`include "wbl_l2_fields.vh"

module wbl_l2_sys_chk (
    input wire                       clk,
    input wire                       rst_n,
    input wire [         `L2K_W-1:0] s4_kind,
    input wire [                2:0] s4_tenant,
    input wire                       s_flip_valid,
    input wire [`WBL_NUM_TENANT-1:0] walk_busy_reg,
    input wire [`WBL_NUM_TENANT-1:0] walk_inflight,
    input wire [`WBL_NUM_TENANT-1:0] walk_full,
    input wire                       s_walk_take,
    input wire [                2:0] s_walk_take_tenant,
    input wire                       m_clear_valid,
    input wire [               15:0] m_clear_ways
);

  // the epoch flips back only after the walk has cleared the lines of the last flip
  a_flip_after_walk :
  assert property (@(posedge clk) disable iff (!rst_n) s_flip_valid |-> !walk_busy_reg[s4_tenant])
  else $error("sys: epoch of tenant %0d flipped during its walk", s4_tenant);

  // a few walk steps per tenant between pick and commit
  a_step_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_walk_take |-> walk_busy_reg[s_walk_take_tenant] && !walk_full[s_walk_take_tenant])
  else $error("sys: walk step of tenant %0d taken while none is due", s_walk_take_tenant);

  a_step_of_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s4_kind == `L2K_WALK) |-> walk_busy_reg[s4_tenant] && walk_inflight[s4_tenant])
  else $error("sys: walk step of tenant %0d at commit without a walk", s4_tenant);

  a_clear_by_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_clear_valid |-> (s4_kind == `L2K_WALK) && (m_clear_ways != 16'd0))
  else $error("sys: tag clear outside a walk step");

endmodule

bind wbl_l2_sys wbl_l2_sys_chk u_wbl_l2_sys_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .s4_kind           (s4_kind),
    .s4_tenant         (s4_tenant),
    .s_flip_valid      (s_flip_valid),
    .walk_busy_reg     (walk_busy_reg),
    .walk_inflight     (walk_inflight),
    .walk_full         (walk_full),
    .s_walk_take       (s_walk_take),
    .s_walk_take_tenant(s_walk_take_tenant),
    .m_clear_valid     (m_clear_valid),
    .m_clear_ways      (m_clear_ways)
);
