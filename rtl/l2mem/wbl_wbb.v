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
    input  wire [                  4:0] s_tag_push_pool,
    input  wire [`WBL_LOCAL_LINE_W-1:0] s_tag_push_local,
    input  wire [   `WBL_LINE_BITS-1:0] s_tag_push_data,
    input  wire [  `WBL_LINE_BYTES-1:0] s_tag_push_strb,
    output wire [                  2:0] m_tag_track_free,
    output wire [  `WBL_NUM_TENANT-1:0] m_tag_slot_free,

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
  localparam ENTRIES = 24;
  localparam ENTRY_W = 5;
  localparam TRACK_W = 7;
  localparam TENANTS = `WBL_NUM_TENANT;
  localparam POOL_W = 5;
  localparam LINE_W = `WBL_LOCAL_LINE_W;
  localparam HALF_BITS = `WBL_HALF_BITS;
  localparam HALF_BYTES = `WBL_HALF_BYTES;
  localparam RAM_W = HALF_BITS + HALF_BYTES;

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

  // system write order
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
  wire                       push_high;
  wire [  `WBL_TENANT_W-1:0] push_tenant;

  assign push_tag = s_tag_push_valid && s_tag_push_ready;
  assign push = s_push_valid || push_tag;
  assign push_pool = s_push_valid ? {2'b00, s_push_tenant} : s_tag_push_pool;
  assign push_line = s_push_valid ? s_push_local : s_tag_push_local;
  // the line-wide selects take the tag push, to keep their load off the pipeline's push valid
  assign push_data = push_tag ? s_tag_push_data : s_push_data;
  assign push_strb = push_tag ? s_tag_push_strb : s_push_strb;
  assign push_sys = s_push_valid && s_push_sys;
  assign push_tenant = s_push_tenant;

  // a line without any strobe still goes out as one empty beat
  assign push_halves[1] = |push_strb[2*HALF_BYTES-1:HALF_BYTES];
  assign push_halves[0] = (|push_strb[HALF_BYTES-1:0]) || !push_halves[1];
  assign push_high = (push_halves == 2'b10);

  // a victim goes to its tenant's slot, which the tag cache keeps free for it
  assign s_tag_push_ready = !s_push_valid && (s_tag_push_pool[POOL_W-1] || tag_room);

  // free buffer entry
  reg [ENTRY_W-1:0] free_entry;

  always @(*) begin : b_step_1
    integer i;

    free_entry = {ENTRY_W{1'b0}};
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (!wb_valid_reg[i]) begin
        free_entry = i[ENTRY_W-1:0];
      end
    end
  end

  // write tracking table and responses
  wire [TRACK_W-1:0] free_track;
  wire               tail_valid;
  wire [TRACK_W-1:0] tail_index;
  wire               b_free;
  wire [TRACK_W-1:0] b_track;
  wire [ POOL_W-1:0] b_pool;

  wbl_wbb_track u_track (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_push_valid    (push),
      .s_push_pipe     (s_push_valid),
      .s_pipe_line     (s_push_local),
      .s_tag_line      (s_tag_push_local),
      .s_push_tenant   (push_tenant),
      .s_push_line     (push_line),
      .s_push_pool     (push_pool),
      .s_push_sys      (push_sys),
      .s_push_high     (push_high),
      .m_free_track    (free_track),
      .m_tail_valid    (tail_valid),
      .m_tail_index    (tail_index),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_resp_free     (b_free),
      .m_resp_track    (b_track),
      .m_resp_pool     (b_pool),
      .s_check_local   (s_check_local),
      .m_check_busy    (m_check_busy),
      .s_gate_local    (s_gate_local),
      .m_gate_busy     (m_gate_busy),
      .s_mark          (s_mark),
      .m_marked_busy   (m_marked_busy),
      .sys_accepted_seq(sys_accepted_seq),
      .sys_done_seq    (sys_done_seq),
      .m_error_valid   (m_error_valid),
      .m_error_addr    (m_error_addr)
  );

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
  wire [                1:0] unused_pool_msb;

  assign issue_pool = wb_pool_reg[issue_entry];
  assign issue_halves = wb_halves_reg[issue_entry];
  assign unused_pool_msb = issue_pool[POOL_W-1:POOL_W-2];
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
      wb_pred_valid_next[free_entry] = tail_valid && !(b_free && (b_track == tail_index));
      wb_spred_valid_next[free_entry] = push_sys && sys_last_valid_reg[push_tenant]
          && !(issue && (issue_entry == sys_last_reg[push_tenant]));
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
      if (push_sys) begin
        sys_last_reg[push_tenant] <= free_entry;
      end
    end
  end

  // space accounting
  wire [POOL_W-1:0] w_done_pool;

  assign w_done_pool = wb_pool_reg[w_entry];

  wbl_wbb_space u_space (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_quota        (cfg_quota),
      .s_reserve_valid  (s_reserve_valid),
      .s_reserve_tenant (s_reserve_tenant),
      .s_tag_take       (push_tag),
      .s_tag_take_pool  (s_tag_push_pool),
      .s_buf_free       (w_done),
      .s_buf_free_pool  (w_done_pool),
      .s_track_free     (b_free),
      .s_track_free_pool(b_pool),
      .m_space_ok       (m_space_ok),
      .m_tenant_busy    (m_tenant_busy),
      .m_tag_room       (tag_room),
      .m_tag_track_free (m_tag_track_free),
      .m_tag_slot_free  (m_tag_slot_free)
  );

endmodule
