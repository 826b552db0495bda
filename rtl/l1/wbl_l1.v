`include "wbl_defs.vh"

module wbl_l1 (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 enable,
    input wire [`WBL_SM_W-1:0] cfg_sm_index,

    // sm request
    input  wire                       s_req_valid,
    output wire                       s_req_ready,
    input  wire [      `WBL_ID_W-1:0] s_req_id,
    input  wire [    `WBL_WARP_W-1:0] s_req_warp,
    input  wire [  `WBL_TENANT_W-1:0] s_req_tenant,
    input  wire [      `WBL_OP_W-1:0] s_req_op,
    input  wire [     `WBL_SEM_W-1:0] s_req_sem,
    input  wire [   `WBL_SCOPE_W-1:0] s_req_scope,
    input  wire [     `WBL_AMO_W-1:0] s_req_amo_op,
    input  wire                       s_req_amo_wide,
    input  wire [    `WBL_LINE_W-1:0] s_req_line,
    input  wire [                3:0] s_req_sectors,
    input  wire [`WBL_LINE_BYTES-1:0] s_req_be,
    input  wire [ `WBL_LINE_BITS-1:0] s_req_data,
    input  wire [    `WBL_ATAG_W-1:0] s_req_ptag,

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

    // request crossbar
    output wire                       m_xreq_valid,
    input  wire                       m_xreq_ready,
    output wire [`WBL_REQ_FLIT_W-1:0] m_xreq_flit,

    // response crossbar
    input wire                       s_xrsp_valid,
    input wire [`WBL_RSP_FLIT_W-1:0] s_xrsp_flit,

    // fault unit
    output wire                        m_fault_valid,
    input  wire                        m_fault_ready,
    output wire [`WBL_FAULT_REC_W-1:0] m_fault_rec,

    // configuration and status
    input  wire [`WBL_NUM_TENANT*2-1:0] cfg_check_mode,
    input  wire [  `WBL_NUM_TENANT-1:0] cfg_tenant_hold,
    output wire [  `WBL_NUM_TENANT-1:0] tenant_idle
);

  localparam ENT_N = 32;
  localparam ENT_W = 5;
  localparam TGT_N = 64;
  localparam TGT_W = 6;
  localparam ACK_N = 32;
  localparam ACK_W = 5;
  localparam WORD_W = 26 + `WBL_LINE_ATAG_W;
  localparam DESC_W = `WBL_OP_W + `WBL_AMO_W + 1 + `WBL_SEM_W + `WBL_SCOPE_W + `WBL_LINE_W + 4 + `WBL_ATAG_W +
      `WBL_RID_W + `WBL_WARP_W + 2 + `WBL_LINE_BYTES + `WBL_LINE_BITS;
  localparam LINE_W = `WBL_LINE_W;
  localparam ATAG_W = `WBL_LINE_ATAG_W;

  reg [`WBL_TENANT_W-1:0] tenant_reg;
  reg acquire_flash_reg;

  // lookup
  wire pipe_busy;
  wire tag_wr_en;
  wire [6:0] tag_wr_set;
  wire [1:0] tag_wr_way;
  wire [`WBL_LINE_BITS-1:0] line_data;

  // miss entries
  wire [ENT_N*LINE_W-1:0] ent_line;
  wire [ENT_N-1:0] ent_valid;
  wire [ENT_N-1:0] ent_open;
  wire [ENT_N-1:0] ent_stale;
  wire [ENT_N-1:0] ent_installable;
  wire [ENT_N*4-1:0] ent_covered;
  wire [ENT_N*4-1:0] ent_arrived;
  wire [ENT_W-1:0] free_entry;
  wire entry_room;
  wire entry_any;
  wire inst_cand;
  wire [ENT_W-1:0] inst_cand_entry;
  wire [LINE_W-1:0] inst_cand_line;
  wire inst_cand_present;
  wire [1:0] inst_cand_way;
  wire [ATAG_W-1:0] inst_cand_keep_atags;
  wire [ATAG_W-1:0] inst_cand_atags;
  wire [3:0] inst_cand_sectors;
  wire [ENT_W-1:0] buf_entry;
  wire [`WBL_LINE_BITS-1:0] buf_data;
  wire alloc_valid;
  wire [ENT_W-1:0] alloc_entry;
  wire [LINE_W-1:0] alloc_line;
  wire [3:0] alloc_sectors;
  wire alloc_bypass;
  wire [3:0] claim_sectors;
  wire alloc_present;
  wire [1:0] alloc_way;
  wire [ATAG_W-1:0] alloc_atags;
  wire merge_valid;
  wire [ENT_W-1:0] merge_entry;
  wire [3:0] merge_sectors;
  wire [ENT_N-1:0] stale_mask;
  wire inst_done;
  wire [ENT_W-1:0] inst_done_entry;
  wire inst_done_ok;
  wire copy_valid;
  wire [ENT_W-1:0] copy_entry;
  wire [3:0] copy_sectors;
  wire [ATAG_W-1:0] copy_atags;

  // targets
  wire [TGT_W-1:0] free_target;
  wire target_room;
  wire tgt_valid;
  wire [TGT_W-1:0] tgt_slot;
  wire [ENT_W-1:0] tgt_entry;
  wire [`WBL_ID_W-1:0] tgt_id;
  wire [`WBL_WARP_W-1:0] tgt_warp;
  wire [3:0] tgt_sectors;
  wire [`WBL_ATAG_W-1:0] tgt_ptag;
  wire [`WBL_MODE_W-1:0] tgt_mode;
  wire [`WBL_SCOPE_W-1:0] tgt_scope;
  wire tgt_bypass;

  // acknowledgments
  wire [ACK_W-1:0] free_ack;
  wire ack_room;
  wire ack_any;
  wire ack_valid;
  wire [ACK_W-1:0] ack_slot;
  wire [`WBL_ID_W-1:0] ack_id;
  wire [`WBL_WARP_W-1:0] ack_warp;
  wire [`WBL_OP_W-1:0] ack_op;
  wire [LINE_W-1:0] ack_line;
  wire [`WBL_SCOPE_W-1:0] ack_scope;
  wire [`WBL_ATAG_W-1:0] ack_ptag;
  wire [3:0] ack_sectors;
  wire ack_acquire;
  wire acked;
  wire [`WBL_WARP_W-1:0] acked_warp;

  // scope engine
  wire scope_need;
  wire scope_go;
  wire [`WBL_STATUS_W-1:0] scope_status;
  wire acquire_start;
  wire [`WBL_WARP_W-1:0] acquire_warp;
  wire acquire_taken;
  wire acquire_busy;
  wire acquire_done;
  wire [`WBL_STATUS_W-1:0] acquire_status;
  wire scope_idle;
  wire mark_want;
  wire mark_go;
  wire [`WBL_SLICE_W-1:0] mark_slice;
  wire [`WBL_WARP_W-1:0] mark_warp;
  wire [`WBL_SEM_W-1:0] mark_sem;
  wire [`WBL_SCOPE_W-1:0] mark_scope;
  wire [4:0] mark_tag;
  wire front_empty;
  wire fence_flash;

  // outgoing queue, responses, faults
  wire push_valid;
  wire [DESC_W-1:0] push_desc;
  wire queue_room;
  wire queue_empty;
  wire outstanding;
  wire rec_valid;
  wire [`WBL_FAULT_REC_W-1:0] rec;
  wire fault_busy;
  wire flash_acquire;
  wire waiting;
  wire p5_rsp_valid;
  wire [`WBL_ID_W-1:0] p5_id;
  wire [`WBL_WARP_W-1:0] p5_warp;
  wire [`WBL_STATUS_W-1:0] p5_status;
  wire [3:0] p5_sectors;
  wire [ATAG_W-1:0] p5_atags;
  wire [`WBL_ADDR_W-1:0] p5_fault_addr;
  wire [`WBL_SCOPE_W-1:0] p5_fault_scope;
  wire [`WBL_ATAG_W-1:0] p5_fault_ptag;
  wire [`WBL_ATAG_W-1:0] p5_fault_atag;

  // intake
  // a malformed request of another tenant is answered under the current one, without a drain
  wire port_malformed;
  wire tenant_match = (s_req_tenant == tenant_reg);
  wire tenant_ok = tenant_match || port_malformed;
  wire room = entry_room && target_room && ack_room && queue_room;
  wire drained = !pipe_busy && !entry_any && !ack_any && queue_empty && !outstanding &&
      !m_fault_valid && scope_idle;
  wire switch_tenant = rst_n && enable && s_req_valid && !tenant_ok && drained;
  wire flash = switch_tenant || acquire_flash_reg || fence_flash;
  wire accept;
  wire inst_go;

  always @(posedge clk) begin
    if (!rst_n) begin
      tenant_reg <= {`WBL_TENANT_W{1'b0}};
      acquire_flash_reg <= 1'b0;
    end else begin
      // an answered acquire clears the array a cycle late, which keeps the response arbiter
      // off the valid bits, and is still ahead of any request sent after the answer
      acquire_flash_reg <= flash_acquire;
      if (switch_tenant) begin
        tenant_reg <= s_req_tenant;
      end
    end
  end

  genvar t;
  generate
    for (t = 0; t < `WBL_NUM_TENANT; t = t + 1) begin : g_idle
      assign tenant_idle[t] = !((tenant_reg == t) && outstanding);
    end
  endgenerate

  wbl_l1_lookup #(
      .ENT_N (ENT_N),
      .ENT_W (ENT_W),
      .TGT_W (TGT_W),
      .ACK_W (ACK_W),
      .WORD_W(WORD_W),
      .DESC_W(DESC_W)
  ) u_lookup (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable         (enable),
      .cfg_sm_index   (cfg_sm_index),
      .s_req_valid    (s_req_valid),
      .s_req_ready    (s_req_ready),
      .s_req_id       (s_req_id),
      .s_req_warp     (s_req_warp),
      .s_req_op       (s_req_op),
      .s_req_sem      (s_req_sem),
      .s_req_scope    (s_req_scope),
      .s_req_amo_op   (s_req_amo_op),
      .s_req_amo_wide (s_req_amo_wide),
      .s_req_line     (s_req_line),
      .s_req_sectors  (s_req_sectors),
      .s_req_be       (s_req_be),
      .s_req_data     (s_req_data),
      .s_req_ptag     (s_req_ptag),
      .tenant_ok      (tenant_ok),
      .tenant         (tenant_reg),
      .mode           (cfg_check_mode[tenant_reg*2+:2]),
      .room           (room),
      .queue_room     (queue_room),
      .scope_need     (scope_need),
      .scope_go       (scope_go),
      .scope_status   (scope_status),
      .waiting        (waiting),
      .fault_busy     (fault_busy),
      .flash          (flash),
      .accept         (accept),
      .busy           (pipe_busy),
      .front_empty    (front_empty),
      .fence_flash    (fence_flash),
      .inst_cand      (inst_cand),
      .inst_entry     (inst_cand_entry),
      .inst_line      (inst_cand_line),
      .inst_present   (inst_cand_present),
      .inst_way       (inst_cand_way),
      .inst_keep_atags(inst_cand_keep_atags),
      .inst_atags     (inst_cand_atags),
      .inst_sectors   (inst_cand_sectors),
      .inst_go        (inst_go),
      .tag_wr_en      (tag_wr_en),
      .tag_wr_set     (tag_wr_set),
      .tag_wr_way     (tag_wr_way),
      .mark_want      (mark_want),
      .mark_go        (mark_go),
      .mark_slice     (mark_slice),
      .mark_warp      (mark_warp),
      .mark_sem       (mark_sem),
      .mark_scope     (mark_scope),
      .mark_tag       (mark_tag),
      .line_data      (line_data),
      .ent_line       (ent_line),
      .ent_valid      (ent_valid),
      .ent_open       (ent_open),
      .ent_stale      (ent_stale),
      .ent_installable(ent_installable),
      .ent_covered    (ent_covered),
      .ent_arrived    (ent_arrived),
      .free_entry     (free_entry),
      .buf_entry      (buf_entry),
      .buf_data       (buf_data),
      .alloc_valid    (alloc_valid),
      .alloc_entry    (alloc_entry),
      .alloc_line     (alloc_line),
      .alloc_sectors  (alloc_sectors),
      .alloc_bypass   (alloc_bypass),
      .claim_sectors  (claim_sectors),
      .alloc_present  (alloc_present),
      .alloc_way      (alloc_way),
      .alloc_atags    (alloc_atags),
      .merge_valid    (merge_valid),
      .merge_entry    (merge_entry),
      .merge_sectors  (merge_sectors),
      .stale_mask     (stale_mask),
      .inst_done      (inst_done),
      .inst_done_entry(inst_done_entry),
      .inst_done_ok   (inst_done_ok),
      .free_target    (free_target),
      .tgt_valid      (tgt_valid),
      .tgt_slot       (tgt_slot),
      .tgt_entry      (tgt_entry),
      .tgt_id         (tgt_id),
      .tgt_warp       (tgt_warp),
      .tgt_sectors    (tgt_sectors),
      .tgt_ptag       (tgt_ptag),
      .tgt_mode       (tgt_mode),
      .tgt_scope      (tgt_scope),
      .tgt_bypass     (tgt_bypass),
      .free_ack       (free_ack),
      .ack_valid      (ack_valid),
      .ack_slot       (ack_slot),
      .ack_id         (ack_id),
      .ack_warp       (ack_warp),
      .ack_op         (ack_op),
      .ack_line       (ack_line),
      .ack_scope      (ack_scope),
      .ack_ptag       (ack_ptag),
      .ack_sectors    (ack_sectors),
      .ack_acquire    (ack_acquire),
      .push_valid     (push_valid),
      .push_desc      (push_desc),
      .rec_valid      (rec_valid),
      .rec            (rec),
      .p5_rsp_valid   (p5_rsp_valid),
      .p5_id          (p5_id),
      .p5_warp        (p5_warp),
      .p5_status      (p5_status),
      .p5_sectors     (p5_sectors),
      .p5_atags       (p5_atags),
      .p5_fault_addr  (p5_fault_addr),
      .p5_fault_scope (p5_fault_scope),
      .p5_fault_ptag  (p5_fault_ptag),
      .p5_fault_atag  (p5_fault_atag),
      .p5_copy_valid  (copy_valid),
      .p5_copy_entry  (copy_entry),
      .p5_copy_sectors(copy_sectors),
      .p5_copy_atags  (copy_atags)
  );

  wbl_l1_return #(
      .ENT_N(ENT_N),
      .ENT_W(ENT_W),
      .TGT_N(TGT_N),
      .TGT_W(TGT_W),
      .ACK_N(ACK_N),
      .ACK_W(ACK_W)
  ) u_return (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_sm_index        (cfg_sm_index),
      .m_rsp_valid         (m_rsp_valid),
      .m_rsp_id            (m_rsp_id),
      .m_rsp_warp          (m_rsp_warp),
      .m_rsp_status        (m_rsp_status),
      .m_rsp_sectors       (m_rsp_sectors),
      .m_rsp_data          (m_rsp_data),
      .m_rsp_atags         (m_rsp_atags),
      .m_rsp_fault_addr    (m_rsp_fault_addr),
      .m_rsp_fault_scope   (m_rsp_fault_scope),
      .m_rsp_fault_ptag    (m_rsp_fault_ptag),
      .m_rsp_fault_atag    (m_rsp_fault_atag),
      .s_xrsp_valid        (s_xrsp_valid),
      .s_xrsp_flit         (s_xrsp_flit),
      .m_fault_valid       (m_fault_valid),
      .m_fault_ready       (m_fault_ready),
      .m_fault_rec         (m_fault_rec),
      .tenant              (tenant_reg),
      .tag_wr_en           (tag_wr_en),
      .tag_wr_set          (tag_wr_set),
      .tag_wr_way          (tag_wr_way),
      .line_data           (line_data),
      .ent_line            (ent_line),
      .ent_valid           (ent_valid),
      .ent_open            (ent_open),
      .ent_stale           (ent_stale),
      .ent_installable     (ent_installable),
      .ent_covered         (ent_covered),
      .ent_arrived         (ent_arrived),
      .free_entry          (free_entry),
      .entry_room          (entry_room),
      .entry_any           (entry_any),
      .inst_cand           (inst_cand),
      .inst_cand_entry     (inst_cand_entry),
      .inst_cand_line      (inst_cand_line),
      .inst_cand_present   (inst_cand_present),
      .inst_cand_way       (inst_cand_way),
      .inst_cand_keep_atags(inst_cand_keep_atags),
      .inst_cand_atags     (inst_cand_atags),
      .inst_cand_sectors   (inst_cand_sectors),
      .buf_entry           (buf_entry),
      .buf_data            (buf_data),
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
      .inst_done           (inst_done),
      .inst_done_entry     (inst_done_entry),
      .inst_done_ok        (inst_done_ok),
      .copy_valid          (copy_valid),
      .copy_entry          (copy_entry),
      .copy_sectors        (copy_sectors),
      .copy_atags          (copy_atags),
      .free_target         (free_target),
      .target_room         (target_room),
      .tgt_valid           (tgt_valid),
      .tgt_slot            (tgt_slot),
      .tgt_entry           (tgt_entry),
      .tgt_id              (tgt_id),
      .tgt_warp            (tgt_warp),
      .tgt_sectors         (tgt_sectors),
      .tgt_ptag            (tgt_ptag),
      .tgt_mode            (tgt_mode),
      .tgt_scope           (tgt_scope),
      .tgt_bypass          (tgt_bypass),
      .free_ack            (free_ack),
      .ack_room            (ack_room),
      .ack_any             (ack_any),
      .ack_valid           (ack_valid),
      .ack_slot            (ack_slot),
      .ack_id              (ack_id),
      .ack_warp            (ack_warp),
      .ack_op              (ack_op),
      .ack_line            (ack_line),
      .ack_scope           (ack_scope),
      .ack_ptag            (ack_ptag),
      .ack_sectors         (ack_sectors),
      .ack_acquire         (ack_acquire),
      .acked               (acked),
      .acked_warp          (acked_warp),
      .acquire_start       (acquire_start),
      .acquire_warp        (acquire_warp),
      .acquire_taken       (acquire_taken),
      .acquire_busy        (acquire_busy),
      .acquire_done        (acquire_done),
      .acquire_status      (acquire_status),
      .rec_valid           (rec_valid),
      .rec                 (rec),
      .fault_busy          (fault_busy),
      .flash_acquire       (flash_acquire),
      .waiting             (waiting),
      .p5_rsp_valid        (p5_rsp_valid),
      .p5_id               (p5_id),
      .p5_warp             (p5_warp),
      .p5_status           (p5_status),
      .p5_sectors          (p5_sectors),
      .p5_atags            (p5_atags),
      .p5_fault_addr       (p5_fault_addr),
      .p5_fault_scope      (p5_fault_scope),
      .p5_fault_ptag       (p5_fault_ptag),
      .p5_fault_atag       (p5_fault_atag),
      .flash               (flash),
      .inst_go             (inst_go)
  );

  // port check, so a malformed request never reaches the scope engine or switches the tenant
  wire [3:0] unused_port_kind;

  wbl_l1_decode u_port_decode (
      .install  (1'b0),
      .marker   (1'b0),
      .failed   (1'b0),
      .op       (s_req_op),
      .sem      (s_req_sem),
      .scope    (s_req_scope),
      .amo_op   (s_req_amo_op),
      .amo_wide (s_req_amo_wide),
      .sectors  (s_req_sectors),
      .be       (s_req_be),
      .kind     (unused_port_kind),
      .malformed(port_malformed)
  );

  wbl_l1_scope u_scope (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_valid      (rst_n && enable && s_req_valid && tenant_match),
      .req_warp       (s_req_warp),
      .req_op         (s_req_op),
      .req_sem        (s_req_sem),
      .req_scope      (s_req_scope),
      .req_malformed  (port_malformed),
      .need           (scope_need),
      .go             (scope_go),
      .go_status      (scope_status),
      .accept         (accept),
      .front_empty    (front_empty),
      .write_add      (ack_valid),
      .write_add_warp (ack_warp),
      .write_done     (acked),
      .write_done_warp(acked_warp),
      .accept_warp    (s_req_warp),
      .rsp_valid      (m_rsp_valid),
      .rsp_warp       (m_rsp_warp),
      .acquire_start  (acquire_start),
      .acquire_warp   (acquire_warp),
      .acquire_taken  (acquire_taken),
      .acquire_busy   (acquire_busy),
      .acquire_done   (acquire_done),
      .acquire_status (acquire_status),
      .mark_want      (mark_want),
      .mark_go        (mark_go),
      .mark_slice     (mark_slice),
      .mark_warp      (mark_warp),
      .mark_sem       (mark_sem),
      .mark_scope     (mark_scope),
      .mark_tag       (mark_tag),
      .flit_valid     (s_xrsp_valid),
      .flit           (s_xrsp_flit),
      .idle           (scope_idle)
  );

  wbl_l1_out #(
      .DESC_W(DESC_W),
      .DEPTH (8)
  ) u_out (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_sm_index(cfg_sm_index),
      .tenant      (tenant_reg),
      .hold        (cfg_tenant_hold[tenant_reg]),
      .push_valid  (push_valid),
      .push_desc   (push_desc),
      .room_ok     (queue_room),
      .empty       (queue_empty),
      .m_xreq_valid(m_xreq_valid),
      .m_xreq_ready(m_xreq_ready),
      .m_xreq_flit (m_xreq_flit),
      .rsp_last    (s_xrsp_valid && s_xrsp_flit[`WBL_RS_LAST]),
      .outstanding (outstanding)
  );

endmodule
