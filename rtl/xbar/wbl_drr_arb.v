`include "wbl_defs.vh"

module wbl_drr_arb #(
    parameter N           = `WBL_NUM_TENANT,
    parameter ROUND_W     = 12,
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

  localparam WEIGHT_W = `WBL_WEIGHT_W;
  localparam REST_W = WEIGHT_W + 1;
  localparam WHOLE_W = 5;
  localparam SMALL_W = 5;
  localparam [ROUND_W-1:0] OWED_MAX = (1 << (ROUND_W - 2)) - 2;
  localparam [ROUND_W-1:0] OWED_FULL = OWED_MAX - 32;

  // A deficit is kept as whole rounds owed plus a rest below one weight, so that the number of
  // refills a requester needs is known without a division. A tenant owes due_reg - round_reg
  // rounds and its deficit is -(owed * weight + rest) in eighths of a flit. It is positive when
  // it owes a negative number of rounds.
  reg        [      ROUND_W-1:0] round_reg;
  reg        [      ROUND_W-1:0] due_reg        [0:N-1];
  reg        [       REST_W-1:0] rest_reg       [0:N-1];
  reg        [      ROUND_W-1:0] due_next       [0:N-1];
  reg        [       REST_W-1:0] rest_next      [0:N-1];
  reg        [      ROUND_W-1:0] round_next;

  // weights, then the debit of one to three picks in whole rounds and rest
  reg        [   N*WEIGHT_W-1:0] weight_reg;
  reg        [     WEIGHT_W-1:0] quantum_reg    [0:N-1];
  reg        [      WHOLE_W-1:0] whole_reg      [0:N-1][1:3];
  reg        [       REST_W-1:0] part_reg       [0:N-1][1:3];
  reg        [      WHOLE_W-1:0] whole_next     [0:N-1][1:3];
  reg        [       REST_W-1:0] part_next      [0:N-1][1:3];

  // limits of the last refill, applied in the cycle after it
  reg                              limiting_reg;
  reg signed [      ROUND_W-1:0] limit_owed_reg [0:N-1];
  reg        [       REST_W-1:0] limit_rest_reg [0:N-1];
  reg signed [      ROUND_W-1:0] limit_owed_next[0:N-1];
  reg        [       REST_W-1:0] limit_rest_next[0:N-1];
  reg        [                1:0] debit_reg      [0:N-1];

  reg        [              N-1:0] live;
  reg        [              N-1:0] positive;
  reg signed [      ROUND_W-1:0] owed           [0:N-1];
  reg        [              N-1:0] ahead          [0:N-1];
  reg        [              N-1:0] beaten         [0:N-1];
  reg        [      ROUND_W-1:0] least_due;
  reg        [                1:0] debit          [0:N-1];
  reg        [                1:0] taken          [0:N-1];
  // read by the ingress checker
  /* verilator lint_off UNUSEDSIGNAL */
  reg        [              N-1:0] in_debt;
  /* verilator lint_on UNUSEDSIGNAL */

  reg        [              N-1:0] pointer_reg;
  wire       [              N-1:0] live_req;
  reg        [              N-1:0] rr_grant;
  wire                             any_positive;
  wire                             refill;

  // The weights are copied into flops, and the debit tables are formed from the copy a cycle
  // later, so a new weight takes effect two cycles after it is written.
  always @(*) begin : b_table
    integer i;
    integer n;
    reg [WEIGHT_W-1:0] weight;
    reg [WEIGHT_W-1:0] amount;
    // a charge is at most 24, so its whole rounds fit the table
    /* verilator lint_off UNUSEDSIGNAL */
    reg [WEIGHT_W-1:0] whole;
    /* verilator lint_on UNUSEDSIGNAL */

    weight = {WEIGHT_W{1'b0}};
    amount = {WEIGHT_W{1'b0}};
    whole  = {WEIGHT_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      weight = weight_reg[i*WEIGHT_W+:WEIGHT_W];
      for (n = 1; n < 4; n = n + 1) begin
        amount = n[WEIGHT_W-1:0] << COST_SHIFT;
        whole_next[i][n] = {WHOLE_W{1'b0}};
        part_next[i][n]  = {REST_W{1'b0}};
        if (weight > amount) begin
          part_next[i][n] = {1'b0, amount};
        end else if (weight != {WEIGHT_W{1'b0}}) begin
          // a weight that divides a charge is below 25, so a narrow divider suffices
          whole = {{(WEIGHT_W - SMALL_W) {1'b0}}, amount[SMALL_W-1:0] / weight[SMALL_W-1:0]};
          whole_next[i][n] = whole[WHOLE_W-1:0];
          part_next[i][n]  = {{(REST_W - SMALL_W) {1'b0}}, amount[SMALL_W-1:0] % weight[SMALL_W-1:0]};
        end
      end
    end
  end

  always @(posedge clk) begin : b_weight
    integer i;
    integer n;

    weight_reg <= cfg_weight;
    for (i = 0; i < N; i = i + 1) begin
      quantum_reg[i] <= weight_reg[i*WEIGHT_W+:WEIGHT_W];
      for (n = 1; n < 4; n = n + 1) begin
        whole_reg[i][n] <= whole_next[i][n];
        part_reg[i][n]  <= part_next[i][n];
      end
    end
  end

  // rounds owed now, and which requester needs fewer refills than which
  always @(*) begin : b_owed
    integer i;
    integer j;
    reg [ROUND_W-1:0] gap;

    for (i = 0; i < N; i = i + 1) begin
      live[i] = (quantum_reg[i] != {WEIGHT_W{1'b0}});
      owed[i] = $signed(due_reg[i] - round_reg);
      positive[i] = owed[i][ROUND_W-1];
      in_debt[i] = !positive[i] && ((owed[i] != 0) || (rest_reg[i] != {REST_W{1'b0}}));
      ahead[i][i] = 1'b0;
    end
    for (i = 0; i < N; i = i + 1) begin
      for (j = i + 1; j < N; j = j + 1) begin
        gap = due_reg[i] - due_reg[j];
        ahead[i][j] = gap[ROUND_W-1];
        ahead[j][i] = !gap[ROUND_W-1] && (gap != {ROUND_W{1'b0}});
      end
    end
  end

  // A new round starts when no requester has quantum left. It refills every tenant by as many
  // weights as the nearest requester needs to turn positive, so a waiting request is granted in
  // every cycle whatever the weights. The requesters with quantum left come first in
  // round-robin order, then the others by the round at which they turn positive, with ties in
  // round-robin order. The order is formed from registers and the late requests only mask it.
  always @(*) begin : b_order
    integer i;
    integer j;
    reg     first;

    for (i = 0; i < N; i = i + 1) begin
      for (j = 0; j < N; j = j + 1) begin
        first = (pointer_reg[i] && !pointer_reg[j]) || ((pointer_reg[i] == pointer_reg[j]) && (i < j));
        if (i == j) begin
          beaten[j][i] = 1'b0;
        end else if (positive[i]) begin
          beaten[j][i] = !positive[j] || first;
        end else begin
          beaten[j][i] = !positive[j] && (ahead[i][j] || (!ahead[j][i] && first));
        end
      end
    end
  end

  assign live_req = req & live;
  assign any_positive = |(live_req & positive);
  assign refill = enable && !any_positive;

  always @(*) begin : b_pick
    integer i;

    least_due = {ROUND_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      rr_grant[i] = enable && live_req[i] && !(|(live_req & beaten[i]));
      if (rr_grant[i]) begin
        least_due = least_due | due_reg[i];
      end
    end
  end

  assign grant = rr_grant;

  // with no request waiting a refill adds a single weight
  always @(*) begin
    if (!refill) begin
      round_next = round_reg;
    end else if (|live_req) begin
      round_next = least_due + 1'b1;
    end else begin
      round_next = round_reg + 1'b1;
    end
  end

  // pointer moves past the granted requester
  always @(posedge clk) begin
    if (!rst_n) begin
      pointer_reg <= {N{1'b1}};
    end else if (advance && (|rr_grant)) begin
      pointer_reg <= ~((rr_grant << 1) - 1'b1);
    end
  end

  // picks charged to each tenant in this cycle
  always @(*) begin : b_debit
    integer i;

    for (i = 0; i < N; i = i + 1) begin
      debit[i] = 2'd0;
      if (advance && rr_grant[i]) begin
        debit[i] = debit[i] + cost;
      end
      if (charge_valid && (charge_index == i[$clog2(N)-1:0])) begin
        debit[i] = debit[i] + 2'd1;
      end
      taken[i] = (LATE_CHARGE != 0) ? debit_reg[i] : debit[i];
    end
  end

  // The limit of a refill is applied in the next cycle, less the charge of the refill cycle,
  // which is registered with it. Every charge outcome is formed from registers, and the late
  // grant only selects one. A tenant close to the most rounds owed is charged no further.
  always @(*) begin : b_charge
    integer i;
    integer n;
    reg signed [ROUND_W-1:0] limit_owed [0:3];
    reg        [ REST_W-1:0] limit_rest [0:3];
    reg        [ROUND_W-1:0] limit_due;
    reg                      over;
    reg                      full;
    reg        [ REST_W-1:0] sum;
    reg                      carry;
    reg        [ROUND_W-1:0] due_keep;
    reg        [ REST_W-1:0] rest_keep;
    reg        [ROUND_W-1:0] due_limit;
    reg        [ REST_W-1:0] rest_limit;
    reg        [ROUND_W-1:0] due_out    [0:3];
    reg        [ REST_W-1:0] rest_out   [0:3];

    for (i = 0; i < N; i = i + 1) begin
      // limit of a refill in this cycle
      limit_owed[0] = backlog[i] ? -2 : -1;
      limit_rest[0] = {REST_W{1'b0}};
      for (n = 1; n < 4; n = n + 1) begin
        limit_owed[n] = limit_owed[0] + $signed({{(ROUND_W - WHOLE_W) {1'b0}}, whole_reg[i][n]});
        limit_rest[n] = part_reg[i][n];
      end
      limit_owed_next[i] = limit_owed[taken[i]];
      limit_rest_next[i] = limit_rest[taken[i]];

      // limit of the last refill
      over = limiting_reg && ((owed[i] < limit_owed_reg[i]) ||
          ((owed[i] == limit_owed_reg[i]) && (rest_reg[i] < limit_rest_reg[i])));
      full = (owed[i] > $signed(OWED_FULL));
      limit_due = round_reg + limit_owed_reg[i];

      due_out[0]  = over ? limit_due : due_reg[i];
      rest_out[0] = over ? limit_rest_reg[i] : rest_reg[i];
      for (n = 1; n < 4; n = n + 1) begin
        sum = rest_reg[i] + part_reg[i][n];
        carry = (sum >= {1'b0, quantum_reg[i]});
        rest_keep = carry ? sum - {1'b0, quantum_reg[i]} : sum;
        due_keep = due_reg[i] + {{(ROUND_W - WHOLE_W) {1'b0}}, whole_reg[i][n]} + carry;
        if (full) begin
          rest_keep = rest_reg[i];
          due_keep  = due_reg[i];
        end

        sum = limit_rest_reg[i] + part_reg[i][n];
        carry = (sum >= {1'b0, quantum_reg[i]});
        rest_limit = carry ? sum - {1'b0, quantum_reg[i]} : sum;
        due_limit = limit_due + {{(ROUND_W - WHOLE_W) {1'b0}}, whole_reg[i][n]} + carry;

        due_out[n]  = over ? due_limit : due_keep;
        rest_out[n] = over ? rest_limit : rest_keep;
      end

      if (!live[i]) begin
        due_next[i]  = round_reg;
        rest_next[i] = {REST_W{1'b0}};
      end else begin
        due_next[i]  = due_out[taken[i]];
        rest_next[i] = rest_out[taken[i]];
      end

      // a new weight keeps the whole rounds owed and drops the rest
      if (weight_reg[i*WEIGHT_W+:WEIGHT_W] != quantum_reg[i]) begin
        rest_next[i] = {REST_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin : b_deficit
    integer i;

    if (!rst_n) begin
      round_reg    <= {ROUND_W{1'b0}};
      limiting_reg <= 1'b0;
      for (i = 0; i < N; i = i + 1) begin
        due_reg[i]        <= {ROUND_W{1'b0}};
        rest_reg[i]       <= {REST_W{1'b0}};
        limit_owed_reg[i] <= {ROUND_W{1'b0}};
        limit_rest_reg[i] <= {REST_W{1'b0}};
        debit_reg[i]      <= 2'd0;
      end
    end else begin
      round_reg    <= round_next;
      limiting_reg <= refill;
      for (i = 0; i < N; i = i + 1) begin
        due_reg[i]        <= due_next[i];
        rest_reg[i]       <= rest_next[i];
        limit_owed_reg[i] <= limit_owed_next[i];
        limit_rest_reg[i] <= limit_rest_next[i];
        debit_reg[i]      <= (LATE_CHARGE != 0) ? debit[i] : 2'd0;
      end
    end
  end

endmodule
