`include "wbl_defs.vh"

module wbl_slice_egress_chk (
    input wire                       clk,
    input wire                       rst_n,
    input wire [`WBL_NUM_TENANT-1:0] space_ok,
    input wire                       s_reserve_valid,
    input wire [  `WBL_TENANT_W-1:0] s_reserve_tenant,
    input wire [                1:0] s_reserve_flits,
    input wire                       s_push_valid,
    input wire [  `WBL_TENANT_W-1:0] s_push_tenant,
    input wire                       s_push_two,
    input wire [`WBL_RSP_FLIT_W-1:0] s_push_flit0,
    input wire [`WBL_RSP_FLIT_W-1:0] s_push_flit1,
    input wire [    `WBL_NUM_SM-1:0] m_nonempty,
    input wire                       s_grant_valid,
    input wire [      `WBL_SM_W-1:0] s_grant_dst,
    input wire                       m_flit_valid,
    input wire [`WBL_RSP_FLIT_W-1:0] m_flit,
    input wire [                1:0] bank_read,
    input wire [                1:0] bank_write,
    input wire [                3:0] pending_count_next,
    input wire [                5:0] shared_reg,
    input wire [                5:0] used_reg          [`WBL_NUM_TENANT],
    input wire [                5:0] cap_reg           [`WBL_NUM_TENANT]
);

  localparam int TENANTS = `WBL_NUM_TENANT;
  localparam int PENDING = 8;
  localparam int SHARED = 16;
  localparam int MIN_SHARE = 2;

  int unreserved[TENANTS];
  logic [`WBL_SM_W-1:0] grant_dst_d1;
  logic [`WBL_SM_W-1:0] grant_dst_d2;

  // reserved and not yet pushed, per tenant
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < TENANTS; t++) unreserved[t] <= 0;
    end else begin
      for (int t = 0; t < TENANTS; t++) begin
        unreserved[t] <= unreserved[t] + ((s_reserve_valid && s_reserve_tenant == t) ? int'(s_reserve_flits) : 0) -
            ((s_push_valid && s_push_tenant == t) ? (s_push_two ? 2 : 1) : 0);
      end
    end
    grant_dst_d1 <= s_grant_dst;
    grant_dst_d2 <= grant_dst_d1;
  end

  for (genvar t = 0; t < TENANTS; t++) begin : g_tenant
    a_push_reserved :
    assert property (@(posedge clk) disable iff (!rst_n) unreserved[t] >= 0)
    else $error("egress: tenant %0d pushed more than it reserved", t);
  end

  a_reserve_space :
  assert property (@(posedge clk) disable iff (!rst_n) s_reserve_valid |-> space_ok[s_reserve_tenant])
  else $error("egress: reserve without space");

  a_reserve_flits :
  assert property (@(posedge clk) disable iff (!rst_n) s_reserve_valid |-> (s_reserve_flits == 2'd1 || s_reserve_flits == 2'd2))
  else $error("egress: reserve of %0d flits", s_reserve_flits);

  a_shared_bound :
  assert property (@(posedge clk) disable iff (!rst_n) shared_reg <= SHARED)
  else $error("egress: shared pool over-used");

  for (genvar t = 0; t < TENANTS; t++) begin : g_cap
    wire [5:0] used = used_reg[t];
    wire [5:0] cap = cap_reg[t];

    // a cap lowered by a weight change is only kept from growing
    a_share_cap :
    assert property (@(posedge clk) disable iff (!rst_n)
        used > MIN_SHARE + cap |-> used <= $past(used))
    else $error("egress: tenant %0d grew to %0d flits, above its cap", t, used);
  end

  a_grant_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) s_grant_valid |-> m_nonempty[s_grant_dst])
  else $error("egress: grant of an empty destination");

  a_flit_timing :
  assert property (@(posedge clk) disable iff (!rst_n) ##2 m_flit_valid == $past(s_grant_valid, 2))
  else $error("egress: flit not two cycles after its grant");

  a_flit_dst :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_flit_valid |-> (m_flit[`WBL_RS_DST_MSB:`WBL_RS_DST_LSB] == grant_dst_d2))
  else $error("egress: flit for another destination than granted");

  a_bank_port :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_read & bank_write) == 2'b00)
  else $error("egress: bank read and write in one cycle");

  a_pending_room :
  assert property (@(posedge clk) disable iff (!rst_n) pending_count_next <= PENDING)
  else $error("egress: pending write queue overflow");

  // Each destination gets its flits in push order, each exactly once.
  logic [`WBL_RSP_FLIT_W-1:0] queued[`WBL_NUM_SM][$];
  wire [`WBL_SM_W-1:0] flit_dst = m_flit[`WBL_RS_DST_MSB:`WBL_RS_DST_LSB];
  logic flit_known;

  always_comb begin
    flit_known = (queued[flit_dst].size() != 0) && (queued[flit_dst][0] == m_flit);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (queued[d]) queued[d].delete();
    end else begin
      if (m_flit_valid && (queued[flit_dst].size() != 0)) begin
        void'(queued[flit_dst].pop_front());
      end
      if (s_push_valid) begin
        queued[s_push_flit0[`WBL_RS_DST_MSB:`WBL_RS_DST_LSB]].push_back(s_push_flit0);
        if (s_push_two) begin
          queued[s_push_flit1[`WBL_RS_DST_MSB:`WBL_RS_DST_LSB]].push_back(s_push_flit1);
        end
      end
    end
  end

  a_flit_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) m_flit_valid |-> flit_known)
  else $error("egress: flit for destination %0d lost, repeated or out of order",
              flit_dst);

  a_no_space_in_reset :
  assert property (@(posedge clk) !rst_n |=> (space_ok == '0) && (m_nonempty == '0))
  else $error("egress: space or data offered right after reset");

endmodule

bind wbl_slice_egress wbl_slice_egress_chk u_wbl_slice_egress_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .space_ok          (space_ok),
    .s_reserve_valid   (s_reserve_valid),
    .s_reserve_tenant  (s_reserve_tenant),
    .s_reserve_flits   (s_reserve_flits),
    .s_push_valid      (s_push_valid),
    .s_push_tenant     (s_push_tenant),
    .s_push_two        (s_push_two),
    .s_push_flit0      (s_push_flit0),
    .s_push_flit1      (s_push_flit1),
    .m_nonempty        (m_nonempty),
    .s_grant_valid     (s_grant_valid),
    .s_grant_dst       (s_grant_dst),
    .m_flit_valid      (m_flit_valid),
    .m_flit            (m_flit),
    .bank_read         (bank_read),
    .bank_write        (bank_write),
    .pending_count_next(pending_count_next),
    .shared_reg        (shared_reg),
    .used_reg          (used_reg),
    .cap_reg           (cap_reg)
);
