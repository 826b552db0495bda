`include "wbl_defs.vh"

module wbl_tag_joins (
    input wire clk,
    input wire rst_n,

    // allocation that found its line pending
    input wire                  s_join_valid,
    input wire [           6:0] s_join_index,
    input wire [`WBL_RID_W-1:0] s_join_id,

    // fill of a pending line
    input wire       s_fill_done,
    input wire [6:0] s_fill_index,
    input wire       s_fill_error,

    // completion of a ready join
    input  wire                  s_drain_blocked,
    output wire                  m_drain_valid,
    output wire [`WBL_RID_W-1:0] m_drain_id,
    output wire                  m_drain_error,
    output wire                  m_full
);

  localparam JOINS = 4;
  localparam INDEX_W = 7;
  localparam ID_W = `WBL_RID_W;

  reg  [  JOINS-1:0] join_valid_reg;
  reg  [  JOINS-1:0] join_ready_reg;
  reg  [  JOINS-1:0] join_error_reg;
  reg  [INDEX_W-1:0] join_index_reg [0:JOINS-1];
  reg  [   ID_W-1:0] join_id_reg    [0:JOINS-1];
  reg  [        1:0] join_free;
  reg  [        1:0] join_pick;
  reg                join_any_ready;
  wire               join_drain;

  // free entry and oldest ready entry
  always @(*) begin : b_pick
    integer i;

    join_free      = 2'd0;
    join_pick      = 2'd0;
    join_any_ready = 1'b0;
    for (i = JOINS - 1; i >= 0; i = i - 1) begin
      if (!join_valid_reg[i]) begin
        join_free = i[1:0];
      end
      if (join_valid_reg[i] && join_ready_reg[i]) begin
        join_pick      = i[1:0];
        join_any_ready = 1'b1;
      end
    end
  end

  assign join_drain = join_any_ready && !s_drain_blocked;

  always @(posedge clk) begin : b_update
    integer i;

    if (!rst_n) begin
      join_valid_reg <= {JOINS{1'b0}};
      join_ready_reg <= {JOINS{1'b0}};
      join_error_reg <= {JOINS{1'b0}};
    end else begin
      for (i = 0; i < JOINS; i = i + 1) begin
        if (s_fill_done && join_valid_reg[i] && (join_index_reg[i] == s_fill_index)) begin
          join_ready_reg[i] <= 1'b1;
          join_error_reg[i] <= s_fill_error;
        end
      end
      if (join_drain) begin
        join_valid_reg[join_pick] <= 1'b0;
      end
      if (s_join_valid) begin
        join_valid_reg[join_free] <= 1'b1;
        join_ready_reg[join_free] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (s_join_valid) begin
      join_index_reg[join_free] <= s_join_index;
      join_id_reg[join_free]    <= s_join_id;
    end
  end

  assign m_drain_valid = join_drain;
  assign m_drain_id    = join_id_reg[join_pick];
  assign m_drain_error = join_error_reg[join_pick];
  assign m_full        = &join_valid_reg;

endmodule
