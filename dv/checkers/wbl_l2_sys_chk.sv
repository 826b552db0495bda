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
    input wire [               15:0] m_clear_ways,
    input wire [                7:0] s4_set,
    input wire                       s4_stale,
    input wire [`WBL_NUM_TENANT-1:0] rewinding,
    input wire [`WBL_NUM_TENANT-1:0] hold_want,
    input wire                       hold_valid_reg
);

  // Rewinds of one tenant's walk at one set in a row. Four come before the hold, and while it
  // is held only writes that are not picks can make the set stale again: the installs of its
  // sixteen ways, four queued tag writes, one step of each other walk and four probes.
  localparam int REWIND_LIMIT = 4 + 16 + 4 + 8 + 4;

  int rewind_run[`WBL_NUM_TENANT];
  logic [7:0] rewind_set[`WBL_NUM_TENANT];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (rewind_run[t]) rewind_run[t] <= 0;
    end else begin
      for (int t = 0; t < `WBL_NUM_TENANT; t++) begin
        if (s_flip_valid && s4_tenant == 3'(t)) begin
          rewind_run[t] <= 0;
        end else if (rewinding[t]) begin
          rewind_run[t] <= (s4_set == rewind_set[t]) ? rewind_run[t] + 1 : 1;
          rewind_set[t] <= s4_set;
        end else if (s4_kind == `L2K_WALK && s4_tenant == 3'(t) && !s4_stale && s4_set == rewind_set[t]) begin
          rewind_run[t] <= 0;
        end
      end
    end
  end

  for (genvar t = 0; t < `WBL_NUM_TENANT; t++) begin : g_run
    a_rewind_bound :
    assert property (@(posedge clk) disable iff (!rst_n) rewind_run[t] <= REWIND_LIMIT)
    else $error("sys: walk of tenant %0d rewound %0d times at set %0d", t, rewind_run[t], rewind_set[t]);
  end

  // a walk at its rewind limit gets the hold as soon as it is free
  a_hold_claimed :
  assert property (@(posedge clk) disable iff (!rst_n) (|hold_want) && !hold_valid_reg |=> hold_valid_reg)
  else $error("sys: hold not taken by a walk at its rewind limit");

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
    .m_clear_ways      (m_clear_ways),
    .s4_set            (s4_set),
    .s4_stale          (s4_stale),
    .rewinding         (rewinding),
    .hold_want         (hold_want),
    .hold_valid_reg    (hold_valid_reg)
);
