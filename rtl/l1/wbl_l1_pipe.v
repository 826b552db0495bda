`include "wbl_defs.vh"

module wbl_l1_pipe #(
    parameter ENT_N  = 32,
    parameter ENT_W  = 5,
    parameter TGT_W  = 6,
    parameter ACK_W  = 5,
    parameter WORD_W = 42,
    parameter DESC_W = 1220
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire [`WBL_SM_W-1:0] cfg_sm_index,

    // request intake
    input  wire                       in_valid,
    input  wire [      `WBL_ID_W-1:0] in_id,
    input  wire [    `WBL_WARP_W-1:0] in_warp,
    input  wire [      `WBL_OP_W-1:0] in_op,
    input  wire [     `WBL_SEM_W-1:0] in_sem,
    input  wire [   `WBL_SCOPE_W-1:0] in_scope,
    input  wire [     `WBL_AMO_W-1:0] in_amo_op,
    input  wire                       in_amo_wide,
    input  wire [    `WBL_LINE_W-1:0] in_line,
    input  wire [                3:0] in_sectors,
    input  wire [`WBL_LINE_BYTES-1:0] in_be,
    input  wire [ `WBL_LINE_BITS-1:0] in_data,
    input  wire [    `WBL_ATAG_W-1:0] in_ptag,
    input  wire [    `WBL_MODE_W-1:0] in_mode,
    input  wire [  `WBL_STATUS_W-1:0] in_status,
    input  wire                       inst_go,
    input  wire [          ENT_W-1:0] inst_entry,
    input  wire [    `WBL_LINE_W-1:0] inst_line,
    input  wire                       inst_present,
    input  wire [                1:0] inst_way,
    input  wire [ `WBL_LINE_ATAG_W-1:0] inst_keep_atags,
    input  wire [ `WBL_LINE_ATAG_W-1:0] inst_atags,
    input  wire [                3:0] inst_sectors,
    output wire                       inst_clash,
    input  wire                       mark_go,
    input  wire [   `WBL_SLICE_W-1:0] mark_slice,
    input  wire [    `WBL_WARP_W-1:0] mark_warp,
    input  wire [     `WBL_SEM_W-1:0] mark_sem,
    input  wire [   `WBL_SCOPE_W-1:0] mark_scope,
    input  wire [                4:0] mark_tag,
    input  wire [  `WBL_TENANT_W-1:0] tenant,
    input  wire                       fault_busy,
    input  wire                       flash,
    output wire                       stall,
    output wire                       busy,
    output wire                       front_empty,
    output wire                       fence_flash,

    // tag array
    output wire                tag_rd_en,
    output wire [         6:0] tag_rd_set,
    input  wire [4*WORD_W-1:0] tag_rd_word,
    output wire                tag_wr_en,
    output wire [         6:0] tag_wr_set,
    output wire [         1:0] tag_wr_way,
    output wire [  WORD_W-1:0] tag_wr_word,
    output wire [         6:0] row_set,
    input  wire [        15:0] row_valid,
    output wire [         6:0] look_set,
    input  wire [        15:0] look_valid,
    input  wire [         1:0] look_victim,
    output wire                inv_valid,
    output wire [         6:0] inv_set,
    output wire [         3:0] inv_ways,
    output wire [         3:0] inv_sectors,
    output wire                ins_valid,
    output wire [         6:0] ins_set,
    output wire [         1:0] ins_way,
    output wire [         3:0] ins_row,

    // data array
    output wire                      data_rd_en,
    output wire                      data_wr_en,
    output wire [               1:0] data_way,
    output wire [               6:0] data_set,
    output wire [               3:0] data_wr_sectors,
    output wire [`WBL_LINE_BITS-1:0] data_wr_data,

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

  // install kind, as in wbl_l1_decode
  localparam [3:0] KIND_INSTALL = 4'd5;

  localparam ATAG_W = `WBL_LINE_ATAG_W;
  localparam LINE_W = `WBL_LINE_W;


  // p1
  reg                        p1_valid_reg;
  reg                        p1_install_reg;
  reg                        p1_marker_reg;
  reg  [          ENT_W-1:0] p1_entry_reg;
  reg  [      `WBL_ID_W-1:0] p1_id_reg;
  reg  [    `WBL_WARP_W-1:0] p1_warp_reg;
  reg  [      `WBL_OP_W-1:0] p1_op_reg;
  reg  [     `WBL_SEM_W-1:0] p1_sem_reg;
  reg  [   `WBL_SCOPE_W-1:0] p1_scope_reg;
  reg  [     `WBL_AMO_W-1:0] p1_amo_reg;
  reg                        p1_amo_wide_reg;
  reg  [         LINE_W-1:0] p1_line_reg;
  reg  [                3:0] p1_sectors_reg;
  reg  [`WBL_LINE_BYTES-1:0] p1_be_reg;
  reg  [ `WBL_LINE_BITS-1:0] p1_data_reg;
  reg  [    `WBL_ATAG_W-1:0] p1_ptag_reg;
  reg  [    `WBL_MODE_W-1:0] p1_mode_reg;
  reg  [  `WBL_STATUS_W-1:0] p1_status_reg;
  reg                        p1_present_reg;
  reg  [                1:0] p1_present_way_reg;
  reg  [         ATAG_W-1:0] p1_keep_atags_reg;
  reg  [         ATAG_W-1:0] p1_fill_atags_reg;

  // p2
  reg                        p2_valid_reg;
  reg  [                3:0] p2_kind_reg;
  reg  [  `WBL_STATUS_W-1:0] p2_status_reg;
  reg  [     `WBL_SEM_W-1:0] p2_sem_reg;
  reg                        p2_flash_reg;
  reg  [          ENT_W-1:0] p2_entry_reg;
  reg  [      `WBL_ID_W-1:0] p2_id_reg;
  reg  [    `WBL_WARP_W-1:0] p2_warp_reg;
  reg  [   `WBL_SCOPE_W-1:0] p2_scope_reg;
  reg  [     `WBL_AMO_W-1:0] p2_amo_reg;
  reg                        p2_amo_wide_reg;
  reg  [         LINE_W-1:0] p2_line_reg;
  reg  [                3:0] p2_sectors_reg;
  reg  [`WBL_LINE_BYTES-1:0] p2_be_reg;
  reg  [ `WBL_LINE_BITS-1:0] p2_data_reg;
  reg  [    `WBL_ATAG_W-1:0] p2_ptag_reg;
  reg  [    `WBL_MODE_W-1:0] p2_mode_reg;
  reg                        p2_present_reg;
  reg  [                1:0] p2_way_reg;

  // p3
  reg                        p3_valid_reg;
  reg  [                3:0] p3_kind_reg;
  reg  [  `WBL_STATUS_W-1:0] p3_status_reg;
  reg  [     `WBL_SEM_W-1:0] p3_sem_reg;
  reg                        p3_flash_reg;
  reg  [          ENT_W-1:0] p3_entry_reg;
  reg  [      `WBL_ID_W-1:0] p3_id_reg;
  reg  [    `WBL_WARP_W-1:0] p3_warp_reg;
  reg  [   `WBL_SCOPE_W-1:0] p3_scope_reg;
  reg  [     `WBL_AMO_W-1:0] p3_amo_reg;
  reg                        p3_amo_wide_reg;
  reg  [         LINE_W-1:0] p3_line_reg;
  reg  [                3:0] p3_sectors_reg;
  reg  [`WBL_LINE_BYTES-1:0] p3_be_reg;
  reg  [ `WBL_LINE_BITS-1:0] p3_data_reg;
  reg  [    `WBL_ATAG_W-1:0] p3_ptag_reg;
  reg  [    `WBL_MODE_W-1:0] p3_mode_reg;
  reg                        p3_present_reg;
  reg  [                1:0] p3_way_reg;
  reg  [                3:0] p3_match_reg;
  reg  [               15:0] p3_check_reg;
  reg  [       4*ATAG_W-1:0] p3_atags_reg;
  reg  [          ENT_N-1:0] p3_cam_reg;
  reg  [               15:0] p3_row_reg;

  wire                       advance;

  // p1 decode
  wire [                3:0] p1_kind;
  wire                       unused_p1_malformed;

  wbl_l1_decode u_decode (
      .install  (p1_install_reg),
      .marker   (p1_marker_reg),
      .failed   (p1_status_reg != `WBL_ST_OKAY),
      .op       (p1_op_reg),
      .sem      (p1_sem_reg),
      .scope    (p1_scope_reg),
      .amo_op   (p1_amo_reg),
      .amo_wide (p1_amo_wide_reg),
      .sectors  (p1_sectors_reg),
      .be       (p1_be_reg),
      .kind     (p1_kind),
      .malformed(unused_p1_malformed)
  );

  // stall
  wire hit_busy;

  assign advance = !stall;
  assign front_empty = !p1_valid_reg && !p2_valid_reg && !p3_valid_reg;
  assign busy = p1_valid_reg || p2_valid_reg || p3_valid_reg || hit_busy;

  // p1 register
  always @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_reg   <= 1'b0;
      p1_install_reg <= 1'b0;
      p1_marker_reg  <= 1'b0;
    end else if (advance) begin
      p1_valid_reg   <= in_valid || inst_go || mark_go;
      p1_install_reg <= !in_valid && inst_go;
      p1_marker_reg  <= !in_valid && !inst_go && mark_go;
    end
  end

  always @(posedge clk) begin
    if (advance && in_valid) begin
      p1_id_reg       <= in_id;
      p1_warp_reg     <= in_warp;
      p1_op_reg       <= in_op;
      p1_sem_reg      <= in_sem;
      p1_scope_reg    <= in_scope;
      p1_amo_reg      <= in_amo_op;
      p1_amo_wide_reg <= in_amo_wide;
      p1_line_reg     <= in_line;
      p1_sectors_reg  <= in_sectors;
      p1_be_reg       <= in_be;
      p1_data_reg     <= in_data;
      p1_ptag_reg     <= in_ptag;
      p1_mode_reg     <= in_mode;
      p1_status_reg   <= in_status;
    end else if (advance && inst_go) begin
      p1_entry_reg       <= inst_entry;
      p1_line_reg        <= inst_line;
      p1_sectors_reg     <= inst_sectors;
      p1_present_reg     <= inst_present;
      p1_present_way_reg <= inst_way;
      p1_keep_atags_reg  <= inst_keep_atags;
      p1_fill_atags_reg  <= inst_atags;
    end else if (advance && mark_go) begin
      // the line hashes to the marker's slice
      p1_entry_reg   <= mark_tag;
      p1_warp_reg    <= mark_warp;
      p1_sem_reg     <= mark_sem;
      p1_scope_reg   <= mark_scope;
      p1_line_reg    <= {{(LINE_W - `WBL_SLICE_W) {1'b0}}, mark_slice};
      p1_ptag_reg    <= {`WBL_ATAG_W{1'b0}};
      p1_sectors_reg <= 4'd0;
    end
  end

  assign tag_rd_en  = p1_valid_reg && !p1_install_reg && advance;
  assign tag_rd_set = p1_line_reg[6:0];

  // p1 install
  // An install writes its tag word here instead of reading the set, so it needs no slot of its
  // own for the write. The way is the one its entry recorded when the line is still there,
  // otherwise the victim of the valid bits as they are now.
  wire       p1_present = p1_present_reg && (|look_valid[{p1_present_way_reg, 2'b00}+:4]);
  wire [1:0] p1_way = p1_present ? p1_present_way_reg : look_victim;
  reg  [ATAG_W-1:0] p1_atags;

  always @(*) begin : b_p1_atags
    integer i;

    for (i = 0; i < 4; i = i + 1) begin
      if (p1_sectors_reg[i] || !p1_present) begin
        p1_atags[i*4+:4] = p1_fill_atags_reg[i*4+:4];
      end else begin
        p1_atags[i*4+:4] = p1_keep_atags_reg[i*4+:4];
      end
    end
  end

  assign look_set    = p1_line_reg[6:0];
  assign tag_wr_en   = p1_valid_reg && p1_install_reg && advance;
  assign tag_wr_set  = p1_line_reg[6:0];
  assign tag_wr_way  = p1_way;
  assign tag_wr_word = {p1_line_reg[LINE_W-1:7], p1_atags};

  // installs in p1 and p2 have not yet written their valid rows, so a second install of the
  // same set waits for them
  wire p2_install = p2_valid_reg && (p2_kind_reg == KIND_INSTALL);

  assign inst_clash = (p1_valid_reg && p1_install_reg && (p1_line_reg[6:0] == inst_line[6:0])) ||
      (p2_install && (p2_line_reg[6:0] == inst_line[6:0]));

  // acquires are checked as in sync mode
  wire [`WBL_MODE_W-1:0] p1_mode = ((p1_sem_reg == `WBL_SEM_ACQUIRE) &&
      (p1_mode_reg == `WBL_MODE_ASYNC)) ? `WBL_MODE_SYNC : p1_mode_reg;

  // a gpu or system acquire or acq_rel fence invalidates the l1 in p3
  wire p1_flash = (p1_op_reg == `WBL_OP_FENCE) &&
      ((p1_scope_reg == `WBL_SCOPE_GPU) || (p1_scope_reg == `WBL_SCOPE_SYS)) &&
      ((p1_sem_reg == `WBL_SEM_ACQUIRE) || (p1_sem_reg == `WBL_SEM_ACQ_REL));

  // a request whose markers were refused is answered with their status
  wire [`WBL_STATUS_W-1:0] p1_status = (p1_status_reg != `WBL_ST_OKAY) ? p1_status_reg :
      `WBL_ST_REQ_ERROR;

  // p2 register
  always @(posedge clk) begin
    if (!rst_n) begin
      p2_valid_reg <= 1'b0;
    end else if (advance) begin
      p2_valid_reg <= p1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance && p1_valid_reg) begin
      p2_kind_reg     <= p1_kind;
      p2_status_reg   <= p1_status;
      p2_sem_reg      <= p1_sem_reg;
      p2_flash_reg    <= p1_flash;
      p2_entry_reg    <= p1_entry_reg;
      p2_id_reg       <= p1_id_reg;
      p2_warp_reg     <= p1_warp_reg;
      p2_scope_reg    <= p1_scope_reg;
      p2_amo_reg      <= p1_amo_reg;
      p2_amo_wide_reg <= p1_amo_wide_reg;
      p2_line_reg     <= p1_line_reg;
      p2_sectors_reg  <= p1_sectors_reg;
      p2_be_reg       <= p1_be_reg;
      p2_data_reg     <= p1_data_reg;
      p2_ptag_reg     <= p1_ptag_reg;
      p2_mode_reg     <= p1_mode;
      p2_present_reg  <= p1_present;
      p2_way_reg      <= p1_way;
    end
  end

  // p2 compare
  wire [         3:0] p2_match;
  wire [        15:0] p2_check;
  wire [4*ATAG_W-1:0] p2_atags;
  wire [   ENT_N-1:0] p2_cam;


  wbl_l1_tag_check #(
      .ENT_N (ENT_N),
      .ENT_W (ENT_W),
      .WORD_W(WORD_W)
  ) u_tag_check (
      .s_line       (p2_line_reg),
      .s_ptag       (p2_ptag_reg),
      .s_words      (tag_rd_word),
      .s_commit_line(p3_line_reg),
      .s_alloc_valid(alloc_valid),
      .s_alloc_entry(alloc_entry),
      .s_ent_line   (ent_line),
      .m_match      (p2_match),
      .m_check      (p2_check),
      .m_atags      (p2_atags),
      .m_cam        (p2_cam)
  );

  // p3 register
  always @(posedge clk) begin
    if (!rst_n) begin
      p3_valid_reg <= 1'b0;
    end else if (advance) begin
      p3_valid_reg <= p2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance && p2_valid_reg) begin
      p3_kind_reg     <= p2_kind_reg;
      p3_status_reg   <= p2_status_reg;
      p3_sem_reg      <= p2_sem_reg;
      p3_flash_reg    <= p2_flash_reg;
      p3_entry_reg    <= p2_entry_reg;
      p3_id_reg       <= p2_id_reg;
      p3_warp_reg     <= p2_warp_reg;
      p3_scope_reg    <= p2_scope_reg;
      p3_amo_reg      <= p2_amo_reg;
      p3_amo_wide_reg <= p2_amo_wide_reg;
      p3_line_reg     <= p2_line_reg;
      p3_sectors_reg  <= p2_sectors_reg;
      p3_be_reg       <= p2_be_reg;
      p3_data_reg     <= p2_data_reg;
      p3_ptag_reg     <= p2_ptag_reg;
      p3_mode_reg     <= p2_mode_reg;
      p3_present_reg  <= p2_present_reg;
      p3_way_reg      <= p2_way_reg;
      p3_match_reg    <= p2_match;
      p3_check_reg    <= p2_check;
      p3_atags_reg    <= p2_atags;
      p3_cam_reg      <= p2_cam;
    end
  end

  // valid row of the set, read a stage early and kept current while p3 is held
  always @(posedge clk) begin
    if (advance) begin
      p3_row_reg <= row_valid;
    end else if (flash) begin
      p3_row_reg <= 16'd0;
    end
  end

  assign row_set = p2_line_reg[6:0];

  // ways of the p3 set that installs behind it have already rewritten
  wire p1_rewrite = tag_wr_en && (p1_line_reg[6:0] == p3_line_reg[6:0]);
  wire p2_rewrite = p2_install && (p2_line_reg[6:0] == p3_line_reg[6:0]);
  wire [3:0] rewrite_ways = ({4{p1_rewrite}} & (4'b0001 << p1_way)) |
      ({4{p2_rewrite}} & (4'b0001 << p2_way_reg));

  wbl_l1_commit #(
      .ENT_N (ENT_N),
      .ENT_W (ENT_W),
      .TGT_W (TGT_W),
      .ACK_W (ACK_W),
      .DESC_W(DESC_W)
  ) u_commit (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_sm_index   (cfg_sm_index),
      .tenant         (tenant),
      .fault_busy     (fault_busy),
      .p3_valid       (p3_valid_reg),
      .p3_kind        (p3_kind_reg),
      .p3_status      (p3_status_reg),
      .p3_sem         (p3_sem_reg),
      .p3_flash       (p3_flash_reg),
      .p3_entry       (p3_entry_reg),
      .p3_id          (p3_id_reg),
      .p3_warp        (p3_warp_reg),
      .p3_scope       (p3_scope_reg),
      .p3_amo         (p3_amo_reg),
      .p3_amo_wide    (p3_amo_wide_reg),
      .p3_line        (p3_line_reg),
      .p3_sectors     (p3_sectors_reg),
      .p3_be          (p3_be_reg),
      .p3_data        (p3_data_reg),
      .p3_ptag        (p3_ptag_reg),
      .p3_mode        (p3_mode_reg),
      .p3_present     (p3_present_reg),
      .p3_way         (p3_way_reg),
      .p3_match       (p3_match_reg),
      .p3_check       (p3_check_reg),
      .p3_atags       (p3_atags_reg),
      .p3_cam         (p3_cam_reg),
      .p3_row         (p3_row_reg),
      .rewrite_ways   (rewrite_ways),
      .stall          (stall),
      .busy           (hit_busy),
      .fence_flash    (fence_flash),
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

endmodule
