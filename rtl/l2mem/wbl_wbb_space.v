`include "wbl_defs.vh"

module wbl_wbb_space (
    input wire clk,
    input wire rst_n,

    input wire [`WBL_NUM_TENANT*`WBL_QUOTA_W-1:0] cfg_quota,

    // entries taken
    input wire                     s_reserve_valid,
    input wire [`WBL_TENANT_W-1:0] s_reserve_tenant,
    input wire                     s_tag_take,

    // entries returned
    input wire       s_buf_free,
    input wire [3:0] s_buf_free_pool,
    input wire       s_track_free,
    input wire [3:0] s_track_free_pool,

    output wire [`WBL_NUM_TENANT-1:0] m_space_ok,
    output wire [`WBL_NUM_TENANT-1:0] m_tenant_busy,
    output wire                       m_tag_room
);

  localparam TENANTS = `WBL_NUM_TENANT;
  localparam POOLS = TENANTS + 1;
  localparam POOL_W = 4;
  localparam [POOL_W-1:0] TAG_POOL = 4'd8;

  // pools: one buffer and four tracking entries per tenant, the rest shared, and two buffer
  // and four tracking entries of their own for tag-line write-backs
  localparam BUF_CNT_W = 5;
  localparam TT_CNT_W = 7;
  localparam [BUF_CNT_W-1:0] BUF_SHARED = 5'd6;
  localparam [BUF_CNT_W-1:0] BUF_TAG = 5'd2;
  localparam [TT_CNT_W-1:0] TT_SHARED = 7'd64;
  localparam [TT_CNT_W-1:0] TT_RESERVED = 7'd4;
  localparam [TT_CNT_W-1:0] TT_TAG = 7'd4;

  genvar gi;

  reg [BUF_CNT_W-1:0] buf_count_reg  [0:POOLS-1];
  reg [BUF_CNT_W-1:0] buf_count_next [0:POOLS-1];
  reg [ TT_CNT_W-1:0] tt_count_reg   [0:POOLS-1];
  reg [ TT_CNT_W-1:0] tt_count_next  [0:POOLS-1];
  reg [BUF_CNT_W-1:0] buf_shared_next;
  reg [ TT_CNT_W-1:0] tt_shared_next;
  reg [  TENANTS-1:0] space_ok_reg;
  reg [  TENANTS-1:0] space_ok_next;
  reg [ TT_CNT_W-1:0] quota;

  always @(*) begin : b_count
    integer i;

    for (i = 0; i < POOLS; i = i + 1) begin
      buf_count_next[i] = buf_count_reg[i];
      tt_count_next[i]  = tt_count_reg[i];
      if (s_reserve_valid && ({1'b0, s_reserve_tenant} == i[POOL_W-1:0])) begin
        buf_count_next[i] = buf_count_next[i] + 1'b1;
        tt_count_next[i]  = tt_count_next[i] + 1'b1;
      end
      if (s_tag_take && (i == POOLS - 1)) begin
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
    // shared use is every entry a tenant holds beyond its reserved ones
    buf_shared_next = {BUF_CNT_W{1'b0}};
    tt_shared_next  = {TT_CNT_W{1'b0}};
    for (i = 0; i < TENANTS; i = i + 1) begin
      if (buf_count_next[i] > 5'd1) begin
        buf_shared_next = buf_shared_next + buf_count_next[i] - 5'd1;
      end
      if (tt_count_next[i] > TT_RESERVED) begin
        tt_shared_next = tt_shared_next + tt_count_next[i] - TT_RESERVED;
      end
    end
    for (i = 0; i < TENANTS; i = i + 1) begin
      quota = cfg_quota[i*`WBL_QUOTA_W+:`WBL_QUOTA_W];
      space_ok_next[i] = ((buf_count_next[i] == {BUF_CNT_W{1'b0}})
                          || (buf_shared_next < BUF_SHARED))
          && (tt_count_next[i] < quota)
          && ((tt_count_next[i] < TT_RESERVED) || (tt_shared_next < TT_SHARED));
    end
  end

  always @(posedge clk) begin : b_store
    integer i;

    if (!rst_n) begin
      for (i = 0; i < POOLS; i = i + 1) begin
        buf_count_reg[i] <= {BUF_CNT_W{1'b0}};
        tt_count_reg[i]  <= {TT_CNT_W{1'b0}};
      end
      space_ok_reg <= {TENANTS{1'b0}};
    end else begin
      for (i = 0; i < POOLS; i = i + 1) begin
        buf_count_reg[i] <= buf_count_next[i];
        tt_count_reg[i]  <= tt_count_next[i];
      end
      space_ok_reg <= space_ok_next;
    end
  end

  generate
    for (gi = 0; gi < TENANTS; gi = gi + 1) begin : g_busy
      assign m_tenant_busy[gi] = (tt_count_reg[gi] != {TT_CNT_W{1'b0}});
    end
  endgenerate

  assign m_space_ok = space_ok_reg;
  assign m_tag_room = (buf_count_reg[TAG_POOL] < BUF_TAG) && (tt_count_reg[TAG_POOL] < TT_TAG);

endmodule
