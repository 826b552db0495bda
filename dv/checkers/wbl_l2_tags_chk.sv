module wbl_l2_tags_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        ready,
    input wire        rd_en,
    input wire        wr_en,
    input wire [ 8:0] walk_reg,
    input wire [31:0] bank_walking,
    input wire [31:0] bank_clearing
);

  wire walking = !walk_reg[8];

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

  // each bank's copy of the walk state follows the counter
  a_bank_walk_copy :
  assert property (@(posedge clk) disable iff (!rst_n) bank_walking == {32{walking}})
  else $error("a bank's walk flag differs from the walk counter");

  a_bank_clear_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_clearing == (walking ? {16{walk_reg[0] ? 2'b10 : 2'b01}} : 32'd0))
  else $error("a bank's walk write differs from the walk counter");

endmodule

bind wbl_l2_tags wbl_l2_tags_chk u_wbl_l2_tags_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .ready        (ready),
    .rd_en        (rd_en),
    .wr_en        (wr_en),
    .walk_reg     (walk_reg),
    .bank_walking (bank_walking),
    .bank_clearing(bank_clearing)
);
