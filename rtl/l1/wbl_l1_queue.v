module wbl_l1_queue #(
    parameter DEPTH  = 8,
    parameter HEAD_W = 68,
    parameter ROW_W  = 1152
) (
    input wire clk,
    input wire rst_n,

    // push from p3
    input  wire              s_valid,
    output wire              s_ready,
    input  wire [HEAD_W-1:0] s_head,
    input  wire [ ROW_W-1:0] s_row,

    // head descriptor
    output wire              m_valid,
    input  wire              m_ready,
    output wire [HEAD_W-1:0] m_head,

    // payload of the head, one cycle after rd_en
    input  wire             rd_en,
    output wire [ROW_W-1:0] rd_row,

    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam PTR_W = $clog2(DEPTH);
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam integer LAST_INT = DEPTH - 1;
  localparam integer FULL_INT = DEPTH;
  localparam [PTR_W-1:0] LAST = LAST_INT[PTR_W-1:0];
  localparam [COUNT_W-1:0] FULL = FULL_INT[COUNT_W-1:0];

  reg  [ HEAD_W-1:0] head_mem   [0:DEPTH-1];
  reg  [  PTR_W-1:0] wr_ptr_reg;
  reg  [  PTR_W-1:0] rd_ptr_reg;
  reg  [COUNT_W-1:0] count_reg;

  wire               push;
  wire               pop;

  assign s_ready = (count_reg != FULL);
  assign m_valid = (count_reg != {COUNT_W{1'b0}});
  assign m_head  = head_mem[rd_ptr_reg];
  assign count   = count_reg;

  assign push    = s_valid && s_ready;
  assign pop     = m_valid && m_ready;

  // pointers and count
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {COUNT_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= (wr_ptr_reg == LAST) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= (rd_ptr_reg == LAST) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
      end
      if (push && !pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (pop && !push) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  // short fields in flops
  always @(posedge clk) begin
    if (push) begin
      head_mem[wr_ptr_reg] <= s_head;
    end
  end

  // The payload is read only while the queue holds the head, and written only while it is not
  // full, so the two ports never address the same row in one cycle.
  wbl_rf_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (ROW_W),
      .GROUPS(1)
  ) u_rows (
      .clk    (clk),
      .rd_en  (rd_en && m_valid),
      .rd_addr(rd_ptr_reg),
      .rd_data(rd_row),
      .wr_en  (push),
      .wr_addr(wr_ptr_reg),
      .wr_data(s_row)
  );

endmodule
