`include "wbl_defs.vh"

module wbl_xbar_req_input (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       s_flit_valid,
    output wire                       s_flit_ready,
    input  wire [`WBL_REQ_FLIT_W-1:0] s_flit,
    output wire [`WBL_REQ_FLIT_W-1:0] m_head,
    output wire                       m_request,
    output wire [ `WBL_NUM_SLICE-1:0] m_dest,
    output wire [`WBL_NUM_TENANT-1:0] m_tenant,
    output wire                       m_two,
    input  wire                       s_pop
);

  `include "wbl_functions.vh"

  localparam ENTRIES = 2;

  reg  [`WBL_REQ_FLIT_W-1:0] flit_reg   [0:ENTRIES-1];
  reg  [ `WBL_NUM_SLICE-1:0] dest_reg   [0:ENTRIES-1];
  reg  [`WBL_NUM_TENANT-1:0] tenant_reg [0:ENTRIES-1];
  reg  [        ENTRIES-1:0] two_reg;
  reg  [        ENTRIES-1:0] first_reg;
  reg  [        ENTRIES-1:0] valid_reg;
  reg  [        ENTRIES-1:0] valid_next;
  reg                        rd_ptr_reg;
  reg                        wr_ptr_reg;
  reg                        active_reg;

  wire                       push;
  wire                       full;
  wire [    `WBL_LINE_W-1:0] flit_line;
  wire [   `WBL_SLICE_W-1:0] flit_slice;
  wire [  `WBL_TENANT_W-1:0] tenant;
  wire                       flit_two;
  wire                       flit_half;

  assign full = &valid_reg;
  assign s_flit_ready = active_reg && !full;
  assign push = s_flit_valid && s_flit_ready;

  // decode on entry
  assign flit_line = s_flit[`WBL_RQ_LINE_MSB:`WBL_RQ_LINE_LSB];
  assign flit_slice = wbl_slice_of(flit_line);
  assign tenant = s_flit[`WBL_RQ_TENANT_MSB:`WBL_RQ_TENANT_LSB];
  assign flit_two = s_flit[`WBL_RQ_TWO];
  assign flit_half = s_flit[`WBL_RQ_HALF];

  // head request, whole when it is a two-flit store
  assign m_head = flit_reg[rd_ptr_reg];
  assign m_dest = dest_reg[rd_ptr_reg];
  assign m_tenant = tenant_reg[rd_ptr_reg];
  assign m_two = two_reg[rd_ptr_reg];
  assign m_request = valid_reg[rd_ptr_reg] && first_reg[rd_ptr_reg] && (!two_reg[rd_ptr_reg] || full);

  always @(*) begin
    valid_next = valid_reg;
    if (s_pop) begin
      valid_next[rd_ptr_reg] = 1'b0;
    end
    if (push) begin
      valid_next[wr_ptr_reg] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg  <= {ENTRIES{1'b0}};
      rd_ptr_reg <= 1'b0;
      wr_ptr_reg <= 1'b0;
      active_reg <= 1'b0;
    end else begin
      valid_reg  <= valid_next;
      active_reg <= 1'b1;
      if (s_pop) begin
        rd_ptr_reg <= !rd_ptr_reg;
      end
      if (push) begin
        wr_ptr_reg <= !wr_ptr_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      flit_reg[wr_ptr_reg]   <= s_flit;
      dest_reg[wr_ptr_reg]   <= {{(`WBL_NUM_SLICE - 1) {1'b0}}, 1'b1} << flit_slice;
      tenant_reg[wr_ptr_reg] <= {{(`WBL_NUM_TENANT - 1) {1'b0}}, 1'b1} << tenant;
      two_reg[wr_ptr_reg]    <= flit_two;
      first_reg[wr_ptr_reg]  <= !(flit_two && flit_half);
    end
  end

endmodule
