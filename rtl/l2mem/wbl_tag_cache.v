`include "wbl_defs.vh"

module wbl_tag_cache (
    input wire clk,
    input wire rst_n,

    input wire [`WBL_AXI_ADDR_W-1:0] cfg_tag_base,

    // lookup, s1 in, s2 and s3 out
    input  wire                         s_tcl_valid,
    input  wire [`WBL_LOCAL_LINE_W-1:0] s_tcl_local,
    input  wire [    `WBL_TENANT_W-1:0] s_tcl_tenant,
    output wire                         m_tcl_hit,
    output wire                         m_tcl_pending,
    output wire                         m_tcl_alloc_ok,
    output wire [ `WBL_LINE_ATAG_W-1:0] m_tcl_tags,
    output wire [  `WBL_NUM_TENANT-1:0] m_tcl_wake,
    output wire [  `WBL_NUM_TENANT-1:0] m_tcl_room,

    // commit actions
    input  wire                         s_tcu_valid,
    input  wire [`WBL_LOCAL_LINE_W-1:0] s_tcu_local,
    input  wire [     `WBL_SECTORS-1:0] s_tcu_sectors,
    input  wire [      `WBL_ATAG_W-1:0] s_tcu_tag,
    input  wire                         s_tca_valid,
    input  wire [`WBL_LOCAL_LINE_W-1:0] s_tca_local,
    input  wire [    `WBL_TENANT_W-1:0] s_tca_tenant,
    input  wire [       `WBL_RID_W-1:0] s_tca_id,
    output wire                         m_tcf_valid,
    output wire [       `WBL_RID_W-1:0] m_tcf_id,
    output wire                         m_tcf_error,

    // tag-line reads and fills
    output wire                       m_trd_valid,
    input  wire                       m_trd_ready,
    output wire [                6:0] m_trd_line,
    output wire [`WBL_AXI_ADDR_W-1:0] m_trd_addr,
    input  wire                       s_tfill_valid,
    output wire                       s_tfill_ready,
    input  wire [                6:0] s_tfill_line,
    input  wire                       s_tfill_error,
    input  wire [`WBL_AXI_DATA_W-1:0] s_tfill_data,

    // dirty tag-line write-backs
    output wire                         m_wb_valid,
    input  wire                         m_wb_ready,
    output wire [                  4:0] m_wb_pool,
    input  wire [                  2:0] s_wb_track_free,
    input  wire [  `WBL_NUM_TENANT-1:0] s_wb_slot_free,
    output wire [`WBL_LOCAL_LINE_W-1:0] m_wb_local,
    output wire [   `WBL_LINE_BITS-1:0] m_wb_data,
    output wire [  `WBL_LINE_BYTES-1:0] m_wb_strb,

    // write-back of dirty lines for a maintenance flush
    input  wire        s_clean_start,
    input  wire        s_clean_range,
    input  wire [24:0] s_clean_first,
    input  wire [24:0] s_clean_last,
    output wire        m_clean_done,

    // counters
    output wire [31:0] tc_lookups,
    output wire [31:0] tc_hits
);

  `include "wbl_functions.vh"

  // geometry
  localparam SETS = 16;
  localparam WAYS = 8;
  localparam LINES = SETS * WAYS;
  localparam INDEX_W = 7;
  localparam SET_W = 4;
  localparam WAY_W = 3;
  localparam ATAG_W = 21;
  localparam TLN_W = ATAG_W + SET_W;
  localparam OFF_W = 5;
  localparam DATA_W = `WBL_AXI_DATA_W;
  localparam TAGS_W = `WBL_LINE_ATAG_W;
  localparam TENANTS = `WBL_NUM_TENANT;
  localparam ID_W = `WBL_RID_W;

  // background ops: tag stores and dirty victims, eight in the queue
  localparam OP_CNT_W = 4;
  localparam [1:0] KIND_STORE = 2'd0;
  localparam [1:0] KIND_VICTIM = 2'd1;
  localparam [1:0] KIND_STORE_WB = 2'd2;
  localparam [1:0] KIND_CLEAN = 2'd3;

  // line state
  wire [LINES-1:0] valid_reg;
  wire [LINES-1:0] pending_reg;
  wire [LINES-1:0] dirty_reg;
  wire [LINES-1:0] fetch_reg;
  wire [LINES-1:0] used_reg;
  reg [ATAG_W-1:0] atag_reg[0:LINES-1];
  reg [`WBL_TENANT_W-1:0] owner_reg[0:LINES-1];
  reg [ID_W-1:0] mshr_reg[0:LINES-1];

  wire [          OP_CNT_W-1:0] op_count;
  wire                          op_pop;
  wire                          wb_pop;
  wire [                   2:0] op_head;
  wire [                   2:0] op_tail;
  wire                          clean_hold;
  wire [             LINES-1:0] fetch_held;
  wire                          clean_push;
  wire [           INDEX_W-1:0] clean_index;
  wire [           INDEX_W-1:0] flush_index;
  wire                          flush_want;
  wire                          scrub_want;
  wire [           INDEX_W-1:0] scrub_index;
  wire                          aged_want;
  reg                           aged_valid_reg;
  reg  [           INDEX_W-1:0] aged_index_reg;
  wire                          op_push;
  wire [                   1:0] op_kind;
  wire [           INDEX_W-1:0] op_push_index;

  // lookup, s1 to s3
  wire [             SET_W-1:0] l_set;
  reg  [              WAYS-1:0] l_valid;
  reg  [              WAYS-1:0] l_pending;
  reg  [       WAYS*ATAG_W-1:0] l_atag;
  reg  [WAYS*`WBL_TENANT_W-1:0] l_owner;
  reg  [              WAYS-1:0] l_clean;
  reg  [              WAYS-1:0] l_fresh;
  wire [             LINES-1:0] fresh_reg;
  wire                          fresh_end;
  wire [           TENANTS-1:0] slot_busy;
  wire [           TENANTS-1:0] slot_freed;
  wire                          background_wait;
  wire                          s2_valid_reg;
  wire                          s2_refused_reg;
  wire                          s2_hit_reg;
  wire                          s2_pending_reg;
  wire                          s2_alloc_reg;
  wire [           INDEX_W-1:0] s2_index_reg;
  wire [             OFF_W-1:0] s2_off_reg;
  wire                          s3_valid_reg;
  wire                          s3_refused_reg;
  wire                          s3_hit_reg;
  wire [           INDEX_W-1:0] s3_index_reg;
  wire [             OFF_W-1:0] s3_off_reg;
  wire [     `WBL_TENANT_W-1:0] s3_tenant_reg;
  wire [             TLN_W-1:0] s3_tln_reg;
  wire                          q_valid;
  wire [             TLN_W-1:0] q_number;
  wire [     `WBL_TENANT_W-1:0] q_tenant;
  wire                          u_valid_reg;
  wire                          wb_room;
  wire [                   3:0] shared_count;

  always @(*) begin : b_step_1
    integer i;

    for (i = 0; i < WAYS; i = i + 1) begin
      l_valid[i] = valid_reg[{l_set, i[WAY_W-1:0]}];
      l_pending[i] = pending_reg[{l_set, i[WAY_W-1:0]}];
      l_atag[i*ATAG_W+:ATAG_W] = atag_reg[{l_set, i[WAY_W-1:0]}];
      l_owner[i*`WBL_TENANT_W+:`WBL_TENANT_W] = owner_reg[{l_set, i[WAY_W-1:0]}];
      l_clean[i] = !(valid_reg[{l_set, i[WAY_W-1:0]}] && dirty_reg[{l_set, i[WAY_W-1:0]}]);
      l_fresh[i] = fresh_reg[{l_set, i[WAY_W-1:0]}];
    end
  end

  wbl_tag_lookup u_lookup (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_tcl_valid      (s_tcl_valid),
      .s_tcl_local      (s_tcl_local),
      .s_tcl_tenant     (s_tcl_tenant),
      .m_s1_set         (l_set),
      .s_way_valid      (l_valid),
      .s_way_pending    (l_pending),
      .s_way_atag       (l_atag),
      .s_way_owner      (l_owner),
      .s_way_clean      (l_clean),
      .s_way_fresh      (l_fresh),
      .s_slot_busy      (slot_busy),
      .s_op_count       (op_count + {3'b000, q_valid || u_valid_reg}),
      .s_op_hold        (clean_hold),
      .s_background_wait(background_wait),
      .s_tca_valid      (s_tca_valid),
      .s_tca_number     (s_tca_local[29:5]),
      .s_tca_tenant     (s_tca_tenant),
      .s_s5_valid       (q_valid),
      .s_s5_number      (q_number),
      .s_s5_tenant      (q_tenant),
      .s_shared_count   (shared_count),
      .s_track_free     (s_wb_track_free),
      .m_wb_room        (wb_room),
      .s2_valid_reg     (s2_valid_reg),
      .s2_refused_reg   (s2_refused_reg),
      .s2_hit_reg       (s2_hit_reg),
      .s2_pending_reg   (s2_pending_reg),
      .s2_alloc_reg     (s2_alloc_reg),
      .s2_index_reg     (s2_index_reg),
      .s2_off_reg       (s2_off_reg),
      .s3_valid_reg     (s3_valid_reg),
      .s3_refused_reg   (s3_refused_reg),
      .s3_hit_reg       (s3_hit_reg),
      .s3_index_reg     (s3_index_reg),
      .s3_off_reg       (s3_off_reg),
      .s3_tenant_reg    (s3_tenant_reg),
      .s3_tln_reg       (s3_tln_reg)
  );

  assign m_tcl_hit      = s2_valid_reg && s2_hit_reg;
  assign m_tcl_pending  = s2_valid_reg && s2_pending_reg;
  assign m_tcl_alloc_ok = s2_valid_reg && s2_alloc_reg;

  // counters
  reg [31:0] lookups_reg;
  reg [31:0] hits_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lookups_reg <= 32'd0;
      hits_reg    <= 32'd0;
    end else begin
      if (s2_valid_reg && !s2_refused_reg) begin
        lookups_reg <= lookups_reg + 32'd1;
      end
      // a lookup that finds its line present or already being fetched needs no fetch
      if (s2_valid_reg && (s2_hit_reg || s2_pending_reg)) begin
        hits_reg <= hits_reg + 32'd1;
      end
    end
  end

  assign tc_lookups = lookups_reg;
  assign tc_hits    = hits_reg;

  // ram port: the s2 read of a hit comes first, background work takes the free cycles
  wire               lookup_read;
  wire               op_wants_port;
  wire               fill_wants_port;
  wire               fill_blocked;
  reg                turn_reg;
  wire               op_port;
  wire               fill_port;
  wire               op_write;
  wire [INDEX_W-1:0] op_index;
  wire [ DATA_W-1:0] op_wdata;
  wire               fill_write;
  wire               fill_done;
  wire               tcf_imm;
  wire               joins_full;
  wire               join_drain;
  wire [ DATA_W-1:0] ram_rdata;
  wire [INDEX_W-1:0] fill_index;

  assign lookup_read = s2_valid_reg && s2_hit_reg;
  assign fill_index = s_tfill_line;
  // A fill waits while an allocation is in s5, which may join the line or complete at once, so
  // the ready comes from registers.
  assign fill_blocked = q_valid || join_drain;
  assign fill_wants_port = s_tfill_valid && !fill_blocked;
  assign op_port = !lookup_read && op_wants_port && (!fill_wants_port || !turn_reg);
  assign fill_port = !lookup_read && fill_wants_port && !op_port;
  assign fill_write = fill_port && !s_tfill_error;
  assign fill_done = fill_port;
  assign s_tfill_ready = fill_port;

  wbl_ram_sp #(
      .DEPTH(LINES),
      .WIDTH(DATA_W)
  ) u_ram (
      .clk  (clk),
      .en   (lookup_read || op_port || fill_write),
      .we   (op_write || fill_write),
      .addr (lookup_read ? s2_index_reg : (op_port ? op_index : fill_index)),
      .wdata(op_write ? op_wdata : s_tfill_data),
      .rdata(ram_rdata)
  );

  assign background_wait = (op_wants_port || fill_wants_port) && !(op_port || fill_port);

  always @(posedge clk) begin
    if (!rst_n) begin
      turn_reg <= 1'b0;
    end else if (op_port || fill_port) begin
      turn_reg <= fill_port;
    end
  end

  // allocation, way choice in s4 and action in s5
  wire [  SET_W-1:0] a_set;
  reg  [   WAYS-1:0] a_valid;
  reg  [   WAYS-1:0] a_pending;
  reg  [   WAYS-1:0] a_used;
  reg  [   WAYS-1:0] a_dirty;
  reg  [   WAYS-1:0] a_dirty_line;
  reg  [   WAYS-1:0] a_protect;
  reg  [   WAYS-1:0] a_fresh;
  reg  [WAYS*ATAG_W-1:0] a_atag;
  wire [   ID_W-1:0] q_id;
  wire [INDEX_W-1:0] a_index;
  wire               a_alloc;
  wire               a_dirty_victim;
  wire               a_join;
  wire [INDEX_W-1:0] a_join_index;
  wire               a_imm_error;
  wire               aged_set;
  wire [INDEX_W-1:0] aged_index;
  wire [  SET_W-1:0] u_set;
  wire [INDEX_W-1:0] u_index;
  wire               u_enqueue;

  always @(*) begin : b_step_2
    integer i;

    for (i = 0; i < WAYS; i = i + 1) begin
      a_valid[i] = valid_reg[{a_set, i[WAY_W-1:0]}];
      a_pending[i] = pending_reg[{a_set, i[WAY_W-1:0]}];
      a_used[i] = used_reg[{a_set, i[WAY_W-1:0]}];
      a_dirty[i] = valid_reg[{a_set, i[WAY_W-1:0]}] &&
          (dirty_reg[{a_set, i[WAY_W-1:0]}] || fetch_held[{a_set, i[WAY_W-1:0]}]);
      a_dirty_line[i] = valid_reg[{a_set, i[WAY_W-1:0]}] && dirty_reg[{a_set, i[WAY_W-1:0]}];
      a_atag[i*ATAG_W+:ATAG_W] = atag_reg[{a_set, i[WAY_W-1:0]}];
      a_fresh[i] = fresh_reg[{a_set, i[WAY_W-1:0]}];
      a_protect[i] = a_fresh[i]
          || (s2_valid_reg && s2_hit_reg && (s2_index_reg == {a_set, i[WAY_W-1:0]}))
          || (s3_valid_reg && s3_hit_reg && (s3_index_reg == {a_set, i[WAY_W-1:0]}));
    end
  end

  // Ways hit by the lookups in S2 and S3 are kept while another way exists, because their
  // requests may still send a tag store. The lookup in S1 is left out, so that its result is
  // registered before it meets an allocation, and its tag store reaches an evicted way through
  // the history.
  wbl_tag_alloc u_alloc (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_tca_valid     (s_tca_valid),
      .s_tca_local     (s_tca_local),
      .s_tca_tenant    (s_tca_tenant),
      .s_tca_id        (s_tca_id),
      .m_s4_set        (a_set),
      .s_way_valid     (a_valid),
      .s_way_pending   (a_pending),
      .s_way_used      (a_used),
      .s_way_dirty     (a_dirty),
      .s_way_dirty_line(a_dirty_line),
      .s_way_protect   (a_protect),
      .s_way_fresh     (a_fresh),
      .s_way_atag      (a_atag),
      .s_line_valid    (valid_reg),
      .s_line_pending  (pending_reg),
      .s_line_dirty    (dirty_reg),
      .s_joins_full    (joins_full),
      .m_valid_reg     (q_valid),
      .m_number_reg    (q_number),
      .m_tenant_reg    (q_tenant),
      .m_id_reg        (q_id),
      .m_index         (a_index),
      .m_alloc         (a_alloc),
      .m_dirty_victim  (a_dirty_victim),
      .m_join          (a_join),
      .m_join_index    (a_join_index),
      .m_imm           (tcf_imm),
      .m_imm_error     (a_imm_error),
      .m_aged_set      (aged_set),
      .m_aged_index    (aged_index),
      .s_release_valid (wb_pop && m_wb_pool[4]),
      .s_release_tenant(m_wb_pool[`WBL_TENANT_W-1:0]),
      .s_slot_free     (s_wb_slot_free),
      .m_slot_busy     (slot_busy),
      .m_slot_freed    (slot_freed)
  );

  // Tag stores act in s5 like allocations, which they never share a cycle with in s4, so one op
  // is queued per cycle.
  wire                         u_redirect;
  wire [            LINES-1:0] history_mask;
  wire [          INDEX_W-1:0] history_index;
  wire                         a_evict;
  wire [            TLN_W-1:0] a_evict_tln;
  wire [`WBL_LOCAL_LINE_W-1:0] u_local_reg;
  wire [     `WBL_SECTORS-1:0] u_sectors_reg;
  wire [      `WBL_ATAG_W-1:0] u_tag_reg;
  reg  [             WAYS-1:0] u_valid;
  reg  [      WAYS*ATAG_W-1:0] u_atag;

  always @(*) begin : b_step_3
    integer i;

    for (i = 0; i < WAYS; i = i + 1) begin
      u_valid[i] = valid_reg[{u_set, i[WAY_W-1:0]}];
      u_atag[i*ATAG_W+:ATAG_W] = atag_reg[{u_set, i[WAY_W-1:0]}];
    end
  end

  assign a_evict     = a_alloc && valid_reg[a_index];
  assign a_evict_tln = wbl_tag_number(atag_reg[a_index], a_index[INDEX_W-1:WAY_W]);

  wbl_tag_store u_store (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_tcu_valid     (s_tcu_valid),
      .s_tcu_local     (s_tcu_local),
      .s_tcu_sectors   (s_tcu_sectors),
      .s_tcu_tag       (s_tcu_tag),
      .m_s5_set        (u_set),
      .s_way_valid     (u_valid),
      .s_way_atag      (u_atag),
      .s_evict_valid   (a_evict),
      .s_evict_index   (a_index),
      .s_evict_tln     (a_evict_tln),
      .m_evicted_mask  (history_mask),
      .m_valid_reg     (u_valid_reg),
      .m_local_reg     (u_local_reg),
      .m_sectors_reg   (u_sectors_reg),
      .m_tag_reg       (u_tag_reg),
      .m_enqueue       (u_enqueue),
      .m_index         (u_index),
      .m_redirect      (u_redirect),
      .m_redirect_index(history_index)
  );

  // fetch requests. A way waits while a write-back of its old line or of its new tag line is
  // still queued, because the fill would overwrite the old copy before it is read and the read
  // gate sees a write only once it reaches the buffer.
  wire [  LINES-1:0] fetch_ready;
  wire               fetch_load;
  wire [INDEX_W-1:0] fetch_index;
  wire [  TLN_W-1:0] fetch_tln;
  wire [INDEX_W-1:0] fetch_pick;
  wire               find_hit;
  wire [        2:0] find_slot;
  wire               push_wb;
  wire               hold_valid;
  wire [INDEX_W-1:0] hold_index;
  wire [        2:0] hold_slot;
  reg  [LINES*`WBL_TENANT_W-1:0] fetch_owner;

  always @(*) begin : b_fetch_owner
    integer i;

    for (i = 0; i < LINES; i = i + 1) begin
      fetch_owner[i*`WBL_TENANT_W+:`WBL_TENANT_W] = owner_reg[i];
    end
  end

  assign push_wb     = op_push && (op_kind != KIND_STORE);
  assign hold_valid  = push_wb || (a_alloc && find_hit);
  assign hold_index  = push_wb ? op_push_index : a_index;
  assign hold_slot   = push_wb ? op_tail : find_slot;
  assign wb_pop      = m_wb_valid && m_wb_ready;

  assign fetch_ready = fetch_reg & ~history_mask;
  assign fetch_tln   = wbl_tag_number(atag_reg[fetch_pick], fetch_pick[INDEX_W-1:WAY_W]);

  wbl_tag_fetch u_fetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_tag_base   (cfg_tag_base),
      .s_ready        (fetch_ready),
      .s_owner        (fetch_owner),
      .m_load         (fetch_load),
      .m_index        (fetch_index),
      .m_number_index (fetch_pick),
      .s_number       (fetch_tln),
      .s_hold_valid   (hold_valid),
      .s_hold_index   (hold_index),
      .s_hold_slot    (hold_slot),
      .s_release_valid(wb_pop),
      .s_release_slot (op_head),
      .m_held         (fetch_held),
      .m_trd_valid    (m_trd_valid),
      .m_trd_ready    (m_trd_ready),
      .m_trd_line     (m_trd_line),
      .m_trd_addr     (m_trd_addr),
      .s_fill_valid   (fill_done),
      .s_fill_index   (fill_index),
      .s_alloc_valid  (a_alloc),
      .s_alloc_index  (a_index),
      .s_alloc_owner  (q_tenant)
  );

  // Line state updates. A filled line is kept for the request that fetched it, which would
  // otherwise lose it to a second allocation of the set before its install and fetch it again.
  wbl_tag_state #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_state (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_hit_valid  (lookup_read),
      .s_hit_index  (s2_index_reg),
      .s_load_valid (fetch_load),
      .s_load_index (fetch_index),
      .s_fill_valid (fill_done),
      .s_fill_index (fill_index),
      .s_fill_error (s_tfill_error),
      .s_store_valid(u_enqueue),
      .s_store_index(u_index),
      .s_clean_valid(clean_push),
      .s_clean_index(clean_index),
      .s_alloc_valid(a_alloc),
      .s_alloc_index(a_index),
      .m_valid      (valid_reg),
      .m_pending    (pending_reg),
      .m_dirty      (dirty_reg),
      .m_fetch      (fetch_reg),
      .m_used       (used_reg),
      .m_fresh      (fresh_reg),
      .m_fresh_end  (fresh_end)
  );

  always @(posedge clk) begin
    if (a_alloc) begin
      atag_reg[a_index]  <= q_number[TLN_W-1:SET_W];
      owner_reg[a_index] <= q_tenant;
      mshr_reg[a_index]  <= q_id;
    end
  end

  // flush clean of dirty lines. A clean op goes in only with room for the ops of every lookup
  // accepted before it, and the lookup in s1 is refused in that cycle.
  wire             clean_want;
  wire [TLN_W-1:0] flush_tln;
  wire             clean_room;
  wire [TLN_W-1:0] clean_tln;
  wire [TLN_W-1:0] aged_tln;
  wire [TLN_W-1:0] scrub_tln;
  wire [      4:0] clean_load;
  reg              s4_live_reg;

  // the number of every candidate is read in parallel, so the flush decision only selects
  assign flush_tln = wbl_tag_number(atag_reg[flush_index], flush_index[INDEX_W-1:WAY_W]);
  assign aged_tln = wbl_tag_number(atag_reg[aged_index_reg], aged_index_reg[INDEX_W-1:WAY_W]);
  assign scrub_tln = wbl_tag_number(atag_reg[scrub_index], scrub_index[INDEX_W-1:WAY_W]);
  assign clean_tln = flush_want ? flush_tln : (aged_want ? aged_tln : scrub_tln);
  assign clean_load = {1'b0, op_count} + {4'd0, s2_valid_reg && !s2_refused_reg}
      + {4'd0, s3_valid_reg && !s3_refused_reg} + {4'd0, s4_live_reg};
  // A clean op also needs a tracking entry of the shared tag pool for itself, every shared
  // write-back queued ahead of it and every lookup that may yet redirect a tag store, so it
  // never waits for the pool at the head of the queue.
  assign clean_room = (clean_load < 5'd8) && wb_room;
  assign clean_hold = clean_want && clean_room;
  assign clean_push = clean_hold && !q_valid && !u_valid_reg;

  // accepted lookup in s4, whose op is queued in s5
  always @(posedge clk) begin
    if (!rst_n) begin
      s4_live_reg <= 1'b0;
    end else begin
      s4_live_reg <= s3_valid_reg && !s3_refused_reg;
    end
  end

  wbl_tag_clean u_clean (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_start (s_clean_start),
      .s_range (s_clean_range),
      .s_first (s_clean_first),
      .s_last  (s_clean_last),
      .m_done  (m_clean_done),
      .m_index (flush_index),
      .s_dirty (valid_reg[flush_index] && dirty_reg[flush_index]),
      .s_number(flush_tln),
      .m_want  (flush_want),
      .s_take  (clean_push && flush_want),
      .s_count (op_count),
      .s_pop   (op_pop)
  );

  // A set low on clean ways has a dirty way written back ahead of need, so an allocation there
  // finds a clean victim and its fetch waits for no write-back. A flush comes first.
  wbl_tag_scrub #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_scrub (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid  (valid_reg),
      .s_pending(pending_reg),
      .s_dirty  (dirty_reg),
      .m_want   (scrub_want),
      .m_index  (scrub_index),
      .s_take   (clean_push && !flush_want && !aged_want)
  );

  // The way that recency alone would have chosen is written back when it is dirty and a clean way
  // was taken instead, so dirty lines still leave a set that only clean misses go through.
  always @(posedge clk) begin
    if (!rst_n) begin
      aged_valid_reg <= 1'b0;
    end else if (aged_set) begin
      aged_valid_reg <= 1'b1;
    end else if (!aged_want || (clean_push && !flush_want)) begin
      aged_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (aged_set) begin
      aged_index_reg <= aged_index;
    end
  end

  assign aged_want = aged_valid_reg && valid_reg[aged_index_reg] && dirty_reg[aged_index_reg] &&
      !pending_reg[aged_index_reg];
  assign clean_want = flush_want || aged_want || scrub_want;
  assign clean_index = flush_want ? flush_index : (aged_want ? aged_index_reg : scrub_index);

  // tag stores and write-backs
  wire [TLN_W-1:0] op_tln;
  wire [`WBL_SECTORS-1:0] op_sectors;
  wire [TAGS_W-1:0] s3_ram_tags;

  assign op_push = u_enqueue || u_redirect || a_dirty_victim || clean_push;
  assign op_kind = a_dirty_victim ? KIND_VICTIM : u_redirect ? KIND_STORE_WB :
      clean_push ? KIND_CLEAN : KIND_STORE;
  assign op_push_index = a_dirty_victim ? a_index : u_redirect ? history_index :
      clean_push ? clean_index : u_index;
  assign op_tln = a_dirty_victim ? a_evict_tln : clean_push ? clean_tln : u_local_reg[29:5];
  assign op_sectors = clean_push ? {`WBL_SECTORS{1'b0}} : u_sectors_reg;
  assign s3_ram_tags = ram_rdata[{s3_off_reg, 4'b0000}+:TAGS_W];

  // The tag store in s5 is queued only at the end of the cycle, so it is merged by its local
  // line. It goes either to the line the lookup hit or, through the history, to its old copy.
  wire store_young = u_valid_reg && (u_local_reg == {s3_tln_reg, s3_off_reg});

  wbl_tag_ops u_ops (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_tag_base  (cfg_tag_base),
      .s_op_valid    (op_push),
      .s_op_kind     (op_kind),
      .s_op_index    (op_push_index),
      .s_op_off      (u_local_reg[4:0]),
      .s_op_sectors  (op_sectors),
      .s_op_tag      (u_tag_reg),
      .s_op_tln      (op_tln),
      .s_op_tenant   (q_tenant),
      .m_port_request(op_wants_port),
      .s_port_grant  (op_port),
      .m_ram_write   (op_write),
      .m_ram_index   (op_index),
      .m_ram_wdata   (op_wdata),
      .s_ram_rdata   (ram_rdata),
      .s_scan_index  (s2_index_reg),
      .s_scan_off    (s2_off_reg),
      .s_merge_tags  (s3_ram_tags),
      .s_young_valid (store_young),
      .s_young_sectors(u_sectors_reg),
      .s_young_tag   (u_tag_reg),
      .m_merge_tags  (m_tcl_tags),
      .m_count       (op_count),
      .m_pop         (op_pop),
      .m_head        (op_head),
      .m_tail        (op_tail),
      .m_shared_count(shared_count),
      .s_find_index  (a_index),
      .s_find_number (q_number),
      .m_find_hit    (find_hit),
      .m_find_slot   (find_slot),
      .m_wb_valid    (m_wb_valid),
      .m_wb_ready    (m_wb_ready),
      .m_wb_pool     (m_wb_pool),
      .m_wb_local    (m_wb_local),
      .m_wb_data     (m_wb_data),
      .m_wb_strb     (m_wb_strb)
  );

  // joins of raced allocations
  wire [ID_W-1:0] join_id;
  wire            join_error;

  wbl_tag_joins u_joins (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_join_valid   (a_join),
      .s_join_index   (a_join_index),
      .s_join_id      (q_id),
      .s_fill_done    (fill_done),
      .s_fill_index   (fill_index),
      .s_fill_error   (s_tfill_error),
      .s_drain_blocked(tcf_imm),
      .m_drain_valid  (join_drain),
      .m_drain_id     (join_id),
      .m_drain_error  (join_error),
      .m_full         (joins_full)
  );

  // completions, one per cycle: raced allocation, then joins, then fills
  wbl_tag_done u_done (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_imm_valid     (tcf_imm),
      .s_imm_id        (q_id),
      .s_imm_error     (a_imm_error),
      .s_join_valid    (join_drain),
      .s_join_id       (join_id),
      .s_join_error    (join_error),
      .s_fill_valid    (fill_done),
      .s_fill_id       (mshr_reg[fill_index]),
      .s_fill_error    (s_tfill_error),
      .s_refused_valid (s3_valid_reg && s3_refused_reg),
      .s_refused_tenant(s3_tenant_reg),
      .s_slot_freed    (slot_freed),
      .s_fresh_end     (fresh_end),
      .s_clean_room    ({TENANTS{clean_push}} & slot_busy),
      .m_tcf_valid     (m_tcf_valid),
      .m_tcf_id        (m_tcf_id),
      .m_tcf_error     (m_tcf_error),
      .m_wake          (m_tcl_wake),
      .m_room          (m_tcl_room)
  );

endmodule
