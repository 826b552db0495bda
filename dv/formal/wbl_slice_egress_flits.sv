`include "wbl_defs.vh"

// The egress between a commit stage that reserves before it pushes and a crossbar that grants
// non-empty destinations. Every flit carries its number in its destination's push order and a
// written mark, so a lost, repeated or reordered flit shows at the output.
module wbl_slice_egress_flits (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     reserve,
    input wire [`WBL_TENANT_W-1:0] reserve_tenant,
    input wire                     reserve_two,
    input wire                     push,
    input wire [`WBL_TENANT_W-1:0] push_tenant,
    input wire                     push_two,
    input wire [    `WBL_SM_W-1:0] push_dst,
    input wire                     grant,
    input wire [    `WBL_SM_W-1:0] grant_dst
);

  localparam TENANTS = `WBL_NUM_TENANT;
  localparam DSTS = `WBL_NUM_SM;
  localparam SEQ_W = 6;

  reg                     reset_seen_reg = 1'b0;
  reg [            5:0] owed_reg       [0:TENANTS-1];
  reg [            5:0] inside_reg     [0:TENANTS-1];
  reg [      SEQ_W-1:0] pushed_reg     [   0:DSTS-1];
  reg [      SEQ_W-1:0] sent_reg       [   0:DSTS-1];
  reg [            1:0] grant_valid_reg;
  reg [  `WBL_SM_W-1:0] grant_dst_reg  [      0:1];

  wire [`WBL_NUM_TENANT-1:0] space_ok;
  wire [`WBL_NUM_TENANT-1:0] space_freed;
  wire [    `WBL_NUM_SM-1:0] nonempty;
  wire                       flit_valid;
  wire [`WBL_RSP_FLIT_W-1:0] flit;
  wire [`WBL_RSP_FLIT_W-1:0] flit0;
  wire [`WBL_RSP_FLIT_W-1:0] flit1;
  wire [              1:0] reserve_flits = reserve_two ? 2'd2 : 2'd1;
  wire [              1:0] push_flits = push_two ? 2'd2 : 2'd1;
  wire [    `WBL_SM_W-1:0] flit_dst = flit[`WBL_RS_DST_MSB:`WBL_RS_DST_LSB];

  function [`WBL_RSP_FLIT_W-1:0] numbered;
    input [`WBL_SM_W-1:0] dst;
    input [SEQ_W-1:0] seq;
    begin
      numbered = {`WBL_RSP_FLIT_W{1'b0}};
      numbered[`WBL_RS_DST_MSB:`WBL_RS_DST_LSB] = dst;
      numbered[SEQ_W:0] = {1'b1, seq};
    end
  endfunction

  assign flit0 = numbered(push_dst, pushed_reg[push_dst]);
  assign flit1 = numbered(push_dst, pushed_reg[push_dst] + 1'b1);

  wbl_slice_egress u_egress (
      .clk             (clk),
      .rst_n           (rst_n),
      .space_ok        (space_ok),
      .s_reserve_valid (reserve),
      .s_reserve_tenant(reserve_tenant),
      .s_reserve_flits (reserve_flits),
      .s_push_valid    (push),
      .s_push_tenant   (push_tenant),
      .s_push_two      (push_two),
      .s_push_flit0    (flit0),
      .s_push_flit1    (flit1),
      .m_space_freed   (space_freed),
      .m_nonempty      (nonempty),
      .s_grant_valid   (grant),
      .s_grant_dst     (grant_dst),
      .m_flit_valid    (flit_valid),
      .m_flit          (flit)
  );

  // commit stage and crossbar
  always @(posedge clk) begin : b_model
    integer t;

    reset_seen_reg <= 1'b1;
    if (!rst_n) begin
      grant_valid_reg <= 2'b00;
      for (t = 0; t < TENANTS; t = t + 1) begin
        owed_reg[t]   <= 6'd0;
        inside_reg[t] <= 6'd0;
      end
      for (t = 0; t < DSTS; t = t + 1) begin
        pushed_reg[t] <= {SEQ_W{1'b0}};
        sent_reg[t]   <= {SEQ_W{1'b0}};
      end
    end else begin
      for (t = 0; t < TENANTS; t = t + 1) begin
        owed_reg[t] <= owed_reg[t] + ((reserve && (reserve_tenant == t)) ? {4'd0, reserve_flits} : 6'd0) -
            ((push && (push_tenant == t)) ? {4'd0, push_flits} : 6'd0);
        inside_reg[t] <= inside_reg[t] + ((push && (push_tenant == t)) ? {4'd0, push_flits} : 6'd0) -
            {5'd0, space_freed[t]};
      end
      if (push) begin
        pushed_reg[push_dst] <= pushed_reg[push_dst] + push_flits;
      end
      if (flit_valid) begin
        sent_reg[flit_dst] <= sent_reg[flit_dst] + 1'b1;
      end
      grant_valid_reg <= {grant_valid_reg[0], grant};
    end
    grant_dst_reg[0] <= grant_dst;
    grant_dst_reg[1] <= grant_dst_reg[0];
  end

  // rules of the neighbours
  always @(*) begin
    if (!reset_seen_reg) begin
      assume (!rst_n);
    end
    if (reserve) begin
      assume (space_ok[reserve_tenant]);
    end
    if (push) begin
      assume (owed_reg[push_tenant] >= {4'd0, push_flits});
    end
    if (grant) begin
      assume (nonempty[grant_dst]);
    end
  end

  // flits in order, two cycles after their grant
  always @(*) begin
    if (reset_seen_reg && rst_n) begin
      assert (flit_valid == grant_valid_reg[1]);
      if (flit_valid) begin
        assert (flit_dst == grant_dst_reg[1]);
        assert (flit[SEQ_W:0] == {1'b1, sent_reg[flit_dst]});
      end
    end
  end

  // space is freed only for flits pushed and not yet freed
  genvar g;

  generate
    for (g = 0; g < TENANTS; g = g + 1) begin : g_space
      always @(*) begin
        if (reset_seen_reg && rst_n && space_freed[g]) begin
          assert (inside_reg[g] != 6'd0);
        end
      end
    end
  endgenerate

  // the fourth flit of one destination leaves
  always @(*) begin
    if (reset_seen_reg && rst_n) begin
      cover (flit_valid && (sent_reg[flit_dst] == 5'd3) && (pushed_reg[flit_dst] == 5'd4));
    end
  end

endmodule
