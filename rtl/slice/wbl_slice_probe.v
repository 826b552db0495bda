`include "wbl_defs.vh"
`include "wbl_l2_fields.vh"

module wbl_slice_probe (
    input wire clk,
    input wire rst_n,
    input wire ready,

    // probes from the router
    input  wire                         s_probe_valid,
    output wire                         s_probe_ready,
    input  wire [  `WBL_PROBE_ID_W-1:0] s_probe_id,
    input  wire [`WBL_LOCAL_LINE_W-1:0] s_probe_local,
    output wire                         m_probe_done_valid,
    input  wire                         m_probe_done_ready,
    output wire [  `WBL_PROBE_ID_W-1:0] m_probe_done_id,
    output wire [    `WBL_STATUS_W-1:0] m_probe_done_status,

    // pipeline slot
    output wire                         m_slot_valid,
    output wire [`WBL_LOCAL_LINE_W-1:0] m_slot_local,
    output wire [       `L2P_W-1:0]     m_slot_index,
    input  wire                         s_slot_take,

    // requests ahead of a probe
    input wire                     s_arrive_valid,
    input wire [`WBL_TENANT_W-1:0] s_arrive_tenant,
    input wire                     s_commit_valid,
    input wire [`WBL_TENANT_W-1:0] s_commit_tenant,
    input wire [              1:0] s_commit_flits,

    // commit
    input  wire [`L2K_W-1:0]            s4_kind,
    input  wire [`WBL_TENANT_W-1:0]     s4_tenant,
    input  wire [`L2P_W-1:0]            s4_index,
    input  wire [`WBL_LOCAL_LINE_W-1:0] s4_local,
    input  wire                         s_acted,
    input  wire                         s_line_wait,
    output wire                         m_block,
    output wire                         m_release,

    // mshr frees
    input wire                         s_free_valid,
    input wire [`WBL_LOCAL_LINE_W-1:0] s_free_local,

    // write tracking check
    output wire [`WBL_LOCAL_LINE_W-1:0] m_check_local,
    input  wire                         s_check_busy,

    // write errors
    input wire                         s_error_valid,
    input wire [`WBL_LOCAL_LINE_W-1:0] s_error_local
);

  localparam N = `L2P_N;
  localparam IW = `L2P_W;
  localparam LLW = `WBL_LOCAL_LINE_W;
  localparam TN = `WBL_NUM_TENANT;
  localparam CW = 4;
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_ISSUE = 3'd1;
  localparam [2:0] ST_FLIGHT = 3'd2;
  localparam [2:0] ST_WAIT = 3'd3;
  localparam [2:0] ST_DRAIN = 3'd4;
  localparam [2:0] ST_DONE = 3'd5;
  localparam [2:0] ST_SENT = 3'd6;

  // A write of the line committed just before the probe reaches the write tracking table up to
  // six cycles after its commit (a write-around of an atomic), so the check starts later.
  localparam [5:0] DRAIN_DELAY = 6'd10;
  localparam [5:0] RETRY_DELAY = 6'd3;
  localparam [5:0] LINE_DELAY = 6'd63;

  reg [          2:0] state_reg     [0:N-1];
  reg [          5:0] count_reg     [0:N-1];
  reg [      LLW-1:0] line_reg      [0:N-1];
  reg [`WBL_PROBE_ID_W-1:0] id_reg  [0:N-1];
  reg [        N-1:0] error_reg;
  reg [   TN*CW-1:0] ahead_reg     [0:N-1];
  reg [      CW-1:0] backlog_reg   [0:TN-1];

  reg                 out_valid_reg;
  reg                 offer_valid_reg;
  reg [       IW-1:0] offer_index_reg;
  reg [      LLW-1:0] offer_local_reg;
  reg [       IW-1:0] out_index_reg;
  reg [       IW-1:0] check_ptr_reg;
  reg [       IW-1:0] check_index_reg;
  reg                 check_armed_reg;

  // free entry, slot offer and answer choice
  reg                 any_idle;
  reg [       IW-1:0] idle_index;
  reg                 any_issue;
  reg [       IW-1:0] issue_index;
  wire                offer_load;
  reg                 any_done;
  reg [       IW-1:0] done_index;
  reg                 block;
  reg [        N-1:0] clear;
  integer i;

  function [CW-1:0] less;
    input [CW-1:0] count;
    input [1:0] flits;
    begin
      less = (count > {{(CW - 2) {1'b0}}, flits}) ? count - {{(CW - 2) {1'b0}}, flits} : {CW{1'b0}};
    end
  endfunction

  // flits each tenant has in the ingress
  // Requests of a tenant commit in arrival order, so the request at commit is the oldest of its
  // tenant, and one with flits ahead of a probe reached the slice before that probe.
  genvar t;
  generate
    for (t = 0; t < TN; t = t + 1) begin : g_backlog
      wire arrive = s_arrive_valid && (s_arrive_tenant == t);
      wire commit = s_commit_valid && (s_commit_tenant == t);

      always @(posedge clk) begin
        if (!rst_n) begin
          backlog_reg[t] <= {CW{1'b0}};
        end else begin
          backlog_reg[t] <= less(backlog_reg[t], commit ? s_commit_flits : 2'd0) +
              {{(CW - 1) {1'b0}}, arrive};
        end
      end
    end
  endgenerate

  always @(*) begin
    any_idle = 1'b0;
    idle_index = {IW{1'b0}};
    any_issue = 1'b0;
    issue_index = {IW{1'b0}};
    any_done = 1'b0;
    done_index = {IW{1'b0}};
    block = 1'b0;
    for (i = N - 1; i >= 0; i = i - 1) begin
      clear[i] = (ahead_reg[i] == {(TN * CW) {1'b0}});
      if (state_reg[i] == ST_IDLE) begin
        any_idle   = 1'b1;
        idle_index = i[IW-1:0];
      end
      if ((state_reg[i] == ST_ISSUE) && clear[i] &&
          !(offer_valid_reg && (offer_index_reg == i[IW-1:0]))) begin
        any_issue   = 1'b1;
        issue_index = i[IW-1:0];
      end
      if (state_reg[i] == ST_DONE) begin
        any_done   = 1'b1;
        done_index = i[IW-1:0];
      end
      if ((state_reg[i] != ST_IDLE) && (state_reg[i] != ST_DONE) && (state_reg[i] != ST_SENT) &&
          (line_reg[i] == s4_local) && (ahead_reg[i][s4_tenant*CW+:CW] == {CW{1'b0}})) begin
        block = 1'b1;
      end
    end
  end

  wire accept = s_probe_valid && s_probe_ready;
  wire at_commit = (s4_kind == `L2K_PROBE);
  wire out_take = out_valid_reg && m_probe_done_ready;
  wire out_load = any_done && (!out_valid_reg || out_take);
  wire check_clear = check_armed_reg && !s_check_busy;

  assign s_probe_ready = ready && any_idle;
  assign m_slot_valid = offer_valid_reg;
  assign m_slot_local = offer_local_reg;
  assign m_slot_index = offer_index_reg;
  assign m_block = block;
  assign m_release = check_clear;
  assign m_check_local = line_reg[check_ptr_reg];

  assign m_probe_done_valid = out_valid_reg;
  assign m_probe_done_id = id_reg[out_index_reg];
  assign m_probe_done_status = error_reg[out_index_reg] ? `WBL_ST_BUS_ERROR : `WBL_ST_OKAY;

  // entry states
  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_entry
      localparam [IW-1:0] INDEX = g;
      wire mine_commit = at_commit && (s4_index == INDEX);
      wire line_freed = s_free_valid && (s_free_local == line_reg[g]);
      wire line_error = s_error_valid && (s_error_local == line_reg[g]);

      always @(posedge clk) begin
        if (!rst_n) begin
          state_reg[g] <= ST_IDLE;
          count_reg[g] <= 6'd0;
          error_reg[g] <= 1'b0;
        end else begin
          case (state_reg[g])
            ST_IDLE: begin
              if (accept && (idle_index == INDEX)) begin
                state_reg[g] <= ST_ISSUE;
                error_reg[g] <= 1'b0;
              end
            end
            ST_ISSUE: begin
              if (s_slot_take && (offer_index_reg == INDEX)) begin
                state_reg[g] <= ST_FLIGHT;
              end
            end
            ST_FLIGHT: begin
              if (mine_commit) begin
                if (s_acted) begin
                  state_reg[g] <= ST_DRAIN;
                  count_reg[g] <= DRAIN_DELAY;
                end else begin
                  state_reg[g] <= ST_WAIT;
                  count_reg[g] <= s_line_wait ? LINE_DELAY : RETRY_DELAY;
                end
              end
            end
            ST_WAIT: begin
              if ((count_reg[g] == 6'd0) || line_freed) begin
                state_reg[g] <= ST_ISSUE;
              end else begin
                count_reg[g] <= count_reg[g] - 6'd1;
              end
            end
            ST_DRAIN: begin
              if (count_reg[g] != 6'd0) begin
                count_reg[g] <= count_reg[g] - 6'd1;
              end else if (check_clear && (check_index_reg == INDEX)) begin
                state_reg[g] <= ST_DONE;
              end
            end
            ST_DONE: begin
              if (out_load && (done_index == INDEX)) begin
                state_reg[g] <= ST_SENT;
              end
            end
            ST_SENT: begin
              if (out_take && (out_index_reg == INDEX)) begin
                state_reg[g] <= ST_IDLE;
              end
            end
            default: state_reg[g] <= ST_IDLE;
          endcase
          if (line_error && (state_reg[g] != ST_IDLE) && (state_reg[g] != ST_DONE) &&
              (state_reg[g] != ST_SENT)) begin
            error_reg[g] <= 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (accept && (idle_index == INDEX) && (state_reg[g] == ST_IDLE)) begin
          line_reg[g] <= s_probe_local;
          id_reg[g]   <= s_probe_id;
        end
      end

      // flits of every tenant that arrived before the probe and have not committed
      always @(posedge clk) begin : b_ahead
        integer k;
        for (k = 0; k < TN; k = k + 1) begin
          if (!rst_n) begin
            ahead_reg[g][k*CW+:CW] <= {CW{1'b0}};
          end else begin
            ahead_reg[g][k*CW+:CW] <= less(
                (accept && (idle_index == INDEX)) ? backlog_reg[k] : ahead_reg[g][k*CW+:CW],
                (s_commit_valid && (s_commit_tenant == k[`WBL_TENANT_W-1:0])) ? s_commit_flits : 2'd0
            );
          end
        end
      end
    end
  endgenerate

  // the write tracking check port visits the entries in turn, and its answer comes a cycle later
  always @(posedge clk) begin
    if (!rst_n) begin
      check_ptr_reg   <= {IW{1'b0}};
      check_index_reg <= {IW{1'b0}};
      check_armed_reg <= 1'b0;
    end else begin
      check_ptr_reg   <= check_ptr_reg + {{(IW - 1) {1'b0}}, 1'b1};
      check_index_reg <= check_ptr_reg;
      check_armed_reg <= (state_reg[check_ptr_reg] == ST_DRAIN) && (count_reg[check_ptr_reg] == 6'd0);
    end
  end

  // The slot offer is a register, so the pipeline chooses its slot source from flops. The next
  // offer is loaded in the cycle the last one is taken, leaving out the entry taken.
  assign offer_load = !offer_valid_reg || s_slot_take;

  always @(posedge clk) begin
    if (!rst_n) begin
      offer_valid_reg <= 1'b0;
      offer_index_reg <= {IW{1'b0}};
    end else if (offer_load) begin
      offer_valid_reg <= any_issue;
      offer_index_reg <= issue_index;
    end
  end

  always @(posedge clk) begin
    if (offer_load) begin
      offer_local_reg <= line_reg[issue_index];
    end
  end

  // answer register
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_index_reg <= {IW{1'b0}};
    end else if (out_load) begin
      out_valid_reg <= 1'b1;
      out_index_reg <= done_index;
    end else if (out_take) begin
      out_valid_reg <= 1'b0;
    end
  end

endmodule
