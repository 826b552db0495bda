module wbl_fifo #(
    parameter DEPTH = 4,
    parameter WIDTH = 32
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       s_valid,
    output wire                       s_ready,
    input  wire [          WIDTH-1:0] s_data,
    output wire                       m_valid,
    input  wire                       m_ready,
    output wire [          WIDTH-1:0] m_data,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  reg  [WIDTH-1:0] mem    [0:DEPTH-1];
  wire [PTR_W-1:0] wr_ptr;
  wire [PTR_W-1:0] rd_ptr;
  wire             push;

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

  assign m_data = mem[rd_ptr];

  // storage
  always @(posedge clk) begin
    if (push) begin
      mem[wr_ptr] <= s_data;
    end
  end

endmodule
