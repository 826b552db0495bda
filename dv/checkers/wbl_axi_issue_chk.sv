module wbl_axi_issue_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        trd_push,
    input wire        unused_trd_ready,
    input wire        m_axi_arvalid,
    input wire        m_axi_arready,
    input wire [ 7:0] m_axi_arid,
    input wire [36:0] m_axi_araddr,
    input wire [ 7:0] m_axi_arlen,
    input wire        recirc,
    input wire        d_tag
);

  // the tag read queue keeps room for its own recirculated reads
  a_trd_room :
  assert property (@(posedge clk) disable iff (!rst_n) trd_push |-> unused_trd_ready)
  else $error("tag read queue overflow");

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen}
  ))
  else $error("ar dropped or changed while stalled");

  c_recirc :
  cover property (@(posedge clk) disable iff (!rst_n) recirc);
  c_ar_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready);

  cp_read_held_by_write :
  cover property (@(posedge clk) disable iff (!rst_n) recirc && !d_tag);
  cp_tag_read_held_by_write :
  cover property (@(posedge clk) disable iff (!rst_n) recirc && d_tag);

endmodule

bind wbl_axi_issue wbl_axi_issue_chk u_wbl_axi_issue_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .trd_push        (trd_push),
    .unused_trd_ready(unused_trd_ready),
    .m_axi_arvalid   (m_axi_arvalid),
    .m_axi_arready   (m_axi_arready),
    .m_axi_arid      (m_axi_arid),
    .m_axi_araddr    (m_axi_araddr),
    .m_axi_arlen     (m_axi_arlen),
    .recirc          (recirc),
    .d_tag           (d_tag)
);
