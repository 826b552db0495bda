`include "wbl_defs.vh"

module wbl_xbar_rsp (
    input  wire                                      clk,
    input  wire                                      rst_n,
    input  wire [    `WBL_NUM_SLICE*`WBL_NUM_SM-1:0] s_egress_nonempty,
    input  wire [    `WBL_NUM_SLICE*`WBL_NUM_SM-1:0] s_egress_multiple,
    output wire [                `WBL_NUM_SLICE-1:0] m_egress_grant_valid,
    output wire [      `WBL_NUM_SLICE*`WBL_SM_W-1:0] m_egress_grant_dst,
    input  wire [                `WBL_NUM_SLICE-1:0] s_egress_flit_valid,
    input  wire [`WBL_NUM_SLICE*`WBL_RSP_FLIT_W-1:0] s_egress_flit,
    output wire [                   `WBL_NUM_SM-1:0] m_flit_valid,
    output wire [   `WBL_NUM_SM*`WBL_RSP_FLIT_W-1:0] m_flit
);

  localparam SM = `WBL_NUM_SM;
  localparam SLICES = `WBL_NUM_SLICE;
  localparam FLIT_W = `WBL_RSP_FLIT_W;

  reg [`WBL_SM_W-1:0] accept_dst      [0:SLICES-1];
  reg [   SLICES-1:0] match_valid;
  reg [   SLICES-1:0] match_valid_reg;
  reg [`WBL_SM_W-1:0] match_dst_reg   [0:SLICES-1];
  reg [       SM-1:0] match_held_reg  [0:SLICES-1];

  reg [   SLICES-1:0] grant_valid_reg [       0:1];
  reg [`WBL_SM_W-1:0] grant_dst_reg   [       0:1] [0:SLICES-1];
  reg [   SLICES-1:0] in_valid_reg;
  reg [`WBL_SM_W-1:0] in_dst_reg      [0:SLICES-1];
  reg [   FLIT_W-1:0] in_flit_reg     [0:SLICES-1];
  reg [       SM-1:0] out_valid_reg;
  reg [   FLIT_W-1:0] out_flit_reg    [    0:SM-1];
  reg [       SM-1:0] out_valid_next;
  reg [   FLIT_W-1:0] out_flit_next   [    0:SM-1];

  genvar s, d;

  // fixed priority from the top index, for the spare match
  function [SLICES-1:0] last_slice;
    input [SLICES-1:0] req;
    integer n;
    begin
      for (n = 0; n < SLICES; n = n + 1) begin
        last_slice[n] = req[n] && !(|(req >> (n + 1)));
      end
    end
  endfunction

  function [SM-1:0] last_dst;
    input [SM-1:0] req;
    integer n;
    begin
      for (n = 0; n < SM; n = n + 1) begin
        last_dst[n] = req[n] && !(|(req >> (n + 1)));
      end
    end
  endfunction

  // number of a one-hot destination
  function [`WBL_SM_W-1:0] dst_number;
    input [SM-1:0] onehot;
    integer n;
    begin
      dst_number = {`WBL_SM_W{1'b0}};
      for (n = 0; n < SM; n = n + 1) begin
        dst_number = dst_number | ({`WBL_SM_W{onehot[n]}} & n[`WBL_SM_W-1:0]);
      end
    end
  endfunction

  reg  [SLICES-1:0] grant_mask_reg [    0:SM-1];
  reg  [    SM-1:0] accept_mask_reg[0:SLICES-1];
  wire [SLICES-1:0] offer_request  [    0:SM-1];
  wire [    SM-1:0] offer_row      [0:SLICES-1];
  wire [SLICES-1:0] first_offer    [    0:SM-1];
  wire [    SM-1:0] first_take     [0:SLICES-1];
  reg  [SLICES-1:0] spare_offer    [    0:SM-1];
  reg  [    SM-1:0] spare_dst      [0:SLICES-1];
  reg  [    SM-1:0] first_taken;

  reg  [SLICES-1:0] first_matched;
  reg  [SLICES-1:0] spare_valid;
  reg  [    SM-1:0] row;

  // A pair granted now may be matched again only when its queue holds a second flit, because
  // the flag of this cycle still counts the flit that the grant takes.
  generate
    for (d = 0; d < SM; d = d + 1) begin : g_offer
      for (s = 0; s < SLICES; s = s + 1) begin : g_request
        assign offer_request[d][s] = s_egress_nonempty[s*SM+d] &&
            (!match_held_reg[s][d] || s_egress_multiple[s*SM+d]);
        assign offer_row[s][d] = first_offer[d][s];
      end

      wbl_rr_pick #(
          .N(SLICES)
      ) u_offer (
          .req  (offer_request[d]),
          .mask (grant_mask_reg[d]),
          .grant(first_offer[d])
      );
    end

    for (s = 0; s < SLICES; s = s + 1) begin : g_accept
      wbl_rr_pick #(
          .N(SM)
      ) u_accept (
          .req  (offer_row[s]),
          .mask (accept_mask_reg[s]),
          .grant(first_take[s])
      );
    end
  endgenerate

  // one iSLIP iteration, with a spare match computed beside it
  always @(*) begin : b_step_1
    integer i, j;

    first_taken   = {SM{1'b0}};
    first_matched = {SLICES{1'b0}};
    for (i = 0; i < SLICES; i = i + 1) begin
      first_taken = first_taken | first_take[i];
      first_matched[i] = |offer_row[i];
    end
    for (j = 0; j < SM; j = j + 1) begin
      spare_offer[j] = last_slice(offer_request[j]);
    end
    for (i = 0; i < SLICES; i = i + 1) begin
      for (j = 0; j < SM; j = j + 1) begin
        row[j] = spare_offer[j][i];
      end
      spare_dst[i]   = last_dst(row);
      spare_valid[i] = (|row) && !first_matched[i] && !(|(spare_dst[i] & first_taken));
    end
  end

  // A slice is matched in the first iteration as soon as any destination offers to it, so the
  // match valid waits only for the spare check, and the numbers are encoded before the select.
  always @(*) begin
    match_valid = first_matched | spare_valid;
  end

  // The match is registered before it leaves as the grant, so the slice's flags are a cycle
  // old when they meet it.
  always @(posedge clk) begin : b_match
    integer i, j;

    for (i = 0; i < SLICES; i = i + 1) begin
      match_dst_reg[i] <= accept_dst[i];
      if (!rst_n) begin
        match_held_reg[i] <= {SM{1'b0}};
      end else begin
        for (j = 0; j < SM; j = j + 1) begin
          match_held_reg[i][j] <= match_valid[i] && (accept_dst[i] == j[`WBL_SM_W-1:0]);
        end
      end
    end
    if (!rst_n) begin
      match_valid_reg <= {SLICES{1'b0}};
    end else begin
      match_valid_reg <= match_valid;
    end
  end

  generate
    for (s = 0; s < SLICES; s = s + 1) begin : g_slice
      assign m_egress_grant_valid[s] = match_valid_reg[s];
      assign m_egress_grant_dst[s*`WBL_SM_W+:`WBL_SM_W] = match_dst_reg[s];
    end
  endgenerate

  always @(posedge clk) begin : b_step_2
    integer i, j;

    for (j = 0; j < SM; j = j + 1) begin
      if (!rst_n) begin
        grant_mask_reg[j] <= {SLICES{1'b1}};
      end else if (first_taken[j]) begin
        grant_mask_reg[j] <= ~((first_offer[j] << 1) - 1'b1);
      end
    end
    for (i = 0; i < SLICES; i = i + 1) begin
      if (!rst_n) begin
        accept_mask_reg[i] <= {SM{1'b1}};
      end else if (first_matched[i]) begin
        accept_mask_reg[i] <= ~((first_take[i] << 1) - 1'b1);
      end
    end
  end

  always @(*) begin : b_step_3
    integer i;

    for (i = 0; i < SLICES; i = i + 1) begin
      if (first_matched[i]) begin
        accept_dst[i] = dst_number(first_take[i]);
      end else begin
        accept_dst[i] = dst_number(spare_dst[i]) & {`WBL_SM_W{spare_valid[i]}};
      end
    end
  end

  // the flit of a grant arrives two cycles later
  always @(posedge clk) begin
    if (!rst_n) begin
      grant_valid_reg[0] <= {SLICES{1'b0}};
      grant_valid_reg[1] <= {SLICES{1'b0}};
      in_valid_reg       <= {SLICES{1'b0}};
      out_valid_reg      <= {SM{1'b0}};
    end else begin
      grant_valid_reg[0] <= m_egress_grant_valid;
      grant_valid_reg[1] <= grant_valid_reg[0];
      in_valid_reg       <= grant_valid_reg[1] & s_egress_flit_valid;
      out_valid_reg      <= out_valid_next;
    end
  end

  always @(posedge clk) begin : b_step_4
    integer i, j;

    for (i = 0; i < SLICES; i = i + 1) begin
      grant_dst_reg[0][i] <= match_dst_reg[i];
      grant_dst_reg[1][i] <= grant_dst_reg[0][i];
      if (grant_valid_reg[1][i]) begin
        in_dst_reg[i]  <= grant_dst_reg[1][i];
        in_flit_reg[i] <= s_egress_flit[i*FLIT_W+:FLIT_W];
      end
    end
    for (j = 0; j < SM; j = j + 1) begin
      if (out_valid_next[j]) begin
        out_flit_reg[j] <= out_flit_next[j];
      end
    end
  end

  // switch: grants never collide, so at most one slice per destination
  always @(*) begin : b_step_5
    integer i, j;

    for (j = 0; j < SM; j = j + 1) begin
      out_valid_next[j] = 1'b0;
      out_flit_next[j]  = {FLIT_W{1'b0}};
      for (i = 0; i < SLICES; i = i + 1) begin
        if (in_valid_reg[i] && (in_dst_reg[i] == j[`WBL_SM_W-1:0])) begin
          out_valid_next[j] = 1'b1;
          out_flit_next[j]  = out_flit_next[j] | in_flit_reg[i];
        end
      end
    end
  end

  generate
    for (d = 0; d < SM; d = d + 1) begin : g_out
      assign m_flit[d*FLIT_W+:FLIT_W] = out_flit_reg[d];
    end
  endgenerate
  assign m_flit_valid = out_valid_reg;

endmodule
