`include "wbl_defs.vh"

module wbl_slice_ingress_chk (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       s_flit_valid,
    input wire [`WBL_REQ_FLIT_W-1:0] s_flit,
    input wire                       m_pick_valid,
    input wire                       m_pick_ready,
    input wire [  `WBL_TENANT_W-1:0] m_pick_tenant,
    input wire [                4:0] m_pick_slot,
    input wire [                1:0] m_pick_flits,
    input wire                       s_commit_valid,
    input wire [  `WBL_TENANT_W-1:0] s_commit_tenant,
    input wire [                1:0] s_commit_flits,
    input wire                       s_squash_valid,
    input wire [  `WBL_TENANT_W-1:0] s_squash_tenant,
    input wire [                1:0] bank_read,
    input wire [                1:0] bank_write,
    input wire                       stage_valid_reg,
    input wire                       stage_waited_reg,
    input wire                       arrival_to_stage,
    input wire                       stage_written,
    input wire                       s_charge_valid,
    input wire                       m_pick_walk,
    input wire                       m_pick_maint,
    input wire [               74:0] m_pick_hdr,
    input wire [                4:0] s_squash_slot,
    input wire                       m_credit_valid,
    input wire [  `WBL_TENANT_W-1:0] m_credit_tenant,
    input wire [                1:0] m_credit_count,
    input wire [`WBL_NUM_TENANT:0]   deficit_sign,
    input wire                       pick,
    input wire [  `WBL_TENANT_W-1:0] pick_channel,
    input wire [                4:0] pick_pos,
    input wire                       pick_two,
    input wire                       pick_walk,
    input wire                       maint_grant,
    input wire                       pick_space,
    input wire [                4:0] pick_ahead
);

  localparam int CHANNELS = `WBL_NUM_TENANT;
  localparam int DEPTH = `WBL_CHANNEL_FLITS;

  int occupancy[CHANNELS];
  wire [`WBL_TENANT_W-1:0] arrival_tenant = s_flit[`WBL_RQ_TENANT_MSB:`WBL_RQ_TENANT_LSB];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CHANNELS; c++) occupancy[c] <= 0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        occupancy[c] <= occupancy[c] + ((s_flit_valid && arrival_tenant == c) ? 1 : 0) -
            ((s_commit_valid && s_commit_tenant == c) ? int'(s_commit_flits) : 0);
      end
    end
  end

  // the crossbar credits keep every channel within its flit positions
  for (genvar c = 0; c < CHANNELS; c++) begin : g_channel
    a_occupancy :
    assert property (@(posedge clk) disable iff (!rst_n) occupancy[c] >= 0 && occupancy[c] <= DEPTH)
    else $error("ingress: channel %0d holds %0d flits", c, occupancy[c]);
  end

  a_commit_flits :
  assert property (@(posedge clk) disable iff (!rst_n) s_commit_valid |-> (s_commit_flits == 2'd1 || s_commit_flits == 2'd2))
  else $error("ingress: commit of %0d flits", s_commit_flits);

  // one port per bank: a read and a write never meet
  a_bank_port :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_read & bank_write) == 2'b00)
  else $error("ingress: bank read and write in one cycle");

  // the staged flit waits at most one cycle, and an arriving flit always has room
  a_stage_drains :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid_reg && stage_waited_reg |-> stage_written)
  else $error("ingress: staged flit held back twice");

  a_stage_room :
  assert property (@(posedge clk) disable iff (!rst_n) arrival_to_stage |-> (!stage_valid_reg || stage_written))
  else $error("ingress: arriving flit would overwrite the staged flit");

  // a pick stays offered until taken, unless its tenant was squashed in the cycle it was offered
  a_pick_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_pick_valid && !m_pick_ready |=> m_pick_valid ||
      ($past(s_squash_valid) && $past(s_squash_tenant) == $past(m_pick_tenant) && !$past(m_pick_walk) &&
       !$past(m_pick_maint)))
  else $error("ingress: pick withdrawn");

  a_pick_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_pick_valid && !m_pick_ready ##1 m_pick_valid |->
      $stable(
      m_pick_tenant
  ) && $stable(
      m_pick_slot
  ) && $stable(
      m_pick_flits
  ))
  else $error("ingress: pick changed while offered");

  a_no_pick_in_reset :
  assert property (@(posedge clk) !rst_n |=> !m_pick_valid)
  else $error("ingress: pick offered right after reset");

  // Every flit is offered at the pick in arrival order, once, and again only after a squash
  // of its tenant. The source and request ID of each arrival are kept by position.
  localparam int ID_LSB = `WBL_RQ_RID_LSB - `WBL_RQ_PTAG_LSB;

  logic [4:0] arrival_pos[CHANNELS];
  logic [4:0] read_pos[CHANNELS];
  logic [10:0] arrived_id[CHANNELS][DEPTH];
  wire pick_taken = m_pick_valid && m_pick_ready && !m_pick_walk && !m_pick_maint;

  function automatic logic [4:0] advance(input logic [4:0] pos, input logic [1:0] step);
    int index = int'(pos[3:0]) + int'(step);
    return (index >= DEPTH) ? {!pos[4], 4'(index - DEPTH)} : {pos[4], 4'(index)};
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CHANNELS; c++) begin
        arrival_pos[c] <= 5'd0;
        read_pos[c]    <= 5'd0;
      end
    end else begin
      if (s_flit_valid) begin
        arrived_id[arrival_tenant][arrival_pos[arrival_tenant][3:0]] <=
            s_flit[`WBL_RQ_SRC_MSB:`WBL_RQ_RID_LSB];
        arrival_pos[arrival_tenant] <= advance(arrival_pos[arrival_tenant], 2'd1);
      end
      if (pick_taken) begin
        read_pos[m_pick_tenant] <= advance(m_pick_slot, m_pick_flits);
      end
      if (s_squash_valid) begin
        read_pos[s_squash_tenant] <= s_squash_slot;
      end
    end
  end

  a_pick_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) pick_taken |-> m_pick_slot == read_pos[m_pick_tenant])
  else $error("ingress: tenant %0d picked slot %0d, expected %0d", m_pick_tenant, m_pick_slot,
              read_pos[m_pick_tenant]);

  a_pick_flit :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_taken |-> m_pick_hdr[ID_LSB+:11] == arrived_id[m_pick_tenant][m_pick_slot[3:0]])
  else $error("ingress: tenant %0d slot %0d offered another flit", m_pick_tenant, m_pick_slot);

  // Skid model: picks of the arbiter in order, the oldest offered. The reads of a squashed tenant
  // that are in the skid after the squash cycle, including one picked in that cycle, leave in the
  // next one. An entry behind a head that is being removed is offered from the next cycle.
  typedef struct packed {
    logic [`WBL_TENANT_W-1:0] tenant;
    logic [4:0]               slot;
    logic                     two;
    logic                     walk;
    logic                     maint;
    logic                     stale;
  } skid_entry_t;

  skid_entry_t skid[2];
  int skid_count;
  skid_entry_t live[2];
  int live_count;
  int next_count;
  logic head_live;
  wire accepted = m_pick_valid && m_pick_ready;

  always_comb begin
    live_count = 0;
    live[0] = '0;
    live[1] = '0;
    head_live = 1'b0;
    for (int e = 0; e < 2; e++) begin
      if (e < skid_count && !skid[e].stale) begin
        live[live_count[0]] = skid[e];
        live_count++;
        if (e == 0) head_live = 1'b1;
      end
    end
    next_count = live_count - int'(accepted) + int'(pick);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skid_count <= 0;
    end else begin
      skid_entry_t added;
      skid_entry_t kept[2];
      added.tenant = pick_channel;
      added.slot = pick_pos;
      added.two = pick_two;
      added.walk = pick_walk;
      added.maint = maint_grant;
      added.stale = 1'b0;
      if (accepted) begin
        kept[0] = (pick && live_count == 1) ? added : live[1];
        kept[1] = added;
      end else begin
        kept[0] = (pick && live_count == 0) ? added : live[0];
        kept[1] = (pick && live_count == 1) ? added : live[1];
      end
      for (int e = 0; e < 2; e++) begin
        kept[e].stale = s_squash_valid && !kept[e].maint && !kept[e].walk &&
            (kept[e].tenant == s_squash_tenant);
        skid[e] <= kept[e];
      end
      skid_count <= next_count;
    end
  end

  a_skid_room :
  assert property (@(posedge clk) disable iff (!rst_n) next_count <= 2)
  else $error("ingress: pick with a full skid");

  a_skid_space :
  assert property (@(posedge clk) disable iff (!rst_n) pick |-> skid_count < 2)
  else $error("ingress: arbiter ran with both skid entries taken");

  // no pick lost, repeated or reordered through the skid
  a_skid_offer :
  assert property (@(posedge clk) disable iff (!rst_n) m_pick_valid == head_live)
  else $error("ingress: pick offered %0d with %0d live skid entries", m_pick_valid, live_count);

  a_skid_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_pick_valid |-> m_pick_tenant == live[0].tenant && m_pick_slot == live[0].slot &&
      m_pick_flits == (live[0].two ? 2'd2 : 2'd1) && m_pick_maint == live[0].maint &&
      m_pick_walk == live[0].walk)
  else $error("ingress: skid head is tenant %0d slot %0d, expected tenant %0d slot %0d",
              m_pick_tenant, m_pick_slot, live[0].tenant, live[0].slot);

  // two reads of one tenant in the skid follow each other in its channel
  a_skid_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      skid_count == 2 && !skid[1].stale && skid[0].tenant == skid[1].tenant &&
      !skid[0].walk && !skid[0].maint && !skid[1].walk && !skid[1].maint |->
      skid[1].slot == advance(skid[0].slot, skid[0].two ? 2'd2 : 2'd1))
  else $error("ingress: tenant %0d has slots %0d and %0d in the skid", skid[0].tenant,
              skid[0].slot, skid[1].slot);

  a_skid_registered :
  assert property (@(posedge clk) disable iff (!rst_n) pick_space == (skid_count < 2))
  else $error("ingress: arbiter enable is not the skid room at the start of the cycle");

  cp_skid_full :
  cover property (@(posedge clk) disable iff (!rst_n) skid_count == 2);
  cp_skid_squash :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_squash_valid && skid_count == 2 && skid[1].tenant == s_squash_tenant && !skid[1].maint);
  cp_skid_stale :
  cover property (@(posedge clk) disable iff (!rst_n) skid_count != 0 && skid[skid_count-1].stale);

  // each commit returns exactly its flits as credits, one cycle later
  a_credit_return :
  assert property (@(posedge clk) disable iff (!rst_n)
      ##1 m_credit_valid == $past(s_commit_valid) &&
      (!m_credit_valid || (m_credit_tenant == $past(s_commit_tenant) &&
                           m_credit_count == $past(s_commit_flits))))
  else $error("ingress: credits returned do not match the commit");

  cp_walk_charged :
  cover property (@(posedge clk) disable iff (!rst_n) s_charge_valid);
  cp_negative_deficit :
  cover property (@(posedge clk) disable iff (!rst_n) deficit_sign != '0);

  // the registered position one flit ahead of the read position
  wire [4:0] pick_next = (pick_pos[3:0] == `WBL_CHANNEL_FLITS - 1) ? {!pick_pos[4], 4'd0} :
      {pick_pos[4], pick_pos[3:0] + 4'd1};

  a_read_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) pick |-> (pick_ahead == pick_next))
  else $error("read position ahead differs from the read position plus one");

endmodule

bind wbl_slice_ingress wbl_slice_ingress_chk u_wbl_slice_ingress_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_flit_valid    (s_flit_valid),
    .s_flit          (s_flit),
    .m_pick_valid    (m_pick_valid),
    .m_pick_ready    (m_pick_ready),
    .m_pick_tenant   (m_pick_tenant),
    .m_pick_slot     (m_pick_slot),
    .m_pick_flits    (m_pick_flits),
    .s_commit_valid  (s_commit_valid),
    .s_commit_tenant (s_commit_tenant),
    .s_commit_flits  (s_commit_flits),
    .s_squash_valid  (s_squash_valid),
    .s_squash_tenant (s_squash_tenant),
    .bank_read       (bank_read),
    .bank_write      (bank_stage_write | bank_arrival_write),
    .stage_valid_reg (stage_valid_reg),
    .stage_waited_reg(stage_waited_reg),
    .arrival_to_stage(arrival_to_stage),
    .stage_written   (stage_written),
    .s_charge_valid  (s_charge_valid),
    .m_pick_walk     (m_pick_walk),
    .m_pick_maint    (m_pick_maint),
    .m_pick_hdr      (m_pick_hdr),
    .s_squash_slot   (s_squash_slot),
    .m_credit_valid  (m_credit_valid),
    .m_credit_tenant (m_credit_tenant),
    .m_credit_count  (m_credit_count),
    .deficit_sign    ({
      u_drr.deficit_reg[8][11],
      u_drr.deficit_reg[7][11],
      u_drr.deficit_reg[6][11],
      u_drr.deficit_reg[5][11],
      u_drr.deficit_reg[4][11],
      u_drr.deficit_reg[3][11],
      u_drr.deficit_reg[2][11],
      u_drr.deficit_reg[1][11],
      u_drr.deficit_reg[0][11]
    }),
    .pick            (pick),
    .pick_channel    (pick_channel),
    .pick_pos        (pick_pos),
    .pick_two        (pick_two),
    .pick_walk       (pick_walk),
    .maint_grant     (maint_grant),
    .pick_space      (pick_space),
    .pick_ahead      (read_ahead_reg[pick_channel])
);
