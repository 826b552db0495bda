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

  reg  [HEAD_W-1:0] head_mem[0:DEPTH-1];
  wire [ PTR_W-1:0] wr_ptr;
  wire [ PTR_W-1:0] rd_ptr;
  wire              push;

  wbl_fifo_ctrl #(
      .DEPTH(DEPTH)
  ) u_ctrl (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .push   (push),
      .wr_ptr (wr_ptr),
      .rd_ptr (rd_ptr),
      .count  (count)
  );

  assign m_head = head_mem[rd_ptr];

  // short fields in flops
  always @(posedge clk) begin
    if (push) begin
      head_mem[wr_ptr] <= s_head;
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
      .rd_addr(rd_ptr),
      .rd_data(rd_row),
      .wr_en  (push),
      .wr_addr(wr_ptr),
      .wr_data(s_row)
  );

endmodule
