`include "wbl_defs.vh"

module wbl_wbb_track (
    input wire clk,
    input wire rst_n,

    // new write at push, from the pipeline or a tag-line write-back
    input  wire                         s_push_valid,
    input  wire                         s_push_pipe,
    input  wire [`WBL_LOCAL_LINE_W-1:0] s_pipe_line,
    input  wire [`WBL_LOCAL_LINE_W-1:0] s_tag_line,
    input  wire [    `WBL_TENANT_W-1:0] s_push_tenant,
    input  wire [`WBL_LOCAL_LINE_W-1:0] s_push_line,
    input  wire [                  4:0] s_push_pool,
    input  wire                         s_push_sys,
    input  wire                         s_push_high,
    output reg  [                  6:0] m_free_track,
    output wire                         m_tail_valid,
    output reg  [                  6:0] m_tail_index,

    // write responses
    input  wire                     m_axi_bvalid,
    output wire                     m_axi_bready,
    input  wire [`WBL_AXI_ID_W-1:0] m_axi_bid,
    input  wire [              1:0] m_axi_bresp,
    output wire                     m_resp_free,
    output wire [              6:0] m_resp_track,
    output wire [              4:0] m_resp_pool,

    // lookups
    input  wire [`WBL_LOCAL_LINE_W-1:0] s_check_local,
    output wire                         m_check_busy,
    input  wire [`WBL_LOCAL_LINE_W-1:0] s_gate_local,
    output wire                         m_gate_busy,

    // status
    input  wire                         s_mark,
    output wire                         m_marked_busy,
    output wire [`WBL_NUM_TENANT*8-1:0] sys_accepted_seq,
    output wire [`WBL_NUM_TENANT*8-1:0] sys_done_seq,
    output wire                         m_error_valid,
    output wire [  `WBL_AXI_ADDR_W-1:0] m_error_addr
);

  localparam TRACK = 108;
  localparam TRACK_W = 7;
  localparam TENANTS = `WBL_NUM_TENANT;
  localparam POOL_W = 5;
  localparam LINE_W = `WBL_LOCAL_LINE_W;
  localparam SEQ_W = 8;

  genvar gi;

  // table
  reg [ TRACK-1:0] tt_valid_reg;
  reg [ TRACK-1:0] tt_valid_next;
  reg [ TRACK-1:0] tt_succ_reg;
  reg [ TRACK-1:0] tt_succ_next;
  reg [ TRACK-1:0] tt_sys_reg;
  reg [ TRACK-1:0] tt_high_reg;
  reg [LINE_W-1:0] tt_line_reg     [  0:TRACK-1];
  reg [POOL_W-1:0] tt_pool_reg     [  0:TRACK-1];
  reg [ SEQ_W-1:0] tt_seq_reg      [  0:TRACK-1];

  // system write order
  reg [ SEQ_W-1:0] sys_accepted_reg[0:TENANTS-1];
  reg [ SEQ_W-1:0] sys_done_reg    [0:TENANTS-1];

  // free entry
  always @(*) begin : b_free
    integer i;

    m_free_track = {TRACK_W{1'b0}};
    for (i = TRACK - 1; i >= 0; i = i - 1) begin
      if (!tt_valid_reg[i]) begin
        m_free_track = i[TRACK_W-1:0];
      end
    end
  end

  // tail of the push line's write chain
  //
  // Both candidate lines are looked up and the push source picks one result at the end,
  // because the source is known late and its select has the load of the whole line.
  reg [  TRACK-1:0] tail_pipe;
  reg [  TRACK-1:0] tail_tag;
  reg [TRACK_W-1:0] pipe_index;
  reg [TRACK_W-1:0] tag_index;

  always @(*) begin : b_tail
    integer i;

    pipe_index = {TRACK_W{1'b0}};
    tag_index  = {TRACK_W{1'b0}};
    for (i = 0; i < TRACK; i = i + 1) begin
      tail_pipe[i] = tt_valid_reg[i] && !tt_succ_reg[i] && (tt_line_reg[i] == s_pipe_line);
      tail_tag[i]  = tt_valid_reg[i] && !tt_succ_reg[i] && (tt_line_reg[i] == s_tag_line);
      if (tail_pipe[i]) begin
        pipe_index = i[TRACK_W-1:0];
      end
      if (tail_tag[i]) begin
        tag_index = i[TRACK_W-1:0];
      end
    end
  end

  assign m_tail_valid = s_push_pipe ? (|tail_pipe) : (|tail_tag);

  always @(*) begin
    m_tail_index = s_push_pipe ? pipe_index : tag_index;
  end

  // write responses
  reg                      b_valid_reg;
  reg  [`WBL_AXI_ID_W-1:0] b_id_reg;
  reg                      b_error_reg;
  reg                      b_found;
  reg  [      TRACK_W-1:0] b_track;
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
  always @(*) begin : b_resp
    integer i;

    b_track = b_id_reg[TRACK_W-1:0];
    b_found = !b_is_sys;
    if (b_is_sys) begin
      for (i = 0; i < TRACK; i = i + 1) begin
        if (tt_valid_reg[i] && tt_sys_reg[i] && (tt_pool_reg[i] == {2'b00, b_tenant})
            && (tt_seq_reg[i] == sys_done_reg[b_tenant])) begin
          b_track = i[TRACK_W-1:0];
          b_found = 1'b1;
        end
      end
    end
  end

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

  // The found entry and its pool are registered before they free anything, to keep the lookup
  // off the space counts. The system sequence still counts in the lookup cycle, so the next
  // response of the tenant finds its own entry while this one is still valid.
  reg               free_valid_reg;
  reg [TRACK_W-1:0] free_track_reg;
  reg [ POOL_W-1:0] free_pool_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      free_valid_reg <= 1'b0;
    end else begin
      free_valid_reg <= b_valid_reg && b_found;
    end
  end

  always @(posedge clk) begin
    free_track_reg <= b_track;
    free_pool_reg  <= tt_pool_reg[b_track];
  end

  assign m_resp_free  = free_valid_reg;
  assign m_resp_track = free_track_reg;
  assign m_resp_pool  = free_pool_reg;

  // error report
  reg                       error_valid_reg;
  reg [`WBL_AXI_ADDR_W-1:0] error_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      error_valid_reg <= 1'b0;
      error_addr_reg  <= {`WBL_AXI_ADDR_W{1'b0}};
    end else begin
      error_valid_reg <= b_valid_reg && b_found && b_error_reg;
      if (b_valid_reg && b_found && b_error_reg) begin
        error_addr_reg <= {tt_line_reg[b_track], tt_high_reg[b_track], 6'b0};
      end
    end
  end

  assign m_error_valid = error_valid_reg;
  assign m_error_addr  = error_addr_reg;

  // entry state
  always @(*) begin
    tt_valid_next = tt_valid_reg;
    tt_succ_next  = tt_succ_reg;
    if (m_resp_free) begin
      tt_valid_next[m_resp_track] = 1'b0;
    end
    if (s_push_valid) begin
      tt_valid_next[m_free_track] = 1'b1;
      tt_succ_next[m_free_track]  = 1'b0;
      if (m_tail_valid) begin
        tt_succ_next[m_tail_index] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tt_valid_reg <= {TRACK{1'b0}};
      tt_succ_reg  <= {TRACK{1'b0}};
    end else begin
      tt_valid_reg <= tt_valid_next;
      tt_succ_reg  <= tt_succ_next;
    end
  end

  always @(posedge clk) begin
    if (s_push_valid) begin
      tt_line_reg[m_free_track] <= s_push_line;
      tt_pool_reg[m_free_track] <= s_push_pool;
      tt_sys_reg[m_free_track]  <= s_push_sys;
      tt_high_reg[m_free_track] <= s_push_high;
      tt_seq_reg[m_free_track]  <= sys_accepted_reg[s_push_tenant];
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
  always @(posedge clk) begin : b_seq
    integer i;

    if (!rst_n) begin
      for (i = 0; i < TENANTS; i = i + 1) begin
        sys_accepted_reg[i] <= {SEQ_W{1'b0}};
        sys_done_reg[i]     <= {SEQ_W{1'b0}};
      end
    end else begin
      if (s_push_valid && s_push_sys) begin
        sys_accepted_reg[s_push_tenant] <= sys_accepted_reg[s_push_tenant] + 1'b1;
      end
      if (b_valid_reg && b_found && b_is_sys) begin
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

  // line lookups
  reg check_match;
  reg gate_match;
  reg check_busy_reg;

  always @(*) begin : b_lookup
    integer i;

    check_match = (s_push_pipe && (s_pipe_line == s_check_local)) ||
        (s_push_valid && !s_push_pipe && (s_tag_line == s_check_local));
    gate_match = (s_push_pipe && (s_pipe_line == s_gate_local)) ||
        (s_push_valid && !s_push_pipe && (s_tag_line == s_gate_local));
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
