`include "wbl_defs.vh"

module wbl_l1_out #(
    parameter DESC_W = 1220,
    parameter DEPTH  = 8
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire [    `WBL_SM_W-1:0] cfg_sm_index,
    input wire [`WBL_TENANT_W-1:0] tenant,
    input wire                     hold,

    // request descriptors from the commit stage
    input  wire              push_valid,
    input  wire [DESC_W-1:0] push_desc,
    output reg               room_ok,
    output wire              empty,

    // request crossbar
    output reg                        m_xreq_valid,
    input  wire                       m_xreq_ready,
    output wire [`WBL_REQ_FLIT_W-1:0] m_xreq_flit,

    // response flits closing a request
    input  wire rsp_last,
    output wire outstanding
);

  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam [COUNT_W-1:0] ROOM_MAX = DEPTH - 5;
  localparam HALF_BITS = `WBL_HALF_BITS;
  localparam HALF_BYTES = `WBL_HALF_BYTES;
  localparam HALF_W = HALF_BITS + HALF_BYTES;
  localparam ROW_W = 2 * HALF_W;
  localparam FLIT_MSB = `WBL_REQ_FLIT_W - 1;

  // descriptor fields
  localparam DATA_LSB = 0;
  localparam BE_LSB = DATA_LSB + `WBL_LINE_BITS;
  localparam HALVES_LSB = BE_LSB + `WBL_LINE_BYTES;
  localparam HEAD_W = DESC_W - HALVES_LSB;

  // fields of the queued head, which starts at the halves
  localparam WARP_LSB = 2;
  localparam RID_LSB = WARP_LSB + `WBL_WARP_W;
  localparam PTAG_LSB = RID_LSB + `WBL_RID_W;
  localparam SECT_LSB = PTAG_LSB + `WBL_ATAG_W;
  localparam LINE_LSB = SECT_LSB + 4;
  localparam SCOPE_LSB = LINE_LSB + `WBL_LINE_W;
  localparam SEM_LSB = SCOPE_LSB + `WBL_SCOPE_W;
  localparam AMOW_BIT = SEM_LSB + `WBL_SEM_W;
  localparam AMO_LSB = AMOW_BIT + 1;
  localparam OP_LSB = AMO_LSB + `WBL_AMO_W;

  wire queue_valid;
  wire queue_ready;
  wire [HEAD_W-1:0] head;
  wire [ROW_W-1:0] row;
  wire [COUNT_W-1:0] queue_count;
  reg second_reg;
  reg [FLIT_MSB:HALF_W] flit_head_reg;
  reg [7:0] pending_reg;

  wire load;
  wire start;
  wire pop;

  // each half of a row is laid out as the payload of its flit
  wire [ROW_W-1:0] push_row = {
    push_desc[DATA_LSB+HALF_BITS+:HALF_BITS],
    push_desc[BE_LSB+HALF_BYTES+:HALF_BYTES],
    push_desc[DATA_LSB+:HALF_BITS],
    push_desc[BE_LSB+:HALF_BYTES]
  };

  wbl_l1_queue #(
      .DEPTH (DEPTH),
      .HEAD_W(HEAD_W),
      .ROW_W (ROW_W)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push_valid && queue_ready),
      .s_ready(queue_ready),
      .s_head (push_desc[DESC_W-1:HALVES_LSB]),
      .s_row  (push_row),
      .m_valid(queue_valid),
      .m_ready(pop),
      .m_head (head),
      .rd_en  (load && start),
      .rd_row (row),
      .count  (queue_count)
  );

  // flit of the head descriptor
  wire [            1:0] head_halves = head[1:0];
  wire                   head_two = (head_halves == 2'b11);
  wire                   flit_half = second_reg || (head_halves == 2'b10);
  wire [FLIT_MSB:HALF_W] flit_head;

  assign flit_head[`WBL_RQ_SRC_MSB:`WBL_RQ_SRC_LSB] = cfg_sm_index;
  assign flit_head[`WBL_RQ_RID_MSB:`WBL_RQ_RID_LSB] = head[RID_LSB+:`WBL_RID_W];
  assign flit_head[`WBL_RQ_TENANT_MSB:`WBL_RQ_TENANT_LSB] = tenant;
  assign flit_head[`WBL_RQ_WARP_MSB:`WBL_RQ_WARP_LSB] = head[WARP_LSB+:`WBL_WARP_W];
  assign flit_head[`WBL_RQ_OP_MSB:`WBL_RQ_OP_LSB] = head[OP_LSB+:`WBL_OP_W];
  assign flit_head[`WBL_RQ_SEM_MSB:`WBL_RQ_SEM_LSB] = head[SEM_LSB+:`WBL_SEM_W];
  assign flit_head[`WBL_RQ_SCOPE_MSB:`WBL_RQ_SCOPE_LSB] = head[SCOPE_LSB+:`WBL_SCOPE_W];
  assign flit_head[`WBL_RQ_AMO_MSB:`WBL_RQ_AMO_LSB] = head[AMO_LSB+:`WBL_AMO_W];
  assign flit_head[`WBL_RQ_AMOW] = head[AMOW_BIT];
  assign flit_head[`WBL_RQ_LINE_MSB:`WBL_RQ_LINE_LSB] = head[LINE_LSB+:`WBL_LINE_W];
  assign flit_head[`WBL_RQ_SECT_MSB:`WBL_RQ_SECT_LSB] = head[SECT_LSB+:4];
  assign flit_head[`WBL_RQ_HALF] = flit_half;
  assign flit_head[`WBL_RQ_TWO] = head_two;
  assign flit_head[`WBL_RQ_PTAG_MSB:`WBL_RQ_PTAG_LSB] = head[PTAG_LSB+:`WBL_ATAG_W];

  // output register; the hold stops a new request, never the second flit of a store
  assign load = !m_xreq_valid || m_xreq_ready;
  assign start = queue_valid && (second_reg || !hold);
  assign pop = load && start && (!head_two || second_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      m_xreq_valid <= 1'b0;
      second_reg   <= 1'b0;
    end else if (load) begin
      m_xreq_valid <= start;
      if (start) begin
        second_reg <= head_two && !second_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (load && start) begin
      flit_head_reg <= flit_head;
    end
  end

  // The payload comes from the read register of the queue, which loads with the flit head, so
  // only the half select lies between it and the port.
  assign m_xreq_flit[FLIT_MSB:HALF_W] = flit_head_reg;
  assign m_xreq_flit[HALF_W-1:0] = flit_head_reg[`WBL_RQ_HALF] ? row[HALF_W+:HALF_W] :
      row[0+:HALF_W];

  // requests in the crossbar or a slice without their last response flit
  wire sent = m_xreq_valid && m_xreq_ready && (!m_xreq_flit[`WBL_RQ_TWO] || m_xreq_flit[`WBL_RQ_HALF]);

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= 8'd0;
    end else begin
      pending_reg <= pending_reg + {7'd0, sent} - {7'd0, rsp_last};
    end
  end

  assign outstanding = (pending_reg != 8'd0) || m_xreq_valid;
  assign empty = !queue_valid && !m_xreq_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      room_ok <= 1'b1;
    end else begin
      room_ok <= (queue_count <= ROOM_MAX);
    end
  end

endmodule
