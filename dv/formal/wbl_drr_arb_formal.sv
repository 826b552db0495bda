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

  localparam WIDE_W = DEFICIT_W + 2;
  localparam signed [WIDE_W-1:0] DEFICIT_MIN = -(1 <<< (DEFICIT_W - 1));

  // a grant of three flits and a charge in one cycle
  localparam signed [WIDE_W-1:0] DEBIT_MAX = 32;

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

  // grant
  always @(*) begin
    if (rst_n) begin
      assert ((grant & (grant - 1'b1)) == {N{1'b0}});
      assert ((grant & ~({N{enable}} & req)) == {N{1'b0}});
      assert (!(enable && (|req)) || (|grant));
    end
  end

  // deficit bounds of the next cycle
  reg active_reg = 1'b0;
  reg [N-1:0] debt_grant;

  always @(posedge clk) begin
    active_reg <= rst_n;
  end

  genvar i;

  generate
    for (i = 0; i < N; i = i + 1) begin : g_requester
      wire signed [WIDE_W-1:0] deficit = u_arb.deficit_reg[i];
      wire signed [WIDE_W-1:0] quantum =
          $signed({{(WIDE_W - `WBL_WEIGHT_W) {1'b0}}, u_arb.quantum_reg[i*`WBL_WEIGHT_W+:`WBL_WEIGHT_W]});
      wire signed [WIDE_W-1:0] below = ((deficit < 0) ? deficit : {WIDE_W{1'b0}}) - DEBIT_MAX;
      reg signed [WIDE_W-1:0] ceiling_reg;
      reg signed [WIDE_W-1:0] floor_reg;

      always @(posedge clk) begin
        ceiling_reg <= ((deficit > 0) ? deficit : {WIDE_W{1'b0}}) + quantum;
        floor_reg   <= (below < DEFICIT_MIN) ? DEFICIT_MIN : below;
      end

      always @(*) begin
        if (rst_n && active_reg) begin
          assert ((deficit <= ceiling_reg) && (deficit >= floor_reg));
        end
      end

      // Helpers for the induction: a deficit is at most two quanta, and a late debit at most one
      // cycle's debit. Both hold from the first cycle after reset.
      always @(*) begin
        if (!init_reg) begin
          assert (deficit <= 510);
          assert ((u_arb.debit_reg[i] >= 0) && (u_arb.debit_reg[i] <= DEBIT_MAX));
        end
      end

      assign debt_grant[i] = grant[i] && (deficit + quantum < 0);
    end
  endgenerate

  always @(*) begin
    if (rst_n) begin
      cover (|debt_grant);
    end
  end

endmodule
