`include "wbl_defs.vh"

// The ingress between a credited source and a one-deep pipeline that commits or squashes each
// pick. Every flit carries its arrival number and a written mark in its data, so a lost, repeated
// or reordered flit shows at the pick. The banks start at zero, without the mark.
module wbl_slice_ingress_flits (
    input wire                                     clk,
    input wire                                     rst_n,
    input wire                                     send,
    input wire [                `WBL_TENANT_W-1:0] send_tenant,
    input wire                                     send_two,
    input wire                                     send_half,
    input wire                                     pipe_ready,
    input wire                                     retire,
    input wire                                     squash,
    input wire [              `WBL_NUM_TENANT-1:0] wake,
    input wire                                     charge_valid,
    input wire [                `WBL_TENANT_W-1:0] charge_tenant,
    input wire [              `WBL_NUM_TENANT-1:0] walk_request,
    input wire [              `WBL_NUM_TENANT-1:0] walk_again,
    input wire                                     maint_req
);

  localparam TENANTS = `WBL_NUM_TENANT;
  localparam [3:0] DEPTH = `WBL_CHANNEL_FLITS;
  localparam SEQ_W = 6;

  // position after step flits: an index below DEPTH and a lap bit above it
  function [4:0] advance;
    input [4:0] pos;
    input [1:0] step;
    reg [4:0] sum;
    begin
      sum = {1'b0, pos[3:0]} + {3'b0, step};
      advance = (sum >= {1'b0, DEPTH}) ? {!pos[4], sum[3:0] - DEPTH} : {pos[4], sum[3:0]};
    end
  endfunction

  reg                           reset_seen_reg = 1'b0;
  reg     [              3:0] credits_reg      [0:TENANTS-1];
  reg     [        SEQ_W-1:0] sent_reg         [0:TENANTS-1];
  reg     [TENANTS-1:0]       second_due_reg;
  reg     [              4:0] read_pos_reg     [0:TENANTS-1];
  reg     [        SEQ_W-1:0] read_reg         [0:TENANTS-1];
  reg     [        SEQ_W-1:0] commit_reg       [0:TENANTS-1];

  // the pipeline entry
  reg                           busy_reg;
  reg                           entry_flits_reg;
  reg     [`WBL_TENANT_W-1:0] entry_tenant_reg;
  reg     [              4:0] entry_pos_reg;
  reg     [        SEQ_W-1:0] entry_seq_reg;
  reg     [              1:0] entry_count_reg;

  wire    [`WBL_REQ_FLIT_W-1:0] flit;
  wire                          credit_valid;
  wire    [`WBL_TENANT_W-1:0] credit_tenant;
  wire    [              1:0] credit_count;
  wire                          pick_valid;
  wire                          pick_ready;
  wire                          pick_walk;
  wire    [`WBL_TENANT_W-1:0] pick_tenant;
  wire    [              4:0] pick_slot;
  wire    [              1:0] pick_flits;
  wire    [             74:0] pick_hdr;
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [`WBL_LINE_BYTES-1:0] pick_be;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [ `WBL_LINE_BITS-1:0] pick_data;
  wire                          maint_grant;
  wire                          pick_maint;
  wire                          commit_valid;
  wire                          squash_valid;
  wire                          accept;
  wire                          two_first;
  wire                          two_second;

  // flits of a two-flit request are sent back to back on their channel
  assign two_second = second_due_reg[send_tenant];
  assign two_first = !two_second && send_two && !send_half;
  assign flit = {{(`WBL_REQ_FLIT_W - `WBL_RQ_TENANT_MSB - 1) {1'b0}}, send_tenant,
                 {(`WBL_RQ_TENANT_LSB - `WBL_RQ_HALF - 1) {1'b0}}, two_second || (!two_first && send_half),
                 two_first || two_second, {(`WBL_RQ_TWO - `WBL_RQ_DATA_LSB - SEQ_W - 1) {1'b0}},
                 1'b1, sent_reg[send_tenant], {`WBL_RQ_DATA_LSB{1'b0}}};

  assign pick_ready = !busy_reg && pipe_ready;
  assign accept = pick_valid && pick_ready;
  assign commit_valid = busy_reg && retire && !squash && entry_flits_reg;
  assign squash_valid = busy_reg && retire && squash && entry_flits_reg;

  wbl_slice_ingress u_ingress (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_flit_valid    (send),
      .s_flit          (flit),
      .m_credit_valid  (credit_valid),
      .m_credit_tenant (credit_tenant),
      .m_credit_count  (credit_count),
      .cfg_weight      ({(TENANTS * `WBL_WEIGHT_W) {1'b0}}),
      .m_pick_valid    (pick_valid),
      .m_pick_ready    (pick_ready),
      .m_pick_walk     (pick_walk),
      .m_pick_tenant   (pick_tenant),
      .m_pick_slot     (pick_slot),
      .m_pick_flits    (pick_flits),
      .m_pick_hdr      (pick_hdr),
      .m_pick_be       (pick_be),
      .m_pick_data     (pick_data),
      .s_commit_valid  (commit_valid),
      .s_commit_tenant (entry_tenant_reg),
      .s_commit_flits  (entry_count_reg),
      .s_squash_valid  (squash_valid),
      .s_squash_tenant (entry_tenant_reg),
      .s_squash_slot   (entry_pos_reg),
      .s_wake          (wake),
      .s_charge_valid  (charge_valid),
      .s_charge_tenant (charge_tenant),
      .s_walk_request  (walk_request),
      .s_walk_again    (walk_again),
      .cfg_maint_weight({`WBL_WEIGHT_W{1'b0}}),
      .s_maint_req     (maint_req),
      .m_maint_grant   (maint_grant),
      .m_pick_maint    (pick_maint)
  );

  // source and pipeline
  always @(posedge clk) begin : b_model
    integer t;

    reset_seen_reg <= 1'b1;
    if (!rst_n) begin
      busy_reg <= 1'b0;
      second_due_reg <= {TENANTS{1'b0}};
      for (t = 0; t < TENANTS; t = t + 1) begin
        credits_reg[t]  <= DEPTH;
        sent_reg[t]     <= {SEQ_W{1'b0}};
        read_pos_reg[t] <= 5'd0;
        read_reg[t]     <= {SEQ_W{1'b0}};
        commit_reg[t]   <= {SEQ_W{1'b0}};
      end
    end else begin
      for (t = 0; t < TENANTS; t = t + 1) begin
        credits_reg[t] <= credits_reg[t] - {3'd0, send && (send_tenant == t)} +
            ((credit_valid && (credit_tenant == t)) ? {2'd0, credit_count} : 4'd0);
      end
      if (send) begin
        sent_reg[send_tenant] <= sent_reg[send_tenant] + 1'b1;
        second_due_reg[send_tenant] <= two_first;
      end
      if (accept) begin
        busy_reg         <= 1'b1;
        entry_flits_reg  <= !pick_walk && !pick_maint;
        entry_tenant_reg <= pick_tenant;
        entry_pos_reg    <= pick_slot;
        entry_seq_reg    <= read_reg[pick_tenant];
        entry_count_reg  <= pick_flits;
        if (!pick_walk && !pick_maint) begin
          read_pos_reg[pick_tenant] <= advance(pick_slot, pick_flits);
          read_reg[pick_tenant]     <= read_reg[pick_tenant] + pick_flits;
        end
      end else if (busy_reg && retire) begin
        busy_reg <= 1'b0;
      end
      if (commit_valid) begin
        commit_reg[entry_tenant_reg] <= commit_reg[entry_tenant_reg] + entry_count_reg;
      end
      if (squash_valid) begin
        read_pos_reg[entry_tenant_reg] <= entry_pos_reg;
        read_reg[entry_tenant_reg]     <= entry_seq_reg;
      end
    end
  end

  // rules of the source
  always @(*) begin
    if (!reset_seen_reg) begin
      assume (!rst_n);
    end
    if (send) begin
      assume (credits_reg[send_tenant] != 4'd0);
    end
  end

  // flits in order
  always @(*) begin
    if (reset_seen_reg && rst_n && accept && !pick_walk && !pick_maint) begin
      assert (pick_slot == read_pos_reg[pick_tenant]);
      assert (pick_data[SEQ_W:0] == {1'b1, read_reg[pick_tenant]});
      assert (pick_hdr[`WBL_RQ_TENANT_LSB-`WBL_RQ_PTAG_LSB] == pick_tenant);
      assert ((pick_flits == 2'd2) == (pick_hdr[`WBL_RQ_TWO-`WBL_RQ_PTAG_LSB] &&
                                       !pick_hdr[`WBL_RQ_HALF-`WBL_RQ_PTAG_LSB]));
      assert ((sent_reg[pick_tenant] - read_reg[pick_tenant]) >= {4'd0, pick_flits});
      if (pick_flits == 2'd2) begin
        assert (pick_data[`WBL_HALF_BITS+:SEQ_W+1] == {1'b1, read_reg[pick_tenant] + 1'b1});
      end
    end
  end

  // credits conserved: held by the source, held in the channel or on their way back
  genvar g;

  generate
    for (g = 0; g < TENANTS; g = g + 1) begin : g_credit
      wire [SEQ_W-1:0] held = sent_reg[g] - commit_reg[g];
      wire [SEQ_W-1:0] returning = (credit_valid && (credit_tenant == g)) ? {4'd0, credit_count} : 6'd0;

      always @(*) begin
        if (reset_seen_reg && rst_n) begin
          assert ({2'd0, credits_reg[g]} + held + returning == {2'd0, DEPTH});
        end
      end
    end
  endgenerate

  // a two-flit pick replayed after a squash
  reg replayed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      replayed_reg <= 1'b0;
    end else if (squash_valid && (entry_count_reg == 2'd2)) begin
      replayed_reg <= 1'b1;
    end
  end

  always @(*) begin
    if (reset_seen_reg && rst_n) begin
      cover (replayed_reg && accept && (pick_flits == 2'd2) && pick_slot[4]);
    end
  end

endmodule
