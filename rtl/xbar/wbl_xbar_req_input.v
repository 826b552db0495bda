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

  integer                       p;

  reg     [`WBL_REQ_FLIT_W-1:0] flit_reg          [0:ENTRIES-1];
  reg     [ `WBL_NUM_SLICE-1:0] dest_reg          [0:ENTRIES-1];
  reg     [`WBL_NUM_TENANT-1:0] tenant_reg        [0:ENTRIES-1];
  reg     [        ENTRIES-1:0] two_reg;
  reg     [        ENTRIES-1:0] first_reg;
  reg     [        ENTRIES-1:0] valid_reg;
  reg                           rd_ptr_reg;
  reg                           wr_ptr_reg;
  reg                           active_reg;
  reg                           head_request_reg;
  reg     [ `WBL_NUM_SLICE-1:0] head_dest_reg;
  reg     [`WBL_NUM_TENANT-1:0] head_tenant_reg;
  reg                           head_two_reg;

  reg                           head_index;
  reg                           head_written;
  reg                           head_first;
  reg     [        ENTRIES-1:0] case_valid        [        0:1];
  reg     [ `WBL_NUM_SLICE-1:0] case_dest         [        0:1];
  reg     [`WBL_NUM_TENANT-1:0] case_tenant       [        0:1];
  reg     [                1:0] case_two;
  reg     [                1:0] case_request;

  wire    [        ENTRIES-1:0] valid_next;
  wire                          rd_ptr_next;
  wire                          head_request_next;
  wire    [ `WBL_NUM_SLICE-1:0] head_dest_next;
  wire    [`WBL_NUM_TENANT-1:0] head_tenant_next;
  wire                          head_two_next;
  wire                          push;
  wire                          next_index;
  wire                          next_request;
  wire                          full;
  wire    [    `WBL_LINE_W-1:0] flit_line;
  wire    [   `WBL_SLICE_W-1:0] flit_slice;
  wire    [  `WBL_TENANT_W-1:0] tenant;
  wire                          flit_two;
  wire                          flit_half;
  wire    [ `WBL_NUM_SLICE-1:0] flit_dest;
  wire    [`WBL_NUM_TENANT-1:0] flit_tenant;
  wire                          flit_first;

  // the pop arrives from the output registers, so it may free the entry for this cycle's push
  assign full = &valid_reg;
  assign s_flit_ready = active_reg && (!full || s_pop);
  assign push = s_flit_valid && s_flit_ready;

  // decode on entry
  assign flit_line = s_flit[`WBL_RQ_LINE_MSB:`WBL_RQ_LINE_LSB];
  assign flit_slice = wbl_slice_of(flit_line);
  assign tenant = s_flit[`WBL_RQ_TENANT_MSB:`WBL_RQ_TENANT_LSB];
  assign flit_two = s_flit[`WBL_RQ_TWO];
  assign flit_half = s_flit[`WBL_RQ_HALF];
  assign flit_dest = {{(`WBL_NUM_SLICE - 1) {1'b0}}, 1'b1} << flit_slice;
  assign flit_tenant = {{(`WBL_NUM_TENANT - 1) {1'b0}}, 1'b1} << tenant;
  assign flit_first = !(flit_two && flit_half);

  // head fields after this cycle's push, with and without a pop
  always @(*) begin
    for (p = 0; p < 2; p = p + 1) begin
      head_index = rd_ptr_reg ^ p[0];
      case_valid[p] = valid_reg;
      if (p == 1) begin
        case_valid[p][rd_ptr_reg] = 1'b0;
      end
      if (push) begin
        case_valid[p][wr_ptr_reg] = 1'b1;
      end
      head_written = push && (wr_ptr_reg == head_index);
      case_dest[p] = head_written ? flit_dest : dest_reg[head_index];
      case_tenant[p] = head_written ? flit_tenant : tenant_reg[head_index];
      case_two[p] = head_written ? flit_two : two_reg[head_index];
      head_first = head_written ? flit_first : first_reg[head_index];
      case_request[p] = case_valid[p][head_index] && head_first && (!case_two[p] || (&case_valid[p]));
    end
  end

  assign valid_next = case_valid[s_pop];
  assign rd_ptr_next = rd_ptr_reg ^ s_pop;
  assign head_dest_next = case_dest[s_pop];
  assign head_tenant_next = case_tenant[s_pop];
  assign head_two_next = case_two[s_pop];
  assign head_request_next = case_request[s_pop];

  // the head being popped was granted last cycle, so the outputs see the entry behind it
  // (a store's first flit there cannot have its second one in the buffer yet)
  assign next_index = !rd_ptr_reg;
  assign next_request = valid_reg[next_index] && first_reg[next_index] && !two_reg[next_index];

  assign m_head = flit_reg[rd_ptr_reg];
  assign m_dest = s_pop ? dest_reg[next_index] : head_dest_reg;
  assign m_tenant = s_pop ? tenant_reg[next_index] : head_tenant_reg;
  assign m_two = s_pop ? two_reg[next_index] : head_two_reg;
  assign m_request = s_pop ? next_request : head_request_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg        <= {ENTRIES{1'b0}};
      rd_ptr_reg       <= 1'b0;
      wr_ptr_reg       <= 1'b0;
      active_reg       <= 1'b0;
      head_request_reg <= 1'b0;
    end else begin
      valid_reg        <= valid_next;
      active_reg       <= 1'b1;
      rd_ptr_reg       <= rd_ptr_next;
      head_request_reg <= head_request_next;
      if (push) begin
        wr_ptr_reg <= !wr_ptr_reg;
      end
    end
  end

  always @(posedge clk) begin
    head_dest_reg   <= head_dest_next;
    head_tenant_reg <= head_tenant_next;
    head_two_reg    <= head_two_next;
    if (push) begin
      flit_reg[wr_ptr_reg]   <= s_flit;
      dest_reg[wr_ptr_reg]   <= flit_dest;
      tenant_reg[wr_ptr_reg] <= flit_tenant;
      two_reg[wr_ptr_reg]    <= flit_two;
      first_reg[wr_ptr_reg]  <= flit_first;
    end
  end

endmodule
