`include "wbl_defs.vh"

module wbl_tag_fetch (
    input wire clk,
    input wire rst_n,

    input wire [`WBL_AXI_ADDR_W-1:0] cfg_tag_base,

    // lines waiting for their fetch
    input  wire [127:0] s_ready,
    output wire         m_load,
    output reg  [  6:0] m_index,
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
  localparam TLN_W = 25;
  localparam SLOT_W = 3;

  reg                trd_valid_reg;
  reg  [INDEX_W-1:0] trd_line_reg;
  reg  [  TLN_W-1:0] trd_tln_reg;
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
  assign m_load  = (|request) && (!trd_valid_reg || m_trd_ready);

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

  always @(posedge clk) begin
    if (!rst_n) begin
      trd_valid_reg <= 1'b0;
    end else if (m_load) begin
      trd_valid_reg <= 1'b1;
    end else if (m_trd_ready) begin
      trd_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (m_load) begin
      trd_line_reg <= m_index;
      trd_tln_reg  <= s_number;
    end
  end

  assign m_trd_valid = trd_valid_reg;
  assign m_trd_line  = trd_line_reg;
  assign m_trd_addr  = wbl_tag_line_addr(cfg_tag_base, {trd_tln_reg, 5'b0});

endmodule
