module wbl_l2_data_chk (
    input wire        clk,
    input wire [63:0] en,
    input wire [63:0] we
);

  // a slot touches one way per sector column
  genvar s;
  generate
    for (s = 0; s < 4; s = s + 1) begin : g_sector
      a_one_way :
      assert property (@(posedge clk) $onehot0(en[s*16+:16]))
      else $error("data ram sector %0d enabled in two ways", s);
    end
  endgenerate

  a_write_enabled :
  assert property (@(posedge clk) (we & ~en) == 64'd0)
  else $error("data ram write without enable");

endmodule

bind wbl_l2_data wbl_l2_data_chk u_wbl_l2_data_chk (
    .clk(clk),
    .en (en),
    .we (we)
);
