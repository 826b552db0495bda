`include "wbl_defs.vh"

module wbl_drr_arb_chk #(
    parameter int N           = `WBL_NUM_TENANT,
    parameter int DEFICIT_W   = 12,
    parameter int COST_SHIFT  = 3,
    parameter int LATE_CHARGE = 0,
    parameter int DEBT_LIMIT  = 1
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
    input wire signed [     DEFICIT_W+1:0] limits    [0:N-1],
    input wire signed [      DEFICIT_W-1:0] deficits  [0:N-1],
    input wire        [              N-1:0] grant,
    input wire        [              N-1:0] credit
);

  localparam int W = `WBL_WEIGHT_W;
  localparam int DEFICIT_MIN = -(1 << (DEFICIT_W - 1));
  localparam int DEFICIT_MAX = (1 << (DEFICIT_W - 1)) - 1;
  localparam logic [3:0] STALL_CYCLES = 4'd15;
  localparam int ROUNDS = 16;
  localparam int COST_MAX = 3 << COST_SHIFT;

  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("drr: grant not one-hot: %b", grant);

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~({N{enable}} & req)) == '0)
  else $error("drr: grant %b outside the enabled requests %b", grant, {N{enable}} & req);

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) enable && (|req) |-> (|grant))
  else $error("drr: requests %b waiting with no grant", req);

  // own stall count, from the requests alone
  logic [N-1:0][3:0] stall_count;
  logic [N-1:0]      stalled;
  logic [N-1:0]      active;

  always_ff @(posedge clk) begin
    for (int i = 0; i < N; i++) begin
      if (!rst_n || !backlog[i] || req[i]) begin
        stall_count[i] <= '0;
      end else if (stall_count[i] != STALL_CYCLES) begin
        stall_count[i] <= stall_count[i] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < N; i++) stalled[i] = (stall_count[i] == STALL_CYCLES);
    active = backlog & ~stalled;
  end

  // common scale: the smallest shift that brings the largest active weight to two picks
  int largest;
  int common_scale;
  int top_bit;

  always_comb begin
    largest = 0;
    for (int i = 0; i < N; i++) begin
      if (active[i] && int'(cfg_weight[i*W+:W]) > largest) largest = int'(cfg_weight[i*W+:W]);
    end
    common_scale = 0;
    if (largest != 0) begin
      while ((largest << common_scale) < 16) common_scale++;
    end
    top_bit = 4;
    for (int b = 5; b < 8; b++) begin
      if (((largest << common_scale) >> b) != 0) top_bit = b;
    end
  end

  // debt limit as a shift of the quantum, and the active set, from the cycle before
  int limit_shift;
  logic [N-1:0] active_prev;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limit_shift <= 7;
      active_prev <= '0;
    end else begin
      limit_shift <= 11 - top_bit;
      active_prev <= active;
    end
  end

  // debits of the grant and the charge, and the grant debit that lands a cycle late
  logic [N-1:0][5:0] grant_debit;
  logic [N-1:0][5:0] grant_debit_prev;
  logic [N-1:0][5:0] charge_debit;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      grant_debit[i] = (advance && grant[i]) ? 6'(cost) << COST_SHIFT : '0;
      charge_debit[i] = (charge_valid && int'(charge_index) == i) ? 6'd1 << COST_SHIFT : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_debit_prev <= '0;
    end else begin
      grant_debit_prev <= grant_debit;
    end
  end

  // own round-robin start: the requester after the last grant that advanced
  int start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start <= 0;
    end else if (advance && (|grant)) begin
      for (int i = 0; i < N; i++) if (grant[i]) start <= (i + 1) % N;
    end
  end

  function automatic logic [N-1:0] first_from(logic [N-1:0] set, int from);
    for (int k = 0; k < N; k++) begin
      if (set[(from+k)%N]) return N'(1) << ((from + k) % N);
    end
    return '0;
  endfunction

  // Values for the next cycle are packed at module level. $past of a signal declared in a
  // generate loop reads the first iteration's signal under Verilator 5.052.
  localparam int V = 16;

  logic [N-1:0][V-1:0] deficit;
  logic [N-1:0][V-1:0] expected;
  logic [N-1:0][V-1:0] keep_value;
  logic [N-1:0][V-1:0] refill_value;
  logic [N-1:0][V-1:0] lift_value;
  logic [N-1:0][V-1:0] limit_value;
  logic [N-1:0]        positive;
  logic [N-1:0]        in_credit;
  logic [N-1:0]        credit_after;
  logic [N-1:0]        deep;
  logic [N-1:0]        floored;
  logic [N-1:0]        weighted;
  logic [N-1:0]        idle_capped;
  logic [N-1:0]        holding;
  logic [N-1:0]        zero;
  logic [N-1:0]        in_debt;
  logic [N-1:0]        chosen;
  logic [N-1:0]        expected_grant;
  logic                round_end;
  logic                lift;
  logic                shallow_turn;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      int weight;
      int quantum;
      int current;
      int base;
      int owed;
      int after;
      int refilled;
      int lifted;
      int limit;

      weight = int'(cfg_weight[i*W+:W]);
      quantum = int'(quanta[i*W+:W]);
      current = int'(deficits[i]);
      deficit[i] = V'(current);
      expected[i] = V'(active[i] ? weight << common_scale : weight);
      positive[i] = (current > 0);
      credit_after[i] = (current + quantum > 0);
      limit = quantum << limit_shift;
      if (limit > DEFICIT_MAX) limit = DEFICIT_MAX;
      limit_value[i] = V'((DEBT_LIMIT != 0) ? limit : 0);
      weighted[i] = (quantum != 0);
      deep[i] = (DEBT_LIMIT != 0) && (current - COST_MAX < -limit);
      zero[i] = (current == 0);
      in_debt[i] = (current + quantum < 0);

      // the late grant debit comes off before a refill, the charge and the grant's after it
      base = current - ((LATE_CHARGE != 0) ? int'(grant_debit_prev[i]) : 0);
      after = int'(charge_debit[i]) + ((LATE_CHARGE != 0) ? 0 : int'(grant_debit[i]));
      in_credit[i] = (base > 0);
      owed = ((DEBT_LIMIT != 0) && (base < -limit)) ? -limit : base;
      floored[i] = (owed != base) && weighted[i];
      idle_capped[i] = 1'b0;
      if (base > 0) begin
        refilled = (base > quantum) ? quantum : base;
        lifted = refilled;
      end else begin
        refilled = owed + quantum;
        lifted = owed + ROUNDS * quantum;
        if (!active_prev[i] && lifted > quantum) begin
          lifted = quantum;
          idle_capped[i] = 1'b1;
        end else if (lifted > DEFICIT_MAX) begin
          lifted = DEFICIT_MAX;
        end
      end
      keep_value[i] = V'((base - after < DEFICIT_MIN) ? DEFICIT_MIN : base - after);
      refill_value[i] = V'((refilled - after < DEFICIT_MIN) ? DEFICIT_MIN : refilled - after);
      lift_value[i] = V'((lifted - after < DEFICIT_MIN) ? DEFICIT_MIN : lifted - after);
    end

    holding = active & positive;
    round_end = enable && !(|(req & positive)) && !(|holding);
    lift = round_end && (|req) && !(|(req & credit_after));

    shallow_turn = 1'b0;
    if (|(req & positive)) begin
      chosen = req & positive;
    end else if (!(|holding) && (|(req & credit_after))) begin
      chosen = req & credit_after;
    end else if (|(req & ~deep)) begin
      chosen = req & ~deep;
      shallow_turn = enable;
    end else begin
      chosen = req;
    end
    expected_grant = enable ? first_from(chosen, start) : '0;
  end

  a_credit_out :
  assert property (@(posedge clk) disable iff (!rst_n) credit == positive)
  else $error("drr: credit %b, deficits positive %b", credit, positive);

  // grant order
  a_credit_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable && (|(req & positive)) |-> (|(grant & positive)))
  else $error("drr: grant %b passes over the requests in credit %b", grant, req & positive);

  a_refill_credit_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      round_end && (|(req & credit_after)) |-> (|(grant & credit_after)))
  else $error("drr: grant %b at a round end passes over %b", grant, req & credit_after);

  a_shallow_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      shallow_turn |-> (|(grant & ~deep)))
  else $error("drr: grant %b in debt passes over the requests clear of the debt bound %b",
              grant, req & ~deep);

  a_round_robin :
  assert property (@(posedge clk) disable iff (!rst_n) grant == expected_grant)
  else $error("drr: grant %b, expected %b from requester %0d", grant, expected_grant, start);

  for (genvar i = 0; i < N; i++) begin : g_requester
    a_quantum_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        active[i] |-> (int'(cfg_weight[i*W+:W]) << scale) <= 255)
    else $error("drr: requester %0d quantum %0d << %0d above 255", i, cfg_weight[i*W+:W], scale);

    a_quantum :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) |-> V'(quanta[i*W+:W]) == $past(expected[i]))
    else $error("drr: requester %0d quantum %0d, expected %0d", i, quanta[i*W+:W], $past(expected[i]));

    a_rise :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) && $past(in_credit[i]) |-> $signed(deficit[i]) <= $signed($past(deficit[i])))
    else
      $error(
          "drr: requester %0d deficit rose from %0d to %0d in credit",
          i,
          $signed($past(deficit[i])),
          deficits[i]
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

    a_keep :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) && !$past(round_end) |-> deficit[i] == $past(keep_value[i]))
    else
      $error(
          "drr: requester %0d deficit %0d became %0d in the round, expected %0d",
          i,
          $signed($past(deficit[i])),
          deficits[i],
          $signed($past(keep_value[i]))
      );

    a_refill :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) && $past(round_end) && !$past(lift) |-> deficit[i] == $past(refill_value[i]))
    else
      $error(
          "drr: requester %0d deficit %0d refilled to %0d, expected %0d",
          i,
          $signed($past(deficit[i])),
          deficits[i],
          $signed($past(refill_value[i]))
      );

    a_lift :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) && $past(lift) |-> deficit[i] == $past(lift_value[i]))
    else
      $error(
          "drr: requester %0d deficit %0d lifted to %0d, expected %0d",
          i,
          $signed($past(deficit[i])),
          deficits[i],
          $signed($past(lift_value[i]))
      );
  end

  for (genvar i = 0; i < N; i++) begin : g_limit_value
    a_debt_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) |-> V'(limits[i]) == limit_value[i])
    else $error("drr: requester %0d debt limit %0d, expected %0d", i, limits[i],
                $signed(limit_value[i]));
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

  cp_lift :
  cover property (@(posedge clk) disable iff (!rst_n) lift);

  // no deep requester and no floor without the debt limit
  if (DEBT_LIMIT != 0) begin : g_limit
    cp_deep_turn_skipped :
    cover property (@(posedge clk) disable iff (!rst_n)
        shallow_turn && (|(first_from(req, start) & deep & weighted)));

    cp_debt_floor :
    cover property (@(posedge clk) disable iff (!rst_n)
        round_end && (|floored) && limit_shift != 4);
  end

  cp_idle_lift_capped :
  cover property (@(posedge clk) disable iff (!rst_n) lift && (|idle_capped));

endmodule

bind wbl_drr_arb wbl_drr_arb_chk #(
    .N          (N),
    .DEFICIT_W  (DEFICIT_W),
    .COST_SHIFT (COST_SHIFT),
    .LATE_CHARGE(LATE_CHARGE),
    .DEBT_LIMIT (DEBT_LIMIT)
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
    .limits      (limit_reg),
    .deficits    (deficit_reg),
    .grant       (grant),
    .credit      (credit)
);
