module wbl_rr_pick #(
    parameter N = 8
) (
    input  wire [N-1:0] req,
    input  wire [N-1:0] mask,
    output wire [N-1:0] grant
);

  wire [N-1:0] masked;
  wire [N-1:0] source;

  // lowest request at or above the pointer, else the lowest request
  assign masked = req & mask;
  assign source = (|masked) ? masked : req;

  // a prefix or per bit keeps the pick off a carry chain
  genvar n;
  generate
    for (n = 0; n < N; n = n + 1) begin : g_bit
      if (n == 0) begin : g_first
        assign grant[n] = source[n];
      end else begin : g_rest
        assign grant[n] = source[n] && !(|source[n-1:0]);
      end
    end
  endgenerate

endmodule
