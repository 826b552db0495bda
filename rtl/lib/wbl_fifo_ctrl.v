module wbl_fifo_ctrl #(
    parameter DEPTH   = 4,
    parameter PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter COUNT_W = $clog2(DEPTH + 1)
) (
    input wire clk,
    input wire rst_n,

    input  wire s_valid,
    output wire s_ready,
    output wire m_valid,
    input  wire m_ready,

    output wire               push,
    output wire [  PTR_W-1:0] wr_ptr,
    output wire [  PTR_W-1:0] rd_ptr,
    output wire [COUNT_W-1:0] count
);

  localparam integer LAST_INT = DEPTH - 1;
  localparam integer FULL_INT = DEPTH;
  localparam [PTR_W-1:0] LAST = LAST_INT[PTR_W-1:0];
  localparam [COUNT_W-1:0] FULL = FULL_INT[COUNT_W-1:0];

  reg  [  PTR_W-1:0] wr_ptr_reg;
  reg  [  PTR_W-1:0] wr_ptr_next;
  reg  [  PTR_W-1:0] rd_ptr_reg;
  reg  [  PTR_W-1:0] rd_ptr_next;
  reg  [COUNT_W-1:0] count_reg;
  reg  [COUNT_W-1:0] count_next;

  wire               pop;

  assign s_ready = (count_reg != FULL);
  assign m_valid = (count_reg != {COUNT_W{1'b0}});
  assign push    = s_valid && s_ready;
  assign pop     = m_valid && m_ready;
  assign wr_ptr  = wr_ptr_reg;
  assign rd_ptr  = rd_ptr_reg;
  assign count   = count_reg;

  // pointers and count
  always @(*) begin
    wr_ptr_next = wr_ptr_reg;
    rd_ptr_next = rd_ptr_reg;
    count_next  = count_reg;
    if (push) begin
      wr_ptr_next = (wr_ptr_reg == LAST) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
    end
    if (pop) begin
      rd_ptr_next = (rd_ptr_reg == LAST) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
    end
    if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {COUNT_W{1'b0}};
    end else begin
      wr_ptr_reg <= wr_ptr_next;
      rd_ptr_reg <= rd_ptr_next;
      count_reg  <= count_next;
    end
  end

endmodule
