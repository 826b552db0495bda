`include "wbl_defs.vh"

module wbl_tag_store (
    input wire clk,
    input wire rst_n,

    // tag store from the commit stage in s4
    input wire                         s_tcu_valid,
    input wire [`WBL_LOCAL_LINE_W-1:0] s_tcu_local,
    input wire [     `WBL_SECTORS-1:0] s_tcu_sectors,
    input wire [      `WBL_ATAG_W-1:0] s_tcu_tag,

    // ways of the s5 set
    output wire [  3:0] m_s5_set,
    input  wire [  7:0] s_way_valid,
    input  wire [167:0] s_way_atag,

    // evictions by the allocation in s5
    input  wire         s_evict_valid,
    input  wire [  6:0] s_evict_index,
    input  wire [ 24:0] s_evict_tln,
    output wire [127:0] m_evicted_mask,

    // s5 store
    output reg                          m_valid_reg,
    output reg  [`WBL_LOCAL_LINE_W-1:0] m_local_reg,
    output reg  [     `WBL_SECTORS-1:0] m_sectors_reg,
    output reg  [      `WBL_ATAG_W-1:0] m_tag_reg,
    output wire                         m_enqueue,
    output wire [                  6:0] m_index,
    output wire                         m_redirect,
    output wire [                  6:0] m_redirect_index
);

  `include "wbl_functions.vh"

  localparam WAYS = 8;
  localparam WAY_W = 3;
  localparam SET_W = 4;
  localparam ATAG_W = 21;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid_reg <= 1'b0;
    end else begin
      m_valid_reg <= s_tcu_valid;
    end
  end

  always @(posedge clk) begin
    if (s_tcu_valid) begin
      m_local_reg   <= s_tcu_local;
      m_sectors_reg <= s_tcu_sectors;
      m_tag_reg     <= s_tcu_tag;
    end
  end

  // target way
  wire [SET_W-1:0] set;
  reg  [ WAYS-1:0] present;
  reg  [WAY_W-1:0] way;

  assign set      = wbl_tag_set(m_local_reg[16:5]);
  assign m_s5_set = set;

  always @(*) begin : b_target
    integer i;

    way = {WAY_W{1'b0}};
    for (i = 0; i < WAYS; i = i + 1) begin
      present[i] = s_way_valid[i] && (s_way_atag[i*ATAG_W+:ATAG_W] == m_local_reg[29:9]);
      if (present[i]) begin
        way = i[WAY_W-1:0];
      end
    end
  end

  assign m_index   = {set, way};
  assign m_enqueue = m_valid_reg && (|present);

  // Lines evicted in the last four cycles. A tag store from a request that hit one of them
  // before the eviction is applied to the old copy, which is then written back.
  wire history_match;

  wbl_tag_history u_history (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_evict_valid (s_evict_valid),
      .s_evict_index (s_evict_index),
      .s_evict_tln   (s_evict_tln),
      .s_store_tln   (m_local_reg[29:5]),
      .m_store_match (history_match),
      .m_store_index (m_redirect_index),
      .m_evicted_mask(m_evicted_mask)
  );

  assign m_redirect = m_valid_reg && !(|present) && history_match;

endmodule
