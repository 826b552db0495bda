`include "wbl_defs.vh"
`include "wbl_l2_fields.vh"

module wbl_l2_sys (
    input wire clk,
    input wire rst_n,

    // slot at commit
    input wire [       `L2K_W-1:0] s4_kind,
    input wire [`WBL_TENANT_W-1:0] s4_tenant,
    input wire [    `WBL_OP_W-1:0] s4_op,
    input wire [   `WBL_SEM_W-1:0] s4_sem,
    input wire [ `WBL_SCOPE_W-1:0] s4_scope,
    input wire [              7:0] s4_set,
    input wire                     s4_stale,
    input wire [             15:0] s4_old_ways,
    input wire                     s_commit_valid,
    input wire                     s_squash_valid,

    // system write order from the write-back buffer
    input wire [`WBL_NUM_TENANT*8-1:0] sys_accepted_seq,
    input wire [`WBL_NUM_TENANT*8-1:0] sys_done_seq,
    input wire                         s5_wbb_valid,
    input wire                         s5_wbb_sys,
    input wire [    `WBL_TENANT_W-1:0] s5_wbb_tenant,
    input wire                         s5_amo_wbb,
    input wire [    `WBL_TENANT_W-1:0] s5_amo_tenant,
    input wire                         s6_wbb_valid,
    input wire                         s6_wbb_amo,
    input wire                         s6_wbb_sys,
    input wire [    `WBL_TENANT_W-1:0] s6_wbb_tenant,

    // release markers
    output wire [`WBL_NUM_TENANT-1:0] release_ready,
    output wire [`WBL_NUM_TENANT-1:0] release_wake,
    input  wire [`WBL_NUM_TENANT-1:0] through_busy,

    // epoch flip from commit
    input  wire                       s_flip_valid,
    output wire [`WBL_NUM_TENANT-1:0] epoch,
    output wire [`WBL_NUM_TENANT-1:0] walk_busy,

    // walk steps
    output wire [  `WBL_NUM_TENANT-1:0] walk_request,
    output wire [  `WBL_NUM_TENANT-1:0] walk_again,
    output wire [`WBL_NUM_TENANT*8-1:0] walk_set,
    input  wire                         s_walk_take,
    input  wire [    `WBL_TENANT_W-1:0] s_walk_take_tenant,
    output wire                         m_clear_valid,
    output wire [                 15:0] m_clear_ways,

    // set whose picks are held for a walk
    output wire       m_hold_valid,
    output wire [7:0] m_hold_set
);

  localparam TN = `WBL_NUM_TENANT;
  localparam SEQ_W = 8;
  localparam WALK_COUNT_W = 3;
  localparam [WALK_COUNT_W-1:0] WALK_DEPTH = 3'd4;
  localparam [2:0] STALE_LIMIT = 3'd4;

  wire release_marker = (s4_kind == `L2K_PICK) && (s4_op == `WBL_OP_MARKER) &&
      (s4_sem == `WBL_SEM_RELEASE) && (s4_scope == `WBL_SCOPE_SYS);
  wire walk_step = (s4_kind == `L2K_WALK);

  reg [TN-1:0] release_wait_reg;
  reg [TN-1:0] through_last_reg;
  reg [TN-1:0] amo_pending_reg;
  reg [SEQ_W-1:0] release_target_reg[0:TN-1];
  reg [TN-1:0] epoch_reg;
  reg [TN-1:0] walk_busy_reg;
  reg [WALK_COUNT_W-1:0] walk_count_reg[0:TN-1];
  reg [8:0] walk_next_reg[0:TN-1];
  wire [TN-1:0] walk_inflight;
  wire [TN-1:0] walk_full;
  reg [2:0] stale_count_reg[0:TN-1];
  reg [7:0] stale_set_reg[0:TN-1];
  wire [TN-1:0] hold_want;
  wire [TN-1:0] rewinding;
  reg hold_valid_reg;
  reg [`WBL_TENANT_W-1:0] hold_tenant_reg;
  reg [7:0] hold_set_reg;

  // a step that met a newer tag write of its set reads the set again
  wire step_done = walk_step && !s4_stale;

  assign m_clear_valid = step_done && (s4_old_ways != 16'd0);
  assign m_clear_ways = s4_old_ways;

  genvar g;
  generate
    for (g = 0; g < TN; g = g + 1) begin : g_tenant
      wire [SEQ_W-1:0] accepted = sys_accepted_seq[g*SEQ_W+:SEQ_W];
      wire [SEQ_W-1:0] done = sys_done_seq[g*SEQ_W+:SEQ_W];

      // system writes performed but not yet pushed
      wire store_s5 = s5_wbb_valid && s5_wbb_sys && (s5_wbb_tenant == g);
      wire store_push = s6_wbb_valid && !s6_wbb_amo && s6_wbb_sys && (s6_wbb_tenant == g);
      wire amo_s5 = s5_amo_wbb && s5_wbb_sys && (s5_amo_tenant == g);
      wire amo_push = s6_wbb_valid && s6_wbb_amo && s6_wbb_sys && (s6_wbb_tenant == g);
      wire [SEQ_W-1:0] in_flight = {{(SEQ_W - 1) {1'b0}}, store_s5} +
          {{(SEQ_W - 1) {1'b0}}, store_push} + {{(SEQ_W - 1) {1'b0}}, amo_s5} +
          {{(SEQ_W - 1) {1'b0}}, amo_pending_reg[g]};
      wire [SEQ_W-1:0] live = accepted + in_flight;

      // A parked atomic takes its place in the write order only when it is performed, so the
      // target follows the counters while one of the tenant is parked. Its slot frees at the
      // commit of its answer slot, a cycle before the atomic counts in S5, so the target also
      // follows them in the cycle after the last slot frees.
      wire follow = through_busy[g] || through_last_reg[g];
      wire [SEQ_W-1:0] held_behind = release_target_reg[g] - done;
      wire [SEQ_W-1:0] base_behind = accepted - done;
      wire mine = (s4_tenant == g);

      // The writes in flight from S5 and S6 arrive late, so the check is formed for each of
      // their counts (zero to four) and the count only selects one. With k in flight the
      // target is reached when base_behind lies in [128 - k, 256 - k], decoded from its bits.
      wire [3:0] flying = {store_s5, store_push, amo_s5, amo_pending_reg[g]};
      wire base_sign = base_behind[SEQ_W-1];
      wire base_top = &base_behind[SEQ_W-2:2];
      wire [1:0] base_low = base_behind[1:0];
      reg [4:0] live_caught_up;
      reg live_ready;

      always @(*) begin
        live_caught_up[0] = base_sign || (base_behind == {SEQ_W{1'b0}});
        live_caught_up[1] = base_sign || (base_top && (&base_low));
        live_caught_up[2] = base_sign ? !(base_top && (&base_low)) : (base_top && base_low[1]);
        live_caught_up[3] = base_sign ? !(base_top && base_low[1]) : (base_top && (|base_low));
        live_caught_up[4] = base_sign ? !(base_top && (|base_low)) : base_top;
        case (flying)
          4'b0000: live_ready = live_caught_up[0];
          4'b0001, 4'b0010, 4'b0100, 4'b1000: live_ready = live_caught_up[1];
          4'b0111, 4'b1011, 4'b1101, 4'b1110: live_ready = live_caught_up[3];
          4'b1111: live_ready = live_caught_up[4];
          default: live_ready = live_caught_up[2];
        endcase
      end

      wire held_ready = held_behind[SEQ_W-1] || (held_behind == {SEQ_W{1'b0}});

      assign release_ready[g] = !through_busy[g] &&
          ((release_wait_reg[g] && !follow) ? held_ready : live_ready);
      assign release_wake[g] = release_wait_reg[g] && release_ready[g];

      // the target is taken at the marker's first squash
      always @(posedge clk) begin
        if (!rst_n) begin
          release_wait_reg[g] <= 1'b0;
          release_target_reg[g] <= {SEQ_W{1'b0}};
        end else if (release_marker && mine && s_commit_valid) begin
          release_wait_reg[g] <= 1'b0;
        end else if (release_marker && mine && s_squash_valid && !release_wait_reg[g]) begin
          release_wait_reg[g] <= 1'b1;
          release_target_reg[g] <= live;
        end else if (release_wait_reg[g] && follow) begin
          release_target_reg[g] <= live;
        end
      end

      // one atomic at a time runs from S5 to its push
      always @(posedge clk) begin
        if (!rst_n) begin
          amo_pending_reg[g] <= 1'b0;
          through_last_reg[g] <= 1'b0;
        end else begin
          if (amo_s5) begin
            amo_pending_reg[g] <= 1'b1;
          end else if (amo_push) begin
            amo_pending_reg[g] <= 1'b0;
          end
          through_last_reg[g] <= through_busy[g];
        end
      end

      // epoch and walk
      wire take = s_walk_take && (s_walk_take_tenant == g);
      wire back = walk_step && mine;
      wire rewind = back && s4_stale && ({1'b0, s4_set} < walk_next_reg[g]);

      always @(posedge clk) begin
        if (!rst_n) begin
          epoch_reg[g] <= 1'b0;
          walk_busy_reg[g] <= 1'b0;
          walk_next_reg[g] <= 9'd0;
        end else if (s_flip_valid && mine) begin
          epoch_reg[g] <= !epoch_reg[g];
          walk_busy_reg[g] <= 1'b1;
          walk_next_reg[g] <= 9'd0;
        end else begin
          // Steps run in order, so a stale step restarts the walk at its own set. Later steps
          // already in flight still clear their sets, and those sets are read once more.
          if (rewind) begin
            walk_next_reg[g] <= {1'b0, s4_set};
          end else if (take) begin
            walk_next_reg[g] <= walk_next_reg[g] + 9'd1;
          end
          if (walk_next_reg[g][8] && !walk_inflight[g]) begin
            walk_busy_reg[g] <= 1'b0;
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          walk_count_reg[g] <= {WALK_COUNT_W{1'b0}};
        end else begin
          walk_count_reg[g] <= walk_count_reg[g] + {{(WALK_COUNT_W - 1) {1'b0}}, take} -
              {{(WALK_COUNT_W - 1) {1'b0}}, back};
        end
      end

      assign walk_inflight[g] = (walk_count_reg[g] != {WALK_COUNT_W{1'b0}});
      assign walk_full[g] = (walk_count_reg[g] == WALK_DEPTH);
      assign walk_request[g] = walk_busy_reg[g] && !walk_next_reg[g][8] && !walk_full[g];
      // room for a second step behind one that has been granted and not yet taken
      assign walk_again[g] = walk_busy_reg[g] && (walk_next_reg[g] < 9'd255) &&
          (walk_count_reg[g] < WALK_DEPTH - 3'd1);
      assign walk_set[g*8+:8] = walk_next_reg[g][7:0];

      // rewinds of one set in a row
      wire restart = s_flip_valid && mine;
      wire same_set = (s4_set == stale_set_reg[g]);

      always @(posedge clk) begin
        if (!rst_n || restart) begin
          stale_count_reg[g] <= 3'd0;
          stale_set_reg[g]   <= 8'd0;
        end else if (rewinding[g]) begin
          stale_set_reg[g] <= s4_set;
          if (!same_set) begin
            stale_count_reg[g] <= 3'd1;
          end else if (stale_count_reg[g] != STALE_LIMIT) begin
            stale_count_reg[g] <= stale_count_reg[g] + 3'd1;
          end
        end else if (back && !s4_stale && same_set) begin
          stale_count_reg[g] <= 3'd0;
        end
      end

      assign hold_want[g] = walk_busy_reg[g] && (stale_count_reg[g] == STALE_LIMIT);
      assign rewinding[g] = rewind;
    end
  endgenerate

  // One set is held at a time. The tenant whose walk rewound four times in a row at a set holds
  // the picks to it until its step there finds no newer tag write, and a second tenant waits.
  reg hold_claim;
  reg [`WBL_TENANT_W-1:0] hold_claim_tenant;
  integer t;

  always @(*) begin
    hold_claim = 1'b0;
    hold_claim_tenant = {`WBL_TENANT_W{1'b0}};
    for (t = TN - 1; t >= 0; t = t - 1) begin
      if (hold_want[t]) begin
        hold_claim = 1'b1;
        hold_claim_tenant = t[`WBL_TENANT_W-1:0];
      end
    end
  end

  wire hold_end = (walk_step && (s4_tenant == hold_tenant_reg) && !s4_stale &&
      (s4_set == hold_set_reg)) || !walk_busy_reg[hold_tenant_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg  <= 1'b0;
      hold_tenant_reg <= {`WBL_TENANT_W{1'b0}};
      hold_set_reg    <= 8'd0;
    end else if (hold_valid_reg) begin
      if (hold_end) begin
        hold_valid_reg <= 1'b0;
      end
    end else if (hold_claim) begin
      hold_valid_reg  <= 1'b1;
      hold_tenant_reg <= hold_claim_tenant;
      hold_set_reg    <= stale_set_reg[hold_claim_tenant];
    end
  end

  assign m_hold_valid = hold_valid_reg;
  assign m_hold_set = hold_set_reg;

  assign epoch = epoch_reg;
  assign walk_busy = walk_busy_reg;

endmodule
