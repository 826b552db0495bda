`include "wbl_defs.vh"

module wbl_xbar_req_output #(
    parameter SM      = `WBL_NUM_SM,
    parameter TENANTS = `WBL_NUM_TENANT,
    parameter CREDITS = `WBL_CHANNEL_FLITS
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire [                   SM-1:0] s_request,
    input  wire [           SM*TENANTS-1:0] s_tenant,
    input  wire [                   SM-1:0] s_two,
    input  wire [   SM*`WBL_REQ_FLIT_W-1:0] s_head,
    output wire [                   SM-1:0] m_grant,
    output wire [                   SM-1:0] m_pop,
    output wire                             m_flit_valid,
    output wire [      `WBL_REQ_FLIT_W-1:0] m_flit,
    input  wire                             s_credit_valid,
    input  wire [        `WBL_TENANT_W-1:0] s_credit_tenant,
    input  wire [                      1:0] s_credit_count,
    input  wire [TENANTS*`WBL_WEIGHT_W-1:0] cfg_weight
);

  localparam CREDIT_W = 4;

  reg                        hold_reg;
  reg  [             SM-1:0] hold_input_reg;
  reg  [        TENANTS-1:0] lock_reg;
  reg  [             SM-1:0] candidate_reg  [0:TENANTS-1];
  reg  [             SM-1:0] pointer_reg    [0:TENANTS-1];
  reg  [             SM-1:0] pop_reg;
  reg                        flit_valid_reg;
  reg  [`WBL_REQ_FLIT_W-1:0] flit_reg;
  reg  [`WBL_REQ_FLIT_W-1:0] flit_next;

  wire [             SM-1:0] channel_req    [0:TENANTS-1];
  wire [             SM-1:0] candidate      [0:TENANTS-1];
  wire [             SM-1:0] candidate_next [0:TENANTS-1];
  wire [        TENANTS-1:0] candidate_two;
  wire [        TENANTS-1:0] channel_ok;
  wire [        TENANTS-1:0] starved_store;
  wire [        TENANTS-1:0] channel_busy;
  // the deficit signs are used at the slice input only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        TENANTS-1:0] tenant_credit;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [       CREDIT_W-1:0] credits        [0:TENANTS-1];
  wire [        TENANTS-1:0] tenant_grant;
  reg  [             SM-1:0] selected;
  reg                        selected_two;
  wire                       granted;
  wire [             SM-1:0] pop;

  genvar t, i;

  // per channel: round-robin over its inputs, checked against its credits
  generate
    for (t = 0; t < TENANTS; t = t + 1) begin : g_channel
      wire [SM-1:0] after_candidate;
      wire [SM-1:0] pick_stay;
      wire [SM-1:0] pick_moved;
      wire [1:0] take;
      wire [1:0] give;

      for (i = 0; i < SM; i = i + 1) begin : g_req
        assign channel_req[t][i] = s_request[i] && s_tenant[i*TENANTS+t];
      end

      // The candidate is picked a cycle ahead, from the requests of this cycle, for both
      // outcomes of this cycle's tenant pick. An offer stays until this output grants it, so a
      // candidate not granted still requests. After a grant the candidate may be the granted
      // input again, whose next offer is only known in the next cycle, so its request is checked
      // there.
      assign after_candidate = ~((candidate_reg[t] << 1) - 1'b1);

      wbl_rr_pick #(
          .N(SM)
      ) u_stay (
          .req  (channel_req[t]),
          .mask (pointer_reg[t]),
          .grant(pick_stay)
      );

      wbl_rr_pick #(
          .N(SM)
      ) u_moved (
          .req  (channel_req[t]),
          .mask (after_candidate),
          .grant(pick_moved)
      );

      // a locked store stays the candidate until it is granted
      assign candidate_next[t] = tenant_grant[t] ? pick_moved :
                                 (lock_reg[t] || starved_store[t]) ? candidate_reg[t] : pick_stay;
      assign candidate[t] = candidate_reg[t] & channel_req[t];

      assign channel_busy[t] = |channel_req[t];
      assign candidate_two[t] = |(candidate_reg[t] & s_two);
      assign channel_ok[t] = (|candidate[t]) &&
          (candidate_two[t] ? (credits[t] >= 4'd2) : (credits[t] != 4'd0));
      assign starved_store[t] = (|candidate[t]) && candidate_two[t] && (credits[t] < 4'd2);

      assign take = !tenant_grant[t] ? 2'd0 : candidate_two[t] ? 2'd2 : 2'd1;
      assign give = (s_credit_valid && (s_credit_tenant == t)) ? s_credit_count : 2'd0;

      wbl_credit_counter #(
          .WIDTH (CREDIT_W),
          .INIT  (CREDITS),
          .STEP_W(2)
      ) u_credit (
          .clk  (clk),
          .rst_n(rst_n),
          .take (take),
          .give (give),
          .count(credits[t])
      );
    end
  endgenerate

  // tenant by deficit round-robin, charged per flit
  wbl_drr_arb #(
      .N          (TENANTS),
      .DEFICIT_W  (11),
      .LATE_CHARGE(1),
      .DEBT_LIMIT (0)
  ) u_drr (
      .clk         (clk),
      .rst_n       (rst_n),
      .req         (channel_ok),
      .backlog     (channel_busy),
      .enable      (!hold_reg),
      .advance     (granted),
      .cost        (selected_two ? 2'd2 : 2'd1),
      .charge_valid(1'b0),
      .charge_index({$clog2(TENANTS) {1'b0}}),
      .cfg_weight  (cfg_weight),
      .grant       (tenant_grant),
      .credit      (tenant_credit)
  );

  assign granted = |tenant_grant;

  always @(*) begin : b_step_1
    integer k;

    selected = {SM{1'b0}};
    selected_two = 1'b0;
    for (k = 0; k < TENANTS; k = k + 1) begin
      if (tenant_grant[k]) begin
        selected = selected | candidate_reg[k];
        selected_two = selected_two | candidate_two[k];
      end
    end
  end

  // second flit of a store follows on the next cycle
  assign pop     = hold_reg ? hold_input_reg : selected;
  assign m_grant = selected;
  assign m_pop   = pop_reg;

  // The grant is registered and the flit is selected in the next cycle, while its input pops,
  // which keeps the select lines of the 651-bit multiplexer off the arbitration path.
  always @(*) begin : b_step_2
    integer k;

    flit_next = {`WBL_REQ_FLIT_W{1'b0}};
    for (k = 0; k < SM; k = k + 1) begin
      if (pop_reg[k]) begin
        flit_next = flit_next | s_head[k*`WBL_REQ_FLIT_W+:`WBL_REQ_FLIT_W];
      end
    end
  end

  always @(posedge clk) begin : b_step_3
    integer k;

    if (!rst_n) begin
      hold_reg       <= 1'b0;
      hold_input_reg <= {SM{1'b0}};
      lock_reg       <= {TENANTS{1'b0}};
      pop_reg        <= {SM{1'b0}};
      flit_valid_reg <= 1'b0;
      for (k = 0; k < TENANTS; k = k + 1) begin
        candidate_reg[k] <= {SM{1'b0}};
        pointer_reg[k]   <= {SM{1'b1}};
      end
    end else begin
      hold_reg       <= granted && selected_two;
      hold_input_reg <= selected;
      pop_reg        <= pop;
      flit_valid_reg <= |pop_reg;
      for (k = 0; k < TENANTS; k = k + 1) begin
        candidate_reg[k] <= candidate_next[k];
        if (tenant_grant[k]) begin
          lock_reg[k]    <= 1'b0;
          pointer_reg[k] <= ~((candidate_reg[k] << 1) - 1'b1);
        end else if (starved_store[k]) begin
          lock_reg[k] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin : b_step_4
    if (|pop_reg) begin
      flit_reg <= flit_next;
    end
  end

  assign m_flit_valid = flit_valid_reg;
  assign m_flit = flit_reg;

endmodule
