`include "wbl_defs.vh"

module wbl_l1_scope (
    input wire clk,
    input wire rst_n,

    // request presented at the sm port
    input  wire                     req_valid,
    input  wire [  `WBL_WARP_W-1:0] req_warp,
    input  wire [    `WBL_OP_W-1:0] req_op,
    input  wire [   `WBL_SEM_W-1:0] req_sem,
    input  wire [ `WBL_SCOPE_W-1:0] req_scope,
    input  wire                     req_malformed,
    output wire                     need,
    output wire                     go,
    output wire [`WBL_STATUS_W-1:0] go_status,
    input  wire                     accept,

    // per-warp counts
    input wire                   front_empty,
    input wire                   write_add,
    input wire [`WBL_WARP_W-1:0] write_add_warp,
    input wire                   write_done,
    input wire [`WBL_WARP_W-1:0] write_done_warp,
    input wire [`WBL_WARP_W-1:0] accept_warp,
    input wire                   rsp_valid,
    input wire [`WBL_WARP_W-1:0] rsp_warp,

    // system acquire of a load or atomic that the slice has answered
    input  wire                     acquire_start,
    input  wire [  `WBL_WARP_W-1:0] acquire_warp,
    input  wire                     acquire_taken,
    output wire                     acquire_busy,
    output wire                     acquire_done,
    output wire [`WBL_STATUS_W-1:0] acquire_status,

    // markers into the pipeline
    output wire                    mark_want,
    input  wire                    mark_go,
    output wire [`WBL_SLICE_W-1:0] mark_slice,
    output wire [ `WBL_WARP_W-1:0] mark_warp,
    output wire [  `WBL_SEM_W-1:0] mark_sem,
    output wire [`WBL_SCOPE_W-1:0] mark_scope,
    output wire [             4:0] mark_tag,

    // marker acknowledgments
    input wire                       flit_valid,
    input wire [`WBL_RSP_FLIT_W-1:0] flit,

    output wire idle
);

  localparam WARPS = `WBL_NUM_WARP;
  localparam WCOUNT_W = 6;
  localparam RCOUNT_W = 8;

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_WAIT = 2'd1;
  localparam [1:0] STATE_MARK = 2'd2;
  localparam [1:0] STATE_GO = 2'd3;

  localparam [1:0] ACQ_IDLE = 2'd0;
  localparam [1:0] ACQ_MARK = 2'd1;
  localparam [1:0] ACQ_DONE = 2'd2;

  reg [1:0] state_reg;
  reg release_reg;
  reg acquire_reg;
  reg phase_reg;
  reg [`WBL_WARP_W-1:0] warp_reg;
  reg [`WBL_SCOPE_W-1:0] scope_reg;
  reg [`WBL_STATUS_W-1:0] status_reg;
  reg [1:0] acq_state_reg;
  reg [`WBL_WARP_W-1:0] acq_warp_reg;
  reg [WCOUNT_W-1:0] writes_reg[0:WARPS-1];
  reg [RCOUNT_W-1:0] requests_reg[0:WARPS-1];
  reg [WARPS-1:0] writes_zero;
  reg [WARPS-1:0] requests_zero;

  // requests held at the port
  wire wide_scope = (req_scope == `WBL_SCOPE_GPU) || (req_scope == `WBL_SCOPE_SYS);
  wire is_fence = (req_op == `WBL_OP_FENCE) && (req_sem != `WBL_SEM_RELAXED) &&
      (req_scope != 2'd3);
  wire is_write = (req_op == `WBL_OP_STORE) || (req_op == `WBL_OP_TAG_STORE);
  wire is_atomic = (req_op == `WBL_OP_ATOMIC);
  wire write_release = wide_scope && ((is_write && (req_sem == `WBL_SEM_RELEASE)) ||
      (is_atomic && req_sem[1]));
  wire is_release = write_release || (wide_scope && is_fence && req_sem[1]);
  wire is_acquire = is_fence && (req_scope == `WBL_SCOPE_SYS) && req_sem[0];

  // a malformed request goes straight to the pipeline, which answers it REQ_ERROR, so it sends
  // no marker and waits for no earlier write
  assign need = req_valid && !req_malformed && (is_fence || write_release);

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

  // marker rounds of the port engine and of answered acquires
  wire port_start;
  wire port_want;
  wire port_go;
  wire [`WBL_SLICE_W-1:0] port_slice;
  wire port_done;
  wire [`WBL_STATUS_W-1:0] port_status;
  wire acq_start;
  wire acq_want;
  wire acq_go;
  wire [`WBL_SLICE_W-1:0] acq_slice;
  wire acq_round_done;

  wire port_round_end = (state_reg == STATE_MARK) && port_done;

  assign port_start = ((state_reg == STATE_WAIT) && ready_now && (release_reg || acquire_reg)) ||
      (port_round_end && !phase_reg && acquire_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      phase_reg <= 1'b0;
    end else begin
      if (port_start) begin
        phase_reg <= (state_reg == STATE_MARK) || !release_reg;
      end
      case (state_reg)
        STATE_IDLE: begin
          if (need && !accept) begin
            state_reg <= STATE_WAIT;
          end
        end
        STATE_WAIT: begin
          if (ready_now) begin
            state_reg <= (release_reg || acquire_reg) ? STATE_MARK : STATE_GO;
          end
        end
        STATE_MARK: begin
          if (port_round_end && !port_start) begin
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
      acquire_reg <= is_acquire;
      warp_reg    <= req_warp;
      scope_reg   <= req_scope;
      status_reg  <= `WBL_ST_OKAY;
    end else begin
      if (port_round_end && (port_status > status_reg)) begin
        status_reg <= port_status;
      end
    end
  end

  wbl_l1_marks #(
      .TAG(1'b0)
  ) u_port_marks (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (port_start),
      .want      (port_want),
      .go        (port_go),
      .slice     (port_slice),
      .flit_valid(flit_valid),
      .flit      (flit),
      .done      (port_done),
      .status    (port_status)
  );

  // system acquires of answered loads and atomics
  assign acq_start = (acq_state_reg == ACQ_IDLE) && acquire_start;

  always @(posedge clk) begin
    if (!rst_n) begin
      acq_state_reg <= ACQ_IDLE;
    end else begin
      case (acq_state_reg)
        ACQ_IDLE: begin
          if (acquire_start) begin
            acq_state_reg <= ACQ_MARK;
          end
        end
        ACQ_MARK: begin
          if (acq_round_done) begin
            acq_state_reg <= ACQ_DONE;
          end
        end
        default: begin
          if (acquire_taken) begin
            acq_state_reg <= ACQ_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (acq_start) begin
      acq_warp_reg <= acquire_warp;
    end
  end

  wbl_l1_marks #(
      .TAG(1'b1)
  ) u_acquire_marks (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (acq_start),
      .want      (acq_want),
      .go        (acq_go),
      .slice     (acq_slice),
      .flit_valid(flit_valid),
      .flit      (flit),
      .done      (acq_round_done),
      .status    (acquire_status)
  );

  assign acquire_busy = (acq_state_reg != ACQ_IDLE);
  assign acquire_done = (acq_state_reg == ACQ_DONE);

  // answered acquires inject first
  assign acq_go = mark_go && acq_want;
  assign port_go = mark_go && !acq_want;

  assign mark_want = acq_want || (port_want && (state_reg == STATE_MARK));
  assign mark_slice = acq_want ? acq_slice : port_slice;
  assign mark_warp = acq_want ? acq_warp_reg : warp_reg;
  assign mark_sem = (acq_want || phase_reg) ? `WBL_SEM_ACQUIRE : `WBL_SEM_RELEASE;
  assign mark_scope = acq_want ? `WBL_SCOPE_SYS : scope_reg;
  assign mark_tag = {1'b0, acq_want, mark_slice};

  assign go = (state_reg == STATE_GO);
  assign go_status = status_reg;
  assign idle = (state_reg == STATE_IDLE) && (acq_state_reg == ACQ_IDLE);

endmodule
