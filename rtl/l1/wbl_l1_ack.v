`include "wbl_defs.vh"

module wbl_l1_ack #(
    parameter ACK_N = 32,
    parameter ACK_W = 5
) (
    input wire clk,
    input wire rst_n,

    // slot taken by a write in the commit stage
    input wire                    add_valid,
    input wire [       ACK_W-1:0] add_slot,
    input wire [   `WBL_ID_W-1:0] add_id,
    input wire [ `WBL_WARP_W-1:0] add_warp,
    input wire [   `WBL_OP_W-1:0] add_op,
    input wire [ `WBL_LINE_W-1:0] add_line,
    input wire [`WBL_SCOPE_W-1:0] add_scope,
    input wire [ `WBL_ATAG_W-1:0] add_ptag,
    input wire [             3:0] add_sectors,
    input wire                    add_acquire,

    // acknowledgment flits
    input wire                       flit_valid,
    // an acknowledgment carries at most an atomic's old value
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`WBL_RSP_FLIT_W-1:0] flit,
    /* verilator lint_on UNUSEDSIGNAL */

    // offer to the response port
    input  wire                     record_blocked,
    output wire                     offer_valid,
    output wire [    `WBL_ID_W-1:0] offer_id,
    output wire [  `WBL_WARP_W-1:0] offer_warp,
    output wire [    `WBL_OP_W-1:0] offer_op,
    output wire [  `WBL_LINE_W-1:0] offer_line,
    output wire [ `WBL_SCOPE_W-1:0] offer_scope,
    output wire [  `WBL_ATAG_W-1:0] offer_ptag,
    output wire [`WBL_STATUS_W-1:0] offer_status,
    output wire                     offer_record,
    output wire                     offer_async,
    output wire [              1:0] offer_fault_sector,
    output wire [  `WBL_ATAG_W-1:0] offer_fault_atag,
    output wire [              3:0] offer_sectors,
    output wire [             63:0] offer_old,
    output wire [  `WBL_ATAG_W-1:0] offer_atag,
    output wire                     offer_acquire,
    output wire [        ACK_W-1:0] offer_slot,
    input  wire                     offer_hold,
    input  wire                     offer_take,

    // write acknowledged this cycle, for the warp counts
    output wire                   acked,
    output wire [`WBL_WARP_W-1:0] acked_warp,

    output wire [ACK_W-1:0] free_slot,
    output wire             free_ok,
    output wire             any_busy
);

  reg [ACK_N-1:0] busy_reg;
  reg [ACK_N-1:0] done_reg;
  reg offer_valid_reg;
  reg [ACK_W-1:0] offer_slot_reg;
  reg [ACK_N-1:0] above_reg;
  wire [ACK_N-1:0] offered;
  reg [`WBL_ID_W-1:0] id_reg[0:ACK_N-1];
  reg [`WBL_WARP_W-1:0] warp_reg[0:ACK_N-1];
  reg [`WBL_OP_W-1:0] op_reg[0:ACK_N-1];
  reg [`WBL_LINE_W-1:0] line_reg[0:ACK_N-1];
  reg [`WBL_SCOPE_W-1:0] scope_reg[0:ACK_N-1];
  reg [`WBL_ATAG_W-1:0] ptag_reg[0:ACK_N-1];
  reg [`WBL_STATUS_W-1:0] status_reg[0:ACK_N-1];
  reg [ACK_N-1:0] async_reg;
  reg [1:0] fault_sector_reg[0:ACK_N-1];
  reg [`WBL_ATAG_W-1:0] fault_atag_reg[0:ACK_N-1];
  reg [3:0] sectors_reg[0:ACK_N-1];
  reg [ACK_N-1:0] acquire_reg;
  reg [63:0] old_reg[0:ACK_N-1];
  reg [`WBL_ATAG_W-1:0] atag_reg[0:ACK_N-1];

  reg [ACK_N-1:0] faulted;


  wire ack_flit = flit_valid && (flit[`WBL_RS_RID_MSB-:2] == 2'b01);
  wire [ACK_W-1:0] ack_slot = flit[`WBL_RS_RID_LSB+:ACK_W];
  wire [`WBL_STATUS_W-1:0] ack_status = flit[`WBL_RS_STATUS_MSB:`WBL_RS_STATUS_LSB];

  // a fault that the slice performed anyway is answered OKAY, and only a record follows
  wire ack_async = (ack_status == `WBL_ST_TAG_FAULT) && flit[`WBL_RS_ASYNC];

  // the allocation tag of an atomic's sector, when the slice returns it
  wire [`WBL_LINE_ATAG_W-1:0] ack_atags = flit[`WBL_RS_ATAGS_MSB:`WBL_RS_ATAGS_LSB];
  wire [3:0] ack_sectors = sectors_reg[ack_slot];
  wire [`WBL_ATAG_W-1:0] ack_atag = ({4{ack_sectors[0]}} & ack_atags[3:0]) |
      ({4{ack_sectors[1]}} & ack_atags[7:4]) | ({4{ack_sectors[2]}} & ack_atags[11:8]) |
      ({4{ack_sectors[3]}} & ack_atags[15:12]);

  always @(posedge clk) begin : b_busy
    integer i;

    if (!rst_n) begin
      busy_reg <= {ACK_N{1'b0}};
      done_reg <= {ACK_N{1'b0}};
    end else begin
      for (i = 0; i < ACK_N; i = i + 1) begin
        if (offer_take && offered[i]) begin
          busy_reg[i] <= 1'b0;
          done_reg[i] <= 1'b0;
        end
        if (add_valid && (add_slot == i[ACK_W-1:0])) begin
          busy_reg[i] <= 1'b1;
        end
        if (ack_flit && (ack_slot == i[ACK_W-1:0])) begin
          done_reg[i] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (add_valid) begin
      id_reg[add_slot]    <= add_id;
      warp_reg[add_slot]  <= add_warp;
      op_reg[add_slot]    <= add_op;
      line_reg[add_slot]  <= add_line;
      scope_reg[add_slot] <= add_scope;
      ptag_reg[add_slot]  <= add_ptag;
      sectors_reg[add_slot] <= add_sectors;
    end
    if (ack_flit) begin
      status_reg[ack_slot]       <= ack_async ? `WBL_ST_OKAY : ack_status;
      fault_sector_reg[ack_slot] <= flit[`WBL_RS_FSECT_MSB:`WBL_RS_FSECT_LSB];
      fault_atag_reg[ack_slot]   <= flit[`WBL_RS_FATAG_MSB:`WBL_RS_FATAG_LSB];
      old_reg[ack_slot]          <= flit[`WBL_RS_DATA_LSB+:64];
      atag_reg[ack_slot]         <= ack_atag;
    end
  end

  always @(posedge clk) begin : b_async
    integer i;

    for (i = 0; i < ACK_N; i = i + 1) begin
      if (ack_flit && (ack_slot == i[ACK_W-1:0])) begin
        async_reg[i] <= ack_async;
      end
      if (add_valid && (add_slot == i[ACK_W-1:0])) begin
        acquire_reg[i] <= add_acquire;
      end
    end
  end

  // a faulted write waits while the fault record is taken
  always @(*) begin : b_faulted
    integer i;

    for (i = 0; i < ACK_N; i = i + 1) begin
      faulted[i] = (status_reg[i] == `WBL_ST_TAG_FAULT) || async_reg[i];
    end
  end

  // registered offer, picked round-robin among finished writes other than the one on offer
  assign offered = {{(ACK_N - 1) {1'b0}}, offer_valid_reg} << offer_slot_reg;

  wire [ACK_N-1:0] candidates = busy_reg & done_reg & ~offered &
      ~(faulted & {ACK_N{record_blocked}});
  wire [ACK_N-1:0] candidates_above = candidates & above_reg;
  wire [ACK_N-1:0] pick = (|candidates_above) ? lowest_one(
      candidates_above
  ) : lowest_one(
      candidates
  );
  // an offer held for a system acquire steps aside while others are ready
  wire offer_stuck = offer_valid_reg && ((faulted[offer_slot_reg] && record_blocked) ||
      (offer_hold && (|candidates)));
  wire reload = !offer_valid_reg || offer_take || offer_stuck;
  reg [ACK_W-1:0] pick_slot;
  reg [ACK_N-1:0] pick_above;

  always @(*) begin : b_pick_slot
    integer i;

    pick_slot = {ACK_W{1'b0}};
    for (i = 0; i < ACK_N; i = i + 1) begin
      pick_slot = pick_slot | ({ACK_W{pick[i]}} & i[ACK_W-1:0]);
    end
    pick_above = below_of(pick);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      offer_valid_reg <= 1'b0;
      offer_slot_reg  <= {ACK_W{1'b0}};
      above_reg       <= {ACK_N{1'b1}};
    end else if (reload) begin
      offer_valid_reg <= |candidates;
      if (|candidates) begin
        offer_slot_reg <= pick_slot;
        above_reg      <= pick_above;
      end
    end
  end

  assign offer_valid = offer_valid_reg;
  assign offer_id = id_reg[offer_slot_reg];
  assign offer_warp = warp_reg[offer_slot_reg];
  assign offer_op = op_reg[offer_slot_reg];
  assign offer_line = line_reg[offer_slot_reg];
  assign offer_scope = scope_reg[offer_slot_reg];
  assign offer_ptag = ptag_reg[offer_slot_reg];
  assign offer_status = status_reg[offer_slot_reg];
  assign offer_record = faulted[offer_slot_reg];
  assign offer_async = async_reg[offer_slot_reg];
  assign offer_fault_sector = fault_sector_reg[offer_slot_reg];
  assign offer_fault_atag = fault_atag_reg[offer_slot_reg];
  assign offer_sectors = sectors_reg[offer_slot_reg];
  assign offer_old = old_reg[offer_slot_reg];
  assign offer_atag = atag_reg[offer_slot_reg];
  assign offer_acquire = acquire_reg[offer_slot_reg];
  assign offer_slot = offer_slot_reg;
  assign any_busy = |busy_reg;
  assign acked = ack_flit;
  assign acked_warp = warp_reg[ack_slot];

  function automatic [ACK_N-1:0] below_of;
    input [ACK_N-1:0] bits;
    integer d;
    begin
      below_of = bits << 1;
      for (d = 1; d < ACK_N; d = d * 2) begin
        below_of = below_of | (below_of << d);
      end
    end
  endfunction

  function automatic [ACK_N-1:0] lowest_one;
    input [ACK_N-1:0] bits;
    begin
      lowest_one = bits & ~below_of(bits);
    end
  endfunction

  wbl_l1_free #(
      .SLOTS  (ACK_N),
      .SLOT_W (ACK_W),
      .RESERVE(5)
  ) u_free (
      .clk      (clk),
      .rst_n    (rst_n),
      .busy     (busy_reg),
      .free_slot(free_slot),
      .free_ok  (free_ok)
  );

endmodule
