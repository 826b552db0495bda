`include "wbl_defs.vh"
`include "wbl_l2_fields.vh"

module wbl_slice_maint (
    input wire clk,
    input wire rst_n,

    // command from the tenant manager
    input  wire                        s_cmd_start,
    input  wire                        s_cmd_op,
    input  wire [`WBL_MAINT_SEL_W-1:0] s_cmd_select,
    input  wire [   `WBL_TENANT_W-1:0] s_cmd_tenant,
    input  wire [     `WBL_LINE_W-1:0] s_cmd_base,
    input  wire [     `WBL_LINE_W-1:0] s_cmd_limit,
    output wire                        m_done,

    // command as seen by the pipeline
    output wire                        op,
    output wire [`WBL_MAINT_SEL_W-1:0] select,
    output wire [   `WBL_TENANT_W-1:0] tenant,
    output wire [     `WBL_LINE_W-1:0] base,
    output wire [     `WBL_LINE_W-1:0] limit,

    // walk slots through the ingress arbiter
    output wire       m_walk_req,
    input  wire       s_walk_grant,
    output wire [7:0] m_walk_set,
    output wire       m_walk_active,
    output wire       m_hold,

    // result of each slot at commit
    input wire              s_result_valid,
    input wire [`L2R_W-1:0] s_result,

    // dirty tag lines of a flush
    output wire        m_tag_clean_start,
    output wire        m_tag_clean_range,
    output wire [24:0] m_tag_clean_first,
    output wire [24:0] m_tag_clean_last,
    input  wire        s_tag_clean_done,

    // writes outstanding when the walk ends
    output wire m_mark_writes,
    input  wire s_marked_busy
);

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_WALK = 3'd1;
  localparam [2:0] ST_SETTLE = 3'd2;
  localparam [2:0] ST_MARK = 3'd3;
  localparam [2:0] ST_WAIT = 3'd4;
  localparam [2:0] ST_TAGS = 3'd5;
  localparam [1:0] SETTLE_CYCLES = 2'd3;
  localparam [7:0] LAST_SET = 8'd255;
  localparam [2:0] STALE_LIMIT = 3'd4;

  reg [                 2:0] state_reg;
  reg [                 7:0] set_reg;
  reg                        outstanding_reg;
  reg [                 1:0] count_reg;
  reg                        done_reg;
  reg                        clean_start_reg;
  reg                        op_reg;
  reg [`WBL_MAINT_SEL_W-1:0] select_reg;
  reg [   `WBL_TENANT_W-1:0] tenant_reg;
  reg [     `WBL_LINE_W-1:0] base_reg;
  reg [     `WBL_LINE_W-1:0] limit_reg;
  reg [                 2:0] stale_count_reg;
  reg                        hold_reg;

  always @(posedge clk) begin
    if (s_cmd_start && (state_reg == ST_IDLE)) begin
      op_reg     <= s_cmd_op;
      select_reg <= s_cmd_select;
      tenant_reg <= s_cmd_tenant;
      base_reg   <= s_cmd_base;
      limit_reg  <= s_cmd_limit;
    end
  end

  // walk, one set at a time; a set is read again after every way it changes
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= ST_IDLE;
      set_reg         <= 8'd0;
      outstanding_reg <= 1'b0;
      count_reg       <= 2'd0;
      done_reg        <= 1'b0;
      clean_start_reg <= 1'b0;
    end else begin
      done_reg        <= 1'b0;
      clean_start_reg <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (s_cmd_start) begin
            state_reg       <= ST_WALK;
            set_reg         <= 8'd0;
            outstanding_reg <= 1'b0;
          end
        end
        ST_WALK: begin
          if (s_walk_grant) begin
            outstanding_reg <= 1'b1;
          end
          if (s_result_valid) begin
            outstanding_reg <= 1'b0;
            if (s_result == `L2R_CLEAN) begin
              if (set_reg == LAST_SET) begin
                count_reg <= 2'd0;
                if (op_reg == `WBL_MAINT_OP_FLUSH) begin
                  state_reg       <= ST_TAGS;
                  clean_start_reg <= 1'b1;
                end else begin
                  state_reg <= ST_SETTLE;
                end
              end else begin
                set_reg <= set_reg + 8'd1;
              end
            end
          end
        end
        // a flush writes back the dirty tag lines once every data line is done
        ST_TAGS: begin
          if (s_tag_clean_done) begin
            state_reg <= ST_SETTLE;
          end
        end
        // the last write-back reaches the write-back buffer two cycles after its commit
        ST_SETTLE: begin
          count_reg <= count_reg + 2'd1;
          if (count_reg == SETTLE_CYCLES) begin
            state_reg <= ST_MARK;
          end
        end
        ST_MARK: begin
          state_reg <= ST_WAIT;
        end
        default: begin
          if (!s_marked_busy) begin
            state_reg <= ST_IDLE;
            done_reg  <= 1'b1;
          end
        end
      endcase
    end
  end

  // A set that stays stale for four slots in a row holds the picks to it until a slot reads it
  // without a newer tag write, so a stream of tag writes cannot keep the walk there.
  wire result_stale = s_result_valid && (s_result == `L2R_STALE);

  always @(posedge clk) begin
    if (!rst_n || (state_reg != ST_WALK)) begin
      stale_count_reg <= 3'd0;
      hold_reg        <= 1'b0;
    end else if (result_stale) begin
      if (stale_count_reg != STALE_LIMIT) begin
        stale_count_reg <= stale_count_reg + 3'd1;
      end
      if (stale_count_reg == STALE_LIMIT - 3'd1) begin
        hold_reg <= 1'b1;
      end
    end else if (s_result_valid) begin
      stale_count_reg <= 3'd0;
      hold_reg        <= 1'b0;
    end
  end

  assign m_hold            = hold_reg;
  assign m_walk_req        = (state_reg == ST_WALK) && !outstanding_reg;
  assign m_walk_set        = set_reg;
  assign m_walk_active     = (state_reg == ST_WALK);
  assign m_mark_writes     = (state_reg == ST_MARK);
  assign m_done            = done_reg;
  assign op                = op_reg;
  assign select            = select_reg;
  assign tenant            = tenant_reg;
  assign base              = base_reg;
  assign limit             = limit_reg;

  // a tag line holds the tags of line addresses that agree above bit 7
  assign m_tag_clean_start = clean_start_reg;
  assign m_tag_clean_range = (select_reg == `WBL_MAINT_SEL_RANGE);
  assign m_tag_clean_first = base_reg[`WBL_LINE_W-1:8];
  assign m_tag_clean_last  = limit_reg[`WBL_LINE_W-1:8];

endmodule
