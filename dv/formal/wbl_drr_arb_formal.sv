`include "wbl_defs.vh"

// Every input of the arbiter is free in every cycle, weights and reset included, except that
// reset is asserted in the first cycle.
module wbl_drr_arb_formal #(
    parameter N           = 3,
    parameter DEFICIT_W   = 12,
    parameter LATE_CHARGE = 0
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
  localparam WIDE_W = DEFICIT_W + 2;
  localparam signed [WIDE_W-1:0] DEFICIT_MIN = -(1 <<< (DEFICIT_W - 1));
  localparam STALL_CYCLES = 15;

  // a grant of three flits and a charge in one cycle
  localparam DEBIT_MAX = 32;

  wire [N-1:0] grant;
  reg          init_reg = 1'b1;
  wire         rst_n;

  assign rst_n = !init_reg && !reset;

  always @(posedge clk) begin
    init_reg <= 1'b0;
  end

  wbl_drr_arb #(
      .N          (N),
      .DEFICIT_W  (DEFICIT_W),
      .LATE_CHARGE(LATE_CHARGE)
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
      .grant       (grant)
  );

  // common scale of the backlogged weights
  reg [W-1:0] largest;
  reg [  2:0] common_scale;

  always @(*) begin : b_scale
    integer k;

    largest = {W{1'b0}};
    for (k = 0; k < N; k = k + 1) begin
      if (backlog[k] && (cfg_weight[k*W+:W] > largest)) begin
        largest = cfg_weight[k*W+:W];
      end
    end
    common_scale = 3'd0;
    for (k = 0; k < 4; k = k + 1) begin
      if ((largest != 0) && (({4'd0, largest} << common_scale) < 16)) begin
        common_scale = common_scale + 1'b1;
      end
    end
  end

  // round state, from the harness's own stall counts
  wire [N-1:0] positive;
  wire [N-1:0] credit_after;
  wire [N-1:0] stalled;
  wire [N-1:0] holding;
  wire         round_end;
  reg          round_end_reg;
  reg          active_reg = 1'b0;

  assign holding = backlog & positive & ~stalled;
  assign round_end = enable && !(|(req & positive)) && !(|holding);

  always @(posedge clk) begin
    active_reg    <= rst_n;
    round_end_reg <= round_end;
  end

  // grant
  always @(*) begin
    if (rst_n) begin
      assert ((grant & (grant - 1'b1)) == {N{1'b0}});
      assert ((grant & ~({N{enable}} & req)) == {N{1'b0}});
      assert (!(enable && (|req)) || (|grant));
      assert (!(enable && (|(req & positive))) || (|(grant & positive)));
      assert (!(round_end && (|(req & credit_after))) || (|(grant & credit_after)));
    end
  end

  wire [N-1:0] debt_grant;

  genvar i;

  generate
    for (i = 0; i < N; i = i + 1) begin : g_requester
      wire signed [WIDE_W-1:0] deficit = u_arb.deficit_reg[i];
      wire        [     W-1:0] weight = cfg_weight[i*W+:W];
      wire signed [WIDE_W-1:0] quantum =
          $signed({{(WIDE_W - W) {1'b0}}, u_arb.quantum_reg[i*W+:W]});
      reg         [       3:0] stall_count_reg;
      reg         [       5:0] debit;
      reg         [       5:0] debit_prev_reg;
      wire signed [WIDE_W-1:0] applied =
          $signed({{(WIDE_W - 6) {1'b0}}, (LATE_CHARGE != 0) ? debit_prev_reg : debit});
      wire signed [WIDE_W-1:0] below = ((deficit < 0) ? deficit : {WIDE_W{1'b0}}) - applied;
      wire signed [WIDE_W-1:0] refilled =
          ((deficit > 0) ? ((deficit > quantum) ? quantum : deficit) : deficit + quantum) - applied;
      reg signed  [WIDE_W-1:0] deficit_prev_reg;
      reg signed  [WIDE_W-1:0] ceiling_reg;
      reg signed  [WIDE_W-1:0] floor_reg;
      reg signed  [WIDE_W-1:0] refill_reg;
      reg                      debt_waiting_reg;
      reg         [   W+3:0] expected_reg;

      assign positive[i] = (deficit > 0);
      assign credit_after[i] = (deficit + quantum > 0);
      assign stalled[i] = (stall_count_reg == STALL_CYCLES);

      always @(*) begin
        debit = 6'd0;
        if (advance && grant[i]) begin
          debit = debit + {1'b0, cost, 3'd0};
        end
        if (charge_valid && (charge_index == i)) begin
          debit = debit + 6'd8;
        end
      end

      always @(posedge clk) begin
        if (!rst_n || !backlog[i] || req[i]) begin
          stall_count_reg <= 4'd0;
        end else if (!stalled[i]) begin
          stall_count_reg <= stall_count_reg + 1'b1;
        end
        debit_prev_reg   <= rst_n ? debit : 6'd0;
        deficit_prev_reg <= deficit;
        ceiling_reg      <= (deficit > 0) ? deficit : deficit + quantum;
        floor_reg        <= (below < DEFICIT_MIN) ? DEFICIT_MIN : below;
        refill_reg       <= (refilled < DEFICIT_MIN) ? DEFICIT_MIN : refilled;
        debt_waiting_reg <= backlog[i] && (deficit <= 0);
        expected_reg     <= backlog[i] ? ({4'd0, weight} << common_scale) : {4'd0, weight};
      end

      // deficit and quantum of the next cycle
      always @(*) begin
        if (rst_n) begin
          assert (!backlog[i] || (({4'd0, weight} << u_arb.scale) <= 255));
        end
        if (rst_n && active_reg) begin
          assert ({4'd0, u_arb.quantum_reg[i*W+:W]} == expected_reg);
          assert (deficit <= ceiling_reg);
          assert (deficit >= floor_reg);
          assert (!(deficit > deficit_prev_reg) || round_end_reg);
          assert (!(debt_waiting_reg && (deficit > 0)) || (deficit == refill_reg));
          assert (!round_end_reg || (deficit == refill_reg));
        end
      end

      // Helpers for the induction: a deficit is at most the largest quantum, and the stall
      // count and late debit of the harness are those of the arbiter. All hold from the first
      // cycle after reset.
      always @(*) begin
        if (!init_reg) begin
          assert (deficit <= 255);
          assert (debit_prev_reg <= DEBIT_MAX);
          assert (stall_count_reg == u_arb.stall_reg[i]);
          assert (u_arb.debit_reg[i] == ((LATE_CHARGE != 0) ? $signed({1'b0, debit_prev_reg}) : 0));
        end
      end

      assign debt_grant[i] = grant[i] && (deficit + quantum < 0);
    end
  endgenerate

  always @(*) begin
    if (rst_n) begin
      cover (|debt_grant);
      cover ((|(grant & ~positive)) && (|holding));
      cover (round_end && (|(backlog & positive & stalled)));
    end
  end

endmodule
