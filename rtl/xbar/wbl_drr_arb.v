`include "wbl_defs.vh"

module wbl_drr_arb #(
    parameter N           = `WBL_NUM_TENANT,
    parameter DEFICIT_W   = 12,
    parameter COST_SHIFT  = 3,
    parameter LATE_CHARGE = 0,
    parameter DEBT_LIMIT  = 1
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
    output wire [              N-1:0] grant,
    output wire [              N-1:0] credit
);

  localparam WIDE_W = DEFICIT_W + 2;
  localparam signed [WIDE_W-1:0] DEFICIT_MIN = -(1 <<< (DEFICIT_W - 1));
  localparam signed [WIDE_W-1:0] DEFICIT_MAX = (1 <<< (DEFICIT_W - 1)) - 1;
  localparam [`WBL_WEIGHT_W+6:0] LIMIT_MAX = (1 << (DEFICIT_W - 1)) - 1;

  // A requester ineligible for STALL_LIMIT cycles with a request waiting stops holding the
  // round open. A refill adds 2^ROUND_SHIFT quanta at once when one round brings no eligible
  // requester into credit.
  localparam STALL_W = 4;
  localparam [STALL_W-1:0] STALL_LIMIT = 4'd15;
  localparam ROUND_SHIFT = 4;

  reg signed [      DEFICIT_W-1:0] deficit_reg     [0:N-1];
  reg signed [      DEFICIT_W-1:0] deficit_next    [0:N-1];
  reg        [N*`WBL_WEIGHT_W-1:0] quantum_reg;
  reg        [N*`WBL_WEIGHT_W-1:0] quantum_next;
  reg        [  `WBL_WEIGHT_W-1:0] active_weight;
  reg        [                2:0] scale;
  reg        [                2:0] top_bit;
  reg        [                2:0] debt_shift;
  reg        [              N-1:0] active_reg;
  reg signed [         WIDE_W-1:0] limit_reg       [0:N-1];
  reg signed [         WIDE_W-1:0] debit_reg       [0:N-1];
  reg signed [         WIDE_W-1:0] grant_debit     [0:N-1];
  reg signed [         WIDE_W-1:0] charge_debit    [0:N-1];
  reg        [        STALL_W-1:0] stall_reg       [0:N-1];

  reg        [              N-1:0] positive;
  reg        [              N-1:0] refill_positive;
  reg        [              N-1:0] stalled;
  reg        [              N-1:0] deep;
  reg signed [         WIDE_W-1:0] current         [0:N-1];
  reg signed [         WIDE_W-1:0] weight          [0:N-1];
  reg signed [         WIDE_W-1:0] base            [0:N-1];
  reg signed [         WIDE_W-1:0] keep_value      [0:N-1];
  reg signed [         WIDE_W-1:0] refill_value    [0:N-1];
  reg signed [         WIDE_W-1:0] lift_value      [0:N-1];

  reg        [              N-1:0] pointer_reg;
  wire       [              N-1:0] active;
  wire       [              N-1:0] holding;
  wire       [              N-1:0] positive_req;
  wire       [              N-1:0] refill_req;
  wire       [              N-1:0] shallow;
  wire       [              N-1:0] shallow_req;
  wire       [              N-1:0] any_req;
  wire       [              N-1:0] positive_grant;
  wire       [              N-1:0] refill_grant;
  wire       [              N-1:0] shallow_grant;
  wire       [              N-1:0] turn_grant;
  wire       [              N-1:0] rr_grant;
  wire                             any_positive;
  wire                             any_holding;
  wire                             any_refill;
  wire                             any_shallow;
  wire                             refill;
  wire                             lift;

  // The quanta of the requesters with a request waiting, stalled ones aside, are the weights
  // times one power of two, chosen so that the largest of them is at least two picks. The
  // shares stay those of the weights. Every other requester keeps its plain weight, so no
  // quantum overflows.
  assign active = backlog & ~stalled;

  always @(*) begin : b_scale
    integer i;

    active_weight = {`WBL_WEIGHT_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (active[i]) begin
        active_weight = active_weight | cfg_weight[i*`WBL_WEIGHT_W+:`WBL_WEIGHT_W];
      end
    end

    top_bit = 3'd0;
    for (i = 0; i < `WBL_WEIGHT_W; i = i + 1) begin
      if (active_weight[i]) begin
        top_bit = i[2:0];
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

    // The debt a refill passes, in quanta, is 2048 over the largest quantum rounded down to a
    // power of two, 16 to 128, so that repaying it takes about the same time at any weights.
    // The largest quantum's top bit (top_bit + scale) is 4 to 7.
    debt_shift = 3'd7 - (top_bit + scale - 3'd4);

    for (i = 0; i < N; i = i + 1) begin
      quantum_next[i*`WBL_WEIGHT_W+:`WBL_WEIGHT_W] = active[i] ?
          (cfg_weight[i*`WBL_WEIGHT_W+:`WBL_WEIGHT_W] << scale) :
          cfg_weight[i*`WBL_WEIGHT_W+:`WBL_WEIGHT_W];
    end
  end

  // registered, so the refill starts from flops
  always @(posedge clk) begin
    if (!rst_n) begin
      quantum_reg <= cfg_weight;
      active_reg <= {N{1'b0}};
    end else begin
      quantum_reg <= quantum_next;
      active_reg <= active;
    end
  end

  // debt limits, registered with the quanta
  always @(posedge clk) begin : b_limit
    integer i;
    reg [`WBL_WEIGHT_W+6:0] limit;

    for (i = 0; i < N; i = i + 1) begin
      limit = {7'd0, quantum_next[i*`WBL_WEIGHT_W+:`WBL_WEIGHT_W]} << debt_shift;
      if (!rst_n || (DEBT_LIMIT == 0)) begin
        limit_reg[i] <= {WIDE_W{1'b0}};
      end else if (limit > LIMIT_MAX) begin
        limit_reg[i] <= DEFICIT_MAX;
      end else begin
        limit_reg[i] <= $signed(limit[WIDE_W-1:0]);
      end
    end
  end

  // credit now, and after a refill
  always @(*) begin : b_quantum
    integer i;

    for (i = 0; i < N; i = i + 1) begin
      positive[i] = (deficit_reg[i] > 0);
      stalled[i] = (stall_reg[i] == STALL_LIMIT);
      current[i] = $signed({{2{deficit_reg[i][DEFICIT_W-1]}}, deficit_reg[i]});
      weight[i] =
          $signed({{(WIDE_W - `WBL_WEIGHT_W) {1'b0}}, quantum_reg[i*`WBL_WEIGHT_W+:`WBL_WEIGHT_W]});
      refill_positive[i] = (current[i] + weight[i] > 0);
      deep[i] = (DEBT_LIMIT != 0) && (current[i] < (3 <<< COST_SHIFT) - limit_reg[i]);
    end
  end

  // A round ends, and every deficit is refilled, only when no requester holds credit with a
  // request waiting, eligible in this cycle or not. Until then an eligible requester in debt
  // is granted in turn when no eligible requester is in credit, so no cycle is left idle, and
  // it keeps the cost as debt. The turn goes first to the requesters in credit after a refill
  // of this cycle and then, with DEBT_LIMIT, to those that stay within their debt limit, so
  // the turns follow the weights. A requester that stalls no longer holds the round open, so
  // the others keep their shares by weight while it waits. The four picks run at once and the
  // late requests only select one.
  assign holding = active & positive;
  assign positive_req = {N{enable}} & req & positive;
  assign refill_req = {N{enable}} & req & refill_positive;
  assign shallow = (DEBT_LIMIT != 0) ? ~deep : {N{1'b1}};
  assign shallow_req = {N{enable}} & req & shallow;
  assign any_req = {N{enable}} & req;
  assign any_positive = |(req & positive);
  assign any_holding = |holding;
  assign any_refill = |(req & refill_positive);
  assign any_shallow = |(req & shallow);
  assign refill = enable && !any_positive && !any_holding;
  assign lift = refill && (|req) && !any_refill;
  assign rr_grant = any_positive ? positive_grant : (!any_holding && any_refill) ? refill_grant :
      any_shallow ? shallow_grant : turn_grant;
  assign grant = rr_grant;
  assign credit = positive;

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
  ) u_shallow_pick (
      .req  (shallow_req),
      .mask (pointer_reg),
      .grant(shallow_grant)
  );

  wbl_rr_pick #(
      .N(N)
  ) u_turn_pick (
      .req  (any_req),
      .mask (pointer_reg),
      .grant(turn_grant)
  );

  // pointer moves past the granted requester
  always @(posedge clk) begin
    if (!rst_n) begin
      pointer_reg <= {N{1'b1}};
    end else if (advance && (|rr_grant)) begin
      pointer_reg <= ~((rr_grant << 1) - 1'b1);
    end
  end

  // cycles with a request waiting and none eligible, saturating
  always @(posedge clk) begin : b_stall
    integer i;

    for (i = 0; i < N; i = i + 1) begin
      if (!rst_n || !backlog[i] || req[i]) begin
        stall_reg[i] <= {STALL_W{1'b0}};
      end else if (!stalled[i]) begin
        stall_reg[i] <= stall_reg[i] + 1'b1;
      end
    end
  end

  // debits of this cycle's grant and charge
  always @(*) begin : b_debit
    integer i;

    for (i = 0; i < N; i = i + 1) begin
      grant_debit[i] = {WIDE_W{1'b0}};
      charge_debit[i] = {WIDE_W{1'b0}};
      if (advance && rr_grant[i]) begin
        grant_debit[i] = $signed({{(WIDE_W - 2) {1'b0}}, cost}) <<< COST_SHIFT;
      end
      if (charge_valid && (charge_index == i[$clog2(N)-1:0])) begin
        charge_debit[i] = 1 <<< COST_SHIFT;
      end
    end
  end

  // The late grant debit is taken before the refill, so a refill sees what the requester owes.
  // A refill adds one quantum to a deficit at or below zero, or sixteen when one would bring no
  // eligible requester into credit, which are the rounds a deficit round-robin would run before
  // the next grant. Every backlogged requester gets the same rounds, so the shares stay those
  // of the weights, and an idle one keeps at most one quantum. With DEBT_LIMIT the debt that
  // passes a refill is limited, so a requester served in debt waits a bounded number of rounds.
  // A positive deficit is brought down to one quantum at most. The values come from registers
  // alone, and the charge and the grant only subtract from the chosen one.
  always @(*) begin : b_outcome
    integer i;
    reg signed [WIDE_W-1:0] owed;

    for (i = 0; i < N; i = i + 1) begin
      base[i] = current[i];
      if (LATE_CHARGE != 0) begin
        base[i] = base[i] - debit_reg[i];
      end
      owed = ((DEBT_LIMIT != 0) && (base[i] < -limit_reg[i])) ? -limit_reg[i] : base[i];
      if (base[i] > weight[i]) begin
        refill_value[i] = weight[i];
        lift_value[i] = weight[i];
      end else if (base[i] > 0) begin
        refill_value[i] = base[i];
        lift_value[i] = base[i];
      end else begin
        refill_value[i] = owed + weight[i];
        lift_value[i] = owed + (weight[i] <<< ROUND_SHIFT);
      end
      if (!active_reg[i] && (lift_value[i] > weight[i])) begin
        lift_value[i] = weight[i];
      end else if (lift_value[i] > DEFICIT_MAX) begin
        lift_value[i] = DEFICIT_MAX;
      end
      keep_value[i] = base[i];
    end
  end

  // the charge lands now, and the grant debit now or in the next cycle with LATE_CHARGE
  always @(*) begin : b_refill
    integer i;
    reg signed [WIDE_W-1:0] charged;

    for (i = 0; i < N; i = i + 1) begin
      charged = (lift ? lift_value[i] : refill ? refill_value[i] : keep_value[i]) - charge_debit[i];
      if (LATE_CHARGE == 0) begin
        charged = charged - grant_debit[i];
      end
      if (charged < DEFICIT_MIN) begin
        charged = DEFICIT_MIN;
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
        debit_reg[i]   <= (LATE_CHARGE != 0) ? grant_debit[i] : {WIDE_W{1'b0}};
      end
    end
  end

endmodule
