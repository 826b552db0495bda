module wbl_l2_tags_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       ready,
    input wire       rd_en,
    input wire       wr_en,
    input wire [8:0] walk_reg
);

  a_idle_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n) !ready |-> !rd_en && !wr_en)
  else $error("tag ram used during the reset walk");

  // the walk takes 256 cycles and ready stays high after it
  a_ready_after_walk :
  assert property (@(posedge clk) disable iff (!rst_n) (walk_reg == 9'd255) |=> ready)
  else $error("ready not raised at the end of the walk");

  a_ready_holds :
  assert property (@(posedge clk) disable iff (!rst_n) ready |=> ready)
  else $error("ready dropped outside reset");

endmodule

bind wbl_l2_tags wbl_l2_tags_chk u_wbl_l2_tags_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .ready   (ready),
    .rd_en   (rd_en),
    .wr_en   (wr_en),
    .walk_reg(walk_reg)
);
