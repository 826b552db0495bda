`include "wbl_defs.vh"

module wbl_l1_lookup #(
    parameter ENT_N  = 32,
    parameter ENT_W  = 5,
    parameter TGT_W  = 6,
    parameter ACK_W  = 5,
    parameter WORD_W = 42,
    parameter DESC_W = 1220
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 enable,
    input wire [`WBL_SM_W-1:0] cfg_sm_index,

    // sm request
    input  wire                       s_req_valid,
    output wire                       s_req_ready,
    input  wire [      `WBL_ID_W-1:0] s_req_id,
    input  wire [    `WBL_WARP_W-1:0] s_req_warp,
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

    // slot arbitration
    input  wire                     tenant_ok,
    input  wire [`WBL_TENANT_W-1:0] tenant,
    input  wire [  `WBL_MODE_W-1:0] mode,
    input  wire                     room,
    input  wire                     queue_room,
    input  wire                     scope_need,
    input  wire                     scope_go,
    input  wire [`WBL_STATUS_W-1:0] scope_status,
    input  wire                     waiting,
    input  wire                     fault_busy,
    input  wire                     flash,
    output wire                     accept,
    output wire                     busy,
    output wire                     front_empty,
    output wire                     fence_flash,

    // installs
    input  wire                        inst_cand,
    input  wire [           ENT_W-1:0] inst_entry,
    input  wire [     `WBL_LINE_W-1:0] inst_line,
    input  wire                        inst_present,
    input  wire [                 1:0] inst_way,
    input  wire [`WBL_LINE_ATAG_W-1:0] inst_keep_atags,
    input  wire [`WBL_LINE_ATAG_W-1:0] inst_atags,
    input  wire [                 3:0] inst_sectors,
    output wire                        inst_go,
    output wire                        tag_wr_en,
    output wire [                 6:0] tag_wr_set,
    output wire [                 1:0] tag_wr_way,

    // markers
    input  wire                    mark_want,
    output wire                    mark_go,
    input  wire [`WBL_SLICE_W-1:0] mark_slice,
    input  wire [ `WBL_WARP_W-1:0] mark_warp,
    input  wire [  `WBL_SEM_W-1:0] mark_sem,
    input  wire [`WBL_SCOPE_W-1:0] mark_scope,
    input  wire [             4:0] mark_tag,

    // data array line, two cycles after its read
    output wire [`WBL_LINE_BITS-1:0] line_data,

    // miss entries
    input  wire [ENT_N*`WBL_LINE_W-1:0] ent_line,
    input  wire [            ENT_N-1:0] ent_valid,
    input  wire [            ENT_N-1:0] ent_open,
    input  wire [            ENT_N-1:0] ent_stale,
    input  wire [            ENT_N-1:0] ent_installable,
    input  wire [          ENT_N*4-1:0] ent_covered,
    input  wire [          ENT_N*4-1:0] ent_arrived,
    input  wire [            ENT_W-1:0] free_entry,
    output wire [            ENT_W-1:0] buf_entry,
    input  wire [   `WBL_LINE_BITS-1:0] buf_data,
    output wire                         alloc_valid,
    output wire [            ENT_W-1:0] alloc_entry,
    output wire [      `WBL_LINE_W-1:0] alloc_line,
    output wire [                  3:0] alloc_sectors,
    output wire                         alloc_bypass,
    output wire [                  3:0] claim_sectors,
    output wire                         alloc_present,
    output wire [                  1:0] alloc_way,
    output wire [ `WBL_LINE_ATAG_W-1:0] alloc_atags,
    output wire                         merge_valid,
    output wire [            ENT_W-1:0] merge_entry,
    output wire [                  3:0] merge_sectors,
    output wire [            ENT_N-1:0] stale_mask,
    output wire                         inst_done,
    output wire [            ENT_W-1:0] inst_done_entry,
    output wire                         inst_done_ok,

    // merged load targets
    input  wire [       TGT_W-1:0] free_target,
    output wire                    tgt_valid,
    output wire [       TGT_W-1:0] tgt_slot,
    output wire [       ENT_W-1:0] tgt_entry,
    output wire [   `WBL_ID_W-1:0] tgt_id,
    output wire [ `WBL_WARP_W-1:0] tgt_warp,
    output wire [             3:0] tgt_sectors,
    output wire [ `WBL_ATAG_W-1:0] tgt_ptag,
    output wire [ `WBL_MODE_W-1:0] tgt_mode,
    output wire [`WBL_SCOPE_W-1:0] tgt_scope,
    output wire                    tgt_bypass,

    // write acknowledgment slots
    input  wire [       ACK_W-1:0] free_ack,
    output wire                    ack_valid,
    output wire [       ACK_W-1:0] ack_slot,
    output wire [   `WBL_ID_W-1:0] ack_id,
    output wire [ `WBL_WARP_W-1:0] ack_warp,
    output wire [   `WBL_OP_W-1:0] ack_op,
    output wire [ `WBL_LINE_W-1:0] ack_line,
    output wire [`WBL_SCOPE_W-1:0] ack_scope,
    output wire [ `WBL_ATAG_W-1:0] ack_ptag,
    output wire [             3:0] ack_sectors,
    output wire                    ack_acquire,

    // outgoing queue
    output wire              push_valid,
    output wire [DESC_W-1:0] push_desc,

    // fault record of a hit
    output wire                        rec_valid,
    output wire [`WBL_FAULT_REC_W-1:0] rec,

    // response stage
    output wire                        p5_rsp_valid,
    output wire [       `WBL_ID_W-1:0] p5_id,
    output wire [     `WBL_WARP_W-1:0] p5_warp,
    output wire [   `WBL_STATUS_W-1:0] p5_status,
    output wire [                 3:0] p5_sectors,
    output wire [`WBL_LINE_ATAG_W-1:0] p5_atags,
    output wire [     `WBL_ADDR_W-1:0] p5_fault_addr,
    output wire [    `WBL_SCOPE_W-1:0] p5_fault_scope,
    output wire [     `WBL_ATAG_W-1:0] p5_fault_ptag,
    output wire [     `WBL_ATAG_W-1:0] p5_fault_atag,
    output wire                        p5_copy_valid,
    output wire [           ENT_W-1:0] p5_copy_entry,
    output wire [                 3:0] p5_copy_sectors,
    output wire [`WBL_LINE_ATAG_W-1:0] p5_copy_atags
);

  reg  starve_reg;
  wire stall;
  wire inst_clash;

  // tag and data array
  wire                tag_rd_en;
  wire [         6:0] tag_rd_set;
  wire [4*WORD_W-1:0] tag_rd_word;
  wire [  WORD_W-1:0] tag_wr_word;
  wire [         6:0] row_set;
  wire [        15:0] row_valid;
  wire [         6:0] look_set;
  wire [        15:0] look_valid;
  wire [         1:0] look_victim;
  wire                inv_valid;
  wire [         6:0] inv_set;
  wire [         3:0] inv_ways;
  wire [         3:0] inv_sectors;
  wire                ins_valid;
  wire [         6:0] ins_set;
  wire [         1:0] ins_way;
  wire [         3:0] ins_row;
  wire                data_rd_en;
  wire                data_wr_en;
  wire [         1:0] data_way;
  wire [         6:0] data_set;
  wire [         3:0] data_wr_sectors;
  wire [`WBL_LINE_BITS-1:0] data_wr_data;

  // slot arbitration
  // Installs come first, then markers, then requests. A response left waiting closes the port
  // for one cycle so the pipeline frees a response slot later.
  wire inst_want = inst_cand && !inst_clash;

  assign s_req_ready = rst_n && enable && tenant_ok && room && !stall && !inst_want &&
      !mark_want && !starve_reg && (!scope_need || scope_go);
  assign accept = s_req_valid && s_req_ready;
  assign inst_go = rst_n && inst_want && !stall;

  // markers go out while their release waits at the port, or ahead of the port for an acquire
  assign mark_go = rst_n && mark_want && !inst_want && !stall && queue_room;

  always @(posedge clk) begin
    if (!rst_n) begin
      starve_reg <= 1'b0;
    end else begin
      starve_reg <= waiting && !starve_reg;
    end
  end

  wbl_l1_pipe #(
      .ENT_N (ENT_N),
      .ENT_W (ENT_W),
      .TGT_W (TGT_W),
      .ACK_W (ACK_W),
      .WORD_W(WORD_W),
      .DESC_W(DESC_W)
  ) u_pipe (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_sm_index   (cfg_sm_index),
      .in_valid       (accept),
      .in_id          (s_req_id),
      .in_warp        (s_req_warp),
      .in_op          (s_req_op),
      .in_sem         (s_req_sem),
      .in_scope       (s_req_scope),
      .in_amo_op      (s_req_amo_op),
      .in_amo_wide    (s_req_amo_wide),
      .in_line        (s_req_line),
      .in_sectors     (s_req_sectors),
      .in_be          (s_req_be),
      .in_data        (s_req_data),
      .in_ptag        (s_req_ptag),
      .in_mode        (mode),
      .in_status      (scope_go ? scope_status : `WBL_ST_OKAY),
      .inst_go        (inst_go),
      .inst_entry     (inst_entry),
      .inst_line      (inst_line),
      .inst_present   (inst_present),
      .inst_way       (inst_way),
      .inst_keep_atags(inst_keep_atags),
      .inst_atags     (inst_atags),
      .inst_sectors   (inst_sectors),
      .inst_clash     (inst_clash),
      .mark_go        (mark_go),
      .mark_slice     (mark_slice),
      .mark_warp      (mark_warp),
      .mark_sem       (mark_sem),
      .mark_scope     (mark_scope),
      .mark_tag       (mark_tag),
      .tenant         (tenant),
      .fault_busy     (fault_busy),
      .flash          (flash),
      .stall          (stall),
      .busy           (busy),
      .front_empty    (front_empty),
      .fence_flash    (fence_flash),
      .tag_rd_en      (tag_rd_en),
      .tag_rd_set     (tag_rd_set),
      .tag_rd_word    (tag_rd_word),
      .tag_wr_en      (tag_wr_en),
      .tag_wr_set     (tag_wr_set),
      .tag_wr_way     (tag_wr_way),
      .tag_wr_word    (tag_wr_word),
      .row_set        (row_set),
      .row_valid      (row_valid),
      .look_set       (look_set),
      .look_valid     (look_valid),
      .look_victim    (look_victim),
      .inv_valid      (inv_valid),
      .inv_set        (inv_set),
      .inv_ways       (inv_ways),
      .inv_sectors    (inv_sectors),
      .ins_valid      (ins_valid),
      .ins_set        (ins_set),
      .ins_way        (ins_way),
      .ins_row        (ins_row),
      .data_rd_en     (data_rd_en),
      .data_wr_en     (data_wr_en),
      .data_way       (data_way),
      .data_set       (data_set),
      .data_wr_sectors(data_wr_sectors),
      .data_wr_data   (data_wr_data),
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
      .p5_copy_valid  (p5_copy_valid),
      .p5_copy_entry  (p5_copy_entry),
      .p5_copy_sectors(p5_copy_sectors),
      .p5_copy_atags  (p5_copy_atags)
  );

  wbl_l1_tags #(
      .SET_W (7),
      .WAYS  (4),
      .WORD_W(WORD_W)
  ) u_tags (
      .clk        (clk),
      .rst_n      (rst_n),
      .rd_en      (tag_rd_en),
      .rd_set     (tag_rd_set),
      .rd_word    (tag_rd_word),
      .wr_en      (tag_wr_en),
      .wr_set     (tag_wr_set),
      .wr_way     (tag_wr_way),
      .wr_word    (tag_wr_word),
      .row_set    (row_set),
      .row_valid  (row_valid),
      .look_set   (look_set),
      .look_valid (look_valid),
      .look_victim(look_victim),
      .inv_valid  (inv_valid),
      .inv_set    (inv_set),
      .inv_ways   (inv_ways),
      .inv_sectors(inv_sectors),
      .ins_valid  (ins_valid),
      .ins_set    (ins_set),
      .ins_way    (ins_way),
      .ins_row    (ins_row),
      .flash      (flash)
  );

  wbl_l1_data u_data (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (data_rd_en),
      .wr_en     (data_wr_en),
      .way       (data_way),
      .set       (data_set),
      .wr_sectors(data_wr_sectors),
      .wr_data   (data_wr_data),
      .line_data (line_data)
  );

endmodule
