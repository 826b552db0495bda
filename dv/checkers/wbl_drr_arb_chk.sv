`include "wbl_defs.vh"

module wbl_drr_arb_chk #(
    parameter int N           = `WBL_NUM_TENANT,
    parameter int DEFICIT_W   = 12,
    parameter int COST_SHIFT  = 3,
    parameter int LATE_CHARGE = 0
) (
    input wire                              clk,
    input wire                              rst_n,
    input wire        [              N-1:0] req,
    input wire        [              N-1:0] backlog,
    input wire                              enable,
    input wire                              advance,
    input wire        [                1:0] cost,
    input wire                              charge_valid,
    input wire        [      $clog2(N)-1:0] charge_index,
    input wire        [N*`WBL_WEIGHT_W-1:0] cfg_weight,
    input wire        [N*`WBL_WEIGHT_W-1:0] quanta,
    input wire        [                2:0] scale,
    input wire signed [      DEFICIT_W-1:0] deficits  [0:N-1],
    input wire        [              N-1:0] grant
);

  localparam int W = `WBL_WEIGHT_W;
  localparam int DEFICIT_MIN = -(1 << (DEFICIT_W - 1));
  localparam logic [3:0] STALL_CYCLES = 4'd15;

  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("drr: grant not one-hot: %b", grant);

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~({N{enable}} & req)) == '0)
  else $error("drr: grant %b outside the enabled requests %b", grant, {N{enable}} & req);

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) enable && (|req) |-> (|grant))
  else $error("drr: requests %b waiting with no grant", req);

  // common scale: the smallest shift that brings the largest backlogged weight to two picks
  int largest;
  int common_scale;

  always_comb begin
    largest = 0;
    for (int i = 0; i < N; i++) begin
      if (backlog[i] && int'(cfg_weight[i*W+:W]) > largest) largest = int'(cfg_weight[i*W+:W]);
    end
    common_scale = 0;
    if (largest != 0) begin
      while ((largest << common_scale) < 16) common_scale++;
    end
  end

  // own stall count, from the requests alone
  logic [N-1:0][3:0] stall_count;

  always_ff @(posedge clk) begin
    for (int i = 0; i < N; i++) begin
      if (!rst_n || !backlog[i] || req[i]) begin
        stall_count[i] <= '0;
      end else if (stall_count[i] != STALL_CYCLES) begin
        stall_count[i] <= stall_count[i] + 1'b1;
      end
    end
  end

  // debit of the grant and charge of this cycle, and the one that lands a cycle late
  logic [N-1:0][7:0] debit;
  logic [N-1:0][7:0] debit_prev;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      debit[i] = '0;
      if (advance && grant[i]) debit[i] = debit[i] + (8'(cost) << COST_SHIFT);
      if (charge_valid && int'(charge_index) == i) debit[i] = debit[i] + (8'd1 << COST_SHIFT);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      debit_prev <= '0;
    end else begin
      debit_prev <= debit;
    end
  end

  // Values for the next cycle are packed at module level. $past of a signal declared in a
  // generate loop reads the first iteration's signal under Verilator 5.052.
  localparam int V = 16;

  logic [N-1:0][V-1:0] deficit;
  logic [N-1:0][V-1:0] expected;
  logic [N-1:0][V-1:0] ceiling;
  logic [N-1:0][V-1:0] lowest;
  logic [N-1:0][V-1:0] refill_value;
  logic [N-1:0]        positive;
  logic [N-1:0]        credit_after;
  logic [N-1:0]        stalled;
  logic [N-1:0]        holding;
  logic [N-1:0]        debt_waiting;
  logic [N-1:0]        zero;
  logic [N-1:0]        in_debt;
  logic                round_end;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      int weight;
      int quantum;
      int current;
      int applied;
      int refilled;
      int bottom;

      weight = int'(cfg_weight[i*W+:W]);
      quantum = int'(quanta[i*W+:W]);
      current = int'(deficits[i]);
      applied = (LATE_CHARGE != 0) ? int'(debit_prev[i]) : int'(debit[i]);
      deficit[i] = V'(current);
      expected[i] = V'(backlog[i] ? weight << common_scale : weight);
      positive[i] = (current > 0);
      credit_after[i] = (current + quantum > 0);
      stalled[i] = (stall_count[i] == STALL_CYCLES);
      debt_waiting[i] = backlog[i] && (current <= 0);
      zero[i] = (current == 0);
      in_debt[i] = (current + quantum < 0);

      // a positive deficit only falls, and one at or below zero rises by its quantum at most
      ceiling[i] = V'((current > 0) ? current : current + quantum);
      bottom = ((current < 0) ? current : 0) - applied;
      lowest[i] = V'((bottom < DEFICIT_MIN) ? DEFICIT_MIN : bottom);

      refilled = ((current > 0) ? ((current > quantum) ? quantum : current) : current + quantum)
          - applied;
      refill_value[i] = V'((refilled < DEFICIT_MIN) ? DEFICIT_MIN : refilled);
    end

    holding = backlog & positive & ~stalled;
    round_end = enable && !(|(req & positive)) && !(|holding);
  end

  // grant order
  a_credit_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable && (|(req & positive)) |-> (|(grant & positive)))
  else $error("drr: grant %b passes over the requests in credit %b", grant, req & positive);

  a_refill_credit_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      round_end && (|(req & credit_after)) |-> (|(grant & credit_after)))
  else $error("drr: grant %b at a round end passes over %b", grant, req & credit_after);

  for (genvar i = 0; i < N; i++) begin : g_requester
    a_quantum_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        backlog[i] |-> (int'(cfg_weight[i*W+:W]) << scale) <= 255)
    else $error("drr: requester %0d quantum %0d << %0d above 255", i, cfg_weight[i*W+:W], scale);

    a_quantum :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) |-> V'(quanta[i*W+:W]) == $past(expected[i]))
    else $error("drr: requester %0d quantum %0d, expected %0d", i, quanta[i*W+:W], $past(expected[i]));

    a_rise :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) |-> $signed(deficit[i]) <= $signed($past(ceiling[i])))
    else
      $error(
          "drr: requester %0d deficit %0d rose from %0d above %0d",
          i,
          deficits[i],
          $signed($past(deficit[i])),
          $signed($past(ceiling[i]))
      );

    a_fall :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) |-> $signed(deficit[i]) >= $signed($past(lowest[i])))
    else
      $error(
          "drr: requester %0d deficit %0d fell from %0d below %0d",
          i,
          deficits[i],
          $signed($past(deficit[i])),
          $signed($past(lowest[i]))
      );

    a_rise_at_round_end :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) && ($signed(deficit[i]) > $signed($past(deficit[i]))) |-> $past(round_end))
    else
      $error(
          "drr: requester %0d deficit rose from %0d to %0d while the round was held open by %b",
          i,
          $signed($past(deficit[i])),
          deficits[i],
          $past(holding)
      );

    a_debt_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) && $past(debt_waiting[i]) && ($signed(deficit[i]) > 0)
        |-> deficit[i] == $past(refill_value[i]))
    else
      $error(
          "drr: requester %0d deficit %0d raised to %0d, expected %0d",
          i,
          $signed($past(deficit[i])),
          deficits[i],
          $signed($past(refill_value[i]))
      );

    a_refill :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) && $past(round_end) |-> deficit[i] == $past(refill_value[i]))
    else
      $error(
          "drr: requester %0d deficit %0d refilled to %0d, expected %0d",
          i,
          $signed($past(deficit[i])),
          deficits[i],
          $signed($past(refill_value[i]))
      );
  end

  a_deficit_reset :
  assert property (@(posedge clk) !rst_n |=> (&zero))
  else $error("drr: deficits not zero after reset");

  cp_grant_in_debt :
  cover property (@(posedge clk) disable iff (!rst_n) (grant & in_debt) != '0);

  cp_debt_grant_held_open :
  cover property (@(posedge clk) disable iff (!rst_n) (|(grant & ~positive)) && (|holding));

  cp_stall_ends_hold :
  cover property (@(posedge clk) disable iff (!rst_n) round_end && (|(backlog & positive & stalled)));

endmodule

bind wbl_drr_arb wbl_drr_arb_chk #(
    .N          (N),
    .DEFICIT_W  (DEFICIT_W),
    .COST_SHIFT (COST_SHIFT),
    .LATE_CHARGE(LATE_CHARGE)
) u_wbl_drr_arb_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .req         (req),
    .backlog     (backlog),
    .enable      (enable),
    .advance     (advance),
    .cost        (cost),
    .charge_valid(charge_valid),
    .charge_index(charge_index),
    .cfg_weight  (cfg_weight),
    .quanta      (quantum_reg),
    .scale       (scale),
    .deficits    (deficit_reg),
    .grant       (grant)
);
