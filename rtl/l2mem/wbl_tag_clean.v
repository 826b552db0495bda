`include "wbl_defs.vh"

module wbl_tag_clean (
    input wire clk,
    input wire rst_n,

    // command: every dirty line, or the lines numbered first to last
    input  wire        s_start,
    input  wire        s_range,
    input  wire [24:0] s_first,
    input  wire [24:0] s_last,
    output wire        m_done,

    // line under the scan pointer
    output wire [ 6:0] m_index,
    input  wire        s_dirty,
    input  wire [24:0] s_number,

    // clean op into the op queue
    output wire       m_want,
    input  wire       s_take,
    input  wire [3:0] s_count,
    input  wire       s_pop
);

  localparam INDEX_W = 7;
  localparam TLN_W = 25;
  localparam CNT_W = 4;
  localparam [INDEX_W-1:0] LAST_INDEX = 7'd127;
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_SCAN = 2'd1;
  localparam [1:0] ST_COUNT = 2'd2;
  localparam [1:0] ST_DRAIN = 2'd3;

  reg  [        1:0] state_reg;
  reg  [INDEX_W-1:0] index_reg;
  reg                range_reg;
  reg  [  TLN_W-1:0] first_reg;
  reg  [  TLN_W-1:0] last_reg;
  reg  [  CNT_W-1:0] drain_reg;
  reg                done_reg;
  wire               selected;
  wire               advance;

  assign selected = s_dirty && (!range_reg || ((s_number >= first_reg) && (s_number <= last_reg)));
  assign advance  = (state_reg == ST_SCAN) && (!selected || s_take);

  always @(posedge clk) begin
    if (s_start && (state_reg == ST_IDLE)) begin
      range_reg <= s_range;
      first_reg <= s_first;
      last_reg  <= s_last;
    end
  end

  // the queue is in order, so the command is done once every op queued up to the end of the scan
  // has left it
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      index_reg <= {INDEX_W{1'b0}};
      drain_reg <= {CNT_W{1'b0}};
      done_reg  <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (s_start) begin
            state_reg <= ST_SCAN;
            index_reg <= {INDEX_W{1'b0}};
          end
        end
        ST_SCAN: begin
          if (advance) begin
            index_reg <= index_reg + 1'b1;
            if (index_reg == LAST_INDEX) begin
              state_reg <= ST_COUNT;
            end
          end
        end
        ST_COUNT: begin
          drain_reg <= s_count - {3'b000, s_pop};
          state_reg <= ST_DRAIN;
        end
        default: begin
          if (drain_reg == {CNT_W{1'b0}}) begin
            state_reg <= ST_IDLE;
            done_reg  <= 1'b1;
          end else if (s_pop) begin
            drain_reg <= drain_reg - 1'b1;
          end
        end
      endcase
    end
  end

  assign m_index = index_reg;
  assign m_want  = (state_reg == ST_SCAN) && selected;
  assign m_done  = done_reg;

endmodule
