`include "wbl_defs.vh"

module wbl_l1_decode (
    input  wire                       install,
    input  wire                       marker,
    input  wire [      `WBL_OP_W-1:0] op,
    input  wire [     `WBL_SEM_W-1:0] sem,
    input  wire [   `WBL_SCOPE_W-1:0] scope,
    input  wire [                3:0] sectors,
    input  wire [`WBL_LINE_BYTES-1:0] be,
    output reg  [                2:0] kind
);

  // operation kinds, as in wbl_l1_pipe
  localparam [2:0] KIND_ERROR = 3'd0;
  localparam [2:0] KIND_LOAD = 3'd1;
  localparam [2:0] KIND_BYPASS = 3'd2;
  localparam [2:0] KIND_STORE = 3'd3;
  localparam [2:0] KIND_TAG_STORE = 3'd4;
  localparam [2:0] KIND_INSTALL = 3'd5;
  localparam [2:0] KIND_MARKER = 3'd6;
  localparam [2:0] KIND_FENCE = 3'd7;

  wire [`WBL_LINE_BYTES-1:0] sector_bytes;
  wire                       be_outside;
  wire                       be_none;
  wire                       sectors_none;
  reg                        malformed;

  assign sector_bytes = {{32{sectors[3]}}, {32{sectors[2]}}, {32{sectors[1]}}, {32{sectors[0]}}};
  assign be_outside = |(be & ~sector_bytes);
  assign be_none = ~|be;
  assign sectors_none = ~|sectors;

  wire sem_write_bad = (sem == `WBL_SEM_ACQUIRE) || (sem == `WBL_SEM_ACQ_REL);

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
      `WBL_OP_FENCE: begin
        if ((sem == `WBL_SEM_RELAXED) || ((scope == `WBL_SCOPE_SYS) && (sem != `WBL_SEM_RELEASE))) begin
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
    end else if (malformed) begin
      kind = KIND_ERROR;
    end else if (op == `WBL_OP_FENCE) begin
      kind = KIND_FENCE;
    end else if (op == `WBL_OP_STORE) begin
      kind = KIND_STORE;
    end else if (op == `WBL_OP_TAG_STORE) begin
      kind = KIND_TAG_STORE;
    end else if ((sem == `WBL_SEM_ACQUIRE) && (scope != `WBL_SCOPE_CTA)) begin
      kind = KIND_BYPASS;
    end else begin
      kind = KIND_LOAD;
    end
  end

endmodule
