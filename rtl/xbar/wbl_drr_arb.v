`include "wbl_defs.vh"

module wbl_drr_arb #(
    parameter N           = `WBL_NUM_TENANT,
    parameter DEFICIT_W   = 12,
    parameter COST_SHIFT  = 3,
    parameter LATE_CHARGE = 0
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [              N-1:0] req,
    input  wire [              N-1:0] backlog,
    input  wire                       enable,
    input  wire                       advance,
    input  wire [                1:0] cost,
    input  wire                       charge_valid,
    input  wire [      $clog2(N)-1:0] charge_index,
    input  wire [N*`WBL_WEIGHT_W-1:0] cfg_weight,
    output wire [              N-1:0] grant
);

  localparam WIDE_W = DEFICIT_W + 2;
  localparam signed [WIDE_W-1:0] DEFICIT_MIN = -(1 <<< (DEFICIT_W - 1));
  localparam LIFT_SHIFT = 4;

  reg signed [      DEFICIT_W-1:0] deficit_reg     [0:N-1];
  reg signed [      DEFICIT_W-1:0] deficit_next    [0:N-1];
  reg        [N*`WBL_WEIGHT_W-1:0] quantum_reg;
  reg        [N*`WBL_WEIGHT_W-1:0] quantum_next;
  reg        [  `WBL_WEIGHT_W-1:0] active_weight;
  reg        [                2:0] scale;
  reg signed [         WIDE_W-1:0] debit_reg       [0:N-1];
  reg signed [         WIDE_W-1:0] debit_next      [0:N-1];

  reg        [              N-1:0] positive;
  reg        [              N-1:0] refill_positive;
  reg        [              N-1:0] within_carry;
  reg signed [         WIDE_W-1:0] refilled        [0:N-1];
  reg signed [         WIDE_W-1:0] current         [0:N-1];
  reg signed [         WIDE_W-1:0] weight          [0:N-1];
  reg signed [         WIDE_W-1:0] keep_value      [0:N-1];
  reg signed [         WIDE_W-1:0] refill_value    [0:N-1];
  reg signed [         WIDE_W-1:0] carry_value     [0:N-1];
  reg signed [         WIDE_W-1:0] reset_value     [0:N-1];
  reg signed [         WIDE_W-1:0] lifted          [0:N-1];
  reg signed [         WIDE_W-1:0] lift_value      [0:N-1];
  reg signed [         WIDE_W-1:0] charged;
  reg signed [         WIDE_W-1:0] debit;
  reg signed [         WIDE_W-1:0] late_debit;

  reg        [              N-1:0] pointer_reg;
  wire       [              N-1:0] positive_req;
  wire       [              N-1:0] refill_req;
  wire       [              N-1:0] backlog_req;
  wire       [              N-1:0] positive_grant;
  wire       [              N-1:0] refill_grant;
  wire       [              N-1:0] backlog_grant;
  wire       [              N-1:0] rr_grant;
  wire                             any_positive;
  wire                             any_refill;
  wire                             refill;
  wire                             lift;

  // The quanta of the backlogged requesters are the weights times one power of two, chosen so
  // that the largest of them is at least two picks. A refill then brings a requester in credit
  // whatever the weights, and the shares stay those of the weights. A requester that was idle
  // keeps its plain weight, so no quantum overflows.
  always @(*) begin : b_scale
    integer i;

    active_weight = {`WBL_WEIGHT_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (backlog[i]) begin
        active_weight = active_weight | cfg_weight[i*`WBL_WEIGHT_W+:`WBL_WEIGHT_W];
      end
    end

    if (|active_weight[`WBL_WEIGHT_W-1:4]) begin
      scale = 3'd0;
    end else if (active_weight[3]) begin
      scale = 3'd1;
    end else if (active_weight[2]) begin
      scale = 3'd2;
    end else if (active_weight[1]) begin
      scale = 3'd3;
    end else begin
      scale = 3'd4;
    end

    for (i = 0; i < N; i = i + 1) begin
      quantum_next[i*`WBL_WEIGHT_W+:`WBL_WEIGHT_W] = backlog[i] ?
          (cfg_weight[i*`WBL_WEIGHT_W+:`WBL_WEIGHT_W] << scale) :
          cfg_weight[i*`WBL_WEIGHT_W+:`WBL_WEIGHT_W];
    end
  end

  // registered, so the refill starts from flops
  always @(posedge clk) begin
    if (!rst_n) begin
      quantum_reg <= cfg_weight;
    end else begin
      quantum_reg <= quantum_next;
    end
  end

  // quantum left now, and after a refill
  always @(*) begin : b_quantum
    integer i;

    for (i = 0; i < N; i = i + 1) begin
      positive[i] = (deficit_reg[i] > 0);
      current[i] = $signed({{2{deficit_reg[i][DEFICIT_W-1]}}, deficit_reg[i]});
      weight[i] =
          $signed({{(WIDE_W - `WBL_WEIGHT_W) {1'b0}}, quantum_reg[i*`WBL_WEIGHT_W+:`WBL_WEIGHT_W]});
      refilled[i] = current[i] + weight[i];
      refill_positive[i] = (refilled[i] > 0);
      within_carry[i] = (refilled[i] <= (weight[i] <<< 1));
    end
  end

  // A new round starts when no requester has quantum left. A requester still in debt after the
  // refill is served in turn when no other has credit, so no cycle is left idle. The three picks
  // run at once and the late requests only select one, to keep the round decision off the pick.
  assign positive_req = {N{enable}} & req & positive;
  assign refill_req = {N{enable}} & req & refill_positive;
  assign backlog_req = {N{enable}} & req;
  assign any_positive = |(req & positive);
  assign any_refill = |(req & refill_positive);
  assign refill = enable && !any_positive;
  assign lift = refill && !any_refill;
  assign rr_grant = any_positive ? positive_grant : any_refill ? refill_grant : backlog_grant;
  assign grant = rr_grant;

  wbl_rr_pick #(
      .N(N)
  ) u_positive_pick (
      .req  (positive_req),
      .mask (pointer_reg),
      .grant(positive_grant)
  );

  wbl_rr_pick #(
      .N(N)
  ) u_refill_pick (
      .req  (refill_req),
      .mask (pointer_reg),
      .grant(refill_grant)
  );

  wbl_rr_pick #(
      .N(N)
  ) u_backlog_pick (
      .req  (backlog_req),
      .mask (pointer_reg),
      .grant(backlog_grant)
  );

  // pointer moves past the granted requester
  always @(posedge clk) begin
    if (!rst_n) begin
      pointer_reg <= {N{1'b1}};
    end else if (advance && (|rr_grant)) begin
      pointer_reg <= ~((rr_grant << 1) - 1'b1);
    end
  end

  // debit of this cycle's grant and charge
  always @(*) begin : b_debit
    integer i;

    for (i = 0; i < N; i = i + 1) begin
      debit = {WIDE_W{1'b0}};
      if (advance && rr_grant[i]) begin
        debit = debit + ($signed({{(WIDE_W - 2) {1'b0}}, cost}) <<< COST_SHIFT);
      end
      if (charge_valid && (charge_index == i[$clog2(N)-1:0])) begin
        debit = debit + (1 <<< COST_SHIFT);
      end
      debit_next[i] = debit;
    end
  end

  // the four refill outcomes, debited before the late select
  always @(*) begin : b_outcome
    integer i;

    for (i = 0; i < N; i = i + 1) begin
      late_debit = (LATE_CHARGE != 0) ? debit_reg[i] : {WIDE_W{1'b0}};
      keep_value[i] = current[i] - late_debit;
      refill_value[i] = refilled[i] - late_debit;
      if (keep_value[i] < DEFICIT_MIN) begin
        keep_value[i] = DEFICIT_MIN;
      end
      if (refill_value[i] < DEFICIT_MIN) begin
        refill_value[i] = DEFICIT_MIN;
      end
      carry_value[i] = (weight[i] <<< 1) - late_debit;
      reset_value[i] = weight[i] - late_debit;
      lifted[i] = current[i] + (weight[i] <<< LIFT_SHIFT);
      lift_value[i] = ((lifted[i] > weight[i]) ? weight[i] : lifted[i]) - late_debit;
      if (lift_value[i] < DEFICIT_MIN) begin
        lift_value[i] = DEFICIT_MIN;
      end
    end
  end

  // Refill keeps debt, and carries credit over for a backlogged tenant up to two quanta. When no
  // requester is in credit after it, the refill stands for sixteen rounds, each deficit at most
  // one quantum. A requester served alone, or charged while the input is idle, so takes no debt
  // into the next busy period that its own quantum would repay only slowly.
  always @(*) begin : b_refill
    integer i;

    for (i = 0; i < N; i = i + 1) begin
      if (lift && !positive[i]) begin
        charged = lift_value[i];
      end else if (refill && (!positive[i] || (backlog[i] && within_carry[i]))) begin
        charged = refill_value[i];
      end else if (refill && backlog[i]) begin
        charged = carry_value[i];
      end else if (refill) begin
        charged = reset_value[i];
      end else begin
        charged = keep_value[i];
      end
      if (LATE_CHARGE == 0) begin
        charged = charged - debit_next[i];
        if (charged < DEFICIT_MIN) begin
          charged = DEFICIT_MIN;
        end
      end
      deficit_next[i] = $signed(charged[DEFICIT_W-1:0]);
    end
  end

  always @(posedge clk) begin : b_deficit
    integer i;

    for (i = 0; i < N; i = i + 1) begin
      if (!rst_n) begin
        deficit_reg[i] <= {DEFICIT_W{1'b0}};
        debit_reg[i]   <= {WIDE_W{1'b0}};
      end else begin
        deficit_reg[i] <= deficit_next[i];
        debit_reg[i]   <= (LATE_CHARGE != 0) ? debit_next[i] : {WIDE_W{1'b0}};
      end
    end
  end

endmodule
