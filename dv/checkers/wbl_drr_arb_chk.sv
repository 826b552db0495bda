`include "wbl_defs.vh"

module wbl_drr_arb_chk #(
    parameter int N          = `WBL_NUM_TENANT,
    parameter int DEFICIT_W  = 12,
    parameter int COST_SHIFT = 3
) (
    input wire                              clk,
    input wire                              rst_n,
    input wire        [              N-1:0] req,
    input wire        [              N-1:0] backlog,
    input wire                              enable,
    input wire        [N*`WBL_WEIGHT_W-1:0] cfg_weight,
    input wire        [N*`WBL_WEIGHT_W-1:0] quanta,
    input wire        [                2:0] scale,
    input wire signed [      DEFICIT_W-1:0] deficits  [0:N-1],
    input wire        [              N-1:0] grant
);

  localparam int W = `WBL_WEIGHT_W;
  localparam int DEFICIT_MIN = -(1 << (DEFICIT_W - 1));

  // a grant of three flits and a charge in one cycle
  localparam int DEBIT_MAX = (3 << COST_SHIFT) + (1 << COST_SHIFT);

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

  // Values for the next cycle are packed at module level. $past of a signal declared in a
  // generate loop reads the first iteration's signal under Verilator 5.052.
  localparam int V = 16;

  logic [N-1:0][V-1:0] deficit;
  logic [N-1:0][V-1:0] expected;
  logic [N-1:0][V-1:0] ceiling;
  logic [N-1:0][V-1:0] lowest;
  logic [N-1:0]        zero;
  logic [N-1:0]        in_debt;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      int weight;
      int quantum;
      int current;
      int bottom;

      weight = int'(cfg_weight[i*W+:W]);
      quantum = int'(quanta[i*W+:W]);
      current = int'(deficits[i]);
      deficit[i] = V'(current);
      expected[i] = V'(backlog[i] ? weight << common_scale : weight);
      zero[i] = (current == 0);
      in_debt[i] = (current + quantum < 0);

      // a refill rises at most one quantum above the deficit or zero, and only a debit takes more
      // than the deficit above zero
      ceiling[i] = V'(((current > 0) ? current : 0) + (quantum << 4));
      bottom = ((current < 0) ? current : 0) - DEBIT_MAX;
      lowest[i] = V'((bottom < DEFICIT_MIN) ? DEFICIT_MIN : bottom);
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_requester
    a_quantum_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        backlog[i] |-> (int'(cfg_weight[i*W+:W]) << scale) <= 255)
    else $error("drr: requester %0d quantum %0d << %0d above 255", i, cfg_weight[i*W+:W], scale);

    a_quantum :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) |-> V'(quanta[i*W+:W]) == $past(expected[i]))
    else $error("drr: requester %0d quantum %0d, expected %0d", i, quanta[i*W+:W], $past(expected[i]));

    a_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) |-> ($signed(deficit[i]) <= $signed($past(ceiling[i]))) &&
        ($signed(deficit[i]) >= $signed($past(lowest[i]))))
    else
      $error(
          "drr: requester %0d deficit %0d outside %0d to %0d",
          i,
          $signed(deficit[i]),
          $signed($past(lowest[i])),
          $signed($past(ceiling[i]))
      );
  end

  a_deficit_reset :
  assert property (@(posedge clk) !rst_n |=> (&zero))
  else $error("drr: deficits not zero after reset");

  cp_grant_in_debt :
  cover property (@(posedge clk) disable iff (!rst_n) (grant & in_debt) != '0);

endmodule

bind wbl_drr_arb wbl_drr_arb_chk #(
    .N         (N),
    .DEFICIT_W (DEFICIT_W),
    .COST_SHIFT(COST_SHIFT)
) u_wbl_drr_arb_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .req       (req),
    .backlog   (active),
    .enable    (enable),
    .cfg_weight(cfg_weight),
    .quanta    (quantum_reg),
    .scale     (scale),
    .deficits  (deficit_reg),
    .grant     (grant)
);
