`include "wbl_defs.vh"

// Every input of the arbiter is free in every cycle, weights and reset included, except that
// reset is asserted in the first cycle.
module wbl_drr_arb_formal #(
    parameter N           = 3,
    parameter DEFICIT_W   = 12,
    parameter LATE_CHARGE = 0,
    parameter DEBT_LIMIT  = 1
) (
    input wire                       clk,
    input wire                       reset,
    input wire [              N-1:0] req,
    input wire [              N-1:0] backlog,
    input wire                       enable,
    input wire                       advance,
    input wire [                1:0] cost,
    input wire                       charge_valid,
    input wire [      $clog2(N)-1:0] charge_index,
    input wire [N*`WBL_WEIGHT_W-1:0] cfg_weight
);

  localparam W = `WBL_WEIGHT_W;
  localparam X = DEFICIT_W + 6;
  localparam signed [X-1:0] DEFICIT_MIN = -(1 <<< (DEFICIT_W - 1));
  localparam signed [X-1:0] DEFICIT_MAX = (1 <<< (DEFICIT_W - 1)) - 1;
  localparam STALL_CYCLES = 15;
  localparam ROUNDS = 16;

  // a grant of three flits
  localparam signed [X-1:0] COST_MAX = 24;

  wire [N-1:0] grant;
  wire [N-1:0] credit;
  reg          init_reg = 1'b1;
  wire         rst_n;

  assign rst_n = !init_reg && !reset;

  always @(posedge clk) begin
    init_reg <= 1'b0;
  end

  wbl_drr_arb #(
      .N          (N),
      .DEFICIT_W  (DEFICIT_W),
      .LATE_CHARGE(LATE_CHARGE),
      .DEBT_LIMIT (DEBT_LIMIT)
  ) u_arb (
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
      .grant       (grant),
      .credit      (credit)
  );

  // first member of set from requester from on, wrapping
  function [N-1:0] first_from;
    input [N-1:0] set;
    input [3:0] from;
    integer k;
    integer j;
    begin
      first_from = {N{1'b0}};
      for (k = N - 1; k >= 0; k = k - 1) begin
        j = (from + k) % N;
        if (set[j]) begin
          first_from = {{(N - 1) {1'b0}}, 1'b1} << j;
        end
      end
    end
  endfunction

  // harness stall counts, from the requests alone
  wire [N-1:0] positive;
  wire [N-1:0] credit_after;
  wire [N-1:0] deep;
  wire [N-1:0] stalled;
  wire [N-1:0] active;
  wire [N-1:0] holding;
  wire         round_end;
  wire         lift;

  assign active = backlog & ~stalled;
  assign holding = active & positive;
  assign round_end = enable && !(|(req & positive)) && !(|holding);
  assign lift = round_end && (|req) && !(|(req & credit_after));

  // common scale of the active weights, and the debt limit as a shift of the quantum
  reg [W-1:0] largest;
  reg [  2:0] common_scale;
  reg [  2:0] top_bit;
  reg [  2:0] shift_reg;

  always @(*) begin : b_scale
    integer k;

    largest = {W{1'b0}};
    for (k = 0; k < N; k = k + 1) begin
      if (active[k] && (cfg_weight[k*W+:W] > largest)) begin
        largest = cfg_weight[k*W+:W];
      end
    end
    common_scale = 3'd0;
    for (k = 0; k < 4; k = k + 1) begin
      if ((largest != 0) && (({4'd0, largest} << common_scale) < 16)) begin
        common_scale = common_scale + 1'b1;
      end
    end
    top_bit = 3'd4;
    for (k = 5; k < 8; k = k + 1) begin
      if ((({4'd0, largest} << common_scale) >> k) != 0) begin
        top_bit = k;
      end
    end
  end

  reg [N-1:0] active_prev;

  always @(posedge clk) begin
    shift_reg <= rst_n ? 4'd11 - top_bit : 3'd7;
    active_prev <= rst_n ? active : {N{1'b0}};
  end

  // grant class and round-robin start
  reg [N-1:0] chosen;
  reg         shallow_turn;
  reg [  3:0] start_reg;
  reg         round_end_reg;
  reg         lift_reg;
  reg         active_reg = 1'b0;

  always @(*) begin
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
  end

  always @(posedge clk) begin : b_start
    integer k;

    if (!rst_n) begin
      start_reg <= 4'd0;
    end else if (advance && (|grant)) begin
      for (k = 0; k < N; k = k + 1) begin
        if (grant[k]) begin
          start_reg <= (k + 1) % N;
        end
      end
    end
    active_reg    <= rst_n;
    round_end_reg <= round_end;
    lift_reg      <= lift;
  end

  // grant
  always @(*) begin
    if (rst_n) begin
      assert ((grant & (grant - 1'b1)) == {N{1'b0}});
      assert ((grant & ~({N{enable}} & req)) == {N{1'b0}});
      assert (!(enable && (|req)) || (|grant));
      assert (!(enable && (|(req & positive))) || (|(grant & positive)));
      assert (!(round_end && (|(req & credit_after))) || (|(grant & credit_after)));
      assert (!shallow_turn || (|(grant & ~deep)));
      assert (grant == (enable ? first_from(chosen, start_reg) : {N{1'b0}}));
      assert (credit == positive);
    end
  end

  // Helpers for the induction: the round-robin start and the pointer of the arbiter agree,
  // and so do the stall counts and late debits.
  always @(*) begin
    if (!init_reg) begin
      assert (start_reg < N);
      assert ((u_arb.pointer_reg == ({N{1'b1}} << start_reg))
          || ((start_reg == 0) && (u_arb.pointer_reg == {N{1'b0}})));
    end
  end

  wire [N-1:0] debt_grant;
  wire [N-1:0] weighted;
  wire [N-1:0] floor_hit;
  wire [N-1:0] idle_lift;

  genvar i;

  generate
    for (i = 0; i < N; i = i + 1) begin : g_requester
      wire signed [X-1:0] deficit = u_arb.deficit_reg[i];
      wire        [W-1:0] weight = cfg_weight[i*W+:W];
      wire signed [X-1:0] quantum = $signed({{(X - W) {1'b0}}, u_arb.quantum_reg[i*W+:W]});
      wire signed [X+7:0] shifted = $signed({8'd0, quantum}) <<< shift_reg;
      wire signed [X-1:0] limit =
          (DEBT_LIMIT == 0) ? 0 : (shifted > DEFICIT_MAX) ? DEFICIT_MAX : shifted[X-1:0];
      wire signed [X-1:0] debt_floor = -limit;
      wire signed [X-1:0] grant_debit =
          (advance && grant[i]) ? $signed({{(X - 5) {1'b0}}, cost, 3'd0}) : 0;
      wire signed [X-1:0] charge_debit = (charge_valid && (charge_index == i)) ? 8 : 0;
      reg         [  3:0] stall_count_reg;
      reg         [  4:0] grant_debit_prev_reg;
      wire signed [X-1:0] base = deficit -
          ((LATE_CHARGE != 0) ? $signed({{(X - 5) {1'b0}}, grant_debit_prev_reg}) : 0);
      wire signed [X-1:0] after = charge_debit + ((LATE_CHARGE != 0) ? 0 : grant_debit);
      wire                floored = (DEBT_LIMIT != 0) && (base < debt_floor);
      wire signed [X-1:0] owed = floored ? debt_floor : base;
      wire signed [X-1:0] capped = (base > quantum) ? quantum : base;
      wire signed [X-1:0] refilled = ((base > 0) ? capped : owed + quantum) - after;
      wire signed [X-1:0] lift_sum = owed + quantum * ROUNDS;
      wire                idle_capped = !active_prev[i] && (lift_sum > quantum);
      wire signed [X-1:0] lift_cap = active_prev[i] ? DEFICIT_MAX : quantum;
      wire signed [X-1:0] lifted =
          ((base > 0) ? capped : (lift_sum > lift_cap) ? lift_cap : lift_sum) - after;
      wire signed [X-1:0] kept = base - after;
      reg signed  [X-1:0] deficit_prev_reg;
      reg                 in_credit_reg;
      reg signed  [X-1:0] keep_reg;
      reg signed  [X-1:0] refill_reg;
      reg signed  [X-1:0] lift_value_reg;
      reg         [W+3:0] expected_reg;

      assign positive[i] = (deficit > 0);
      assign credit_after[i] = (deficit + quantum > 0);
      assign deep[i] = (DEBT_LIMIT != 0) && (deficit - COST_MAX < debt_floor);
      assign stalled[i] = (stall_count_reg == STALL_CYCLES);

      always @(posedge clk) begin
        if (!rst_n || !backlog[i] || req[i]) begin
          stall_count_reg <= 4'd0;
        end else if (!stalled[i]) begin
          stall_count_reg <= stall_count_reg + 1'b1;
        end
        grant_debit_prev_reg <= rst_n ? grant_debit[4:0] : 5'd0;
        deficit_prev_reg     <= deficit;
        in_credit_reg        <= (base > 0);
        keep_reg             <= (kept < DEFICIT_MIN) ? DEFICIT_MIN : kept;
        refill_reg           <= (refilled < DEFICIT_MIN) ? DEFICIT_MIN : refilled;
        lift_value_reg       <= (lifted < DEFICIT_MIN) ? DEFICIT_MIN : lifted;
        expected_reg         <= active[i] ? ({4'd0, weight} << common_scale) : {4'd0, weight};
      end

      // deficit and quantum of the next cycle
      always @(*) begin
        if (rst_n) begin
          assert (!active[i] || (({4'd0, weight} << u_arb.scale) <= 255));
        end
        if (rst_n && active_reg) begin
          assert ({4'd0, u_arb.quantum_reg[i*W+:W]} == expected_reg);
          assert (u_arb.limit_reg[i] == limit);
          assert (!in_credit_reg || (deficit <= deficit_prev_reg));
          assert (!(deficit > deficit_prev_reg) || round_end_reg);
          assert (round_end_reg || (deficit == keep_reg));
          assert (!round_end_reg || lift_reg || (deficit == refill_reg));
          assert (!lift_reg || (deficit == lift_value_reg));
        end
      end

      always @(*) begin
        if (!init_reg) begin
          assert (stall_count_reg == u_arb.stall_reg[i]);
          assert (u_arb.debit_reg[i] ==
              ((LATE_CHARGE != 0) ? $signed({{(DEFICIT_W - 3) {1'b0}}, grant_debit_prev_reg}) : 0));
        end
      end

      assign debt_grant[i] = grant[i] && (deficit + quantum < 0);
      assign weighted[i] = (quantum != 0);
      assign floor_hit[i] = floored && weighted[i];
      assign idle_lift[i] = (base <= 0) && idle_capped;
    end
  endgenerate

  always @(*) begin
    if (rst_n) begin
      cover (|debt_grant);
      cover ((|(grant & ~positive)) && (|holding));
      cover (round_end && (|(backlog & positive & stalled)));
      cover (lift);
      cover (shallow_turn && (|(first_from(req, start_reg) & deep & weighted)));
      cover (round_end && (|floor_hit) && (shift_reg != 3'd4));
      cover (lift && (|idle_lift));
    end
  end

endmodule
