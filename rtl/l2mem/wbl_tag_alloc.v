`include "wbl_defs.vh"

module wbl_tag_alloc (
    input wire clk,
    input wire rst_n,

    // allocation from the commit stage, decided in s4
    input wire                         s_tca_valid,
    input wire [`WBL_LOCAL_LINE_W-1:0] s_tca_local,
    input wire [    `WBL_TENANT_W-1:0] s_tca_tenant,
    input wire [       `WBL_RID_W-1:0] s_tca_id,
    output wire [                 3:0] m_s4_set,

    // ways of the s4 set
    input wire [  7:0] s_way_valid,
    input wire [  7:0] s_way_pending,
    input wire [  7:0] s_way_used,
    input wire [  7:0] s_way_dirty,
    input wire [  7:0] s_way_dirty_line,
    input wire [  7:0] s_way_protect,
    input wire [  7:0] s_way_fresh,
    input wire [167:0] s_way_atag,

    // line state seen by the allocation in s5
    input wire [127:0] s_line_valid,
    input wire [127:0] s_line_pending,
    input wire [127:0] s_line_dirty,
    input wire         s_joins_full,

    // s5 actions
    output reg                          m_valid_reg,
    output reg  [                 24:0] m_number_reg,
    output reg  [    `WBL_TENANT_W-1:0] m_tenant_reg,
    output reg  [       `WBL_RID_W-1:0] m_id_reg,
    output wire [                  6:0] m_index,
    output wire                         m_alloc,
    output wire                         m_dirty_victim,
    output wire                         m_join,
    output wire [                  6:0] m_join_index,
    output wire                         m_imm,
    output wire                         m_imm_error,
    output wire                         m_aged_set,
    output wire [                  6:0] m_aged_index,

    // victim slots
    input  wire                       s_release_valid,
    input  wire [  `WBL_TENANT_W-1:0] s_release_tenant,
    input  wire [`WBL_NUM_TENANT-1:0] s_slot_free,
    output wire [`WBL_NUM_TENANT-1:0] m_slot_busy,
    output wire [`WBL_NUM_TENANT-1:0] m_slot_freed
);

  `include "wbl_functions.vh"

  localparam WAYS = 8;
  localparam WAY_W = 3;
  localparam SET_W = 4;
  localparam ATAG_W = 21;
  localparam TLN_W = 25;

  // s4 set and the allocation of s5 in it
  wire [ SET_W-1:0] d_set;
  wire [ATAG_W-1:0] d_atag;
  wire [      4:0] unused_tca_off;
  reg  [ SET_W-1:0] q_set_reg;
  reg  [ WAY_W-1:0] q_way_reg;
  reg               q_take_reg;
  wire              q_same_set;

  assign d_set          = wbl_tag_set(s_tca_local[16:5]);
  assign d_atag         = s_tca_local[29:9];
  assign unused_tca_off = s_tca_local[4:0];
  assign m_s4_set       = d_set;
  assign q_same_set     = m_valid_reg && q_take_reg && (q_set_reg == d_set);

  // The way that the allocation in s5 takes is seen as pending with its new tag line, because
  // its state is written only at the end of this cycle.
  reg [WAYS-1:0] d_valid;
  reg [WAYS-1:0] d_pending;
  reg [WAYS-1:0] d_used;
  reg [WAYS-1:0] d_dirty;
  reg [WAYS-1:0] d_dirty_line;
  reg [WAYS-1:0] d_fresh;
  reg [WAYS-1:0] d_present;
  reg [WAYS-1:0] d_waiting;
  reg [WAY_W-1:0] d_wait_way;

  always @(*) begin : b_ways
    integer i;
    reg taken;
    reg match;

    d_wait_way = {WAY_W{1'b0}};
    for (i = 0; i < WAYS; i = i + 1) begin
      taken = q_same_set && (q_way_reg == i[WAY_W-1:0]);
      match = taken ? (m_number_reg[TLN_W-1:SET_W] == d_atag)
                    : (s_way_atag[i*ATAG_W+:ATAG_W] == d_atag);
      d_valid[i] = s_way_valid[i] && !taken;
      d_pending[i] = s_way_pending[i] || taken;
      d_used[i] = s_way_used[i] || taken;
      d_dirty[i] = s_way_dirty[i] && !taken;
      d_dirty_line[i] = s_way_dirty_line[i] && !taken;
      d_fresh[i] = s_way_fresh[i] && !taken;
      d_present[i] = d_valid[i] && match;
      d_waiting[i] = d_pending[i] && match;
      if (d_waiting[i]) begin
        d_wait_way = i[WAY_W-1:0];
      end
    end
  end

  // way choice
  wire           victim_dirty;
  wire [WAY_W:0] d_victim;
  wire [WAY_W:0] d_victim_aged;
  wire           d_slot_wait;
  wire           claim_valid;

  wbl_tag_victim u_victim (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_way_valid     (d_valid),
      .s_way_pending   (d_pending),
      .s_way_used      (d_used),
      .s_way_dirty     (d_dirty),
      .s_way_dirty_line(d_dirty_line),
      .s_way_protect   (s_way_protect),
      .s_way_fresh     (d_fresh),
      .s_alloc_tenant  (s_tca_tenant),
      .s_claim_ahead   (m_valid_reg && q_take_reg && victim_dirty),
      .s_claim_tenant  (m_tenant_reg),
      .m_victim        (d_victim),
      .m_victim_aged   (d_victim_aged),
      .m_slot_wait     (d_slot_wait),
      .s_claim_valid   (claim_valid),
      .s_release_valid (s_release_valid),
      .s_release_tenant(s_release_tenant),
      .s_slot_free     (s_slot_free),
      .m_slot_busy     (m_slot_busy),
      .m_slot_freed    (m_slot_freed)
  );

  // s5 registers
  reg              q_present_reg;
  reg              q_waiting_reg;
  reg  [WAY_W-1:0] q_wait_way_reg;
  reg  [  WAY_W:0] q_aged_reg;
  reg              q_slot_wait_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid_reg <= 1'b0;
    end else begin
      m_valid_reg <= s_tca_valid;
    end
  end

  always @(posedge clk) begin
    if (s_tca_valid) begin
      m_number_reg    <= s_tca_local[29:5];
      m_tenant_reg    <= s_tca_tenant;
      m_id_reg        <= s_tca_id;
      q_set_reg       <= d_set;
      q_way_reg       <= d_victim[WAY_W-1:0];
      q_take_reg      <= !(|d_present) && !(|d_waiting) && d_victim[WAY_W];
      q_present_reg   <= |d_present;
      q_waiting_reg   <= |d_waiting;
      q_wait_way_reg  <= d_wait_way;
      q_aged_reg      <= d_victim_aged;
      q_slot_wait_reg <= d_slot_wait;
    end
  end

  // A way found pending in s4 may have been filled since, and the allocation then completes at
  // once and its mshr finds the line at its install. A way found clean may have taken a tag store
  // since, and it is not taken while the tenant's slot is held, so the allocation completes at
  // once as well.
  wire wait_live;
  wire slot_fail;

  assign m_index        = {q_set_reg, q_way_reg};
  assign m_join_index   = {q_set_reg, q_wait_way_reg};
  assign wait_live      = s_line_pending[m_join_index];
  assign victim_dirty   = s_line_valid[m_index] && s_line_dirty[m_index];
  assign slot_fail      = q_take_reg && victim_dirty && m_slot_busy[m_tenant_reg];

  assign m_alloc        = m_valid_reg && q_take_reg && !slot_fail;
  assign m_dirty_victim = m_alloc && victim_dirty;
  assign m_join         = m_valid_reg && q_waiting_reg && wait_live && !s_joins_full;
  assign m_imm          = m_valid_reg && !m_alloc && !m_join;
  assign m_imm_error    = !q_present_reg && !q_waiting_reg && !q_slot_wait_reg && !slot_fail;
  assign claim_valid    = m_dirty_victim;

  // the way that recency alone would have chosen, when it is dirty and another was taken
  assign m_aged_index   = {q_set_reg, q_aged_reg[WAY_W-1:0]};
  assign m_aged_set     = m_alloc && q_aged_reg[WAY_W] && (q_aged_reg[WAY_W-1:0] != q_way_reg) &&
      s_line_valid[m_aged_index] && s_line_dirty[m_aged_index];

endmodule
