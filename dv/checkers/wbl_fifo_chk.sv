module wbl_fifo_chk #(
    parameter DEPTH = 4,
    parameter WIDTH = 32
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       s_valid,
    input wire                       s_ready,
    input wire [          WIDTH-1:0] s_data,
    input wire                       m_valid,
    input wire                       m_ready,
    input wire [          WIDTH-1:0] m_data,
    input wire [$clog2(DEPTH+1)-1:0] count
);

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  // count bounds
  a_count_max :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH)
  else $error("fifo count %0d above depth %0d", count, DEPTH);

  a_full_no_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (count == DEPTH) |-> !s_ready)
  else $error("fifo ready while full");

  a_empty_no_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (count == 0) |-> !m_valid)
  else $error("fifo valid while empty");

  a_valid_when_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) (count != 0) |-> m_valid)
  else $error("fifo not valid while holding entries");

  // count follows push and pop
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count == $past(
      count
  ) + $past(
      push
  ) - $past(
      pop
  ))
  else $error("fifo count step wrong");

  // output side holds until popped
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ))
  else $error("fifo head changed before pop");

  a_reset_empty :
  assert property (@(posedge clk) !rst_n |=> count == 0)
  else $error("fifo not empty after reset");

endmodule

bind wbl_fifo wbl_fifo_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_wbl_fifo_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);
