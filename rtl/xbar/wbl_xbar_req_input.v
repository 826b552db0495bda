`include "wbl_defs.vh"

module wbl_xbar_req_input #(
    parameter SLICES  = `WBL_NUM_SLICE,
    parameter TENANTS = `WBL_NUM_TENANT
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       s_flit_valid,
    output wire                       s_flit_ready,
    input  wire [`WBL_REQ_FLIT_W-1:0] s_flit,
    output wire [`WBL_REQ_FLIT_W-1:0] m_head,
    output wire                       m_request,
    output wire [         SLICES-1:0] m_dest,
    output wire [        TENANTS-1:0] m_tenant,
    output wire                       m_two,
    input  wire                       s_grant,
    input  wire                       s_pop
);

  `include "wbl_functions.vh"

  localparam ENTRIES = 2;

  integer                       p;

  reg     [`WBL_REQ_FLIT_W-1:0] flit_reg          [0:ENTRIES-1];
  reg     [         SLICES-1:0] dest_reg          [0:ENTRIES-1];
  reg     [        TENANTS-1:0] tenant_reg        [0:ENTRIES-1];
  reg     [        ENTRIES-1:0] two_reg;
  reg     [        ENTRIES-1:0] first_reg;
  reg     [        ENTRIES-1:0] valid_reg;
  reg     [        ENTRIES-1:0] granted_reg;
  reg                           rd_ptr_reg;
  reg                           wr_ptr_reg;
  reg                           offer_ptr_reg;
  reg                           active_reg;
  reg                           offer_request_reg;
  reg     [         SLICES-1:0] offer_dest_reg;
  reg     [        TENANTS-1:0] offer_tenant_reg;
  reg                           offer_two_reg;

  reg                           offer_index;
  reg                           offer_written;
  reg                           offer_first;
  reg     [        ENTRIES-1:0] case_granted      [        0:1];
  reg     [        ENTRIES-1:0] case_live         [        0:1];
  reg     [                1:0] case_ptr;
  reg     [         SLICES-1:0] case_dest         [        0:1];
  reg     [        TENANTS-1:0] case_tenant       [        0:1];
  reg     [                1:0] case_two;
  reg     [                1:0] case_request;

  wire    [        ENTRIES-1:0] push_mask;
  wire    [        ENTRIES-1:0] pop_mask;
  wire    [        ENTRIES-1:0] offer_mask;
  wire    [        ENTRIES-1:0] valid_next;
  wire                          push;
  wire                          full;
  wire    [    `WBL_LINE_W-1:0] flit_line;
  wire    [   `WBL_SLICE_W-1:0] flit_slice;
  wire    [  `WBL_TENANT_W-1:0] tenant;
  wire                          flit_two;
  wire                          flit_half;
  wire    [         SLICES-1:0] flit_dest;
  wire    [        TENANTS-1:0] flit_tenant;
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
  assign flit_dest = {{(SLICES - 1) {1'b0}}, 1'b1} << flit_slice;
  assign flit_tenant = {{(TENANTS - 1) {1'b0}}, 1'b1} << tenant;
  assign flit_first = !(flit_two && flit_half);

  // entries after this cycle's push and pop
  assign push_mask = push ? (wr_ptr_reg ? 2'b10 : 2'b01) : 2'b00;
  assign pop_mask = s_pop ? (rd_ptr_reg ? 2'b10 : 2'b01) : 2'b00;
  assign offer_mask = offer_two_reg ? 2'b11 : (offer_ptr_reg ? 2'b10 : 2'b01);
  assign valid_next = (valid_reg & ~pop_mask) | push_mask;

  // The outputs see only the registered offer. A grant takes the offered entries out of the
  // offer at once and they are popped one or two cycles later, so the offer of the next cycle
  // is prepared for both outcomes and the late grant only selects one.
  always @(*) begin
    for (p = 0; p < 2; p = p + 1) begin
      case_granted[p] = (granted_reg | (p[0] ? offer_mask : 2'b00)) & ~pop_mask;
      case_live[p] = valid_next & ~case_granted[p];
      case_ptr[p] = offer_ptr_reg ^ (p[0] && !offer_two_reg);
      offer_index = case_ptr[p];
      offer_written = push && (wr_ptr_reg == offer_index);
      case_dest[p] = offer_written ? flit_dest : dest_reg[offer_index];
      case_tenant[p] = offer_written ? flit_tenant : tenant_reg[offer_index];
      case_two[p] = offer_written ? flit_two : two_reg[offer_index];
      offer_first = offer_written ? flit_first : first_reg[offer_index];
      case_request[p] = case_live[p][offer_index] && offer_first &&
          (!case_two[p] || case_live[p][!offer_index]);
    end
  end

  assign m_head = flit_reg[rd_ptr_reg];
  assign m_request = offer_request_reg;
  assign m_dest = offer_dest_reg;
  assign m_tenant = offer_tenant_reg;
  assign m_two = offer_two_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg         <= {ENTRIES{1'b0}};
      granted_reg       <= {ENTRIES{1'b0}};
      rd_ptr_reg        <= 1'b0;
      wr_ptr_reg        <= 1'b0;
      offer_ptr_reg     <= 1'b0;
      active_reg        <= 1'b0;
      offer_request_reg <= 1'b0;
    end else begin
      valid_reg         <= valid_next;
      granted_reg       <= case_granted[s_grant];
      active_reg        <= 1'b1;
      rd_ptr_reg        <= rd_ptr_reg ^ s_pop;
      offer_ptr_reg     <= case_ptr[s_grant];
      offer_request_reg <= case_request[s_grant];
      if (push) begin
        wr_ptr_reg <= !wr_ptr_reg;
      end
    end
  end

  always @(posedge clk) begin
    offer_dest_reg   <= case_dest[s_grant];
    offer_tenant_reg <= case_tenant[s_grant];
    offer_two_reg    <= case_two[s_grant];
    if (push) begin
      flit_reg[wr_ptr_reg]   <= s_flit;
      dest_reg[wr_ptr_reg]   <= flit_dest;
      tenant_reg[wr_ptr_reg] <= flit_tenant;
      two_reg[wr_ptr_reg]    <= flit_two;
      first_reg[wr_ptr_reg]  <= flit_first;
    end
  end

endmodule
