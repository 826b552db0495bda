`include "wbl_l2_fields.vh"

module wbl_l2_pipe_front_chk (
    input wire               clk,
    input wire               rst_n,
    input wire               ready,
    input wire               s_pick_ready,
    input wire               sel_bubble,
    input wire               sel_drain,
    input wire               sel_probe,
    input wire               pick_fire,
    input wire               store_next,
    input wire               hold_reg,
    input wire [        2:0] amo_gap_reg,
    input wire [        3:0] s4_kind,
    input wire               pick_request,
    input wire [        2:0] s_pick_tenant,
    input wire               sq_valid,
    input wire [        2:0] sq_tenant,
    input wire               tw_valid,
    input wire [        7:0] tw_set,
    input wire [       15:0] tw_ways,
    input wire               tag_wr_en,
    input wire [        7:0] tag_wr_set,
    input wire [       15:0] tag_wr_ways,
    input wire [`L2E_W-1:0] tag_wr_entry
);

  // one source per slot
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({sel_bubble, sel_drain, sel_probe, pick_fire}))
  else $error("two sources selected in one slot");

  a_no_pick_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !ready |-> !s_pick_ready)
  else $error("pick accepted before the reset walk finished");

  // the slot after a store stays off the data rams
  logic after_store;
  always_ff @(posedge clk) after_store <= rst_n && store_next;

  a_store_gap :
  assert property (@(posedge clk) disable iff (!rst_n) after_store |-> !sel_drain && !sel_probe && !pick_fire)
  else $error("data slot right after a store");

  a_hold_flop :
  assert property (@(posedge clk) disable iff (!rst_n) hold_reg == (after_store || (amo_gap_reg != 3'd0)))
  else $error("slot hold flop disagrees with the store and atomic gaps");

  a_atomic_gap :
  assert property (@(posedge clk) disable iff (!rst_n) (amo_gap_reg != 3'd0) |-> !sel_drain && !sel_probe && !pick_fire)
  else $error("data slot within five slots of an atomic");

  // every slot reaching commit carries a defined kind
  a_commit_kind :
  assert property (@(posedge clk) disable iff (!rst_n) s4_kind <= `L2K_MARKER)
  else $error("undefined slot kind %0d at commit", s4_kind);

  // A request picked in or before the cycle its tenant is squashed used the old read position.
  // It reaches commit as an empty slot, so only a pick made after the rollback commits. The
  // stages carry no stall, so the pick taken four cycles ago is the slot at commit.
  logic       doomed_valid[4];
  logic [2:0] doomed_tenant[4];
  logic       doomed[4];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < 4; k++) begin
        doomed_valid[k] <= 1'b0;
        doomed[k] <= 1'b0;
      end
    end else begin
      doomed_valid[0] <= pick_request;
      doomed_tenant[0] <= s_pick_tenant;
      doomed[0] <= pick_request && sq_valid && (sq_tenant == s_pick_tenant);
      for (int k = 1; k < 4; k++) begin
        doomed_valid[k] <= doomed_valid[k-1];
        doomed_tenant[k] <= doomed_tenant[k-1];
        doomed[k] <= doomed[k-1] ||
            (doomed_valid[k-1] && sq_valid && (sq_tenant == doomed_tenant[k-1]));
      end
    end
  end

  a_squashed_pick_killed :
  assert property (@(posedge clk) disable iff (!rst_n) doomed[3] |-> (s4_kind != `L2K_PICK))
  else $error("pick of tenant %0d taken before its squash reached commit", doomed_tenant[3]);

  cp_squash_cycle_pick :
  cover property (@(posedge clk) disable iff (!rst_n) pick_request && sq_valid && (sq_tenant == s_pick_tenant));

  // Pending bits of the tag ram as written through the port. The write landing in this cycle is
  // folded in, so the array is the state a commit of this cycle must see.
  logic [15:0] pending_ram [0:255];
  logic [15:0] pending_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < 256; s++) pending_ram[s] <= '0;
    end else if (tag_wr_en) begin
      for (int w = 0; w < 16; w++)
        if (tag_wr_ways[w]) pending_ram[tag_wr_set][w] <= tag_wr_entry[`L2E_PEND];
    end
  end

  always_comb begin
    pending_now = pending_ram[tw_set];
    if (tag_wr_en && (tag_wr_set == tw_set)) begin
      for (int w = 0; w < 16; w++)
        if (tag_wr_ways[w]) pending_now[w] = tag_wr_entry[`L2E_PEND];
    end
  end

  // a request never writes a way that a miss holds pending, neither by a hit nor by a second miss
  a_pending_way_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      tw_valid && (s4_kind == `L2K_PICK) |-> ((tw_ways & pending_now) == 16'd0))
  else $error("request at commit writes pending way(s) %h of set %0d", tw_ways & pending_now, tw_set);

endmodule

bind wbl_l2_pipe_front wbl_l2_pipe_front_chk u_wbl_l2_pipe_front_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ready          (ready),
    .s_pick_ready   (s_pick_ready),
    .sel_bubble     (sel_bubble),
    .sel_drain      (sel_drain),
    .sel_probe      (sel_probe),
    .pick_fire      (pick_fire),
    .store_next     (store_next),
    .hold_reg       (hold_reg),
    .amo_gap_reg    (amo_gap_reg),
    .s4_kind        (s4_hdr[3:0]),
    .pick_request   (pick_request),
    .s_pick_tenant  (s_pick_tenant),
    .sq_valid       (sq_valid),
    .sq_tenant      (sq_tenant),
    .tw_valid       (tw_valid),
    .tw_set         (tw_set),
    .tw_ways        (tw_ways),
    .tag_wr_en      (tag_wr_en),
    .tag_wr_set     (tag_wr_set),
    .tag_wr_ways    (tag_wr_ways),
    .tag_wr_entry   (tag_wr_entry)
);
