`include "wbl_defs.vh"

module wbl_l1_rsp #(
    parameter ACK_N = 32,
    parameter ACK_W = 5,
    parameter TGT_W = 6
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire [    `WBL_SM_W-1:0] cfg_sm_index,
    input wire [`WBL_TENANT_W-1:0] tenant,

    // hit pipeline response, highest priority
    input wire                        pipe_valid,
    input wire [       `WBL_ID_W-1:0] pipe_id,
    input wire [     `WBL_WARP_W-1:0] pipe_warp,
    input wire [   `WBL_STATUS_W-1:0] pipe_status,
    input wire [                 3:0] pipe_sectors,
    input wire [`WBL_LINE_ATAG_W-1:0] pipe_atags,
    input wire [     `WBL_ADDR_W-1:0] pipe_fault_addr,
    input wire [    `WBL_SCOPE_W-1:0] pipe_fault_scope,
    input wire [     `WBL_ATAG_W-1:0] pipe_fault_ptag,
    input wire [     `WBL_ATAG_W-1:0] pipe_fault_atag,
    input wire [  `WBL_LINE_BITS-1:0] pipe_data,

    // merged load from a line buffer
    input  wire                        tgt_valid,
    input  wire [       `WBL_ID_W-1:0] tgt_id,
    input  wire [     `WBL_WARP_W-1:0] tgt_warp,
    input  wire [                 3:0] tgt_sectors,
    input  wire [     `WBL_ATAG_W-1:0] tgt_ptag,
    input  wire [     `WBL_MODE_W-1:0] tgt_mode,
    input  wire [    `WBL_SCOPE_W-1:0] tgt_scope,
    input  wire                        tgt_bypass,
    input  wire [           TGT_W-1:0] tgt_slot,
    output wire                        tgt_aside,
    input  wire                        buf_ready,
    input  wire [  `WBL_LINE_BITS-1:0] buf_data,
    input  wire [     `WBL_LINE_W-1:0] buf_line,
    input  wire [`WBL_LINE_ATAG_W-1:0] buf_atags,
    input  wire [                 3:0] buf_errors,
    input  wire [   `WBL_STATUS_W-1:0] buf_status,
    input  wire [                 1:0] buf_fault_sector,
    input  wire [     `WBL_ATAG_W-1:0] buf_fault_atag,
    output wire                        tgt_take,

    // write acknowledgment slots, taken in the commit stage
    input  wire                       add_valid,
    input  wire [          ACK_W-1:0] add_slot,
    input  wire [      `WBL_ID_W-1:0] add_id,
    input  wire [    `WBL_WARP_W-1:0] add_warp,
    input  wire [      `WBL_OP_W-1:0] add_op,
    input  wire [    `WBL_LINE_W-1:0] add_line,
    input  wire [   `WBL_SCOPE_W-1:0] add_scope,
    input  wire [    `WBL_ATAG_W-1:0] add_ptag,
    input  wire [                3:0] add_sectors,
    input  wire                       add_acquire,
    input  wire                       flit_valid,
    input  wire [`WBL_RSP_FLIT_W-1:0] flit,
    output wire                       acked,
    output wire [    `WBL_WARP_W-1:0] acked_warp,
    output wire [          ACK_W-1:0] free_ack,
    output wire                       ack_room,
    output wire                       ack_any,

    // fault record of a hit, from the commit stage
    input  wire                        pipe_rec_valid,
    input  wire [`WBL_FAULT_REC_W-1:0] pipe_rec,
    output wire                        record_blocked,
    output wire                        fault_busy,

    // system-acquire markers of an answered load or atomic
    input  wire                     acquire_busy,
    input  wire                     acquire_done,
    input  wire [`WBL_STATUS_W-1:0] acquire_status,
    output wire                     acquire_start,
    output wire [  `WBL_WARP_W-1:0] acquire_warp,
    output wire                     acquire_taken,

    output wire flash_acquire,
    output wire waiting,

    // sm response
    output reg                        m_rsp_valid,
    output reg [       `WBL_ID_W-1:0] m_rsp_id,
    output reg [     `WBL_WARP_W-1:0] m_rsp_warp,
    output reg [   `WBL_STATUS_W-1:0] m_rsp_status,
    output reg [                 3:0] m_rsp_sectors,
    output reg [  `WBL_LINE_BITS-1:0] m_rsp_data,
    output reg [`WBL_LINE_ATAG_W-1:0] m_rsp_atags,
    output reg [     `WBL_ADDR_W-1:0] m_rsp_fault_addr,
    output reg [    `WBL_SCOPE_W-1:0] m_rsp_fault_scope,
    output reg [     `WBL_ATAG_W-1:0] m_rsp_fault_ptag,
    output reg [     `WBL_ATAG_W-1:0] m_rsp_fault_atag,

    // fault record
    output reg                         m_fault_valid,
    input  wire                        m_fault_ready,
    output reg  [`WBL_FAULT_REC_W-1:0] m_fault_rec
);

  localparam ATAG_W = `WBL_LINE_ATAG_W;
  localparam SECTOR_BITS = 256;

  // acknowledgment on offer
  wire                     ack_valid;
  wire [    `WBL_ID_W-1:0] ack_id;
  wire [  `WBL_WARP_W-1:0] ack_warp;
  wire [    `WBL_OP_W-1:0] ack_op;
  wire [  `WBL_LINE_W-1:0] ack_line;
  wire [ `WBL_SCOPE_W-1:0] ack_scope;
  wire [  `WBL_ATAG_W-1:0] ack_ptag;
  wire [`WBL_STATUS_W-1:0] ack_status;
  wire                     ack_record;
  wire                     ack_async;
  wire [              1:0] ack_fault_sector;
  wire [  `WBL_ATAG_W-1:0] ack_fault_atag;
  wire [              3:0] ack_sectors;
  wire [             63:0] ack_old;
  wire [  `WBL_ATAG_W-1:0] ack_atag;
  wire                     ack_acquire;
  wire [        ACK_W-1:0] ack_slot;
  wire                     ack_hold;
  wire                     ack_take;

  wbl_l1_ack #(
      .ACK_N(ACK_N),
      .ACK_W(ACK_W)
  ) u_ack (
      .clk               (clk),
      .rst_n             (rst_n),
      .add_valid         (add_valid),
      .add_slot          (add_slot),
      .add_id            (add_id),
      .add_warp          (add_warp),
      .add_op            (add_op),
      .add_line          (add_line),
      .add_scope         (add_scope),
      .add_ptag          (add_ptag),
      .add_sectors       (add_sectors),
      .add_acquire       (add_acquire),
      .flit_valid        (flit_valid),
      .flit              (flit),
      .record_blocked    (record_blocked),
      .offer_valid       (ack_valid),
      .offer_id          (ack_id),
      .offer_warp        (ack_warp),
      .offer_op          (ack_op),
      .offer_line        (ack_line),
      .offer_scope       (ack_scope),
      .offer_ptag        (ack_ptag),
      .offer_status      (ack_status),
      .offer_record      (ack_record),
      .offer_async       (ack_async),
      .offer_fault_sector(ack_fault_sector),
      .offer_fault_atag  (ack_fault_atag),
      .offer_sectors     (ack_sectors),
      .offer_old         (ack_old),
      .offer_atag        (ack_atag),
      .offer_acquire     (ack_acquire),
      .offer_slot        (ack_slot),
      .offer_hold        (ack_hold),
      .offer_take        (ack_take),
      .acked             (acked),
      .acked_warp        (acked_warp),
      .free_slot         (free_ack),
      .free_ok           (ack_room),
      .any_busy          (ack_any)
  );


  function [`WBL_LINE_BITS-1:0] sector_mask;
    input [3:0] sectors;
    integer k;
    begin
      sector_mask = {`WBL_LINE_BITS{1'b0}};
      for (k = 0; k < 4; k = k + 1) begin
        sector_mask[k*SECTOR_BITS+:SECTOR_BITS] = {SECTOR_BITS{sectors[k]}};
      end
    end
  endfunction

  function [ATAG_W-1:0] nibble_mask;
    input [3:0] sectors;
    integer k;
    begin
      nibble_mask = {ATAG_W{1'b0}};
      for (k = 0; k < 4; k = k + 1) begin
        nibble_mask[k*4+:4] = {4{sectors[k]}};
      end
    end
  endfunction

  // merged load check at fill time
  reg [3:0] tgt_fault_sectors;
  reg [1:0] tgt_first_fault;

  always @(*) begin : b_tgt_first_fault
    integer s;

    tgt_first_fault = 2'd0;
    for (s = 0; s < 4; s = s + 1) begin
      tgt_fault_sectors[s] = tgt_sectors[s] && (buf_atags[s*4+:4] != tgt_ptag);
    end
    for (s = 3; s >= 0; s = s - 1) begin
      if (tgt_fault_sectors[s]) begin
        tgt_first_fault = s[1:0];
      end
    end
  end

  wire                     tgt_error = !tgt_bypass && (|(tgt_sectors & buf_errors));
  wire                     tgt_checked = !tgt_bypass && !tgt_error && (tgt_mode != `WBL_MODE_OFF);
  wire                     tgt_mismatch = tgt_checked && (|tgt_fault_sectors);
  wire                     tgt_async = (tgt_mode == `WBL_MODE_ASYNC);
  wire                     tgt_bypass_fault = tgt_bypass && (buf_status == `WBL_ST_TAG_FAULT);
  wire                     tgt_record = tgt_mismatch || tgt_bypass_fault;
  reg  [`WBL_STATUS_W-1:0] tgt_status;
  reg  [              1:0] tgt_fault_sector;
  reg  [  `WBL_ATAG_W-1:0] tgt_fault_atag;

  always @(*) begin
    tgt_fault_sector = tgt_first_fault;
    tgt_fault_atag   = buf_atags[{tgt_first_fault, 2'b00}+:4];
    if (tgt_bypass) begin
      tgt_status       = buf_status;
      tgt_fault_sector = buf_fault_sector;
      tgt_fault_atag   = buf_fault_atag;
    end else if (tgt_error) begin
      tgt_status = buf_status;
    end else if (tgt_mismatch && !tgt_async) begin
      tgt_status = `WBL_ST_TAG_FAULT;
    end else begin
      tgt_status = `WBL_ST_OKAY;
    end
  end

  // fault record register takes one record at a time
  wire record_free = !m_fault_valid && !pipe_rec_valid;

  // the slot filters see only the register, which keeps the commit stage out of the arbiters,
  // and a record taken by a hit in the same cycle makes the chosen response wait a cycle
  assign record_blocked = m_fault_valid;
  assign fault_busy = m_fault_valid;

  // A system acquire that succeeded is held until its markers are acknowledged. The slot is
  // kept with the round, because a held answer steps off the offer for others and comes back.
  // There are more targets than acknowledgment slots, so the slot register is target-wide.
  reg              acquire_ack_reg;
  reg [TGT_W-1:0]  acquire_slot_reg;
  wire [TGT_W-1:0] ack_slot_wide = {{(TGT_W - ACK_W) {1'b0}}, ack_slot};
  wire tgt_system = tgt_valid && tgt_bypass && (tgt_scope == `WBL_SCOPE_SYS) &&
      (tgt_status == `WBL_ST_OKAY);
  wire ack_system = ack_valid && ack_acquire && (ack_scope == `WBL_SCOPE_SYS) &&
      (ack_status == `WBL_ST_OKAY);
  wire tgt_round = acquire_done && !acquire_ack_reg && (acquire_slot_reg == tgt_slot);
  wire ack_round = acquire_done && acquire_ack_reg && (acquire_slot_reg == ack_slot_wide);

  wire tgt_hold = tgt_system && !tgt_round;
  assign ack_hold = ack_system && !ack_round;
  assign acquire_start = !acquire_busy && (tgt_system || ack_system);
  assign acquire_warp = tgt_system ? tgt_warp : ack_warp;

  always @(posedge clk) begin
    if (!rst_n) begin
      acquire_ack_reg  <= 1'b0;
      acquire_slot_reg <= {TGT_W{1'b0}};
    end else if (acquire_start) begin
      acquire_ack_reg  <= !tgt_system;
      acquire_slot_reg <= tgt_system ? tgt_slot : ack_slot_wide;
    end
  end

  // refused markers turn the answer into their status
  wire [`WBL_STATUS_W-1:0] tgt_status_out = tgt_system ? acquire_status : tgt_status;
  wire [`WBL_STATUS_W-1:0] ack_status_out = ack_system ? acquire_status : ack_status;

  // pipeline first, then fills and acknowledgments in turn
  reg  prefer_ack_reg;
  // a target waits for its line buffer read before it competes for the port
  wire tgt_here = tgt_valid && buf_ready;

  // A held target steps aside only once its line buffer read is done. Held offers that
  // rotated at once would restart the read every cycle, and a ready target behind them
  // would wait on a read that never finishes.
  assign tgt_aside = tgt_here && tgt_hold;
  wire tgt_ok = tgt_here && !tgt_hold && (!tgt_record || record_free);
  wire ack_ok = ack_valid && !ack_hold && (!ack_record || record_free);
  wire slot_free = !pipe_valid;

  assign tgt_take = slot_free && tgt_ok && (!ack_ok || !prefer_ack_reg);
  assign ack_take = slot_free && ack_ok && !tgt_take;
  assign acquire_taken = (tgt_take && tgt_system) || (ack_take && ack_system);
  assign flash_acquire = (tgt_take && tgt_bypass && (tgt_status_out == `WBL_ST_OKAY)) ||
      (ack_take && ack_acquire && (ack_status_out == `WBL_ST_OKAY));
  assign waiting = ((tgt_here && !tgt_hold) || (ack_valid && !ack_hold)) && !tgt_take &&
      !ack_take;

  always @(posedge clk) begin
    if (!rst_n) begin
      prefer_ack_reg <= 1'b0;
    end else if (tgt_take) begin
      prefer_ack_reg <= 1'b1;
    end else if (ack_take) begin
      prefer_ack_reg <= 1'b0;
    end
  end

  // response register
  wire tgt_okay = (tgt_status_out == `WBL_ST_OKAY);
  wire tgt_fault = (tgt_status == `WBL_ST_TAG_FAULT);
  wire ack_okay = (ack_status_out == `WBL_ST_OKAY);
  wire ack_fault = (ack_status == `WBL_ST_TAG_FAULT);

  always @(posedge clk) begin
    if (!rst_n) begin
      m_rsp_valid <= 1'b0;
    end else begin
      m_rsp_valid <= pipe_valid || tgt_take || ack_take;
    end
  end

  always @(posedge clk) begin
    if (pipe_valid) begin
      m_rsp_id          <= pipe_id;
      m_rsp_warp        <= pipe_warp;
      m_rsp_status      <= pipe_status;
      m_rsp_sectors     <= pipe_sectors;
      m_rsp_data        <= pipe_data & sector_mask(pipe_sectors);
      m_rsp_atags       <= pipe_atags;
      m_rsp_fault_addr  <= pipe_fault_addr;
      m_rsp_fault_scope <= pipe_fault_scope;
      m_rsp_fault_ptag  <= pipe_fault_ptag;
      m_rsp_fault_atag  <= pipe_fault_atag;
    end else if (tgt_take) begin
      m_rsp_id          <= tgt_id;
      m_rsp_warp        <= tgt_warp;
      m_rsp_status      <= tgt_status_out;
      m_rsp_sectors     <= tgt_okay ? tgt_sectors : 4'd0;
      m_rsp_data        <= buf_data & sector_mask(tgt_okay ? tgt_sectors : 4'd0);
      m_rsp_atags       <= buf_atags & nibble_mask(tgt_okay ? tgt_sectors : 4'd0);
      m_rsp_fault_addr  <= tgt_fault ? {buf_line, tgt_fault_sector, 5'b0} : {`WBL_ADDR_W{1'b0}};
      m_rsp_fault_scope <= tgt_fault ? tgt_scope : 2'd0;
      m_rsp_fault_ptag  <= tgt_fault ? tgt_ptag : 4'd0;
      m_rsp_fault_atag  <= tgt_fault ? tgt_fault_atag : 4'd0;
    end else if (ack_take) begin
      m_rsp_id          <= ack_id;
      m_rsp_warp        <= ack_warp;
      m_rsp_status      <= ack_status_out;
      m_rsp_sectors     <= ack_okay ? ack_sectors : 4'd0;
      m_rsp_data        <= {{(`WBL_LINE_BITS - 64) {1'b0}}, ack_okay ? ack_old : 64'd0};
      m_rsp_atags       <= {4{ack_okay ? ack_atag : 4'd0}} & nibble_mask(ack_sectors);
      m_rsp_fault_addr  <= ack_fault ? {ack_line, ack_fault_sector, 5'b0} : {`WBL_ADDR_W{1'b0}};
      m_rsp_fault_scope <= ack_fault ? ack_scope : 2'd0;
      m_rsp_fault_ptag  <= ack_fault ? ack_ptag : 4'd0;
      m_rsp_fault_atag  <= ack_fault ? ack_fault_atag : 4'd0;
    end
  end

  // fault record
  wire [`WBL_FAULT_REC_W-1:0] tgt_rec = {
    tenant,
    cfg_sm_index,
    tgt_warp,
    buf_line,
    tgt_fault_sector,
    5'b0,
    tgt_scope,
    tgt_ptag,
    tgt_fault_atag,
    `WBL_OP_LOAD,
    tgt_mismatch && tgt_async
  };
  wire [`WBL_FAULT_REC_W-1:0] ack_rec = {
    tenant,
    cfg_sm_index,
    ack_warp,
    ack_line,
    ack_fault_sector,
    5'b0,
    ack_scope,
    ack_ptag,
    ack_fault_atag,
    ack_op,
    ack_async
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      m_fault_valid <= 1'b0;
    end else if (pipe_rec_valid || (tgt_take && tgt_record) || (ack_take && ack_record)) begin
      m_fault_valid <= 1'b1;
    end else if (m_fault_ready) begin
      m_fault_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (pipe_rec_valid) begin
      m_fault_rec <= pipe_rec;
    end else if (tgt_take && tgt_record) begin
      m_fault_rec <= tgt_rec;
    end else if (ack_take && ack_record) begin
      m_fault_rec <= ack_rec;
    end
  end

endmodule
