module wbl_first_set #(
    parameter N = 8,
    parameter W = $clog2(N)
) (
    input  wire [N-1:0] bits,
    output wire         any,
    output wire [W-1:0] index
);

  // lowest set bit, found by a tree of pairwise merges rather than a chain
  localparam LEVELS = (N > 1) ? $clog2(N) : 1;
  localparam P = 1 << LEVELS;

  genvar l;
  genvar k;
  generate
    for (l = 0; l <= LEVELS; l = l + 1) begin : g_level
      localparam COUNT = P >> l;
      wire [  COUNT-1:0] node_any;
      wire [COUNT*W-1:0] node_index;

      if (l == 0) begin : g_leaves
        for (k = 0; k < P; k = k + 1) begin : g_leaf
          if (k < N) begin : g_bit
            assign node_any[k] = bits[k];
          end else begin : g_pad
            assign node_any[k] = 1'b0;
          end
        end
        assign node_index = {(COUNT * W) {1'b0}};
      end else begin : g_merge
        for (k = 0; k < COUNT; k = k + 1) begin : g_node
          wire low_any = g_level[l-1].node_any[2*k];
          wire high_any = g_level[l-1].node_any[2*k+1];
          wire [W-1:0] low_index = g_level[l-1].node_index[2*k*W+:W];
          wire [W-1:0] high_index = g_level[l-1].node_index[(2*k+1)*W+:W];

          assign node_any[k] = low_any || high_any;
          if (l <= W) begin : g_bit
            assign node_index[k*W+:W] = (low_any || !high_any) ? low_index
                : (high_index | ({{(W - 1) {1'b0}}, 1'b1} << (l - 1)));
          end else begin : g_nobit
            assign node_index[k*W+:W] = (low_any || !high_any) ? low_index : high_index;
          end
        end
      end
    end
  endgenerate

  assign any   = g_level[LEVELS].node_any[0];
  assign index = g_level[LEVELS].node_index[W-1:0];

endmodule
