`include "wbl_defs.vh"

module wbl_tag_history (
    input wire clk,
    input wire rst_n,

    input wire        s_evict_valid,
    input wire [ 6:0] s_evict_index,
    input wire [24:0] s_evict_tln,

    input  wire [ 24:0] s_store_tln,
    output wire         m_store_match,
    output reg  [  6:0] m_store_index,
    output wire [127:0] m_evicted_mask
);

  localparam HISTORY = 4;
  localparam INDEX_W = 7;
  localparam TLN_W = 25;
  localparam LINES = 128;

  reg [HISTORY-1:0] history_valid_reg;
  reg [INDEX_W-1:0] history_index_reg[0:HISTORY-1];
  reg [TLN_W-1:0] history_tln_reg[0:HISTORY-1];
  reg [HISTORY-1:0] history_match;
  reg [LINES-1:0] mask_reg;
  reg [LINES-1:0] mask_next;

  always @(*) begin : b_match
    integer i;

    m_store_index = {INDEX_W{1'b0}};
    for (i = 0; i < HISTORY; i = i + 1) begin
      history_match[i] = history_valid_reg[i] && (history_tln_reg[i] == s_store_tln);
      if (history_match[i]) begin
        m_store_index = history_index_reg[i];
      end
    end
  end

  // evicted lines of the next cycle, kept in a register for the fetch pick
  always @(*) begin : b_mask
    integer i;

    mask_next = {LINES{1'b0}};
    if (s_evict_valid) begin
      mask_next[s_evict_index] = 1'b1;
    end
    for (i = 0; i < HISTORY - 1; i = i + 1) begin
      if (history_valid_reg[i]) begin
        mask_next[history_index_reg[i]] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg <= {LINES{1'b0}};
    end else begin
      mask_reg <= mask_next;
    end
  end

  assign m_evicted_mask = mask_reg;

  assign m_store_match = |history_match;

  always @(posedge clk) begin
    if (!rst_n) begin
      history_valid_reg <= {HISTORY{1'b0}};
    end else begin
      history_valid_reg <= {history_valid_reg[HISTORY-2:0], s_evict_valid};
    end
  end

  always @(posedge clk) begin : b_shift
    integer i;

    history_index_reg[0] <= s_evict_index;
    history_tln_reg[0]   <= s_evict_tln;
    for (i = 1; i < HISTORY; i = i + 1) begin
      history_index_reg[i] <= history_index_reg[i-1];
      history_tln_reg[i]   <= history_tln_reg[i-1];
    end
  end

endmodule
