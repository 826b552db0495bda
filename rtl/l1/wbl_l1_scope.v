`include "wbl_defs.vh"

module wbl_l1_scope (
    input wire clk,
    input wire rst_n,

    // request presented at the sm port
    input  wire                    req_valid,
    input  wire [ `WBL_WARP_W-1:0] req_warp,
    input  wire [   `WBL_OP_W-1:0] req_op,
    input  wire [  `WBL_SEM_W-1:0] req_sem,
    input  wire [`WBL_SCOPE_W-1:0] req_scope,
    output wire                    need,
    output wire                    go,
    input  wire                    accept,

    // per-warp counts
    input wire                   front_empty,
    input wire                   write_add,
    input wire [`WBL_WARP_W-1:0] write_add_warp,
    input wire                   write_done,
    input wire [`WBL_WARP_W-1:0] write_done_warp,
    input wire [`WBL_WARP_W-1:0] accept_warp,
    input wire                   rsp_valid,
    input wire [`WBL_WARP_W-1:0] rsp_warp,

    // release markers into the pipeline
    output wire                    mark_want,
    input  wire                    mark_go,
    output wire [`WBL_SLICE_W-1:0] mark_slice,
    output wire [ `WBL_WARP_W-1:0] mark_warp,
    output wire [`WBL_SCOPE_W-1:0] mark_scope,

    // marker acknowledgments
    input wire                       flit_valid,
    // an acknowledgment carries only its rid
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`WBL_RSP_FLIT_W-1:0] flit,
    /* verilator lint_on UNUSEDSIGNAL */

    output wire idle
);

  localparam WARPS = `WBL_NUM_WARP;
  localparam SLICES = `WBL_NUM_SLICE;
  localparam WCOUNT_W = 6;
  localparam RCOUNT_W = 8;

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_WAIT = 3'd1;
  localparam [2:0] STATE_SEND = 3'd2;
  localparam [2:0] STATE_ACK = 3'd3;
  localparam [2:0] STATE_GO = 3'd4;

  reg [2:0] state_reg;
  reg release_reg;
  reg [`WBL_WARP_W-1:0] warp_reg;
  reg [`WBL_SCOPE_W-1:0] scope_reg;
  reg [`WBL_SLICE_W:0] sent_reg;
  reg [SLICES-1:0] wait_reg;
  reg [WCOUNT_W-1:0] writes_reg[0:WARPS-1];
  reg [RCOUNT_W-1:0] requests_reg[0:WARPS-1];
  reg [WARPS-1:0] writes_zero;
  reg [WARPS-1:0] requests_zero;

  // requests held at the port
  wire wide_scope = (req_scope == `WBL_SCOPE_GPU) || (req_scope == `WBL_SCOPE_SYS);
  wire is_fence = (req_op == `WBL_OP_FENCE) && (req_sem != `WBL_SEM_RELAXED) &&
      (req_scope != 2'd3);
  wire is_write = (req_op == `WBL_OP_STORE) || (req_op == `WBL_OP_TAG_STORE);
  wire is_release = wide_scope && (req_sem[1] && (is_write ?
      (req_sem == `WBL_SEM_RELEASE) : (req_op == `WBL_OP_FENCE))) &&
      !((req_scope == `WBL_SCOPE_SYS) && (req_sem == `WBL_SEM_ACQ_REL));

  assign need = req_valid && (is_fence || (is_write && is_release));

  // per-warp counts
  always @(posedge clk) begin : b_counts
    integer i;

    if (!rst_n) begin
      for (i = 0; i < WARPS; i = i + 1) begin
        writes_reg[i]   <= {WCOUNT_W{1'b0}};
        requests_reg[i] <= {RCOUNT_W{1'b0}};
      end
    end else begin
      for (i = 0; i < WARPS; i = i + 1) begin
        writes_reg[i] <= writes_reg[i] +
            {{(WCOUNT_W - 1) {1'b0}}, write_add && (write_add_warp == i[`WBL_WARP_W-1:0])} -
            {{(WCOUNT_W - 1) {1'b0}}, write_done && (write_done_warp == i[`WBL_WARP_W-1:0])};
        requests_reg[i] <= requests_reg[i] +
            {{(RCOUNT_W - 1) {1'b0}}, accept && (accept_warp == i[`WBL_WARP_W-1:0])} -
            {{(RCOUNT_W - 1) {1'b0}}, rsp_valid && (rsp_warp == i[`WBL_WARP_W-1:0])};
      end
    end
  end

  always @(*) begin : b_zero
    integer i;

    for (i = 0; i < WARPS; i = i + 1) begin
      writes_zero[i]   = (writes_reg[i] == {WCOUNT_W{1'b0}});
      requests_zero[i] = (requests_reg[i] == {RCOUNT_W{1'b0}});
    end
  end

  // a warp number past the last warp has no counts
  wire known_warp = (warp_reg < WARPS);
  wire writes_clear = !known_warp || writes_zero[warp_reg];
  wire requests_clear = !known_warp || requests_zero[warp_reg];

  // a release waits for the warp's writes, a fence for all its earlier requests
  wire ready_now = release_reg ? (front_empty && writes_clear) : requests_clear;

  wire mark_ack = flit_valid && (flit[`WBL_RS_RID_MSB-:2] == 2'b10);
  wire [`WBL_SLICE_W-1:0] ack_slice = flit[`WBL_RS_RID_LSB+:`WBL_SLICE_W];
  wire last_sent = mark_go && (sent_reg == SLICES - 1);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      sent_reg  <= {(`WBL_SLICE_W + 1) {1'b0}};
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (need && !accept) begin
            state_reg <= STATE_WAIT;
          end
        end
        STATE_WAIT: begin
          if (ready_now) begin
            state_reg <= release_reg ? STATE_SEND : STATE_GO;
          end
          sent_reg <= {(`WBL_SLICE_W + 1) {1'b0}};
        end
        STATE_SEND: begin
          if (mark_go) begin
            sent_reg <= sent_reg + 1'b1;
          end
          if (last_sent) begin
            state_reg <= STATE_ACK;
          end
        end
        STATE_ACK: begin
          if (wait_reg == {SLICES{1'b0}}) begin
            state_reg <= STATE_GO;
          end
        end
        default: begin
          if (accept) begin
            state_reg <= STATE_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (state_reg == STATE_IDLE) begin
      release_reg <= is_release;
      warp_reg    <= req_warp;
      scope_reg   <= req_scope;
    end
  end

  // one acknowledgment place per slice
  always @(posedge clk) begin : b_wait
    integer s;

    if (!rst_n) begin
      wait_reg <= {SLICES{1'b0}};
    end else begin
      for (s = 0; s < SLICES; s = s + 1) begin
        if (mark_go && (sent_reg[`WBL_SLICE_W-1:0] == s[`WBL_SLICE_W-1:0])) begin
          wait_reg[s] <= 1'b1;
        end else if (mark_ack && (ack_slice == s[`WBL_SLICE_W-1:0])) begin
          wait_reg[s] <= 1'b0;
        end
      end
    end
  end

  assign go = (state_reg == STATE_GO);
  assign mark_want = (state_reg == STATE_SEND);
  assign mark_slice = sent_reg[`WBL_SLICE_W-1:0];
  assign mark_warp = warp_reg;
  assign mark_scope = scope_reg;
  assign idle = (state_reg == STATE_IDLE);

endmodule
