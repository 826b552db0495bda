`include "wbl_defs.vh"

module wbl_l1_return #(
    parameter ENT_N = 32,
    parameter ENT_W = 5,
    parameter TGT_N = 64,
    parameter TGT_W = 6,
    parameter ACK_N = 32,
    parameter ACK_W = 5
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire [`WBL_SM_W-1:0] cfg_sm_index,

    // sm response
    output wire                        m_rsp_valid,
    output wire [       `WBL_ID_W-1:0] m_rsp_id,
    output wire [     `WBL_WARP_W-1:0] m_rsp_warp,
    output wire [   `WBL_STATUS_W-1:0] m_rsp_status,
    output wire [                 3:0] m_rsp_sectors,
    output wire [  `WBL_LINE_BITS-1:0] m_rsp_data,
    output wire [`WBL_LINE_ATAG_W-1:0] m_rsp_atags,
    output wire [     `WBL_ADDR_W-1:0] m_rsp_fault_addr,
    output wire [    `WBL_SCOPE_W-1:0] m_rsp_fault_scope,
    output wire [     `WBL_ATAG_W-1:0] m_rsp_fault_ptag,
    output wire [     `WBL_ATAG_W-1:0] m_rsp_fault_atag,

    // response crossbar
    input wire                       s_xrsp_valid,
    input wire [`WBL_RSP_FLIT_W-1:0] s_xrsp_flit,

    // fault unit
    output wire                        m_fault_valid,
    input  wire                        m_fault_ready,
    output wire [`WBL_FAULT_REC_W-1:0] m_fault_rec,

    // configuration and status
    input wire [`WBL_TENANT_W-1:0] tenant,

    // lookup
    input wire                      tag_wr_en,
    input wire [               6:0] tag_wr_set,
    input wire [               1:0] tag_wr_way,
    input wire [`WBL_LINE_BITS-1:0] line_data,

    // miss entries
    output wire [ENT_N*`WBL_LINE_W-1:0] ent_line,
    output wire [            ENT_N-1:0] ent_valid,
    output wire [            ENT_N-1:0] ent_open,
    output wire [            ENT_N-1:0] ent_stale,
    output wire [            ENT_N-1:0] ent_installable,
    output wire [          ENT_N*4-1:0] ent_covered,
    output wire [          ENT_N*4-1:0] ent_arrived,
    output wire [            ENT_W-1:0] free_entry,
    output wire                         entry_room,
    output wire                         entry_any,
    output wire                         inst_cand,
    output wire [            ENT_W-1:0] inst_cand_entry,
    output wire [      `WBL_LINE_W-1:0] inst_cand_line,
    output wire                         inst_cand_present,
    output wire [                  1:0] inst_cand_way,
    output wire [ `WBL_LINE_ATAG_W-1:0] inst_cand_keep_atags,
    output wire [ `WBL_LINE_ATAG_W-1:0] inst_cand_atags,
    output wire [                  3:0] inst_cand_sectors,
    input  wire [            ENT_W-1:0] buf_entry,
    output wire [   `WBL_LINE_BITS-1:0] buf_data,
    input  wire                         alloc_valid,
    input  wire [            ENT_W-1:0] alloc_entry,
    input  wire [      `WBL_LINE_W-1:0] alloc_line,
    input  wire [                  3:0] alloc_sectors,
    input  wire                         alloc_bypass,
    input  wire [                  3:0] claim_sectors,
    input  wire                         alloc_present,
    input  wire [                  1:0] alloc_way,
    input  wire [ `WBL_LINE_ATAG_W-1:0] alloc_atags,
    input  wire                         merge_valid,
    input  wire [            ENT_W-1:0] merge_entry,
    input  wire [                  3:0] merge_sectors,
    input  wire [            ENT_N-1:0] stale_mask,
    input  wire                         inst_done,
    input  wire [            ENT_W-1:0] inst_done_entry,
    input  wire                         inst_done_ok,
    input  wire                         copy_valid,
    input  wire [            ENT_W-1:0] copy_entry,
    input  wire [                  3:0] copy_sectors,
    input  wire [ `WBL_LINE_ATAG_W-1:0] copy_atags,

    // targets
    output wire [       TGT_W-1:0] free_target,
    output wire                    target_room,
    input  wire                    tgt_valid,
    input  wire [       TGT_W-1:0] tgt_slot,
    input  wire [       ENT_W-1:0] tgt_entry,
    input  wire [   `WBL_ID_W-1:0] tgt_id,
    input  wire [ `WBL_WARP_W-1:0] tgt_warp,
    input  wire [             3:0] tgt_sectors,
    input  wire [ `WBL_ATAG_W-1:0] tgt_ptag,
    input  wire [ `WBL_MODE_W-1:0] tgt_mode,
    input  wire [`WBL_SCOPE_W-1:0] tgt_scope,
    input  wire                    tgt_bypass,

    // acknowledgments
    output wire [       ACK_W-1:0] free_ack,
    output wire                    ack_room,
    output wire                    ack_any,
    input  wire                    ack_valid,
    input  wire [       ACK_W-1:0] ack_slot,
    input  wire [   `WBL_ID_W-1:0] ack_id,
    input  wire [ `WBL_WARP_W-1:0] ack_warp,
    input  wire [   `WBL_OP_W-1:0] ack_op,
    input  wire [ `WBL_LINE_W-1:0] ack_line,
    input  wire [`WBL_SCOPE_W-1:0] ack_scope,
    input  wire [ `WBL_ATAG_W-1:0] ack_ptag,
    input  wire [             3:0] ack_sectors,
    input  wire                    ack_acquire,
    output wire                    acked,
    output wire [ `WBL_WARP_W-1:0] acked_warp,

    // scope engine
    output wire                     acquire_start,
    output wire [  `WBL_WARP_W-1:0] acquire_warp,
    output wire                     acquire_taken,
    input  wire                     acquire_busy,
    input  wire                     acquire_done,
    input  wire [`WBL_STATUS_W-1:0] acquire_status,

    // hit responses and fault records
    input  wire                        rec_valid,
    input  wire [`WBL_FAULT_REC_W-1:0] rec,
    output wire                        fault_busy,
    output wire                        flash_acquire,
    output wire                        waiting,
    input  wire                        p5_rsp_valid,
    input  wire [       `WBL_ID_W-1:0] p5_id,
    input  wire [     `WBL_WARP_W-1:0] p5_warp,
    input  wire [   `WBL_STATUS_W-1:0] p5_status,
    input  wire [                 3:0] p5_sectors,
    input  wire [`WBL_LINE_ATAG_W-1:0] p5_atags,
    input  wire [     `WBL_ADDR_W-1:0] p5_fault_addr,
    input  wire [    `WBL_SCOPE_W-1:0] p5_fault_scope,
    input  wire [     `WBL_ATAG_W-1:0] p5_fault_ptag,
    input  wire [     `WBL_ATAG_W-1:0] p5_fault_atag,

    // flash and install start
    input wire flash,
    input wire inst_go
);

  localparam LINE_W = `WBL_LINE_W;
  localparam ATAG_W = `WBL_LINE_ATAG_W;

  // miss entries
  wire [              ENT_N-1:0] ent_idle;
  wire [            ENT_N*4-1:0] ent_avail;
  wire [            ENT_N*4-1:0] ent_errors;
  wire [ENT_N*`WBL_STATUS_W-1:0] ent_status;
  wire [       ENT_N*ATAG_W-1:0] ent_atags;
  wire                           arrive_valid;
  wire [              ENT_W-1:0] arrive_entry;
  wire [                    3:0] arrive_sectors;
  wire [                    3:0] arrive_errors;
  wire [                    3:0] arrive_tagged;
  wire [             ATAG_W-1:0] arrive_atags;
  wire                           arrive_idle;
  wire [      `WBL_STATUS_W-1:0] arrive_status;
  wire                           rbuf_ready;
  wire [     `WBL_LINE_BITS-1:0] rbuf_data;
  wire [             LINE_W-1:0] rbuf_line;
  wire [             ATAG_W-1:0] rbuf_atags;
  wire [                    3:0] rbuf_errors;
  wire [      `WBL_STATUS_W-1:0] rbuf_status;
  wire [                    1:0] rbuf_fault_sector;
  wire [        `WBL_ATAG_W-1:0] rbuf_fault_atag;

  // targets
  wire                           offer_valid;
  wire [              ENT_W-1:0] offer_entry;
  wire [          `WBL_ID_W-1:0] offer_id;
  wire [        `WBL_WARP_W-1:0] offer_warp;
  wire [                    3:0] offer_sectors;
  wire [        `WBL_ATAG_W-1:0] offer_ptag;
  wire [        `WBL_MODE_W-1:0] offer_mode;
  wire [       `WBL_SCOPE_W-1:0] offer_scope;
  wire                           offer_bypass;
  wire [              TGT_W-1:0] offer_slot;
  wire                           offer_hold;
  wire                           tgt_take;

  // fault records
  wire                           record_blocked;

  wbl_l1_miss #(
      .ENT_N(ENT_N),
      .ENT_W(ENT_W)
  ) u_miss (
      .clk                 (clk),
      .rst_n               (rst_n),
      .alloc_valid         (alloc_valid),
      .alloc_entry         (alloc_entry),
      .alloc_line          (alloc_line),
      .alloc_sectors       (alloc_sectors),
      .alloc_bypass        (alloc_bypass),
      .claim_sectors       (claim_sectors),
      .alloc_present       (alloc_present),
      .alloc_way           (alloc_way),
      .alloc_atags         (alloc_atags),
      .merge_valid         (merge_valid),
      .merge_entry         (merge_entry),
      .merge_sectors       (merge_sectors),
      .stale_mask          (stale_mask),
      .flash               (flash),
      .inst_start          (inst_go),
      .inst_start_entry    (inst_cand_entry),
      .inst_done           (inst_done),
      .inst_done_entry     (inst_done_entry),
      .inst_done_ok        (inst_done_ok),
      .tag_wr_valid        (tag_wr_en),
      .tag_wr_set          (tag_wr_set),
      .tag_wr_way          (tag_wr_way),
      .tgt_add             (tgt_valid),
      .tgt_add_entry       (tgt_entry),
      .tgt_done            (tgt_take),
      .tgt_done_entry      (offer_entry),
      .copy_valid          (copy_valid),
      .copy_entry          (copy_entry),
      .copy_sectors        (copy_sectors),
      .copy_data           (line_data),
      .copy_atags          (copy_atags),
      .fill_valid          (s_xrsp_valid),
      .fill_flit           (s_xrsp_flit),
      .ent_line            (ent_line),
      .ent_valid           (ent_valid),
      .ent_open            (ent_open),
      .ent_stale           (ent_stale),
      .ent_installable     (ent_installable),
      .ent_idle            (ent_idle),
      .ent_covered         (ent_covered),
      .ent_arrived         (ent_arrived),
      .ent_avail           (ent_avail),
      .ent_errors          (ent_errors),
      .ent_status          (ent_status),
      .ent_atags           (ent_atags),
      .free_entry          (free_entry),
      .free_ok             (entry_room),
      .any_valid           (entry_any),
      .inst_cand           (inst_cand),
      .inst_cand_entry     (inst_cand_entry),
      .inst_cand_line      (inst_cand_line),
      .inst_cand_present   (inst_cand_present),
      .inst_cand_way       (inst_cand_way),
      .inst_cand_keep_atags(inst_cand_keep_atags),
      .inst_cand_atags     (inst_cand_atags),
      .inst_cand_sectors   (inst_cand_sectors),
      .ibuf_entry          (buf_entry),
      .ibuf_data           (buf_data),
      .rbuf_valid          (offer_valid),
      .rbuf_entry          (offer_entry),
      .rbuf_sectors        (offer_sectors),
      .rbuf_ready          (rbuf_ready),
      .rbuf_data           (rbuf_data),
      .rbuf_line           (rbuf_line),
      .rbuf_atags          (rbuf_atags),
      .rbuf_errors         (rbuf_errors),
      .rbuf_status         (rbuf_status),
      .rbuf_fault_sector   (rbuf_fault_sector),
      .rbuf_fault_atag     (rbuf_fault_atag),
      .arrive_valid        (arrive_valid),
      .arrive_entry        (arrive_entry),
      .arrive_sectors      (arrive_sectors),
      .arrive_errors       (arrive_errors),
      .arrive_tagged       (arrive_tagged),
      .arrive_atags        (arrive_atags),
      .arrive_idle         (arrive_idle),
      .arrive_status       (arrive_status)
  );

  wbl_l1_tgt #(
      .ENT_N(ENT_N),
      .ENT_W(ENT_W),
      .TGT_N(TGT_N),
      .TGT_W(TGT_W)
  ) u_tgt (
      .clk           (clk),
      .rst_n         (rst_n),
      .add_valid     (tgt_valid),
      .add_slot      (tgt_slot),
      .add_entry     (tgt_entry),
      .add_id        (tgt_id),
      .add_warp      (tgt_warp),
      .add_sectors   (tgt_sectors),
      .add_ptag      (tgt_ptag),
      .add_mode      (tgt_mode),
      .add_scope     (tgt_scope),
      .add_bypass    (tgt_bypass),
      .ent_valid     (ent_valid),
      .ent_idle      (ent_idle),
      .ent_avail     (ent_avail),
      .ent_errors    (ent_errors),
      .ent_status    (ent_status),
      .ent_atags     (ent_atags),
      .arrive_valid  (arrive_valid),
      .arrive_entry  (arrive_entry),
      .arrive_sectors(arrive_sectors),
      .arrive_errors (arrive_errors),
      .arrive_tagged (arrive_tagged),
      .arrive_atags  (arrive_atags),
      .arrive_idle   (arrive_idle),
      .arrive_status (arrive_status),
      .copy_valid    (copy_valid),
      .copy_entry    (copy_entry),
      .copy_sectors  (copy_sectors),
      .copy_atags    (copy_atags),
      .record_blocked(record_blocked),
      .offer_valid   (offer_valid),
      .offer_entry   (offer_entry),
      .offer_id      (offer_id),
      .offer_warp    (offer_warp),
      .offer_sectors (offer_sectors),
      .offer_ptag    (offer_ptag),
      .offer_mode    (offer_mode),
      .offer_scope   (offer_scope),
      .offer_bypass  (offer_bypass),
      .offer_slot    (offer_slot),
      .offer_hold    (offer_hold),
      .offer_take    (tgt_take),
      .free_slot     (free_target),
      .free_ok       (target_room)
  );

  wbl_l1_rsp #(
      .ACK_N(ACK_N),
      .ACK_W(ACK_W),
      .TGT_W(TGT_W)
  ) u_rsp (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_sm_index     (cfg_sm_index),
      .tenant           (tenant),
      .pipe_valid       (p5_rsp_valid),
      .pipe_id          (p5_id),
      .pipe_warp        (p5_warp),
      .pipe_status      (p5_status),
      .pipe_sectors     (p5_sectors),
      .pipe_atags       (p5_atags),
      .pipe_fault_addr  (p5_fault_addr),
      .pipe_fault_scope (p5_fault_scope),
      .pipe_fault_ptag  (p5_fault_ptag),
      .pipe_fault_atag  (p5_fault_atag),
      .pipe_data        (line_data),
      .tgt_valid        (offer_valid),
      .tgt_id           (offer_id),
      .tgt_warp         (offer_warp),
      .tgt_sectors      (offer_sectors),
      .tgt_ptag         (offer_ptag),
      .tgt_mode         (offer_mode),
      .tgt_scope        (offer_scope),
      .tgt_bypass       (offer_bypass),
      .tgt_slot         (offer_slot),
      .tgt_aside        (offer_hold),
      .buf_ready        (rbuf_ready),
      .buf_data         (rbuf_data),
      .buf_line         (rbuf_line),
      .buf_atags        (rbuf_atags),
      .buf_errors       (rbuf_errors),
      .buf_status       (rbuf_status),
      .buf_fault_sector (rbuf_fault_sector),
      .buf_fault_atag   (rbuf_fault_atag),
      .tgt_take         (tgt_take),
      .add_valid        (ack_valid),
      .add_slot         (ack_slot),
      .add_id           (ack_id),
      .add_warp         (ack_warp),
      .add_op           (ack_op),
      .add_line         (ack_line),
      .add_scope        (ack_scope),
      .add_ptag         (ack_ptag),
      .add_sectors      (ack_sectors),
      .add_acquire      (ack_acquire),
      .flit_valid       (s_xrsp_valid),
      .flit             (s_xrsp_flit),
      .acked            (acked),
      .acked_warp       (acked_warp),
      .free_ack         (free_ack),
      .ack_room         (ack_room),
      .ack_any          (ack_any),
      .pipe_rec_valid   (rec_valid),
      .pipe_rec         (rec),
      .record_blocked   (record_blocked),
      .fault_busy       (fault_busy),
      .acquire_busy     (acquire_busy),
      .acquire_done     (acquire_done),
      .acquire_status   (acquire_status),
      .acquire_start    (acquire_start),
      .acquire_warp     (acquire_warp),
      .acquire_taken    (acquire_taken),
      .flash_acquire    (flash_acquire),
      .waiting          (waiting),
      .m_rsp_valid      (m_rsp_valid),
      .m_rsp_id         (m_rsp_id),
      .m_rsp_warp       (m_rsp_warp),
      .m_rsp_status     (m_rsp_status),
      .m_rsp_sectors    (m_rsp_sectors),
      .m_rsp_data       (m_rsp_data),
      .m_rsp_atags      (m_rsp_atags),
      .m_rsp_fault_addr (m_rsp_fault_addr),
      .m_rsp_fault_scope(m_rsp_fault_scope),
      .m_rsp_fault_ptag (m_rsp_fault_ptag),
      .m_rsp_fault_atag (m_rsp_fault_atag),
      .m_fault_valid    (m_fault_valid),
      .m_fault_ready    (m_fault_ready),
      .m_fault_rec      (m_fault_rec)
  );

endmodule
