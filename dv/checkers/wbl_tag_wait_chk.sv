`include "wbl_defs.vh"
`include "wbl_l2_fields.vh"

module wbl_tag_wait_chk #(
    parameter N = `L2M_N
) (
    input wire         clk,
    input wire         rst_n,
    input wire [N-1:0] entry_valid,
    input wire [N-1:0] entry_tag_wait,
    input wire [127:0] line_pending,
    input wire [127:0] line_fresh,
    input wire [  3:0] op_count,
    input wire [  7:0] slot_busy
);

  // With no line pending or fresh, no op queued and every victim slot free, an allocation can be
  // refused only for lookups in flight or for room claims, which lapse after 127 cycles.
  localparam int LIMIT = 2048;

  wire quiet = !(|line_pending) && !(|line_fresh) && (op_count == 4'd0) && !(|slot_busy);

  int waited[N];

  always @(posedge clk) begin
    for (int i = 0; i < N; i++) begin
      if (!rst_n || !entry_valid[i] || !entry_tag_wait[i] || !quiet) waited[i] <= 0;
      else if (waited[i] < LIMIT) waited[i] <= waited[i] + 1;
    end
  end

  genvar g;
  generate
    for (g = 0; g < N; g++) begin : g_entry
      a_tag_wait_quiet :
      assert property (@(posedge clk) disable iff (!rst_n) waited[g] < LIMIT)
      else $error("mshr %0d waits for its tag-line allocation %0d cycles in a quiet tag cache", g,
                  LIMIT);
    end
  endgenerate

endmodule

bind wbl_slice wbl_tag_wait_chk u_wbl_tag_wait_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .entry_valid   (u_pipeline.u_lookup.u_mshr.valid_reg),
    .entry_tag_wait(u_pipeline.u_lookup.u_mshr.tag_wait_reg),
    .line_pending  (u_mem.u_tag_cache.pending_reg),
    .line_fresh    (u_mem.u_tag_cache.fresh_reg),
    .op_count      (u_mem.u_tag_cache.op_count),
    .slot_busy     (u_mem.u_tag_cache.slot_busy)
);
