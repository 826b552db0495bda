`include "wbl_defs.vh"
`include "wbl_l2_fields.vh"

// The original and the mutated unit share every input. Their outputs must agree in every cycle
// out of reset, given that no squash arrives in the first QUIET cycles after reset. tag_event is
// compared from TAG_QUIET cycles after reset on, because commit reads it only for a slot and no
// slot reaches commit before then (a_empty_after_reset of wbl_l2_commit_chk).
module wbl_l2_wake_reset_miter #(
    parameter QUIET = 4,
    parameter TAG_QUIET = 0
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       s_squash_valid,
    input wire [  `WBL_TENANT_W-1:0] s_squash_tenant,
    input wire [        `L2W_W-1:0] s_squash_reason,
    input wire                       line_now,
    input wire                       free_now,
    input wire [  `WBL_TENANT_W-1:0] free_tenant,
    input wire                       free_soon,
    input wire [  `WBL_TENANT_W-1:0] free_soon_tenant,
    input wire                       tag_done_event,
    input wire [`WBL_NUM_TENANT-1:0] tag_ready_wake,
    input wire [`WBL_NUM_TENANT-1:0] wbb_space_ok,
    input wire [`WBL_NUM_TENANT-1:0] egress_space_ok,
    input wire [`WBL_NUM_TENANT-1:0] release_wake,
    input wire [`WBL_NUM_TENANT-1:0] through_busy,
    input wire [`WBL_NUM_TENANT-1:0] walk_busy
);

  wire                       original_tag_event;
  wire                       mutant_tag_event;
  wire [`WBL_NUM_TENANT-1:0] original_wake;
  wire [`WBL_NUM_TENANT-1:0] mutant_wake;

  wbl_l2_wake u_original (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_squash_valid  (s_squash_valid),
      .s_squash_tenant (s_squash_tenant),
      .s_squash_reason (s_squash_reason),
      .line_now        (line_now),
      .free_now        (free_now),
      .free_tenant     (free_tenant),
      .free_soon       (free_soon),
      .free_soon_tenant(free_soon_tenant),
      .tag_done_event  (tag_done_event),
      .tag_ready_wake  (tag_ready_wake),
      .wbb_space_ok    (wbb_space_ok),
      .egress_space_ok (egress_space_ok),
      .release_wake    (release_wake),
      .through_busy    (through_busy),
      .walk_busy       (walk_busy),
      .tag_event       (original_tag_event),
      .m_wake          (original_wake)
  );

  wbl_l2_wake_mutant u_mutant (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_squash_valid  (s_squash_valid),
      .s_squash_tenant (s_squash_tenant),
      .s_squash_reason (s_squash_reason),
      .line_now        (line_now),
      .free_now        (free_now),
      .free_tenant     (free_tenant),
      .free_soon       (free_soon),
      .free_soon_tenant(free_soon_tenant),
      .tag_done_event  (tag_done_event),
      .tag_ready_wake  (tag_ready_wake),
      .wbb_space_ok    (wbb_space_ok),
      .egress_space_ok (egress_space_ok),
      .release_wake    (release_wake),
      .through_busy    (through_busy),
      .walk_busy       (walk_busy),
      .tag_event       (mutant_tag_event),
      .m_wake          (mutant_wake)
  );

  // cycles since reset, saturating at QUIET
  reg       reset_seen_reg = 1'b0;
  reg [3:0] since_reset_reg = 4'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen_reg  <= 1'b1;
      since_reset_reg <= 4'd0;
    end else if (since_reset_reg != QUIET) begin
      since_reset_reg <= since_reset_reg + 4'd1;
    end
  end

  // the state before the first reset is unknown in both copies
  always @(*) begin
    if (!reset_seen_reg) begin
      assume (!rst_n);
    end
    if (rst_n && (since_reset_reg < QUIET)) begin
      assume (!s_squash_valid);
    end
    if (rst_n && reset_seen_reg) begin
      assert (original_wake == mutant_wake);
      if (since_reset_reg >= TAG_QUIET) begin
        assert (original_tag_event == mutant_tag_event);
      end
    end
  end

  // a line-only sleep woken by a line event of the last cycles, at the first cycle a squash may come
  always @(*) begin
    if (rst_n && reset_seen_reg && (since_reset_reg == QUIET)) begin
      cover (s_squash_valid && (s_squash_tenant == 0) && !free_now &&
             (s_squash_reason == (1 << `L2W_LINE)) && original_wake[0]);
    end
  end

endmodule
