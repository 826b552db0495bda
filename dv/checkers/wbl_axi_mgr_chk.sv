module wbl_axi_mgr_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        r_fill,
    input wire [ 6:0] r_slot,
    input wire [99:0] slot_busy_reg,
    input wire        rd_take,
    input wire [ 6:0] free_slot,
    input wire        tag_fifo_push,
    input wire        unused_tag_ready,
    input wire        out0_valid_reg,
    input wire        direct,
    input wire        read_valid_reg,
    input wire [ 6:0] read_slot_reg,
    input wire [ 6:0] out0_slot_reg,
    input wire        out0_half_reg,
    input wire        m_fill_ready,
    input wire        offer_read,
    input wire        hold_back,
    input wire [ 1:0] s_rd_halves,
    input wire        m_axi_rvalid,
    input wire        m_axi_rready
);

  // every r beat lands in a line of the fill buffer that its read owns
  a_fill_owned :
  assert property (@(posedge clk) disable iff (!rst_n) r_fill |-> slot_busy_reg[r_slot])
  else $error("r beat without a fill-buffer line");

  a_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) rd_take |-> !slot_busy_reg[free_slot])
  else $error("read accepted without a free line");

  // queues with space taken in advance never overflow
  a_tag_room :
  assert property (@(posedge clk) disable iff (!rst_n) tag_fifo_push |-> unused_tag_ready)
  else $error("tag fill queue overflow");

  a_direct_alone :
  assert property (@(posedge clk) disable iff (!rst_n) direct |-> !read_valid_reg && !offer_read)
  else $error("direct beat meets a ram read");

  wire refuse = out0_valid_reg && !m_fill_ready;

  // a refusal holds back only the second beat of its own line
  a_refuse_promotes :
  assert property (@(posedge clk) disable iff (!rst_n)
      refuse && read_valid_reg && (read_slot_reg != out0_slot_reg) && !hold_back
      |=> out0_valid_reg && (out0_slot_reg == $past(
      read_slot_reg
  )))
  else $error("read behind a refused offer was dropped");

  // lines of two beats whose first beat the pipeline has not taken
  reg [99:0] first_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      first_open <= '0;
    end else begin
      if (out0_valid_reg && m_fill_ready && !out0_half_reg) begin
        first_open[out0_slot_reg] <= 1'b0;
      end
      if (rd_take) begin
        first_open[free_slot] <= (s_rd_halves == 2'b11);
      end
    end
  end

  // the second beat of a line is offered only after its first was taken
  a_second_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out0_valid_reg && out0_half_reg |-> !first_open[out0_slot_reg])
  else $error("second beat offered before its first was taken");

  c_refuse :
  cover property (@(posedge clk) disable iff (!rst_n) refuse);
  c_r_while_refused :
  cover property (@(posedge clk) disable iff (!rst_n) refuse && m_axi_rvalid && m_axi_rready);
  c_hold_back :
  cover property (@(posedge clk) disable iff (!rst_n) read_valid_reg && hold_back);
  c_refuse_promotes :
  cover property (@(posedge clk) disable iff (!rst_n)
      refuse && read_valid_reg && (read_slot_reg != out0_slot_reg));
  c_direct :
  cover property (@(posedge clk) disable iff (!rst_n) direct);
  cp_fill_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) &slot_busy_reg);

endmodule

bind wbl_axi_mgr wbl_axi_mgr_chk u_wbl_axi_mgr_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .r_fill          (r_fill),
    .r_slot          (r_slot),
    .slot_busy_reg   (slot_busy_reg),
    .rd_take         (rd_take),
    .free_slot       (free_slot),
    .tag_fifo_push   (tag_fifo_push),
    .unused_tag_ready(unused_tag_ready),
    .out0_valid_reg  (out0_valid_reg),
    .direct          (direct),
    .read_valid_reg  (read_valid_reg),
    .read_slot_reg   (read_slot_reg),
    .out0_slot_reg   (out0_slot_reg),
    .out0_half_reg   (out0_half_reg),
    .m_fill_ready    (m_fill_ready),
    .offer_read      (offer_read),
    .hold_back       (hold_back),
    .s_rd_halves     (s_rd_halves),
    .m_axi_rvalid    (m_axi_rvalid),
    .m_axi_rready    (m_axi_rready)
);
