`include "wbl_defs.vh"

// Request crossbar at two inputs, two slices and two tenants. The slices are modelled by their
// credit returns, which never give back more than a channel has received. Reset is asserted in
// the first cycle only. CHECK selects the properties: 0 credits, 1 flits, 2 pick bound.
module wbl_xbar_req_formal #(
    parameter CHECK   = 0,
    parameter SM      = 2,
    parameter SLICES  = 2,
    parameter TENANTS = 2,
    parameter CREDITS = 3,
    parameter WEIGHT  = 16,
    parameter BOUND   = 16
) (
    input wire                            clk,
    input wire [                  SM-1:0] s_flit_valid,
    input wire [                SM*3-1:0] s_line,
    input wire [    SM*`WBL_TENANT_W-1:0] s_tenant,
    input wire [                  SM-1:0] s_two,
    input wire [                  SM-1:0] s_half,
    input wire [                  SM-1:0] s_mark,
    input wire [              SLICES-1:0] s_credit_valid,
    input wire [SLICES*`WBL_TENANT_W-1:0] s_credit_tenant,
    input wire [            SLICES*2-1:0] s_credit_count
);

  `include "wbl_functions.vh"

  localparam W = `WBL_REQ_FLIT_W;
  localparam MARK = `WBL_RQ_DATA_LSB;
  localparam COUNT_W = 4;

  wire [                   SM-1:0] s_flit_ready;
  reg  [                 SM*W-1:0] s_flit;
  wire [               SLICES-1:0] m_flit_valid;
  wire [             SLICES*W-1:0] m_flit;
  wire [TENANTS*`WBL_WEIGHT_W-1:0] cfg_weight;

  reg                              init_reg = 1'b1;
  wire                             rst_n;

  assign rst_n = !init_reg;
  assign cfg_weight = {TENANTS{WEIGHT[`WBL_WEIGHT_W-1:0]}};

  always @(posedge clk) begin
    init_reg <= 1'b0;
  end

  wbl_xbar_req #(
      .SM     (SM),
      .SLICES (SLICES),
      .TENANTS(TENANTS),
      .CREDITS(CREDITS)
  ) u_xbar (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_flit_valid   (s_flit_valid),
      .s_flit_ready   (s_flit_ready),
      .s_flit         (s_flit),
      .m_flit_valid   (m_flit_valid),
      .m_flit         (m_flit),
      .s_credit_valid (s_credit_valid),
      .s_credit_tenant(s_credit_tenant),
      .s_credit_count (s_credit_count),
      .cfg_weight     (cfg_weight)
  );

  // Flits carry only the fields the crossbar and the checks read, so the solver is not given
  // the data bits. The line hashes to its low three bits.
  integer f;

  always @(*) begin
    s_flit = {(SM * W) {1'b0}};
    for (f = 0; f < SM; f = f + 1) begin
      s_flit[f*W+`WBL_RQ_LINE_LSB+:3] = s_line[f*3+:3];
      s_flit[f*W+`WBL_RQ_TENANT_LSB+:`WBL_TENANT_W] = s_tenant[f*`WBL_TENANT_W+:`WBL_TENANT_W];
      s_flit[f*W+`WBL_RQ_TWO] = s_two[f];
      s_flit[f*W+`WBL_RQ_HALF] = s_half[f];
      s_flit[f*W+MARK] = s_mark[f];
    end
  end

  // well-formed flits: a slice and tenant in range, store halves back to back per input
  genvar i, o, t, e;

  reg [SM-1:0] pair_open_reg;
  reg [`WBL_LINE_W-1:0] pair_line_reg[0:SM-1];
  reg [`WBL_TENANT_W-1:0] pair_tenant_reg[0:SM-1];

  generate
    for (i = 0; i < SM; i = i + 1) begin : g_source
      wire [W-1:0] flit = s_flit[i*W+:W];
      wire [`WBL_LINE_W-1:0] line = flit[`WBL_RQ_LINE_MSB:`WBL_RQ_LINE_LSB];
      wire [`WBL_TENANT_W-1:0] tenant = flit[`WBL_RQ_TENANT_MSB:`WBL_RQ_TENANT_LSB];
      wire two = flit[`WBL_RQ_TWO];
      wire half = flit[`WBL_RQ_HALF];
      wire accepted = s_flit_valid[i] && s_flit_ready[i];

      always @(*) begin
        if (accepted) begin
          assume (wbl_slice_of(line) < SLICES);
          assume (tenant < TENANTS);
          if (pair_open_reg[i]) begin
            assume (two && half && (line == pair_line_reg[i]) && (tenant == pair_tenant_reg[i]));
          end else begin
            assume (!(two && half));
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          pair_open_reg[i] <= 1'b0;
        end else if (accepted) begin
          pair_open_reg[i] <= two && !half;
        end
        if (accepted) begin
          pair_line_reg[i]   <= line;
          pair_tenant_reg[i] <= tenant;
        end
      end
    end
  endgenerate

  // slices: credits go back only for flits received
  reg [COUNT_W-1:0] held_reg[0:SLICES*TENANTS-1];

  generate
    for (o = 0; o < SLICES; o = o + 1) begin : g_slice
      wire [W-1:0] flit = m_flit[o*W+:W];
      wire [`WBL_TENANT_W-1:0] tenant = flit[`WBL_RQ_TENANT_MSB:`WBL_RQ_TENANT_LSB];
      wire [`WBL_TENANT_W-1:0] credit_tenant = s_credit_tenant[o*`WBL_TENANT_W+:`WBL_TENANT_W];
      wire [1:0] credit_count = s_credit_count[o*2+:2];

      always @(*) begin
        if (s_credit_valid[o]) begin
          assume (credit_tenant < TENANTS);
          assume (credit_count != 2'd0);
          assume ({2'b00, credit_count} <= held_reg[o*TENANTS+credit_tenant]);
        end
      end

      for (t = 0; t < TENANTS; t = t + 1) begin : g_tenant
        wire arrive = m_flit_valid[o] && (tenant == t);
        wire leave = s_credit_valid[o] && (credit_tenant == t);

        always @(posedge clk) begin
          if (!rst_n) begin
            held_reg[o*TENANTS+t] <= {COUNT_W{1'b0}};
          end else begin
            held_reg[o*TENANTS+t] <= held_reg[o*TENANTS+t] + {{(COUNT_W - 1) {1'b0}}, arrive} -
                (leave ? {2'b00, credit_count} : {COUNT_W{1'b0}});
          end
        end
      end
    end
  endgenerate

  // credits per channel: counter, flits granted and not yet at the slice, flits held by the slice
  generate
    if (CHECK == 0) begin : g_credits
      for (o = 0; o < SLICES; o = o + 1) begin : g_slice
        wire [SM-1:0] pop = u_xbar.g_output[o].u_output.pop_reg;
        wire hold = u_xbar.g_output[o].u_output.hold_reg;
        reg [W-1:0] popped;

        integer k;

        always @(*) begin
          popped = {W{1'b0}};
          for (k = 0; k < SM; k = k + 1) begin
            if (pop[k]) begin
              popped = popped | u_xbar.head[k*W+:W];
            end
          end
        end

        for (t = 0; t < TENANTS; t = t + 1) begin : g_tenant
          wire [COUNT_W-1:0] credits = u_xbar.g_output[o].u_output.credits[t];
          wire leaving = m_flit_valid[o] && (m_flit[o*W+`WBL_RQ_TENANT_LSB+:`WBL_TENANT_W] == t);
          wire popping = (|pop) && (popped[`WBL_RQ_TENANT_MSB:`WBL_RQ_TENANT_LSB] == t);
          wire [COUNT_W-1:0] flying = {{(COUNT_W - 1) {1'b0}}, leaving} +
              (popping ? (hold ? 4'd2 : 4'd1) : 4'd0);

          always @(*) begin
            if (rst_n) begin
              assert ((credits + flying + held_reg[o*TENANTS+t]) == CREDITS);
            end
          end
        end
      end
    end
  endgenerate

  // one flit chosen by the solver carries the mark: it leaves exactly once, unchanged, at its slice
  generate
    if (CHECK == 1) begin : g_flits
      reg marked_in_reg;
      reg marked_out_reg;
      reg [`WBL_LINE_W-1:0] marked_line_reg;
      reg [`WBL_TENANT_W-1:0] marked_tenant_reg;
      reg [1:0] marked_kind_reg;
      reg [2:0] leaving;
      reg [SM-1:0] marked_accept;

      integer k, m;

      always @(*) begin
        for (k = 0; k < SM; k = k + 1) begin
          marked_accept[k] = s_flit_valid[k] && s_flit_ready[k] && s_flit[k*W+MARK];
        end
        if (rst_n) begin
          assume ($countones(marked_accept) <= (marked_in_reg ? 0 : 1));
        end
      end

      for (i = 0; i < SM; i = i + 1) begin : g_entry
        wire [1:0] valid = u_xbar.g_input[i].u_input.valid_reg;
        wire [1:0] marked;
        for (e = 0; e < 2; e = e + 1) begin : g_slot
          assign marked[e] = valid[e] && u_xbar.g_input[i].u_input.flit_reg[e][MARK];
        end
      end

      always @(*) begin
        leaving = 3'd0;
        for (k = 0; k < SLICES; k = k + 1) begin
          leaving = leaving + (m_flit_valid[k] && m_flit[k*W+MARK]);
        end
      end

      for (i = 0; i < SM; i = i + 1) begin : g_count
        wire [2:0] below;
        wire [2:0] sum = below + {2'b00, g_entry[i].marked[0]} + {2'b00, g_entry[i].marked[1]};
        if (i == 0) begin : g_first
          assign below = 3'd0;
        end else begin : g_next
          assign below = g_count[i-1].sum;
        end
      end

      wire [2:0] buffered = g_count[SM-1].sum;

      always @(posedge clk) begin
        if (!rst_n) begin
          marked_in_reg  <= 1'b0;
          marked_out_reg <= 1'b0;
        end else begin
          if (|marked_accept) begin
            marked_in_reg <= 1'b1;
          end
          for (m = 0; m < SLICES; m = m + 1) begin
            if (m_flit_valid[m] && m_flit[m*W+MARK]) begin
              marked_out_reg <= 1'b1;
            end
          end
        end
        for (m = 0; m < SM; m = m + 1) begin
          if (marked_accept[m]) begin
            marked_line_reg   <= s_flit[m*W+`WBL_RQ_LINE_LSB+:`WBL_LINE_W];
            marked_tenant_reg <= s_flit[m*W+`WBL_RQ_TENANT_LSB+:`WBL_TENANT_W];
            marked_kind_reg   <= {s_flit[m*W+`WBL_RQ_TWO], s_flit[m*W+`WBL_RQ_HALF]};
          end
        end
      end

      always @(*) begin
        if (rst_n) begin
          assert ({2'b00, marked_in_reg} == {2'b00, marked_out_reg} + buffered + leaving);
        end
      end

      for (o = 0; o < SLICES; o = o + 1) begin : g_leave
        wire [W-1:0] flit = m_flit[o*W+:W];
        wire [`WBL_LINE_W-1:0] line = flit[`WBL_RQ_LINE_MSB:`WBL_RQ_LINE_LSB];

        always @(*) begin
          if (rst_n && m_flit_valid[o] && flit[MARK]) begin
            assert ((wbl_slice_of(line) == o) && (line == marked_line_reg) &&
                    (flit[`WBL_RQ_TENANT_MSB:`WBL_RQ_TENANT_LSB] == marked_tenant_reg) &&
                    ({flit[`WBL_RQ_TWO], flit[`WBL_RQ_HALF]} == marked_kind_reg));
          end
        end
      end
    end
  endgenerate

  // cycles a tenant has been eligible at an output without a pick
  generate
    if (CHECK == 2) begin : g_bound
      for (o = 0; o < SLICES; o = o + 1) begin : g_slice
        wire [TENANTS-1:0] eligible = u_xbar.g_output[o].u_output.channel_ok;
        wire [TENANTS-1:0] picked = u_xbar.g_output[o].u_output.tenant_grant;

        for (t = 0; t < TENANTS; t = t + 1) begin : g_tenant
          reg [5:0] wait_reg;

          always @(posedge clk) begin
            if (!rst_n || !eligible[t] || picked[t]) begin
              wait_reg <= 6'd0;
            end else if (wait_reg != 6'd63) begin
              wait_reg <= wait_reg + 6'd1;
            end
          end

          always @(*) begin
            if (rst_n) begin
              assert (wait_reg < BOUND);
            end
          end
        end
      end
    end
  endgenerate

endmodule
