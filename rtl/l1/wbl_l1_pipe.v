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

  // operation kinds in the pipeline
  localparam [3:0] KIND_ERROR = 4'd0;
  localparam [3:0] KIND_LOAD = 4'd1;
  localparam [3:0] KIND_BYPASS = 4'd2;
  localparam [3:0] KIND_STORE = 4'd3;
  localparam [3:0] KIND_TAG_STORE = 4'd4;
  localparam [3:0] KIND_INSTALL = 4'd5;
  localparam [3:0] KIND_MARKER = 4'd6;
  localparam [3:0] KIND_FENCE = 4'd7;
  localparam [3:0] KIND_ATOMIC = 4'd8;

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
  wire                       p3_go;

  // p1 decode
  wire [                3:0] p1_kind;

  wbl_l1_decode u_decode (
      .install (p1_install_reg),
      .marker  (p1_marker_reg),
      .failed  (p1_status_reg != `WBL_ST_OKAY),
      .op      (p1_op_reg),
      .sem     (p1_sem_reg),
      .scope   (p1_scope_reg),
      .amo_op  (p1_amo_reg),
      .amo_wide(p1_amo_wide_reg),
      .sectors (p1_sectors_reg),
      .be      (p1_be_reg),
      .kind    (p1_kind)
  );

  // stall
  wire p3_rec_need;
  wire hit_busy;

  assign stall = p3_valid_reg && p3_rec_need && fault_busy;
  assign advance = !stall;
  assign p3_go = p3_valid_reg && advance;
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

  wire                p3_alloc_fire;

  wbl_l1_tag_check #(
      .ENT_N (ENT_N),
      .ENT_W (ENT_W),
      .WORD_W(WORD_W)
  ) u_tag_check (
      .s_line       (p2_line_reg),
      .s_ptag       (p2_ptag_reg),
      .s_words      (tag_rd_word),
      .s_commit_line(p3_line_reg),
      .s_alloc_valid(p3_alloc_fire),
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

  // p3 lookup
  wire              is_error = (p3_kind_reg == KIND_ERROR);
  wire              is_load = (p3_kind_reg == KIND_LOAD);
  wire              is_bypass = (p3_kind_reg == KIND_BYPASS);
  wire              is_store = (p3_kind_reg == KIND_STORE);
  wire              is_tag_store = (p3_kind_reg == KIND_TAG_STORE);
  wire              is_atomic = (p3_kind_reg == KIND_ATOMIC);
  wire              is_write = is_store || is_tag_store || is_atomic;
  wire              is_install = (p3_kind_reg == KIND_INSTALL);
  wire              is_marker = (p3_kind_reg == KIND_MARKER);
  wire              is_fence = (p3_kind_reg == KIND_FENCE);

  reg  [       3:0] present;
  reg  [       1:0] present_way;
  reg  [       3:0] present_valid;
  reg  [       3:0] present_check;
  reg  [ATAG_W-1:0] present_atags;

  always @(*) begin : b_present_way
    integer i;

    present_way   = 2'd0;
    present_valid = 4'd0;
    present_check = 4'd0;
    present_atags = {ATAG_W{1'b0}};
    for (i = 0; i < 4; i = i + 1) begin
      present[i] = p3_match_reg[i] && (|p3_row_reg[i*4+:4]);
    end

    // a line is present in at most one way, so the selects are and-or
    for (i = 0; i < 4; i = i + 1) begin
      present_way   = present_way | ({2{present[i]}} & i[1:0]);
      present_valid = present_valid | ({4{present[i]}} & p3_row_reg[i*4+:4]);
      present_check = present_check | ({4{present[i]}} & p3_check_reg[i*4+:4]);
      present_atags = present_atags | ({ATAG_W{present[i]}} & p3_atags_reg[i*ATAG_W+:ATAG_W]);
    end
  end

  wire       present_any = |present;
  wire [3:0] hit_sectors = present_valid & p3_sectors_reg;
  wire [3:0] miss_sectors = p3_sectors_reg & ~hit_sectors;
  wire       full_hit = (miss_sectors == 4'd0);
  wire       load_hit = is_load && full_hit;
  wire       checked = (p3_mode_reg != `WBL_MODE_OFF);
  wire       async_mode = (p3_mode_reg == `WBL_MODE_ASYNC);
  wire [3:0] fault_sectors = p3_sectors_reg & ~present_check;
  wire       hit_fault = load_hit && checked && (|fault_sectors);
  wire       sync_fault = hit_fault && !async_mode;

  reg  [1:0] fault_sector;

  always @(*) begin : b_fault_sector
    integer i;

    fault_sector = 2'd0;
    for (i = 3; i >= 0; i = i - 1) begin
      if (fault_sectors[i]) begin
        fault_sector = i[1:0];
      end
    end
  end

  assign p3_rec_need = hit_fault;

  // p3 miss entries
  wire [ENT_N-1:0] merge_hits = p3_cam_reg & ent_open;
  wire             merge_any = |merge_hits;
  reg  [ENT_W-1:0] merge_index;
  reg  [      3:0] merge_covered;
  reg  [ENT_N-1:0] write_stale;

  always @(*) begin : b_merge_index
    integer i;

    merge_index   = {ENT_W{1'b0}};
    merge_covered = 4'd0;
    for (i = 0; i < ENT_N; i = i + 1) begin
      merge_index = merge_index | ({ENT_W{merge_hits[i]}} & i[ENT_W-1:0]);
      merge_covered = merge_covered | ({4{merge_hits[i]}} & ent_covered[i*4+:4]);
      write_stale[i] = p3_cam_reg[i] && ent_valid[i] && !ent_stale[i] &&
          (|(ent_covered[i*4+:4] & p3_sectors_reg));
    end
  end

  wire [      3:0] merge_new = miss_sectors & ~merge_covered;
  wire             load_miss = is_load && !full_hit;
  wire             load_alloc = load_miss && !merge_any;
  wire             load_merge = load_miss && merge_any;
  wire             need_entry = load_alloc || is_bypass;
  wire [ENT_W-1:0] target_entry = load_merge ? merge_index : free_entry;

  assign p3_alloc_fire = p3_go && need_entry;
  assign alloc_valid = p3_alloc_fire;
  assign alloc_entry = free_entry;
  assign alloc_line = p3_line_reg;
  assign alloc_sectors = is_bypass ? p3_sectors_reg : miss_sectors;
  assign alloc_bypass = is_bypass;
  assign claim_sectors = hit_sectors;

  // installs behind this request that have already rewritten a way of its set
  wire p1_rewrite = tag_wr_en && (p1_line_reg[6:0] == p3_line_reg[6:0]) &&
      (p1_way == present_way);
  wire p2_rewrite = p2_install && (p2_line_reg[6:0] == p3_line_reg[6:0]) &&
      (p2_way_reg == present_way);

  assign alloc_present = present_any && !p1_rewrite && !p2_rewrite;
  assign alloc_way = present_way;
  assign alloc_atags = present_atags;

  assign merge_valid = p3_go && load_merge;
  assign merge_entry = merge_index;
  assign merge_sectors = merge_new;

  // a new entry closes every older entry of its line
  assign stale_mask = !p3_go ? {ENT_N{1'b0}} :
      load_alloc ? (p3_cam_reg & ent_valid) :
      is_write ? write_stale : {ENT_N{1'b0}};

  assign tgt_valid = p3_go && (load_miss || is_bypass);
  assign tgt_slot = free_target;
  assign tgt_entry = target_entry;
  assign tgt_id = p3_id_reg;
  assign tgt_warp = p3_warp_reg;
  assign tgt_sectors = p3_sectors_reg;
  assign tgt_ptag = p3_ptag_reg;
  assign tgt_mode = p3_mode_reg;
  assign tgt_scope = p3_scope_reg;
  assign tgt_bypass = is_bypass;

  // p3 writes
  assign ack_valid = p3_go && is_write;
  assign ack_slot = free_ack;
  assign ack_id = p3_id_reg;
  assign ack_warp = p3_warp_reg;
  assign ack_op = is_store ? `WBL_OP_STORE : is_atomic ? `WBL_OP_ATOMIC : `WBL_OP_TAG_STORE;
  assign ack_line = p3_line_reg;
  assign ack_scope = p3_scope_reg;
  assign ack_ptag = p3_ptag_reg;
  assign ack_sectors = is_atomic ? p3_sectors_reg : 4'd0;
  assign ack_acquire = is_atomic && p3_sem_reg[0] && (p3_scope_reg != `WBL_SCOPE_CTA);

  assign inv_valid = p3_go && is_write;
  assign inv_set = p3_line_reg[6:0];
  assign inv_ways = p3_match_reg;
  assign inv_sectors = p3_sectors_reg;

  // p3 install
  // The tag word was rewritten in p1, so a failed install clears the whole way to keep the word
  // from naming sectors of another line, and to keep its own line in one way only.
  wire [ENT_W-1:0] inst_index = p3_entry_reg;
  wire             inst_ok = ent_installable[inst_index];
  wire [      3:0] inst_arrived = ent_arrived[inst_index*4+:4];
  wire [      3:0] inst_kept = p3_present_reg ? p3_row_reg[{p3_way_reg, 2'b00}+:4] : 4'd0;
  wire             inst_fire = p3_go && is_install && inst_ok;

  assign buf_entry = inst_index;

  assign ins_valid = p3_go && is_install;
  assign ins_set = p3_line_reg[6:0];
  assign ins_way = p3_way_reg;
  assign ins_row = inst_ok ? (inst_kept | inst_arrived) : 4'd0;

  assign inst_done = p3_go && is_install;
  assign inst_done_entry = inst_index;
  assign inst_done_ok = inst_ok;

  // p3 data array
  wire read_line = p3_go && ((load_hit && !sync_fault) || (load_miss && (|hit_sectors)));

  assign data_rd_en = read_line;
  assign data_wr_en = inst_fire;
  assign data_way = is_install ? p3_way_reg : present_way;
  assign data_set = p3_line_reg[6:0];
  assign data_wr_sectors = inst_arrived;
  assign data_wr_data = buf_data;
  assign row_set = p2_line_reg[6:0];

  // p3 outgoing request
  wire [`WBL_OP_W-1:0] desc_op = is_store ? `WBL_OP_STORE :
      is_tag_store ? `WBL_OP_TAG_STORE : is_atomic ? `WBL_OP_ATOMIC :
      is_marker ? `WBL_OP_MARKER : `WBL_OP_LOAD;
  wire [`WBL_SEM_W-1:0] desc_sem = is_bypass ? `WBL_SEM_ACQUIRE :
      (is_marker || is_write) ? p3_sem_reg : `WBL_SEM_RELAXED;
  wire [3:0] desc_sectors = load_merge ? merge_new : load_alloc ? miss_sectors : p3_sectors_reg;
  wire [`WBL_RID_W-1:0] desc_rid = is_write ? {2'b01, free_ack} :
      is_marker ? {2'b10, p3_entry_reg} : {2'b00, target_entry};
  wire [1:0] desc_halves = (is_store || is_atomic) ? {|p3_be_reg[127:64], |p3_be_reg[63:0]} : 2'b01;
  wire [`WBL_LINE_BYTES-1:0] desc_be = (is_store || is_atomic) ? p3_be_reg :
      {`WBL_LINE_BYTES{1'b0}};

  // atomic operands sit at the bottom of the flit whichever half holds the element
  wire [`WBL_LINE_BITS-1:0] desc_data = is_store ? p3_data_reg :
      is_atomic ? {2{p3_data_reg[`WBL_HALF_BITS-1:0]}} : {`WBL_LINE_BITS{1'b0}};

  assign push_valid = p3_go && (need_entry || (load_merge && (|merge_new)) || is_write ||
      is_marker);
  assign push_desc = {
    desc_op,
    p3_amo_reg,
    p3_amo_wide_reg,
    desc_sem,
    p3_scope_reg,
    p3_line_reg,
    desc_sectors,
    p3_ptag_reg,
    desc_rid,
    p3_warp_reg,
    desc_halves,
    desc_be,
    desc_data
  };

  assign fence_flash = p3_go && is_fence && p3_flash_reg;

  // p3 fault record
  wire [`WBL_ADDR_W-1:0] fault_addr = {p3_line_reg, fault_sector, 5'b0};
  wire [`WBL_ATAG_W-1:0] fault_atag = present_atags[{fault_sector, 2'b00}+:4];

  assign rec_valid = p3_go && hit_fault;
  assign rec = {
    tenant,
    cfg_sm_index,
    p3_warp_reg,
    fault_addr,
    p3_scope_reg,
    p3_ptag_reg,
    fault_atag,
    `WBL_OP_LOAD,
    async_mode
  };

  // p4, p5
  wire p3_rsp = p3_go && (is_error || load_hit || is_fence);
  wire [1:0] p3_status = is_error ? p3_status_reg : sync_fault ? `WBL_ST_TAG_FAULT : `WBL_ST_OKAY;
  wire p3_okay = (p3_status == `WBL_ST_OKAY);
  wire p3_hit_okay = p3_okay && load_hit;
  wire [ATAG_W-1:0] sector_nibbles = {
    {4{p3_sectors_reg[3]}}, {4{p3_sectors_reg[2]}}, {4{p3_sectors_reg[1]}}, {4{p3_sectors_reg[0]}}
  };

  wbl_l1_hit_delay #(
      .ENT_W(ENT_W)
  ) u_hit_delay (
      .clk            (clk),
      .rst_n          (rst_n),
      .go             (p3_go),
      .rsp            (p3_rsp),
      .copy           (p3_go && load_miss && (|hit_sectors)),
      .id             (p3_id_reg),
      .warp           (p3_warp_reg),
      .status         (p3_status),
      .sectors        (p3_hit_okay ? p3_sectors_reg : 4'd0),
      .atags          (p3_hit_okay ? (present_atags & sector_nibbles) : {ATAG_W{1'b0}}),
      .fault_addr     (sync_fault ? fault_addr : {`WBL_ADDR_W{1'b0}}),
      .fault_scope    (sync_fault ? p3_scope_reg : 2'd0),
      .fault_ptag     (sync_fault ? p3_ptag_reg : 4'd0),
      .fault_atag     (sync_fault ? fault_atag : 4'd0),
      .copy_entry     (target_entry),
      .copy_sectors   (hit_sectors),
      .copy_atags     (present_atags),
      .busy           (hit_busy),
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
