`include "wbl_defs.vh"
`include "wbl_l2_fields.vh"

// The pipeline front between a model of the ingress, which offers each tenant's flits from its
// read position and rewinds to a squashed slot, and a commit stage that commits or squashes
// every pick reaching stage 4 as it likes. Every other input of the front is free. A pick that
// reaches stage 4 must be the oldest uncommitted request of its tenant.
module wbl_l2_pipe_order (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     offer,
    input wire [`WBL_TENANT_W-1:0] offer_tenant,
    input wire                     offer_two,
    input wire                     decide_squash,
    input wire  ready,
    input wire [`WBL_NUM_TENANT*`WBL_WAYS_L2-1:0] cfg_way_mask,
    input wire [ `WBL_NUM_TENANT*`WBL_LINE_W-1:0] cfg_sys_base,
    input wire [ `WBL_NUM_TENANT*`WBL_LINE_W-1:0] cfg_sys_limit,
    input wire [               74:0] s_pick_hdr,
    input wire [`WBL_LINE_BYTES-1:0] s_pick_be,
    input wire [ `WBL_LINE_BITS-1:0] s_pick_data,
    input wire [     `WBL_SLICE_W-1:0] slice_id,
    input wire [                  7:0] maint_set,
    input wire  maint_active,
    input wire [`WBL_MAINT_SEL_W-1:0] maint_select,
    input wire [   `WBL_TENANT_W-1:0] maint_tenant,
    input wire [     `WBL_LINE_W-1:0] maint_base,
    input wire [     `WBL_LINE_W-1:0] maint_limit,
    input wire [  `WBL_NUM_TENANT-1:0] epoch,
    input wire [`WBL_NUM_TENANT*8-1:0] walk_set,
    input wire  b_flip,
    input wire  d_valid,
    input wire [           `L2K_W-1:0] d_kind,
    input wire  d_amo,
    input wire [        `L2M_ID_W-1:0] d_id,
    input wire [    `WBL_TENANT_W-1:0] d_tenant,
    input wire [`WBL_LOCAL_LINE_W-1:0] d_local,
    input wire  d_with_data,
    input wire [   `WBL_LINE_BITS-1:0] d_data,
    input wire  p_valid,
    input wire [`WBL_LOCAL_LINE_W-1:0] p_local,
    input wire [           `L2P_W-1:0] p_index,
    input wire  a_valid,
    input wire [                  4:0] a_index,
    input wire [    `WBL_TENANT_W-1:0] a_tenant,
    input wire [       `WBL_RID_W-1:0] a_rid,
    input wire  b_valid,
    input wire [`WBL_LOCAL_LINE_W-1:0] b_local,
    input wire  b_alloc,
    input wire [        `L2M_ID_W-1:0] b_alloc_id,
    input wire  b_free,
    input wire [`WBL_LOCAL_LINE_W-1:0] b_free_local,
    input wire  b_tca,
    input wire  b_tcu,
    input wire  tw_valid,
    input wire [              7:0] tw_set,
    input wire [             15:0] tw_ways,
    input wire [       `L2E_W-1:0] tw_entry,
    input wire [`WBL_WAYS_L2*`L2E_W-1:0] tag_rd_entries,
    input wire [                   14:0] plru_bits,
    input wire  match_hit,
    input wire [        `L2M_ID_W-1:0] match_id,
    input wire  s_tcl_hit,
    input wire  s_tcl_pending,
    input wire  s_tcl_alloc_ok,
    input wire [ `WBL_LINE_ATAG_W-1:0] s_tcl_tags
);

  localparam TENANTS = `WBL_NUM_TENANT;
  localparam DEPTH = `WBL_CHANNEL_FLITS;

  function [4:0] advance;
    input [4:0] pos;
    input [1:0] step;
    reg [4:0] sum;
    begin
      sum = {1'b0, pos[3:0]} + {3'b0, step};
      advance = (sum >= DEPTH) ? {!pos[4], sum[3:0] - DEPTH[3:0]} : {pos[4], sum[3:0]};
    end
  endfunction

  reg       reset_seen_reg = 1'b0;
  reg [4:0] read_reg  [0:TENANTS-1];
  reg [4:0] oldest_reg[0:TENANTS-1];

  wire  s_pick_ready;
  wire  m_charge_valid;
  wire [  `WBL_TENANT_W-1:0] m_charge_tenant;
  wire  m_walk_take;
  wire  d_take;
  wire  p_take;
  wire  a_take;
  wire  tag_rd_en;
  wire [                    7:0] tag_rd_set;
  wire                           tag_wr_en;
  wire [                    7:0] tag_wr_set;
  wire [                   15:0] tag_wr_ways;
  wire [               `L2E_W-1:0] tag_wr_entry;
  wire [                    7:0] plru_set;
  wire  lookup_valid;
  wire [`WBL_LOCAL_LINE_W-1:0] lookup_local;
  wire  m_tcl_valid;
  wire [`WBL_LOCAL_LINE_W-1:0] m_tcl_local;
  wire [    `WBL_TENANT_W-1:0] m_tcl_tenant;
  wire [          `L2H_W-1:0] s4_hdr;
  wire [ `WBL_LINE_BYTES-1:0] s4_be;
  wire [  `WBL_LINE_BITS-1:0] s4_data;
  wire  s4_stale;
  wire  s4_mstale;
  wire  s4_present;
  wire [                 3:0] s4_way;
  wire [          `L2E_W-1:0] s4_entry;
  wire  s4_vok;
  wire [                 3:0] s4_vway;
  wire [          `L2E_W-1:0] s4_ventry;
  wire  s4_mhit;
  wire [       `L2M_ID_W-1:0] s4_mid;
  wire [      `L2M_ID_W-1:0] s4_mid_early;
  wire  s4_mid_alloc;
  wire  s4_tc_hit;
  wire  s4_tc_pend;
  wire  s4_tc_alloc_ok;
  wire [`WBL_LINE_ATAG_W-1:0] s4_tc_tags;
  wire  s4_sys;
  wire  s4_tc_stale;
  wire  s4_tc_same;
  wire [                15:0] s4_old_ways;

  wire [`L2K_W-1:0] s4_kind = s4_hdr[`L2H_KIND_LSB+:`L2K_W];
  wire [`WBL_TENANT_W-1:0] s4_tenant = s4_hdr[`L2H_TENANT_LSB+:`WBL_TENANT_W];
  wire [4:0] s4_slot = s4_hdr[`L2H_PSLOT_LSB+:5];
  wire [1:0] s4_flits = s4_hdr[`L2H_FLITS_LSB+:2];
  wire s4_pick = (s4_kind == `L2K_PICK);
  wire squash = s4_pick && decide_squash;
  wire commit = s4_pick && !decide_squash;
  wire [1:0] offer_flits = offer_two ? 2'd2 : 2'd1;
  wire taken = offer && s_pick_ready && !(squash && (s4_tenant == offer_tenant));

  wbl_l2_pipe_front u_front (
      .clk            (clk),
      .rst_n          (rst_n),
      .ready          (ready),
      .cfg_way_mask   (cfg_way_mask),
      .cfg_sys_base   (cfg_sys_base),
      .cfg_sys_limit  (cfg_sys_limit),
      .s_pick_valid   (offer),
      .s_pick_ready   (s_pick_ready),
      .s_pick_tenant  (offer_tenant),
      .s_pick_walk    (1'b0),
      .s_pick_slot    (read_reg[offer_tenant]),
      .s_pick_flits   (offer_flits),
      .s_pick_hdr     (s_pick_hdr),
      .s_pick_be      (s_pick_be),
      .s_pick_data    (s_pick_data),
      .s_pick_maint   (1'b0),
      .m_charge_valid (m_charge_valid),
      .m_charge_tenant(m_charge_tenant),
      .slice_id       (slice_id),
      .maint_set      (maint_set),
      .maint_active   (maint_active),
      .maint_select   (maint_select),
      .maint_tenant   (maint_tenant),
      .maint_base     (maint_base),
      .maint_limit    (maint_limit),
      .epoch          (epoch),
      .walk_set       (walk_set),
      .m_walk_take    (m_walk_take),
      .b_flip         (b_flip),
      .d_valid        (d_valid),
      .d_kind         (d_kind),
      .d_amo          (d_amo),
      .d_id           (d_id),
      .d_tenant       (d_tenant),
      .d_local        (d_local),
      .d_with_data    (d_with_data),
      .d_data         (d_data),
      .d_take         (d_take),
      .p_valid        (p_valid),
      .p_local        (p_local),
      .p_index        (p_index),
      .p_take         (p_take),
      .a_valid        (a_valid),
      .a_index        (a_index),
      .a_tenant       (a_tenant),
      .a_rid          (a_rid),
      .a_take         (a_take),
      .b_valid        (b_valid),
      .b_local        (b_local),
      .b_alloc        (b_alloc),
      .b_alloc_id     (b_alloc_id),
      .b_free         (b_free),
      .b_free_local   (b_free_local),
      .b_tca          (b_tca),
      .b_tcu          (b_tcu),
      .sq_valid       (squash),
      .sq_tenant      (s4_tenant),
      .tw_valid       (tw_valid),
      .tw_set         (tw_set),
      .tw_ways        (tw_ways),
      .tw_entry       (tw_entry),
      .tag_rd_en      (tag_rd_en),
      .tag_rd_set     (tag_rd_set),
      .tag_rd_entries (tag_rd_entries),
      .tag_wr_en      (tag_wr_en),
      .tag_wr_set     (tag_wr_set),
      .tag_wr_ways    (tag_wr_ways),
      .tag_wr_entry   (tag_wr_entry),
      .plru_set       (plru_set),
      .plru_bits      (plru_bits),
      .lookup_valid   (lookup_valid),
      .lookup_local   (lookup_local),
      .match_hit      (match_hit),
      .match_id       (match_id),
      .m_tcl_valid    (m_tcl_valid),
      .m_tcl_local    (m_tcl_local),
      .m_tcl_tenant   (m_tcl_tenant),
      .s_tcl_hit      (s_tcl_hit),
      .s_tcl_pending  (s_tcl_pending),
      .s_tcl_alloc_ok (s_tcl_alloc_ok),
      .s_tcl_tags     (s_tcl_tags),
      .s4_hdr         (s4_hdr),
      .s4_be          (s4_be),
      .s4_data        (s4_data),
      .s4_stale       (s4_stale),
      .s4_mstale      (s4_mstale),
      .s4_present     (s4_present),
      .s4_way         (s4_way),
      .s4_entry       (s4_entry),
      .s4_vok         (s4_vok),
      .s4_vway        (s4_vway),
      .s4_ventry      (s4_ventry),
      .s4_mhit        (s4_mhit),
      .s4_mid         (s4_mid),
      .s4_mid_early   (s4_mid_early),
      .s4_mid_alloc   (s4_mid_alloc),
      .s4_tc_hit      (s4_tc_hit),
      .s4_tc_pend     (s4_tc_pend),
      .s4_tc_alloc_ok (s4_tc_alloc_ok),
      .s4_tc_tags     (s4_tc_tags),
      .s4_sys         (s4_sys),
      .s4_tc_stale    (s4_tc_stale),
      .s4_tc_same     (s4_tc_same),
      .s4_old_ways    (s4_old_ways)
  );

  // ingress and commit models
  always @(posedge clk) begin : b_model
    integer t;

    reset_seen_reg <= 1'b1;
    if (!rst_n) begin
      for (t = 0; t < TENANTS; t = t + 1) begin
        read_reg[t]   <= 5'd0;
        oldest_reg[t] <= 5'd0;
      end
    end else begin
      if (taken) begin
        read_reg[offer_tenant] <= advance(read_reg[offer_tenant], offer_flits);
      end
      if (squash) begin
        read_reg[s4_tenant] <= s4_slot;
      end
      if (commit) begin
        oldest_reg[s4_tenant] <= advance(oldest_reg[s4_tenant], s4_flits);
      end
    end
  end

  always @(*) begin
    if (!reset_seen_reg) begin
      assume (!rst_n);
    end

    // the drain sends only installs and answers
    if (d_valid) begin
      assume ((d_kind == `L2K_INSTALL) || (d_kind == `L2K_ANSWER));
    end

    if (reset_seen_reg && rst_n && s4_pick) begin
      assert (s4_slot == oldest_reg[s4_tenant]);
    end
  end

  // a pick squashed behind an older squash of its tenant, then committed after the replay
  reg replayed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      replayed_reg <= 1'b0;
    end else if (squash && (s4_slot != 5'd0)) begin
      replayed_reg <= 1'b1;
    end
  end

  always @(*) begin
    if (reset_seen_reg && rst_n) begin
      cover (replayed_reg && commit && (s4_slot != 5'd0));
    end
  end

endmodule
