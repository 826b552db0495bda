module wbl_l1_queue_chk #(
    parameter DEPTH  = 8,
    parameter HEAD_W = 68,
    parameter ROW_W  = 1152
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       push,
    input wire                       pop,
    input wire [         HEAD_W-1:0] s_head,
    input wire [          ROW_W-1:0] s_row,
    input wire                       m_valid,
    input wire                       m_ready,
    input wire [         HEAD_W-1:0] m_head,
    input wire                       rd_en,
    input wire [          ROW_W-1:0] rd_row,
    input wire [$clog2(DEPTH+1)-1:0] count,
    input wire [  $clog2(DEPTH)-1:0] rd_ptr,
    input wire [  $clog2(DEPTH)-1:0] wr_ptr
);

  // descriptors in push order
  logic [HEAD_W-1:0] model_head [$];
  logic [ ROW_W-1:0] model_row  [$];
  logic              front_valid;
  logic [HEAD_W-1:0] front_head;
  logic [ ROW_W-1:0] front_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_head.delete();
      model_row.delete();
    end else begin
      if (pop && (model_head.size() != 0)) begin
        void'(model_head.pop_front());
        void'(model_row.pop_front());
      end
      if (push) begin
        model_head.push_back(s_head);
        model_row.push_back(s_row);
      end
    end
    front_valid <= rst_n && (model_head.size() != 0);
    front_head  <= (rst_n && (model_head.size() != 0)) ? model_head[0] : {HEAD_W{1'b0}};
    front_row   <= (rst_n && (model_row.size() != 0)) ? model_row[0] : {ROW_W{1'b0}};
  end

  // handshake
  a_count_max :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH)
  else $error("descriptor queue count %0d above %0d", count, DEPTH);

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) m_ready |-> m_valid)
  else $error("descriptor queue popped while empty");

  a_read_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> m_valid)
  else $error("descriptor payload read while empty");

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> count == $past(count) + $past(push) - $past(pop))
  else $error("descriptor queue count step wrong");

  // the register file returns the old row when both ports name it in one cycle
  a_ports_apart :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en && push |-> rd_ptr != wr_ptr)
  else $error("descriptor payload read and written in one row");

  // order and contents
  a_valid_order :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid == front_valid)
  else $error("descriptor queue valid %0d, expected %0d", m_valid, front_valid);

  a_head_order :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> m_head == front_head)
  else $error("descriptor queue head out of order");

  a_row_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_en |=> rd_row == $past(front_row))
  else $error("descriptor payload is not the head's row");

  a_row_held :
  assert property (@(posedge clk) disable iff (!rst_n) !rd_en |=> $stable(rd_row))
  else $error("descriptor payload changed without a read");

endmodule

bind wbl_l1_queue wbl_l1_queue_chk #(
    .DEPTH (DEPTH),
    .HEAD_W(HEAD_W),
    .ROW_W (ROW_W)
) u_wbl_l1_queue_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .push   (push),
    .pop    (m_valid && m_ready),
    .s_head (s_head),
    .s_row  (s_row),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_head (m_head),
    .rd_en  (rd_en),
    .rd_row (rd_row),
    .count  (count),
    .rd_ptr (rd_ptr),
    .wr_ptr (wr_ptr)
);
