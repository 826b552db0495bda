`include "wbl_defs.vh"

module wbl_tag_fetch (
    input wire clk,
    input wire rst_n,

    input wire [`WBL_AXI_ADDR_W-1:0] cfg_tag_base,

    // lines waiting for their fetch
    input  wire [127:0] s_ready,
    input  wire         s_hold,
    output wire         m_load,
    output reg  [  6:0] m_index,
    input  wire [ 24:0] s_number,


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

  reg                trd_valid_reg;
  reg  [INDEX_W-1:0] trd_line_reg;
  reg  [  TLN_W-1:0] trd_tln_reg;
  wire [  LINES-1:0] grant;

  assign m_load = (|s_ready) && !s_hold && (!trd_valid_reg || m_trd_ready);

  // round robin, so a line is never passed over by later allocations
  wbl_rr_arb #(
      .N(LINES)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (s_ready),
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
