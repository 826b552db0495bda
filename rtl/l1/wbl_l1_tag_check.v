`include "wbl_defs.vh"

module wbl_l1_tag_check #(
    parameter ENT_N  = 32,
    parameter ENT_W  = 5,
    parameter WORD_W = 42
) (
    // p2 request and its tag read
    input wire [`WBL_LINE_W-1:0] s_line,
    input wire [`WBL_ATAG_W-1:0] s_ptag,
    input wire [   4*WORD_W-1:0] s_words,

    // commit stage
    input wire [`WBL_LINE_W-1:0] s_commit_line,
    input wire                   s_alloc_valid,
    input wire [      ENT_W-1:0] s_alloc_entry,

    // miss entry lines
    input wire [ENT_N*`WBL_LINE_W-1:0] s_ent_line,

    output reg [                   3:0] m_match,
    output reg [                  15:0] m_check,
    output reg [4*`WBL_LINE_ATAG_W-1:0] m_atags,
    output reg [             ENT_N-1:0] m_cam
);

  localparam ATAG_W = `WBL_LINE_ATAG_W;
  localparam LINE_W = `WBL_LINE_W;

  wire              same_line = (s_line == s_commit_line);
  reg  [WORD_W-1:0] word;

  always @(*) begin : b_compare
    integer i;

    for (i = 0; i < 4; i = i + 1) begin
      word = s_words[i*WORD_W+:WORD_W];
      m_match[i] = (word[WORD_W-1:ATAG_W] == s_line[LINE_W-1:7]);
      m_atags[i*ATAG_W+:ATAG_W] = word[ATAG_W-1:0];
    end
    for (i = 0; i < 16; i = i + 1) begin
      m_check[i] = (m_atags[i*4+:4] == s_ptag);
    end
    for (i = 0; i < ENT_N; i = i + 1) begin
      if (s_alloc_valid && (s_alloc_entry == i[ENT_W-1:0])) begin
        m_cam[i] = same_line;
      end else begin
        m_cam[i] = (s_ent_line[i*LINE_W+:LINE_W] == s_line);
      end
    end
  end

endmodule
