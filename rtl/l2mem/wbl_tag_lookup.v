`include "wbl_defs.vh"

module wbl_tag_lookup (
    input wire clk,
    input wire rst_n,

    // lookup in s1
    input  wire                         s_tcl_valid,
    input  wire [`WBL_LOCAL_LINE_W-1:0] s_tcl_local,
    input  wire [    `WBL_TENANT_W-1:0] s_tcl_tenant,
    output wire [                  3:0] m_s1_set,

    // ways of the s1 set
    input wire [  7:0] s_way_valid,
    input wire [  7:0] s_way_pending,
    input wire [167:0] s_way_atag,
    input wire [ 23:0] s_way_owner,
    input wire [  7:0] s_way_clean,
    input wire [  7:0] s_way_fresh,

    // victim slots held by earlier dirty victims
    input wire [`WBL_NUM_TENANT-1:0] s_slot_busy,

    // refusal causes
    input wire [              3:0] s_op_count,
    input wire                     s_op_hold,
    input wire                     s_background_wait,
    input wire                     s_tca_valid,
    input wire [             24:0] s_tca_number,
    input wire [`WBL_TENANT_W-1:0] s_tca_tenant,
    input wire                     s_s5_valid,
    input wire [             24:0] s_s5_number,
    input wire [`WBL_TENANT_W-1:0] s_s5_tenant,

    // shared tag pool: queued write-backs, free tracking entries, room for one more
    input  wire [3:0] s_shared_count,
    input  wire [2:0] s_track_free,
    output wire       m_wb_room,

    // s2 and s3 stages
    output reg                     s2_valid_reg,
    output reg                     s2_refused_reg,
    output reg                     s2_hit_reg,
    output reg                     s2_pending_reg,
    output reg                     s2_alloc_reg,
    output reg [              6:0] s2_index_reg,
    output reg [              4:0] s2_off_reg,
    output reg                     s3_valid_reg,
    output reg                     s3_refused_reg,
    output reg                     s3_hit_reg,
    output reg [              6:0] s3_index_reg,
    output reg [              4:0] s3_off_reg,
    output reg [`WBL_TENANT_W-1:0] s3_tenant_reg,
    output reg [             24:0] s3_tln_reg
);

  `include "wbl_functions.vh"

  localparam WAYS = 8;
  localparam INDEX_W = 7;
  localparam SET_W = 4;
  localparam WAY_W = 3;
  localparam ATAG_W = 21;
  localparam TLN_W = ATAG_W + SET_W;

  // background ops: tag stores and dirty victims, eight in the queue
  localparam [3:0] OP_REFUSE = 4'd5;

  // claims on op-queue room lapse after this many cycles with room and no claimant taking it
  localparam CLAIM_AGE_W = 7;

  // lookups are refused once background work has waited this long for the ram
  localparam STARVE_W = 4;
  localparam [STARVE_W-1:0] STARVE_LIMIT = 4'd8;

  reg  [     STARVE_W-1:0] starve_reg;
  reg  [`WBL_TENANT_W-1:0] s2_tenant_reg;
  reg  [        TLN_W-1:0] s2_tln_reg;
  reg                      s3_alloc_reg;

  // s1 compare
  wire [        SET_W-1:0] l_set;
  wire [        SET_W-1:0] a_set;
  wire [        SET_W-1:0] q_set;
  wire [       ATAG_W-1:0] l_atag;
  wire [        TLN_W-1:0] l_tln;
  reg  [         WAYS-1:0] l_match;
  reg  [         WAYS-1:0] l_tenant_pending;
  wire                     l_hit;
  wire                     l_is_pending;
  wire                     l_conflict;
  wire                     l_refused;
  wire                     l_alloc_ok;
  wire                     starving;
  reg  [        WAY_W-1:0] l_way;

  assign l_set  = wbl_tag_set(s_tcl_local[16:5]);
  assign a_set  = wbl_tag_set(s_tca_number[11:0]);
  assign q_set  = wbl_tag_set(s_s5_number[11:0]);
  assign l_atag = s_tcl_local[29:9];
  assign l_tln  = s_tcl_local[29:5];

  always @(*) begin : b_compare
    integer i;

    l_way = {WAY_W{1'b0}};
    for (i = 0; i < WAYS; i = i + 1) begin
      l_match[i] = (s_way_valid[i] || s_way_pending[i]) && (s_way_atag[i*ATAG_W+:ATAG_W] == l_atag);
      l_tenant_pending[i] = s_way_pending[i]
          && (s_way_owner[i*`WBL_TENANT_W+:`WBL_TENANT_W] == s_tcl_tenant);
      if (l_match[i]) begin
        l_way = i[WAY_W-1:0];
      end
    end
  end

  assign l_hit = |(l_match & s_way_valid);
  assign l_is_pending = |(l_match & s_way_pending);

  // an older request of the same tenant may still allocate another line of this set
  assign l_conflict =
      (s2_valid_reg && s2_alloc_reg && (s2_tenant_reg == s_tcl_tenant)
       && (s2_index_reg[INDEX_W-1:WAY_W] == l_set) && (s2_tln_reg != l_tln))
      || (s3_valid_reg && s3_alloc_reg && (s3_tenant_reg == s_tcl_tenant)
          && (s3_index_reg[INDEX_W-1:WAY_W] == l_set) && (s3_tln_reg != l_tln))
      || (s_tca_valid && (s_tca_tenant == s_tcl_tenant) && (a_set == l_set)
          && (s_tca_number != l_tln))
      || (s_s5_valid && (s_s5_tenant == s_tcl_tenant) && (q_set == l_set)
          && (s_s5_number != l_tln));

  // Op-queue room is claimed in rounds. A tenant refused for room claims it unless it was served
  // in the current round, and while claims are open only claimants are let in, so every tenant
  // waits for at most seven others. Claims lapse if the claimants stop looking up.
  reg  [`WBL_NUM_TENANT-1:0] claim_reg;
  reg  [`WBL_NUM_TENANT-1:0] claim_next;
  reg  [`WBL_NUM_TENANT-1:0] served_reg;
  reg  [`WBL_NUM_TENANT-1:0] served_next;
  reg  [    CLAIM_AGE_W-1:0] claim_age_reg;
  wire                       room_full;
  wire                       room_refused;
  wire                       claim_lapse;

  assign room_full = (s_op_count >= OP_REFUSE);
  assign room_refused = room_full || ((|claim_reg) && !claim_reg[s_tcl_tenant]);
  assign claim_lapse = (&claim_age_reg);

  always @(*) begin
    claim_next  = claim_reg;
    served_next = served_reg;
    if (s_tcl_valid && room_refused && !served_reg[s_tcl_tenant]) begin
      claim_next[s_tcl_tenant] = 1'b1;
    end
    if (s_tcl_valid && !l_refused) begin
      claim_next[s_tcl_tenant] = 1'b0;
      if (claim_reg[s_tcl_tenant]) begin
        served_next[s_tcl_tenant] = 1'b1;
      end
    end
    if (!(|claim_next) || claim_lapse) begin
      claim_next  = {`WBL_NUM_TENANT{1'b0}};
      served_next = {`WBL_NUM_TENANT{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      claim_reg     <= {`WBL_NUM_TENANT{1'b0}};
      served_reg    <= {`WBL_NUM_TENANT{1'b0}};
      claim_age_reg <= {CLAIM_AGE_W{1'b0}};
    end else begin
      claim_reg  <= claim_next;
      served_reg <= served_next;
      if (!(|claim_reg) || room_full || (s_tcl_valid && !l_refused) || claim_lapse) begin
        claim_age_reg <= {CLAIM_AGE_W{1'b0}};
      end else begin
        claim_age_reg <= claim_age_reg + 1'b1;
      end
    end
  end

  // A hit line may be evicted by an allocation of its set in S2 to S5 before the request's tag
  // store reaches S5, and the store then writes the old copy back through the shared tag pool.
  // Such a lookup claims an entry of the pool until its S5, and it is refused while the pool has
  // none left, so the redirected store never waits for one at the head of the op queue.
  wire l_wb_risk =
      (s2_valid_reg && s2_alloc_reg && (s2_index_reg[INDEX_W-1:WAY_W] == l_set))
      || (s3_valid_reg && s3_alloc_reg && (s3_index_reg[INDEX_W-1:WAY_W] == l_set))
      || (s_tca_valid && (a_set == l_set)) || (s_s5_valid && (q_set == l_set));

  assign l_refused  = starving || room_refused || s_op_hold || l_conflict ||
      (l_wb_risk && !m_wb_room);
  // A way must be left that is neither pending nor freshly filled, and a tenant whose victim slot
  // is held also needs it clean.
  assign l_alloc_ok = !l_hit && !l_is_pending && !(|l_tenant_pending) &&
      !(&(s_way_pending | s_way_fresh)) &&
      (!s_slot_busy[s_tcl_tenant] || (|(s_way_clean & ~s_way_pending & ~s_way_fresh)));

  assign m_s1_set   = l_set;

  // background starvation count
  always @(posedge clk) begin
    if (!rst_n) begin
      starve_reg <= {STARVE_W{1'b0}};
    end else if (!s_background_wait) begin
      starve_reg <= {STARVE_W{1'b0}};
    end else if (!starving) begin
      starve_reg <= starve_reg + 1'b1;
    end
  end

  assign starving = (starve_reg >= STARVE_LIMIT);

  // s2 and s3
  reg [3:0] claim_stage_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      claim_stage_reg <= 4'b0000;
    end else begin
      s2_valid_reg <= s_tcl_valid;
      s3_valid_reg <= s2_valid_reg;
      claim_stage_reg <= {claim_stage_reg[2:0], s_tcl_valid && l_wb_risk && l_hit && !l_refused};
    end
  end

  wire [4:0] wb_claimed = {1'b0, s_shared_count} + {4'd0, claim_stage_reg[0]} +
      {4'd0, claim_stage_reg[1]} + {4'd0, claim_stage_reg[2]} + {4'd0, claim_stage_reg[3]};
  assign m_wb_room = wb_claimed < {2'b00, s_track_free};

  always @(posedge clk) begin
    s2_refused_reg <= l_refused;
    s2_hit_reg     <= l_hit && !l_refused;
    s2_pending_reg <= l_is_pending && !l_refused;
    s2_alloc_reg   <= l_alloc_ok && !l_refused;
    s2_index_reg   <= {l_set, l_way};
    s2_off_reg     <= s_tcl_local[4:0];
    s2_tenant_reg  <= s_tcl_tenant;
    s2_tln_reg     <= l_tln;
    s3_refused_reg <= s2_refused_reg;
    s3_alloc_reg   <= s2_alloc_reg;
    s3_hit_reg     <= s2_hit_reg;
    s3_index_reg   <= s2_index_reg;
    s3_off_reg     <= s2_off_reg;
    s3_tenant_reg  <= s2_tenant_reg;
    s3_tln_reg     <= s2_tln_reg;
  end

endmodule
