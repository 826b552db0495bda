`include "wbl_defs.vh"

module wbl_tag_fetch (
    input wire clk,
    input wire rst_n,

    input wire [`WBL_AXI_ADDR_W-1:0] cfg_tag_base,

    // lines waiting for their fetch
    input  wire [127:0] s_ready,
    output wire         m_load,
    output reg  [  6:0] m_index,
    output wire [  6:0] m_number_index,
    input  wire [ 24:0] s_number,

    // a way waits for a queued write-back of its old line or of its new tag line
    input  wire         s_hold_valid,
    input  wire [  6:0] s_hold_index,
    input  wire [  2:0] s_hold_slot,
    input  wire         s_release_valid,
    input  wire [  2:0] s_release_slot,
    output wire [127:0] m_held,

    // tag-line read request
    output wire                       m_trd_valid,
    input  wire                       m_trd_ready,
    output wire [                6:0] m_trd_line,
    output wire [`WBL_AXI_ADDR_W-1:0] m_trd_addr
);

  `include "wbl_functions.vh"

  localparam LINES = 128;
  localparam INDEX_W = 7;
  localparam SLOT_W = 3;

  reg                pick_valid_reg;
  reg  [INDEX_W-1:0] pick_line_reg;
  wire               pick_take;
  reg                trd_valid_reg;
  reg  [INDEX_W-1:0] trd_line_reg;
  reg  [`WBL_AXI_ADDR_W-1:0] trd_addr_reg;
  wire [  LINES-1:0] grant;
  reg  [  LINES-1:0] hold_reg;
  reg  [ SLOT_W-1:0] hold_slot_reg [0:LINES-1];
  wire [  LINES-1:0] request;

  // write-back holds, each released when its op leaves the queue
  always @(posedge clk) begin : b_hold
    integer i;

    if (!rst_n) begin
      hold_reg <= {LINES{1'b0}};
    end else begin
      for (i = 0; i < LINES; i = i + 1) begin
        if (s_hold_valid && (s_hold_index == i[INDEX_W-1:0])) begin
          hold_reg[i] <= 1'b1;
        end else if (s_release_valid && (hold_slot_reg[i] == s_release_slot)) begin
          hold_reg[i] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (s_hold_valid) begin
      hold_slot_reg[s_hold_index] <= s_hold_slot;
    end
  end

  assign request = s_ready & ~hold_reg;
  assign m_held  = hold_reg;
  assign m_load  = (|request) && (!pick_valid_reg || pick_take);

  // round robin, so a line is never passed over by later allocations
  wbl_rr_arb #(
      .N(LINES)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (request),
      .advance(m_load),
      .grant  (grant)
  );

  always @(*) begin : b_index
    integer i;

    m_index = {INDEX_W{1'b0}};
    for (i = 0; i < LINES; i = i + 1) begin
      if (grant[i]) begin
        m_index = i[INDEX_W-1:0];
      end
    end
  end

  // The picked line is registered before its tag-line number and address are formed, so the
  // pick and the address tag read fall in different cycles. The number stays valid, because a
  // pending line keeps its address tag.
  assign pick_take = pick_valid_reg && (!trd_valid_reg || m_trd_ready);
  assign m_number_index = pick_line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_reg <= 1'b0;
      trd_valid_reg  <= 1'b0;
    end else begin
      if (m_load) begin
        pick_valid_reg <= 1'b1;
      end else if (pick_take) begin
        pick_valid_reg <= 1'b0;
      end
      if (pick_take) begin
        trd_valid_reg <= 1'b1;
      end else if (m_trd_ready) begin
        trd_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (m_load) begin
      pick_line_reg <= m_index;
    end
    if (pick_take) begin
      trd_line_reg <= pick_line_reg;
      trd_addr_reg <= wbl_tag_line_addr(cfg_tag_base, {s_number, 5'b0});
    end
  end

  assign m_trd_valid = trd_valid_reg;
  assign m_trd_line  = trd_line_reg;
  assign m_trd_addr  = trd_addr_reg;

endmodule
