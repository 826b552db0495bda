`include "wbl_defs.vh"

module wbl_l1_commit #(
    parameter ENT_N  = 32,
    parameter ENT_W  = 5,
    parameter TGT_W  = 6,
    parameter ACK_W  = 5,
    parameter DESC_W = 1220
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire [    `WBL_SM_W-1:0]   cfg_sm_index,
    input wire [`WBL_TENANT_W-1:0]   tenant,
    input wire                       fault_busy,

    // p3 register
    input wire                        p3_valid,
    input wire [                 3:0] p3_kind,
    input wire [   `WBL_STATUS_W-1:0] p3_status,
    input wire [      `WBL_SEM_W-1:0] p3_sem,
    input wire                        p3_flash,
    input wire [           ENT_W-1:0] p3_entry,
    input wire [       `WBL_ID_W-1:0] p3_id,
    input wire [     `WBL_WARP_W-1:0] p3_warp,
    input wire [    `WBL_SCOPE_W-1:0] p3_scope,
    input wire [      `WBL_AMO_W-1:0] p3_amo,
    input wire                        p3_amo_wide,
    input wire [     `WBL_LINE_W-1:0] p3_line,
    input wire [                 3:0] p3_sectors,
    input wire [ `WBL_LINE_BYTES-1:0] p3_be,
    input wire [  `WBL_LINE_BITS-1:0] p3_data,
    input wire [     `WBL_ATAG_W-1:0] p3_ptag,
    input wire [     `WBL_MODE_W-1:0] p3_mode,
    input wire                        p3_present,
    input wire [                 1:0] p3_way,
    input wire [                 3:0] p3_match,
    input wire [                15:0] p3_check,
    input wire [4*`WBL_LINE_ATAG_W-1:0] p3_atags,
    input wire [           ENT_N-1:0] p3_cam,
    input wire [                15:0] p3_row,
    input wire [                 3:0] rewrite_ways,

    output wire stall,
    output wire busy,
    output wire fence_flash,

    // tag and data arrays
    output wire                      inv_valid,
    output wire [               6:0] inv_set,
    output wire [               3:0] inv_ways,
    output wire [               3:0] inv_sectors,
    output wire                      ins_valid,
    output wire [               6:0] ins_set,
    output wire [               1:0] ins_way,
    output wire [               3:0] ins_row,
    output wire                      data_rd_en,
    output wire                      data_wr_en,
    output wire [               1:0] data_way,
    output wire [               6:0] data_set,
    output wire [               3:0] data_wr_sectors,
    output wire [`WBL_LINE_BITS-1:0] data_wr_data,

    // miss entries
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

  // operation kinds, as in wbl_l1_decode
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

  wire p3_go;

  // p3 lookup
  wire              is_error = (p3_kind == KIND_ERROR);
  wire              is_load = (p3_kind == KIND_LOAD);
  wire              is_bypass = (p3_kind == KIND_BYPASS);
  wire              is_store = (p3_kind == KIND_STORE);
  wire              is_tag_store = (p3_kind == KIND_TAG_STORE);
  wire              is_atomic = (p3_kind == KIND_ATOMIC);
  wire              is_write = is_store || is_tag_store || is_atomic;
  wire              is_install = (p3_kind == KIND_INSTALL);
  wire              is_marker = (p3_kind == KIND_MARKER);
  wire              is_fence = (p3_kind == KIND_FENCE);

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
      present[i] = p3_match[i] && (|p3_row[i*4+:4]);
    end

    // a line is present in at most one way, so the selects are and-or
    for (i = 0; i < 4; i = i + 1) begin
      present_way   = present_way | ({2{present[i]}} & i[1:0]);
      present_valid = present_valid | ({4{present[i]}} & p3_row[i*4+:4]);
      present_check = present_check | ({4{present[i]}} & p3_check[i*4+:4]);
      present_atags = present_atags | ({ATAG_W{present[i]}} & p3_atags[i*ATAG_W+:ATAG_W]);
    end
  end

  wire       present_any = |present;
  wire [3:0] hit_sectors = present_valid & p3_sectors;
  wire [3:0] miss_sectors = p3_sectors & ~hit_sectors;
  wire       full_hit = (miss_sectors == 4'd0);
  wire       load_hit = is_load && full_hit;
  wire       checked = (p3_mode != `WBL_MODE_OFF);
  wire       async_mode = (p3_mode == `WBL_MODE_ASYNC);
  wire [3:0] fault_sectors = p3_sectors & ~present_check;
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

  assign stall = p3_valid && hit_fault && fault_busy;
  assign p3_go = p3_valid && !stall;

  // p3 miss entries
  wire [ENT_N-1:0] merge_hits = p3_cam & ent_open;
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
      write_stale[i] = p3_cam[i] && ent_valid[i] && !ent_stale[i] &&
          (|(ent_covered[i*4+:4] & p3_sectors));
    end
  end

  wire [      3:0] merge_new = miss_sectors & ~merge_covered;
  wire             load_miss = is_load && !full_hit;
  wire             load_alloc = load_miss && !merge_any;
  wire             load_merge = load_miss && merge_any;
  wire             need_entry = load_alloc || is_bypass;
  wire [ENT_W-1:0] target_entry = load_merge ? merge_index : free_entry;

  assign alloc_valid = p3_go && need_entry;
  assign alloc_entry = free_entry;
  assign alloc_line = p3_line;
  assign alloc_sectors = is_bypass ? p3_sectors : miss_sectors;
  assign alloc_bypass = is_bypass;
  assign claim_sectors = hit_sectors;

  // a way rewritten by an install behind this request no longer holds its line
  assign alloc_present = present_any && !(|(present & rewrite_ways));
  assign alloc_way = present_way;
  assign alloc_atags = present_atags;

  assign merge_valid = p3_go && load_merge;
  assign merge_entry = merge_index;
  assign merge_sectors = merge_new;

  // a new entry closes every older entry of its line
  assign stale_mask = !p3_go ? {ENT_N{1'b0}} :
      load_alloc ? (p3_cam & ent_valid) :
      is_write ? write_stale : {ENT_N{1'b0}};

  assign tgt_valid = p3_go && (load_miss || is_bypass);
  assign tgt_slot = free_target;
  assign tgt_entry = target_entry;
  assign tgt_id = p3_id;
  assign tgt_warp = p3_warp;
  assign tgt_sectors = p3_sectors;
  assign tgt_ptag = p3_ptag;
  assign tgt_mode = p3_mode;
  assign tgt_scope = p3_scope;
  assign tgt_bypass = is_bypass;

  // p3 writes
  assign ack_valid = p3_go && is_write;
  assign ack_slot = free_ack;
  assign ack_id = p3_id;
  assign ack_warp = p3_warp;
  assign ack_op = is_store ? `WBL_OP_STORE : is_atomic ? `WBL_OP_ATOMIC : `WBL_OP_TAG_STORE;
  assign ack_line = p3_line;
  assign ack_scope = p3_scope;
  assign ack_ptag = p3_ptag;
  assign ack_sectors = is_atomic ? p3_sectors : 4'd0;
  assign ack_acquire = is_atomic && p3_sem[0] && (p3_scope != `WBL_SCOPE_CTA);

  assign inv_valid = p3_go && is_write;
  assign inv_set = p3_line[6:0];
  assign inv_ways = p3_match;
  assign inv_sectors = p3_sectors;

  // p3 install
  // The tag word was rewritten in p1, so a failed install clears the whole way to keep the word
  // from naming sectors of another line, and to keep its own line in one way only.
  wire [ENT_W-1:0] inst_index = p3_entry;
  wire             inst_ok = ent_installable[inst_index];
  wire [      3:0] inst_arrived = ent_arrived[inst_index*4+:4];
  wire [      3:0] inst_kept = p3_present ? p3_row[{p3_way, 2'b00}+:4] : 4'd0;
  wire             inst_fire = p3_go && is_install && inst_ok;

  assign buf_entry = inst_index;

  assign ins_valid = p3_go && is_install;
  assign ins_set = p3_line[6:0];
  assign ins_way = p3_way;
  assign ins_row = inst_ok ? (inst_kept | inst_arrived) : 4'd0;

  assign inst_done = p3_go && is_install;
  assign inst_done_entry = inst_index;
  assign inst_done_ok = inst_ok;

  // p3 data array
  wire read_line = p3_go && ((load_hit && !sync_fault) || (load_miss && (|hit_sectors)));

  assign data_rd_en = read_line;
  assign data_wr_en = inst_fire;
  assign data_way = is_install ? p3_way : present_way;
  assign data_set = p3_line[6:0];
  assign data_wr_sectors = inst_arrived;
  assign data_wr_data = buf_data;

  // p3 outgoing request
  wire [`WBL_OP_W-1:0] desc_op = is_store ? `WBL_OP_STORE :
      is_tag_store ? `WBL_OP_TAG_STORE : is_atomic ? `WBL_OP_ATOMIC :
      is_marker ? `WBL_OP_MARKER : `WBL_OP_LOAD;
  wire [`WBL_SEM_W-1:0] desc_sem = is_bypass ? `WBL_SEM_ACQUIRE :
      (is_marker || is_write) ? p3_sem : `WBL_SEM_RELAXED;
  wire [3:0] desc_sectors = load_merge ? merge_new : load_alloc ? miss_sectors : p3_sectors;
  wire [`WBL_RID_W-1:0] desc_rid = is_write ? {2'b01, free_ack} :
      is_marker ? {2'b10, p3_entry} : {2'b00, target_entry};
  wire [1:0] desc_halves = (is_store || is_atomic) ? {|p3_be[127:64], |p3_be[63:0]} : 2'b01;
  wire [`WBL_LINE_BYTES-1:0] desc_be = (is_store || is_atomic) ? p3_be :
      {`WBL_LINE_BYTES{1'b0}};

  // atomic operands sit at the bottom of the flit whichever half holds the element
  wire [`WBL_LINE_BITS-1:0] desc_data = is_store ? p3_data :
      is_atomic ? {2{p3_data[`WBL_HALF_BITS-1:0]}} : {`WBL_LINE_BITS{1'b0}};

  assign push_valid = p3_go && (need_entry || (load_merge && (|merge_new)) || is_write ||
      is_marker);
  assign push_desc = {
    desc_op,
    p3_amo,
    p3_amo_wide,
    desc_sem,
    p3_scope,
    p3_line,
    desc_sectors,
    p3_ptag,
    desc_rid,
    p3_warp,
    desc_halves,
    desc_be,
    desc_data
  };

  assign fence_flash = p3_go && is_fence && p3_flash;

  // p3 fault record
  wire [`WBL_ADDR_W-1:0] fault_addr = {p3_line, fault_sector, 5'b0};
  wire [`WBL_ATAG_W-1:0] fault_atag = present_atags[{fault_sector, 2'b00}+:4];

  assign rec_valid = p3_go && hit_fault;
  assign rec = {
    tenant,
    cfg_sm_index,
    p3_warp,
    fault_addr,
    p3_scope,
    p3_ptag,
    fault_atag,
    `WBL_OP_LOAD,
    async_mode
  };

  // p4, p5
  wire p3_rsp = p3_go && (is_error || load_hit || is_fence);
  wire [1:0] rsp_status = is_error ? p3_status : sync_fault ? `WBL_ST_TAG_FAULT : `WBL_ST_OKAY;
  wire p3_okay = (rsp_status == `WBL_ST_OKAY);
  wire p3_hit_okay = p3_okay && load_hit;
  wire [ATAG_W-1:0] sector_nibbles = {
    {4{p3_sectors[3]}}, {4{p3_sectors[2]}}, {4{p3_sectors[1]}}, {4{p3_sectors[0]}}
  };

  wbl_l1_hit_delay #(
      .ENT_W(ENT_W)
  ) u_hit_delay (
      .clk            (clk),
      .rst_n          (rst_n),
      .go             (p3_go),
      .rsp            (p3_rsp),
      .copy           (p3_go && load_miss && (|hit_sectors)),
      .id             (p3_id),
      .warp           (p3_warp),
      .status         (rsp_status),
      .sectors        (p3_hit_okay ? p3_sectors : 4'd0),
      .atags          (p3_hit_okay ? (present_atags & sector_nibbles) : {ATAG_W{1'b0}}),
      .fault_addr     (sync_fault ? fault_addr : {`WBL_ADDR_W{1'b0}}),
      .fault_scope    (sync_fault ? p3_scope : 2'd0),
      .fault_ptag     (sync_fault ? p3_ptag : 4'd0),
      .fault_atag     (sync_fault ? fault_atag : 4'd0),
      .copy_entry     (target_entry),
      .copy_sectors   (hit_sectors),
      .copy_atags     (present_atags),
      .busy           (busy),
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
