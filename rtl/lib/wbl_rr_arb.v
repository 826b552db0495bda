module wbl_rr_arb #(
    parameter N = 4
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] req,
    input  wire         advance,
    output wire [N-1:0] grant
);

  reg  [N-1:0] mask_reg;
  reg  [N-1:0] mask_next;

  wire [N-1:0] masked_req;
  wire [N-1:0] masked_grant;
  wire [N-1:0] plain_grant;

  // lowest request at or above the pointer, else the lowest request
  assign masked_req   = req & mask_reg;
  assign masked_grant = masked_req & (~masked_req + 1'b1);
  assign plain_grant  = req & (~req + 1'b1);
  assign grant        = (|masked_req) ? masked_grant : plain_grant;

  // pointer moves to the requester after the grant
  always @(*) begin
    mask_next = mask_reg;
    if (advance && (|req)) begin
      mask_next = ~((grant << 1) - 1'b1);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg <= {N{1'b1}};
    end else begin
      mask_reg <= mask_next;
    end
  end

endmodule
