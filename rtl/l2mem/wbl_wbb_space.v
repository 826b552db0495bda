`include "wbl_defs.vh"

module wbl_wbb_space (
    input wire clk,
    input wire rst_n,

    input wire [`WBL_NUM_TENANT*`WBL_QUOTA_W-1:0] cfg_quota,

    // entries taken
    input wire                     s_reserve_valid,
    input wire [`WBL_TENANT_W-1:0] s_reserve_tenant,
    input wire                     s_tag_take,
    input wire [              4:0] s_tag_take_pool,

    // entries returned
    input wire       s_buf_free,
    input wire [4:0] s_buf_free_pool,
    input wire       s_track_free,
    input wire [4:0] s_track_free_pool,

    output wire [`WBL_NUM_TENANT-1:0] m_space_ok,
    output wire [`WBL_NUM_TENANT-1:0] m_tenant_busy,
    output wire                       m_tag_room,
    output wire [              2:0] m_tag_track_free,
    output wire [`WBL_NUM_TENANT-1:0] m_tag_slot_free
);

  localparam TENANTS = `WBL_NUM_TENANT;
  localparam POOLS = TENANTS + 1;
  localparam POOL_W = 5;
  localparam [3:0] TAG_INDEX = 4'd8;

  // pools: one buffer and four tracking entries per tenant, the rest shared, and two buffer
  // and four tracking entries of their own for tag-line write-backs. Each tenant also has a slot
  // of one buffer and one tracking entry for its dirty tag-cache victims (pool 16 + tenant).
  localparam BUF_CNT_W = 5;
  localparam TT_CNT_W = 7;
  localparam [BUF_CNT_W-1:0] BUF_SHARED = 5'd6;
  localparam [BUF_CNT_W-1:0] BUF_TAG = 5'd2;
  localparam [TT_CNT_W-1:0] TT_SHARED = 7'd64;
  localparam [TT_CNT_W-1:0] TT_RESERVED = 7'd4;
  localparam [TT_CNT_W-1:0] TT_TAG = 7'd4;

  genvar gi;

  // The reservation from commit is counted one cycle late, so it never reaches the shared sums
  // in the cycle it is made. The flags are registered for the counts without it, for the counts
  // with one more entry of another tenant and for one more entry of the tenant itself, and the
  // registered reservation selects among them. The flags therefore stay exact.
  reg                     reserve_valid_reg;
  reg [`WBL_TENANT_W-1:0] reserve_tenant_reg;

  reg [BUF_CNT_W-1:0] buf_count_reg  [0:POOLS-1];
  reg [BUF_CNT_W-1:0] buf_count_next [0:POOLS-1];
  reg [ TT_CNT_W-1:0] tt_count_reg   [0:POOLS-1];
  reg [ TT_CNT_W-1:0] tt_count_next  [0:POOLS-1];
  reg [BUF_CNT_W-1:0] buf_shared_next;
  reg [ TT_CNT_W-1:0] tt_shared_next;
  reg [ TT_CNT_W-1:0] quota;

  // flags for the next cycle
  reg [TENANTS-1:0] buf_ok_next;
  reg [TENANTS-1:0] buf_ok_after_other_next;
  reg [TENANTS-1:0] track_ok_next;
  reg [TENANTS-1:0] track_ok_after_other_next;
  reg [TENANTS-1:0] ok_after_own_next;
  reg [TENANTS-1:0] buf_shares_next;
  reg [TENANTS-1:0] track_shares_next;

  reg [TENANTS-1:0] buf_ok_reg;
  reg [TENANTS-1:0] buf_ok_after_other_reg;
  reg [TENANTS-1:0] track_ok_reg;
  reg [TENANTS-1:0] track_ok_after_other_reg;
  reg [TENANTS-1:0] ok_after_own_reg;
  reg [TENANTS-1:0] buf_shares_reg;
  reg [TENANTS-1:0] track_shares_reg;

  // changes of the shared use
  reg  [TENANTS-1:0] buf_over;
  reg  [TENANTS-1:0] track_over;
  reg  [BUF_CNT_W-1:0] buf_shared_reg;
  reg  [ TT_CNT_W-1:0] tt_shared_reg;
  wire buf_free_tenant = s_buf_free && (s_buf_free_pool[POOL_W-1:POOL_W-2] == 2'b00);
  wire track_free_tenant = s_track_free && (s_track_free_pool[POOL_W-1:POOL_W-2] == 2'b00);
  wire buf_same = buf_free_tenant && (s_buf_free_pool[`WBL_TENANT_W-1:0] == reserve_tenant_reg);
  wire track_same = track_free_tenant && (s_track_free_pool[`WBL_TENANT_W-1:0] == reserve_tenant_reg);
  wire buf_shared_up = reserve_valid_reg && buf_shares_reg[reserve_tenant_reg] && !buf_same;
  wire track_shared_up = reserve_valid_reg && track_shares_reg[reserve_tenant_reg] && !track_same;
  wire buf_shared_down = buf_free_tenant && buf_over[s_buf_free_pool[`WBL_TENANT_W-1:0]] &&
      !(reserve_valid_reg && buf_same);
  wire track_shared_down = track_free_tenant && track_over[s_track_free_pool[`WBL_TENANT_W-1:0]] &&
      !(reserve_valid_reg && track_same);

  always @(*) begin : b_over
    integer i;

    for (i = 0; i < TENANTS; i = i + 1) begin
      buf_over[i]   = (buf_count_reg[i] > 5'd1);
      track_over[i] = (tt_count_reg[i] > TT_RESERVED);
    end
  end

  always @(*) begin : b_count
    integer i;

    for (i = 0; i < POOLS; i = i + 1) begin
      buf_count_next[i] = buf_count_reg[i];
      tt_count_next[i]  = tt_count_reg[i];
      if (reserve_valid_reg && ({2'b00, reserve_tenant_reg} == i[POOL_W-1:0])) begin
        buf_count_next[i] = buf_count_next[i] + 1'b1;
        tt_count_next[i]  = tt_count_next[i] + 1'b1;
      end
      if (s_tag_take && !s_tag_take_pool[POOL_W-1] && (i == POOLS - 1)) begin
        buf_count_next[i] = buf_count_next[i] + 1'b1;
        tt_count_next[i]  = tt_count_next[i] + 1'b1;
      end
      if (s_buf_free && (s_buf_free_pool == i[POOL_W-1:0])) begin
        buf_count_next[i] = buf_count_next[i] - 1'b1;
      end
      if (s_track_free && (s_track_free_pool == i[POOL_W-1:0])) begin
        tt_count_next[i] = tt_count_next[i] - 1'b1;
      end
    end
    // shared use is every entry a tenant holds beyond its reserved ones, kept as a running count
    buf_shared_next = buf_shared_reg + {{(BUF_CNT_W - 1) {1'b0}}, buf_shared_up} -
        {{(BUF_CNT_W - 1) {1'b0}}, buf_shared_down};
    tt_shared_next = tt_shared_reg + {{(TT_CNT_W - 1) {1'b0}}, track_shared_up} -
        {{(TT_CNT_W - 1) {1'b0}}, track_shared_down};
    for (i = 0; i < TENANTS; i = i + 1) begin
      quota = cfg_quota[i*`WBL_QUOTA_W+:`WBL_QUOTA_W];
      // a further entry of this tenant comes from the shared pool
      buf_shares_next[i] = (buf_count_next[i] != {BUF_CNT_W{1'b0}});
      track_shares_next[i] = (tt_count_next[i] >= TT_RESERVED);
      buf_ok_next[i] = !buf_shares_next[i] || (buf_shared_next < BUF_SHARED);
      buf_ok_after_other_next[i] = !buf_shares_next[i] || (buf_shared_next < BUF_SHARED - 5'd1);
      track_ok_next[i] = (tt_count_next[i] < quota) &&
          ((tt_count_next[i] < TT_RESERVED) || (tt_shared_next < TT_SHARED));
      track_ok_after_other_next[i] = (tt_count_next[i] < quota) &&
          ((tt_count_next[i] < TT_RESERVED) || (tt_shared_next < TT_SHARED - 7'd1));
      ok_after_own_next[i] =
          ((buf_shared_next + {{(BUF_CNT_W - 1) {1'b0}}, buf_shares_next[i]}) < BUF_SHARED) &&
          ((tt_count_next[i] + 7'd1) < quota) &&
          (((tt_count_next[i] + 7'd1) < TT_RESERVED) ||
           ((tt_shared_next + {{(TT_CNT_W - 1) {1'b0}}, track_shares_next[i]}) < TT_SHARED));
    end
  end

  always @(posedge clk) begin : b_store
    integer i;

    if (!rst_n) begin
      for (i = 0; i < POOLS; i = i + 1) begin
        buf_count_reg[i] <= {BUF_CNT_W{1'b0}};
        tt_count_reg[i]  <= {TT_CNT_W{1'b0}};
      end
      reserve_valid_reg <= 1'b0;
      reserve_tenant_reg <= {`WBL_TENANT_W{1'b0}};
      buf_shared_reg <= {BUF_CNT_W{1'b0}};
      tt_shared_reg <= {TT_CNT_W{1'b0}};
      buf_ok_reg <= {TENANTS{1'b0}};
      buf_ok_after_other_reg <= {TENANTS{1'b0}};
      track_ok_reg <= {TENANTS{1'b0}};
      track_ok_after_other_reg <= {TENANTS{1'b0}};
      ok_after_own_reg <= {TENANTS{1'b0}};
      buf_shares_reg <= {TENANTS{1'b0}};
      track_shares_reg <= {TENANTS{1'b0}};
    end else begin
      for (i = 0; i < POOLS; i = i + 1) begin
        buf_count_reg[i] <= buf_count_next[i];
        tt_count_reg[i]  <= tt_count_next[i];
      end
      reserve_valid_reg <= s_reserve_valid;
      reserve_tenant_reg <= s_reserve_tenant;
      buf_shared_reg <= buf_shared_next;
      tt_shared_reg <= tt_shared_next;
      buf_ok_reg <= buf_ok_next;
      buf_ok_after_other_reg <= buf_ok_after_other_next;
      track_ok_reg <= track_ok_next;
      track_ok_after_other_reg <= track_ok_after_other_next;
      ok_after_own_reg <= ok_after_own_next;
      buf_shares_reg <= buf_shares_next;
      track_shares_reg <= track_shares_next;
    end
  end

  // space with the reservation in flight
  wire in_flight_buf_shared = buf_shares_reg[reserve_tenant_reg];
  wire in_flight_track_shared = track_shares_reg[reserve_tenant_reg];

  generate
    for (gi = 0; gi < TENANTS; gi = gi + 1) begin : g_space
      wire own = reserve_valid_reg && (reserve_tenant_reg == gi);
      wire other = reserve_valid_reg && (reserve_tenant_reg != gi);
      wire buf_ok = (other && in_flight_buf_shared) ? buf_ok_after_other_reg[gi] : buf_ok_reg[gi];
      wire track_ok = (other && in_flight_track_shared) ? track_ok_after_other_reg[gi] :
                                                          track_ok_reg[gi];

      assign m_space_ok[gi] = own ? ok_after_own_reg[gi] : (buf_ok && track_ok);
      assign m_tenant_busy[gi] = (tt_count_reg[gi] != {TT_CNT_W{1'b0}}) || own;
    end
  endgenerate

  assign m_tag_room = (buf_count_reg[TAG_INDEX] < BUF_TAG) && (tt_count_reg[TAG_INDEX] < TT_TAG);
  assign m_tag_track_free = TT_TAG[2:0] - tt_count_reg[TAG_INDEX][2:0];

  // victim slots, each taken at push, its buffer entry returned by the last W beat and its
  // tracking entry by the write response
  reg  [TENANTS-1:0] slot_buf_reg;
  reg  [TENANTS-1:0] slot_track_reg;
  wire [TENANTS-1:0] slot_busy_reg = slot_buf_reg | slot_track_reg;

  always @(posedge clk) begin : b_slot
    integer i;

    if (!rst_n) begin
      slot_buf_reg   <= {TENANTS{1'b0}};
      slot_track_reg <= {TENANTS{1'b0}};
    end else begin
      for (i = 0; i < TENANTS; i = i + 1) begin
        if (s_tag_take && (s_tag_take_pool == {2'b10, i[`WBL_TENANT_W-1:0]})) begin
          slot_buf_reg[i]   <= 1'b1;
          slot_track_reg[i] <= 1'b1;
        end else begin
          if (s_buf_free && (s_buf_free_pool == {2'b10, i[`WBL_TENANT_W-1:0]})) begin
            slot_buf_reg[i] <= 1'b0;
          end
          if (s_track_free && (s_track_free_pool == {2'b10, i[`WBL_TENANT_W-1:0]})) begin
            slot_track_reg[i] <= 1'b0;
          end
        end
      end
    end
  end

  assign m_tag_slot_free = ~slot_busy_reg;

endmodule
