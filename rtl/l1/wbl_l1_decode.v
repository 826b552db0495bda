`include "wbl_defs.vh"

module wbl_l1_decode (
    input  wire                       install,
    input  wire                       marker,
    input  wire                       failed,
    input  wire [      `WBL_OP_W-1:0] op,
    input  wire [     `WBL_SEM_W-1:0] sem,
    input  wire [   `WBL_SCOPE_W-1:0] scope,
    input  wire [     `WBL_AMO_W-1:0] amo_op,
    input  wire                       amo_wide,
    input  wire [                3:0] sectors,
    input  wire [`WBL_LINE_BYTES-1:0] be,
    output reg  [                3:0] kind,
    output reg                        malformed
);

  // operation kinds, as in wbl_l1_pipe
  localparam [3:0] KIND_ERROR = 4'd0;
  localparam [3:0] KIND_LOAD = 4'd1;
  localparam [3:0] KIND_BYPASS = 4'd2;
  localparam [3:0] KIND_STORE = 4'd3;
  localparam [3:0] KIND_TAG_STORE = 4'd4;
  localparam [3:0] KIND_INSTALL = 4'd5;
  localparam [3:0] KIND_MARKER = 4'd6;
  localparam [3:0] KIND_FENCE = 4'd7;
  localparam [3:0] KIND_ATOMIC = 4'd8;

  localparam WORDS = `WBL_LINE_BYTES / 4;
  localparam DWORDS = `WBL_LINE_BYTES / 8;

  wire [`WBL_LINE_BYTES-1:0] sector_bytes;
  wire                       be_outside;
  wire                       be_none;
  wire                       sectors_none;

  assign sector_bytes = {{32{sectors[3]}}, {32{sectors[2]}}, {32{sectors[1]}}, {32{sectors[0]}}};
  assign be_outside = |(be & ~sector_bytes);
  assign be_none = ~|be;
  assign sectors_none = ~|sectors;

  wire sem_write_bad = (sem == `WBL_SEM_ACQUIRE) || (sem == `WBL_SEM_ACQ_REL);

  // atomic element: every 4- or 8-byte group is all on or all off, and exactly one is on
  reg [WORDS-1:0] word_on;
  reg [WORDS-1:0] word_part;
  reg [DWORDS-1:0] dword_on;
  reg [DWORDS-1:0] dword_part;
  reg [3:0] element_sectors;

  always @(*) begin : b_element
    integer i;

    for (i = 0; i < WORDS; i = i + 1) begin
      word_on[i]   = &be[4*i+:4];
      word_part[i] = (|be[4*i+:4]) && !word_on[i];
    end
    for (i = 0; i < DWORDS; i = i + 1) begin
      dword_on[i]   = &be[8*i+:8];
      dword_part[i] = (|be[8*i+:8]) && !dword_on[i];
    end
    for (i = 0; i < 4; i = i + 1) begin
      element_sectors[i] = |be[32*i+:32];
    end
  end

  wire element_ok = amo_wide ? ((dword_part == {DWORDS{1'b0}}) && one_hot_dwords(dword_on)) :
      ((word_part == {WORDS{1'b0}}) && one_hot_words(word_on));
  wire amo_op_bad = (amo_op > `WBL_AMO_FADD) || ((amo_op == `WBL_AMO_FADD) && amo_wide);

  function automatic one_hot_words;
    input [WORDS-1:0] bits;
    begin
      one_hot_words = (bits != {WORDS{1'b0}}) && ((bits & (bits - 1'b1)) == {WORDS{1'b0}});
    end
  endfunction

  function automatic one_hot_dwords;
    input [DWORDS-1:0] bits;
    begin
      one_hot_dwords = (bits != {DWORDS{1'b0}}) && ((bits & (bits - 1'b1)) == {DWORDS{1'b0}});
    end
  endfunction

  always @(*) begin
    malformed = 1'b0;
    if (scope == 2'd3) begin
      malformed = 1'b1;
    end
    case (op)
      `WBL_OP_LOAD: begin
        if (sectors_none || be_outside || sem[1]) begin
          malformed = 1'b1;
        end
      end
      `WBL_OP_STORE: begin
        if (be_none || be_outside || sem_write_bad) begin
          malformed = 1'b1;
        end
      end
      `WBL_OP_TAG_STORE: begin
        if (sectors_none || sem_write_bad) begin
          malformed = 1'b1;
        end
      end
      `WBL_OP_ATOMIC: begin
        if (!element_ok || amo_op_bad || (sectors != element_sectors)) begin
          malformed = 1'b1;
        end
      end
      `WBL_OP_FENCE: begin
        if (sem == `WBL_SEM_RELAXED) begin
          malformed = 1'b1;
        end
      end
      default: malformed = 1'b1;
    endcase
  end

  always @(*) begin
    if (install) begin
      kind = KIND_INSTALL;
    end else if (marker) begin
      kind = KIND_MARKER;
    end else if (malformed || failed) begin
      kind = KIND_ERROR;
    end else if (op == `WBL_OP_FENCE) begin
      kind = KIND_FENCE;
    end else if (op == `WBL_OP_STORE) begin
      kind = KIND_STORE;
    end else if (op == `WBL_OP_TAG_STORE) begin
      kind = KIND_TAG_STORE;
    end else if (op == `WBL_OP_ATOMIC) begin
      kind = KIND_ATOMIC;
    end else if ((sem == `WBL_SEM_ACQUIRE) && (scope != `WBL_SCOPE_CTA)) begin
      kind = KIND_BYPASS;
    end else begin
      kind = KIND_LOAD;
    end
  end

endmodule
