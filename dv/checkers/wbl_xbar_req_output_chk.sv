`include "wbl_defs.vh"

module wbl_xbar_req_output_chk #(
    parameter int SM      = `WBL_NUM_SM,
    parameter int TENANTS = `WBL_NUM_TENANT,
    parameter int CREDITS = `WBL_CHANNEL_FLITS
) (
    input wire                             clk,
    input wire                             rst_n,
    input wire [                   SM-1:0] s_request,
    input wire [   SM*`WBL_REQ_FLIT_W-1:0] s_head,
    input wire [                   SM-1:0] m_pop,
    input wire [                   SM-1:0] pop_reg,
    input wire                             hold_reg,
    input wire [                   SM-1:0] hold_input_reg,
    input wire [              TENANTS-1:0] tenant_grant,
    input wire [              TENANTS-1:0] channel_ok,
    input wire [              TENANTS-1:0] channel_busy,
    input wire [              TENANTS-1:0] starved_store,
    input wire [              TENANTS-1:0] lock_reg,
    input wire [                   SM-1:0] candidates     [0:TENANTS-1],
    input wire [                      3:0] credits        [0:TENANTS-1],
    input wire                             m_flit_valid,
    input wire [      `WBL_REQ_FLIT_W-1:0] m_flit,
    input wire                             s_credit_valid,
    input wire [        `WBL_TENANT_W-1:0] s_credit_tenant,
    input wire [                      1:0] s_credit_count,
    input wire [TENANTS*`WBL_WEIGHT_W-1:0] weights
);

  localparam int W = `WBL_REQ_FLIT_W;

  a_pop_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(m_pop))
  else $error("xbar_req output: more than one input popped");

  a_tenant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(tenant_grant))
  else $error("xbar_req output: more than one tenant granted");

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) hold_reg |-> (m_pop == hold_input_reg) && (tenant_grant == '0))
  else $error("xbar_req output: second flit of a store not taken from its input");

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) !hold_reg |-> ((m_pop & ~s_request) == '0))
  else $error("xbar_req output: input granted without a request");

  // credits
  cp_channel_no_credit :
  cover property (@(posedge clk) disable iff (!rst_n) (channel_busy & ~channel_ok & ~starved_store) != '0);
  cp_store_one_credit_locked :
  cover property (@(posedge clk) disable iff (!rst_n) (starved_store & lock_reg) != '0);

  // tenant of the flit being popped
  logic [W-1:0] popped;

  always_comb begin
    popped = '0;
    for (int i = 0; i < SM; i++) begin
      if (pop_reg[i]) popped |= s_head[i*W+:W];
    end
  end

  for (genvar t = 0; t < TENANTS; t++) begin : g_tenant
    wire [SM-1:0] candidate = candidates[t];
    logic [SM-1:0] candidate_before;

    always @(posedge clk) begin
      candidate_before <= candidate;
    end

    // while a starved store holds its channel, nobody else of that channel is granted
    a_lock :
    assert property (@(posedge clk) disable iff (!rst_n) lock_reg[t] |-> (candidate == candidate_before))
    else $error("xbar_req output: tenant %0d lock bypassed", t);

    // the registered candidate of a channel that is not granted still requests in the next cycle
    a_candidate_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        ((candidate & s_request) != '0) && !tenant_grant[t] |=> ((candidate & s_request) != '0))
    else $error("xbar_req output: tenant %0d candidate withdrew its request", t);

    // flits the slice holds for this channel, from the flits sent and the credits returned
    int held;
    int flying;

    always @(posedge clk) begin
      if (!rst_n) begin
        held <= 0;
      end else begin
        held <= held + int'(m_flit_valid && (m_flit[`WBL_RQ_TENANT_MSB:`WBL_RQ_TENANT_LSB] == t)) -
            ((s_credit_valid && (s_credit_tenant == t)) ? int'(s_credit_count) : 0);
      end
    end

    assign flying = int'(m_flit_valid && (m_flit[`WBL_RQ_TENANT_MSB:`WBL_RQ_TENANT_LSB] == t)) +
        (((|pop_reg) && (popped[`WBL_RQ_TENANT_MSB:`WBL_RQ_TENANT_LSB] == t)) ? (hold_reg ? 2 : 1) : 0);

    a_credits :
    assert property (@(posedge clk) disable iff (!rst_n) int'(credits[t]) + flying + held == CREDITS)
    else
      $error(
          "xbar_req output: tenant %0d has %0d credits, %0d flits in flight, %0d at the slice",
          t,
          credits[t],
          flying,
          held
      );

    // Pick bound of an eligible tenant, an observed one. Its formula took a deficit of at least
    // -23, one refill adding the weight and at most 2 * weight / 8 + 3 cycles per other tenant
    // and round. The arbiter keeps every debt here and a lift adds sixteen quanta, so none of
    // that holds.
    int weight;
    int refills;
    int round;
    int bound;
    int waited;

    always_comb begin
      weight  = int'(weights[t*`WBL_WEIGHT_W+:`WBL_WEIGHT_W]);
      refills = (weight == 0) ? 0 : (24 + weight - 1) / weight;
      round   = 1;
      for (int u = 0; u < TENANTS; u++) begin
        if (u != t) round += 2 * int'(weights[u*`WBL_WEIGHT_W+:`WBL_WEIGHT_W]) / 8 + 3;
      end
      bound = (refills + 1) * round + 2 * TENANTS;
    end

    always @(posedge clk) begin
      if (!rst_n || !channel_ok[t] || tenant_grant[t]) begin
        waited <= 0;
      end else begin
        waited <= waited + 1;
      end
    end

    a_pick_bound :
    assert property (@(posedge clk) disable iff (!rst_n) (weight == 0) || (waited < bound))
    else $error("xbar_req output: tenant %0d eligible for %0d cycles without a pick", t, waited);
  end

endmodule

bind wbl_xbar_req_output wbl_xbar_req_output_chk #(
    .SM     (SM),
    .TENANTS(TENANTS),
    .CREDITS(CREDITS)
) u_wbl_xbar_req_output_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_request      (s_request),
    .s_head         (s_head),
    .m_pop          (pop),
    .pop_reg        (pop_reg),
    .hold_reg       (hold_reg),
    .hold_input_reg (hold_input_reg),
    .tenant_grant   (tenant_grant),
    .channel_ok     (channel_ok),
    .channel_busy   (channel_busy),
    .starved_store  (starved_store),
    .lock_reg       (lock_reg),
    .candidates     (candidate_reg),
    .credits        (credits),
    .m_flit_valid   (m_flit_valid),
    .m_flit         (m_flit),
    .s_credit_valid (s_credit_valid),
    .s_credit_tenant(s_credit_tenant),
    .s_credit_count (s_credit_count),
    .weights        (u_drr.cfg_weight)
);
