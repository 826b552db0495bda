`include "wbl_defs.vh"

module wbl_axi_issue #(
    parameter SLOT_W = 7,
    parameter REQ_W  = 1 + `WBL_RID_W + `WBL_AXI_ADDR_W + 1 + SLOT_W
) (
    input wire clk,
    input wire rst_n,

    // mshr reads waiting in their fill-buffer lines
    input  wire             s_slot_valid,
    output wire             s_slot_ready,
    input  wire [REQ_W-1:0] s_slot_req,

    // a read of a busy line goes back to its line
    output wire              m_recirc_valid,
    output wire [SLOT_W-1:0] m_recirc_slot,

    // tag-line reads
    input  wire                       s_trd_valid,
    output wire                       s_trd_ready,
    input  wire [                6:0] s_trd_line,
    input  wire [`WBL_AXI_ADDR_W-1:0] s_trd_addr,

    // write tracking gate
    output wire [`WBL_LOCAL_LINE_W-1:0] m_gate_local,
    input  wire                         s_gate_busy,

    // axi read address
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    output wire [  `WBL_AXI_ID_W-1:0] m_axi_arid,
    output wire [`WBL_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [                7:0] m_axi_arlen
);

  localparam ADDR_W = `WBL_AXI_ADDR_W;
  localparam ID_W = `WBL_RID_W;

  localparam TRD_DEPTH = 2;
  localparam [2:0] TRD_LIMIT = 3'd2;

  // tag-line reads wait in a queue with room for their own recirculated requests
  wire [    REQ_W-1:0] trd_new;
  wire                 trd_push;
  wire                 trd_fifo_valid;
  wire [    REQ_W-1:0] trd_head;
  wire [          1:0] trd_count;
  wire                 mshr_pop;
  wire                 trd_pop;
  wire                 recirc;
  wire                 stall;
  wire                 trd_take;
  reg                  c_valid_reg;
  reg  [    REQ_W-1:0] c_req_reg;
  reg                  d_valid_reg;
  reg  [    REQ_W-1:0] d_req_reg;
  reg                  d_busy_reg;
  wire                 c_tag;
  wire                 d_tag;
  wire                 unused_trd_ready;
  wire [          2:0] trd_held;

  assign trd_new = {1'b1, s_trd_line, s_trd_addr, 1'b0, {SLOT_W{1'b0}}};

  assign c_tag = c_req_reg[REQ_W-1];
  assign d_tag = d_req_reg[REQ_W-1];

  assign trd_held = {1'b0, trd_count} + {2'b00, c_valid_reg && c_tag}
      + {2'b00, d_valid_reg && d_tag};

  assign s_trd_ready = rst_n && (trd_held < TRD_LIMIT) && !(recirc && d_tag);
  assign trd_take = s_trd_valid && s_trd_ready;
  assign trd_push = (recirc && d_tag) || trd_take;

  wbl_fifo #(
      .DEPTH(TRD_DEPTH),
      .WIDTH(REQ_W)
  ) u_trd_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(trd_push),
      .s_ready(unused_trd_ready),
      .s_data ((recirc && d_tag) ? d_req_reg : trd_new),
      .m_valid(trd_fifo_valid),
      .m_ready(trd_pop),
      .m_data (trd_head),
      .count  (trd_count)
  );

  // source pick into the check stage
  wire [1:0] pick;

  wbl_rr_arb #(
      .N(2)
  ) u_pick_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    ({trd_fifo_valid, s_slot_valid}),
      .advance(!stall),
      .grant  (pick)
  );

  assign mshr_pop = pick[0] && !stall;
  assign trd_pop = pick[1] && !stall;
  assign s_slot_ready = mshr_pop;

  // check stage: write tracking lookup of the line
  assign m_gate_local = c_req_reg[SLOT_W+ADDR_W:SLOT_W+8];

  always @(posedge clk) begin
    if (!rst_n) begin
      c_valid_reg <= 1'b0;
      d_valid_reg <= 1'b0;
      d_busy_reg  <= 1'b0;
    end else if (!stall) begin
      c_valid_reg <= |pick;
      d_valid_reg <= c_valid_reg;
      d_busy_reg  <= s_gate_busy;
    end
  end

  always @(posedge clk) begin
    if (!stall) begin
      c_req_reg <= pick[1] ? trd_head : s_slot_req;
      d_req_reg <= c_req_reg;
    end
  end

  // issue stage
  wire [  ID_W-1:0] d_id;
  wire [ADDR_W-1:0] d_addr;
  wire              d_two;
  wire [SLOT_W-1:0] d_slot;

  assign {d_id, d_addr, d_two, d_slot} = d_req_reg[REQ_W-2:0];

  // the issue stage drives ar, and a read of a busy line goes round its queue again
  assign m_axi_arvalid                 = d_valid_reg && !d_busy_reg;
  assign m_axi_arid                    = {d_tag, d_id};
  assign m_axi_araddr                  = d_addr;
  assign m_axi_arlen                   = {7'd0, d_two};

  assign stall                         = m_axi_arvalid && !m_axi_arready;
  assign recirc                        = d_valid_reg && d_busy_reg;
  assign m_recirc_valid                = recirc && !d_tag;
  assign m_recirc_slot                 = d_slot;

endmodule
