`include "wbl_defs.vh"

module wbl_wbb (
    input wire clk,
    input wire rst_n,

    input wire [`WBL_NUM_TENANT*`WBL_QUOTA_W-1:0] cfg_quota,

    // reservation and push from the pipeline
    output wire [  `WBL_NUM_TENANT-1:0] m_space_ok,
    input  wire                         s_reserve_valid,
    input  wire [    `WBL_TENANT_W-1:0] s_reserve_tenant,
    input  wire                         s_push_valid,
    input  wire [    `WBL_TENANT_W-1:0] s_push_tenant,
    input  wire [`WBL_LOCAL_LINE_W-1:0] s_push_local,
    input  wire [   `WBL_LINE_BITS-1:0] s_push_data,
    input  wire [  `WBL_LINE_BYTES-1:0] s_push_strb,
    input  wire                         s_push_sys,

    // tag-line write-backs
    input  wire                         s_tag_push_valid,
    output wire                         s_tag_push_ready,
    input  wire [`WBL_LOCAL_LINE_W-1:0] s_tag_push_local,
    input  wire [   `WBL_LINE_BITS-1:0] s_tag_push_data,
    input  wire [  `WBL_LINE_BYTES-1:0] s_tag_push_strb,

    // write tracking lookups
    input  wire [`WBL_LOCAL_LINE_W-1:0] s_check_local,
    output wire                         m_check_busy,
    input  wire [`WBL_LOCAL_LINE_W-1:0] s_gate_local,
    output wire                         m_gate_busy,

    // status
    output wire [  `WBL_NUM_TENANT-1:0] m_tenant_busy,
    input  wire                         s_mark,
    output wire                         m_marked_busy,
    output wire [`WBL_NUM_TENANT*8-1:0] sys_accepted_seq,
    output wire [`WBL_NUM_TENANT*8-1:0] sys_done_seq,
    output wire                         m_error_valid,
    output wire [  `WBL_AXI_ADDR_W-1:0] m_error_addr,

    // axi write channels
    output wire                       m_axi_awvalid,
    input  wire                       m_axi_awready,
    output wire [  `WBL_AXI_ID_W-1:0] m_axi_awid,
    output wire [`WBL_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [                7:0] m_axi_awlen,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,
    output wire [`WBL_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`WBL_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    input  wire                       m_axi_bvalid,
    output wire                       m_axi_bready,
    input  wire [  `WBL_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                1:0] m_axi_bresp
);

  // sizes
  localparam ENTRIES = 16;
  localparam ENTRY_W = 4;
  localparam TRACK = 100;
  localparam TRACK_W = 7;
  localparam TENANTS = `WBL_NUM_TENANT;
  localparam POOL_W = 4;
  localparam [POOL_W-1:0] TAG_POOL = 4'd8;
  localparam LINE_W = `WBL_LOCAL_LINE_W;
  localparam HALF_BITS = `WBL_HALF_BITS;
  localparam HALF_BYTES = `WBL_HALF_BYTES;
  localparam RAM_W = HALF_BITS + HALF_BYTES;
  localparam SEQ_W = 8;

  // write command and beat queues
  localparam CMD_W = `WBL_AXI_ID_W + `WBL_AXI_ADDR_W + 8;
  localparam JOB_W = ENTRY_W + 2;
  localparam BEAT_W = HALF_BITS + HALF_BYTES + 1 + ENTRY_W;

  genvar gi;

  // buffer entries
  reg  [        ENTRIES-1:0] wb_valid_reg;
  reg  [        ENTRIES-1:0] wb_valid_next;
  reg  [        ENTRIES-1:0] wb_issued_reg;
  reg  [        ENTRIES-1:0] wb_issued_next;
  reg  [        ENTRIES-1:0] wb_pred_valid_reg;
  reg  [        ENTRIES-1:0] wb_pred_valid_next;
  reg  [        ENTRIES-1:0] wb_spred_valid_reg;
  reg  [        ENTRIES-1:0] wb_spred_valid_next;
  reg  [        TRACK_W-1:0] wb_pred_reg         [0:ENTRIES-1];
  reg  [        ENTRY_W-1:0] wb_spred_reg        [0:ENTRIES-1];
  reg  [        TRACK_W-1:0] wb_track_reg        [0:ENTRIES-1];
  reg  [         POOL_W-1:0] wb_pool_reg         [0:ENTRIES-1];
  reg  [         LINE_W-1:0] wb_line_reg         [0:ENTRIES-1];
  reg  [                1:0] wb_halves_reg       [0:ENTRIES-1];
  reg  [        ENTRIES-1:0] wb_sys_reg;
  reg  [        ENTRIES-1:0] wb_stored_reg       [        0:1];
  reg  [        ENTRIES-1:0] wb_stored_next      [        0:1];

  // write tracking table
  reg  [          TRACK-1:0] tt_valid_reg;
  reg  [          TRACK-1:0] tt_valid_next;
  reg  [          TRACK-1:0] tt_succ_reg;
  reg  [          TRACK-1:0] tt_succ_next;
  reg  [          TRACK-1:0] tt_sys_reg;
  reg  [          TRACK-1:0] tt_high_reg;
  reg  [         LINE_W-1:0] tt_line_reg         [  0:TRACK-1];
  reg  [         POOL_W-1:0] tt_pool_reg         [  0:TRACK-1];
  reg  [          SEQ_W-1:0] tt_seq_reg          [  0:TRACK-1];

  // system write order
  reg  [          SEQ_W-1:0] sys_accepted_reg    [0:TENANTS-1];
  reg  [          SEQ_W-1:0] sys_done_reg        [0:TENANTS-1];
  reg  [        TENANTS-1:0] sys_last_valid_reg;
  reg  [        TENANTS-1:0] sys_last_valid_next;
  reg  [        ENTRY_W-1:0] sys_last_reg        [0:TENANTS-1];

  // push select
  wire                       push_tag;
  wire                       tag_room;
  wire                       push;
  wire [         POOL_W-1:0] push_pool;
  wire [         LINE_W-1:0] push_line;
  wire [ `WBL_LINE_BITS-1:0] push_data;
  wire [`WBL_LINE_BYTES-1:0] push_strb;
  wire                       push_sys;
  wire [                1:0] push_halves;
  wire [  `WBL_TENANT_W-1:0] push_tenant;

  assign push_tag = s_tag_push_valid && s_tag_push_ready;
  assign push = s_push_valid || push_tag;
  assign push_pool = s_push_valid ? {1'b0, s_push_tenant} : TAG_POOL;
  assign push_line = s_push_valid ? s_push_local : s_tag_push_local;
  assign push_data = s_push_valid ? s_push_data : s_tag_push_data;
  assign push_strb = s_push_valid ? s_push_strb : s_tag_push_strb;
  assign push_sys = s_push_valid && s_push_sys;
  assign push_tenant = s_push_tenant;

  // a line without any strobe still goes out as one empty beat
  assign push_halves[1] = |push_strb[2*HALF_BYTES-1:HALF_BYTES];
  assign push_halves[0] = (|push_strb[HALF_BYTES-1:0]) || !push_halves[1];

  assign s_tag_push_ready = !s_push_valid && tag_room;

  // free buffer entry and free tracking entry
  reg [ENTRY_W-1:0] free_entry;
  reg [TRACK_W-1:0] free_track;

  always @(*) begin : b_step_1
    integer i;

    free_entry = {ENTRY_W{1'b0}};
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (!wb_valid_reg[i]) begin
        free_entry = i[ENTRY_W-1:0];
      end
    end
  end

  always @(*) begin : b_step_2
    integer i;

    free_track = {TRACK_W{1'b0}};
    for (i = TRACK - 1; i >= 0; i = i - 1) begin
      if (!tt_valid_reg[i]) begin
        free_track = i[TRACK_W-1:0];
      end
    end
  end

  // tail of the push line's write chain
  reg [  TRACK-1:0] tail_match;
  reg [TRACK_W-1:0] tail_index;

  always @(*) begin : b_step_3
    integer i;

    tail_index = {TRACK_W{1'b0}};
    for (i = 0; i < TRACK; i = i + 1) begin
      tail_match[i] = tt_valid_reg[i] && !tt_succ_reg[i] && (tt_line_reg[i] == push_line);
      if (tail_match[i]) begin
        tail_index = i[TRACK_W-1:0];
      end
    end
  end

  // write responses
  reg                      b_valid_reg;
  reg  [`WBL_AXI_ID_W-1:0] b_id_reg;
  reg                      b_error_reg;
  reg  [      TRACK_W-1:0] b_track;
  reg                      b_found;
  wire [`WBL_TENANT_W-1:0] b_tenant;
  wire                     b_is_sys;
  reg                      bready_reg;

  // slverr and decerr both have bit 1 set
  wire                     unused_bresp;
  assign unused_bresp = m_axi_bresp[0];
  assign m_axi_bready = bready_reg;
  assign b_is_sys     = b_id_reg[`WBL_AXI_ID_W-1];
  assign b_tenant     = b_id_reg[`WBL_TENANT_W-1:0];

  // a system response retires the oldest outstanding system write of its tenant
  always @(*) begin : b_step_4
    integer i;

    b_track = b_id_reg[TRACK_W-1:0];
    b_found = !b_is_sys;
    if (b_is_sys) begin
      for (i = 0; i < TRACK; i = i + 1) begin
        if (tt_valid_reg[i] && tt_sys_reg[i] && (tt_pool_reg[i] == {1'b0, b_tenant})
            && (tt_seq_reg[i] == sys_done_reg[b_tenant])) begin
          b_track = i[TRACK_W-1:0];
          b_found = 1'b1;
        end
      end
    end
  end

  wire b_free;
  assign b_free = b_valid_reg && b_found;

  always @(posedge clk) begin
    if (!rst_n) begin
      bready_reg  <= 1'b0;
      b_valid_reg <= 1'b0;
      b_id_reg    <= {`WBL_AXI_ID_W{1'b0}};
      b_error_reg <= 1'b0;
    end else begin
      bready_reg  <= 1'b1;
      b_valid_reg <= m_axi_bvalid && m_axi_bready;
      b_id_reg    <= m_axi_bid;
      b_error_reg <= m_axi_bresp[1];
    end
  end

  // error report
  reg                       error_valid_reg;
  reg [`WBL_AXI_ADDR_W-1:0] error_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      error_valid_reg <= 1'b0;
      error_addr_reg  <= {`WBL_AXI_ADDR_W{1'b0}};
    end else begin
      error_valid_reg <= b_free && b_error_reg;
      if (b_free && b_error_reg) begin
        error_addr_reg <= {tt_line_reg[b_track], tt_high_reg[b_track], 6'b0};
      end
    end
  end

  assign m_error_valid = error_valid_reg;
  assign m_error_addr  = error_addr_reg;

  // issue: oldest order is not needed, chains keep line and system order
  wire [ENTRIES-1:0] eligible;
  wire [ENTRIES-1:0] issue_grant;
  reg  [ENTRY_W-1:0] issue_entry;
  wire               issue;
  wire               cmd_ready;
  wire               job_ready;
  wire [        1:0] unused_cmd_count;
  wire [        2:0] unused_job_count;

  assign eligible = wb_valid_reg & ~wb_issued_reg & ~wb_pred_valid_reg & ~wb_spred_valid_reg
      & wb_stored_reg[0] & wb_stored_reg[1];
  assign issue = (|eligible) && cmd_ready && job_ready;

  wbl_rr_arb #(
      .N(ENTRIES)
  ) u_issue_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (eligible),
      .advance(issue),
      .grant  (issue_grant)
  );

  always @(*) begin : b_step_5
    integer i;

    issue_entry = {ENTRY_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (issue_grant[i]) begin
        issue_entry = i[ENTRY_W-1:0];
      end
    end
  end

  // write command
  wire [  `WBL_AXI_ID_W-1:0] cmd_id;
  wire [`WBL_AXI_ADDR_W-1:0] cmd_addr;
  wire [                7:0] cmd_len;
  wire [         POOL_W-1:0] issue_pool;
  wire [                1:0] issue_halves;
  wire                       unused_pool_msb;

  assign issue_pool = wb_pool_reg[issue_entry];
  assign issue_halves = wb_halves_reg[issue_entry];
  assign unused_pool_msb = issue_pool[POOL_W-1];
  assign cmd_id = wb_sys_reg[issue_entry] ? {1'b1, 4'b0000, issue_pool[`WBL_TENANT_W-1:0]}
      : {1'b0, wb_track_reg[issue_entry]};
  assign cmd_addr = {wb_line_reg[issue_entry], (issue_halves == 2'b10), 6'b0};
  assign cmd_len = {7'd0, (issue_halves == 2'b11)};

  wbl_fifo #(
      .DEPTH(2),
      .WIDTH(CMD_W)
  ) u_cmd_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(issue),
      .s_ready(cmd_ready),
      .s_data ({cmd_id, cmd_addr, cmd_len}),
      .m_valid(m_axi_awvalid),
      .m_ready(m_axi_awready),
      .m_data ({m_axi_awid, m_axi_awaddr, m_axi_awlen}),
      .count  (unused_cmd_count)
  );

  // beat jobs, in command order
  wire               job_valid;
  wire [        1:0] job_halves;
  wire [ENTRY_W-1:0] job_entry;
  wire               job_pop;

  wbl_fifo #(
      .DEPTH(4),
      .WIDTH(JOB_W)
  ) u_job_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(issue),
      .s_ready(job_ready),
      .s_data ({issue_entry, issue_halves}),
      .m_valid(job_valid),
      .m_ready(job_pop),
      .m_data ({job_entry, job_halves}),
      .count  (unused_job_count)
  );

  // data ram, one per half
  wire [  RAM_W-1:0] ram_rdata         [0:1];
  reg  [        1:0] stage_valid_reg;
  reg  [ENTRY_W-1:0] stage_entry_reg   [0:1];
  reg  [  RAM_W-1:0] stage_word_reg    [0:1];
  wire [        1:0] forced;
  wire [        1:0] stage_write;
  reg                second_reg;
  reg                read_valid_reg;
  reg                read_half_reg;
  reg                read_last_reg;
  reg  [ENTRY_W-1:0] read_entry_reg;
  wire [        1:0] beat_count;
  wire               unused_beat_ready;
  wire               beat_read;
  wire               beat_half;
  wire               beat_last;

  assign beat_half = (job_halves == 2'b11) ? second_reg : job_halves[1];
  assign beat_last = (job_halves != 2'b11) || second_reg;
  // three beat slots keep one beat per cycle going with a one-cycle ram read
  assign beat_read = job_valid && !forced[beat_half]
      && ({1'b0, beat_count} + {2'b00, read_valid_reg} < 3'd3);
  assign job_pop = beat_read && beat_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      second_reg     <= 1'b0;
      read_valid_reg <= 1'b0;
      read_half_reg  <= 1'b0;
      read_last_reg  <= 1'b0;
      read_entry_reg <= {ENTRY_W{1'b0}};
    end else begin
      if (beat_read) begin
        second_reg <= !beat_last;
      end
      read_valid_reg <= beat_read;
      read_half_reg  <= beat_half;
      read_last_reg  <= beat_last;
      read_entry_reg <= job_entry;
    end
  end

  // a pushed half waits in a staging register for a cycle in which its ram is not read. The
  // next push forces the write, so beat reads and pushes share each ram without loss.
  generate
    for (gi = 0; gi < 2; gi = gi + 1) begin : g_ram
      wire read_here = beat_read && (beat_half == gi);
      assign forced[gi] = stage_valid_reg[gi] && push;
      assign stage_write[gi] = stage_valid_reg[gi] && (push || !read_here);

      always @(posedge clk) begin
        if (!rst_n) begin
          stage_valid_reg[gi] <= 1'b0;
        end else if (push) begin
          stage_valid_reg[gi] <= 1'b1;
        end else if (stage_write[gi]) begin
          stage_valid_reg[gi] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (push) begin
          stage_entry_reg[gi] <= free_entry;
          stage_word_reg[gi] <= {
            push_strb[gi*HALF_BYTES+:HALF_BYTES], push_data[gi*HALF_BITS+:HALF_BITS]
          };
        end
      end

      wbl_ram_sp #(
          .DEPTH(ENTRIES),
          .WIDTH(RAM_W)
      ) u_ram (
          .clk  (clk),
          .en   (stage_write[gi] || read_here),
          .we   (stage_write[gi]),
          .addr (stage_write[gi] ? stage_entry_reg[gi] : job_entry),
          .wdata(stage_word_reg[gi]),
          .rdata(ram_rdata[gi])
      );
    end
  endgenerate

  // w beats
  wire [  RAM_W-1:0] read_word;
  wire               w_last;
  wire [ENTRY_W-1:0] w_entry;
  wire               w_done;

  assign read_word = ram_rdata[read_half_reg];

  wbl_fifo #(
      .DEPTH(3),
      .WIDTH(BEAT_W)
  ) u_beat_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(read_valid_reg),
      .s_ready(unused_beat_ready),
      .s_data ({read_word, read_last_reg, read_entry_reg}),
      .m_valid(m_axi_wvalid),
      .m_ready(m_axi_wready),
      .m_data ({m_axi_wstrb, m_axi_wdata, w_last, w_entry}),
      .count  (beat_count)
  );

  assign m_axi_wlast = w_last;
  assign w_done      = m_axi_wvalid && m_axi_wready && w_last;

  // entry and tracking state
  always @(*) begin : b_step_6
    integer i;

    wb_valid_next       = wb_valid_reg;
    wb_issued_next      = wb_issued_reg;
    wb_pred_valid_next  = wb_pred_valid_reg;
    wb_spred_valid_next = wb_spred_valid_reg;
    tt_valid_next       = tt_valid_reg;
    tt_succ_next        = tt_succ_reg;
    sys_last_valid_next = sys_last_valid_reg;
    for (i = 0; i < 2; i = i + 1) begin
      wb_stored_next[i] = wb_stored_reg[i];
      if (stage_write[i]) begin
        wb_stored_next[i][stage_entry_reg[i]] = 1'b1;
      end
      if (push) begin
        wb_stored_next[i][free_entry] = 1'b0;
      end
    end

    // a write response releases the writes chained behind it
    if (b_free) begin
      tt_valid_next[b_track] = 1'b0;
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (wb_pred_reg[i] == b_track) begin
          wb_pred_valid_next[i] = 1'b0;
        end
      end
    end

    // issue releases the next system write of the tenant
    if (issue) begin
      wb_issued_next[issue_entry] = 1'b1;
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (wb_spred_reg[i] == issue_entry) begin
          wb_spred_valid_next[i] = 1'b0;
        end
      end
      for (i = 0; i < TENANTS; i = i + 1) begin
        if (sys_last_reg[i] == issue_entry) begin
          sys_last_valid_next[i] = 1'b0;
        end
      end
    end

    if (w_done) begin
      wb_valid_next[w_entry] = 1'b0;
    end

    if (push) begin
      wb_valid_next[free_entry] = 1'b1;
      wb_issued_next[free_entry] = 1'b0;
      wb_pred_valid_next[free_entry] = (|tail_match) && !(b_free && (b_track == tail_index));
      wb_spred_valid_next[free_entry] = push_sys && sys_last_valid_reg[push_tenant]
          && !(issue && (issue_entry == sys_last_reg[push_tenant]));
      tt_valid_next[free_track] = 1'b1;
      tt_succ_next[free_track] = 1'b0;
      if (|tail_match) begin
        tt_succ_next[tail_index] = 1'b1;
      end
      if (push_sys) begin
        sys_last_valid_next[push_tenant] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wb_valid_reg       <= {ENTRIES{1'b0}};
      wb_issued_reg      <= {ENTRIES{1'b0}};
      wb_pred_valid_reg  <= {ENTRIES{1'b0}};
      wb_spred_valid_reg <= {ENTRIES{1'b0}};
      tt_valid_reg       <= {TRACK{1'b0}};
      tt_succ_reg        <= {TRACK{1'b0}};
      sys_last_valid_reg <= {TENANTS{1'b0}};
      wb_stored_reg[0]   <= {ENTRIES{1'b0}};
      wb_stored_reg[1]   <= {ENTRIES{1'b0}};
    end else begin
      wb_stored_reg[0]   <= wb_stored_next[0];
      wb_stored_reg[1]   <= wb_stored_next[1];
      wb_valid_reg       <= wb_valid_next;
      wb_issued_reg      <= wb_issued_next;
      wb_pred_valid_reg  <= wb_pred_valid_next;
      wb_spred_valid_reg <= wb_spred_valid_next;
      tt_valid_reg       <= tt_valid_next;
      tt_succ_reg        <= tt_succ_next;
      sys_last_valid_reg <= sys_last_valid_next;
    end
  end

  // payload fields, written on push only
  always @(posedge clk) begin
    if (push) begin
      wb_pred_reg[free_entry]   <= tail_index;
      wb_spred_reg[free_entry]  <= sys_last_reg[push_tenant];
      wb_track_reg[free_entry]  <= free_track;
      wb_pool_reg[free_entry]   <= push_pool;
      wb_line_reg[free_entry]   <= push_line;
      wb_halves_reg[free_entry] <= push_halves;
      wb_sys_reg[free_entry]    <= push_sys;
      tt_line_reg[free_track]   <= push_line;
      tt_pool_reg[free_track]   <= push_pool;
      tt_sys_reg[free_track]    <= push_sys;
      tt_high_reg[free_track]   <= (push_halves == 2'b10);
      tt_seq_reg[free_track]    <= sys_accepted_reg[push_tenant];
      if (push_sys) begin
        sys_last_reg[push_tenant] <= free_entry;
      end
    end
  end

  // writes outstanding at a mark, each cleared by its own response
  reg [TRACK-1:0] marked_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      marked_reg <= {TRACK{1'b0}};
    end else if (s_mark) begin
      marked_reg <= tt_valid_next;
    end else begin
      marked_reg <= marked_reg & tt_valid_next;
    end
  end

  assign m_marked_busy = |marked_reg;

  // sequence counters
  always @(posedge clk) begin : b_step_7
    integer i;

    if (!rst_n) begin
      for (i = 0; i < TENANTS; i = i + 1) begin
        sys_accepted_reg[i] <= {SEQ_W{1'b0}};
        sys_done_reg[i]     <= {SEQ_W{1'b0}};
      end
    end else begin
      if (push_sys) begin
        sys_accepted_reg[push_tenant] <= sys_accepted_reg[push_tenant] + 1'b1;
      end
      if (b_free && b_is_sys) begin
        sys_done_reg[b_tenant] <= sys_done_reg[b_tenant] + 1'b1;
      end
    end
  end

  generate
    for (gi = 0; gi < TENANTS; gi = gi + 1) begin : g_seq
      assign sys_accepted_seq[gi*SEQ_W+:SEQ_W] = sys_accepted_reg[gi];
      assign sys_done_seq[gi*SEQ_W+:SEQ_W]     = sys_done_reg[gi];
    end
  endgenerate

  // space accounting
  wire [POOL_W-1:0] w_done_pool;
  wire [POOL_W-1:0] b_pool;

  assign w_done_pool = wb_pool_reg[w_entry];
  assign b_pool      = tt_pool_reg[b_track];

  wbl_wbb_space u_space (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_quota        (cfg_quota),
      .s_reserve_valid  (s_reserve_valid),
      .s_reserve_tenant (s_reserve_tenant),
      .s_tag_take       (push_tag),
      .s_buf_free       (w_done),
      .s_buf_free_pool  (w_done_pool),
      .s_track_free     (b_free),
      .s_track_free_pool(b_pool),
      .m_space_ok       (m_space_ok),
      .m_tenant_busy    (m_tenant_busy),
      .m_tag_room       (tag_room)
  );

  // write tracking lookups
  reg check_match;
  reg gate_match;
  reg check_busy_reg;

  always @(*) begin : b_step_10
    integer i;

    check_match = push && (push_line == s_check_local);
    gate_match  = push && (push_line == s_gate_local);
    for (i = 0; i < TRACK; i = i + 1) begin
      if (tt_valid_reg[i] && (tt_line_reg[i] == s_check_local)) begin
        check_match = 1'b1;
      end
      if (tt_valid_reg[i] && (tt_line_reg[i] == s_gate_local)) begin
        gate_match = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      check_busy_reg <= 1'b0;
    end else begin
      check_busy_reg <= check_match;
    end
  end

  assign m_check_busy = check_busy_reg;
  assign m_gate_busy  = gate_match;

endmodule
