`include "wbl_defs.vh"
`include "wbl_l2_fields.vh"

module wbl_l2_release_chk (
    input wire              clk,
    input wire              rst_n,
    input wire [`L2H_W-1:0] s4_header,
    input wire              commit,
    input wire              squash,
    input wire              slot_write,
    input wire [`L2A_W-1:0] slot_free,
    input wire              amo_through,
    input wire              slot_release,
    input wire [`L2T_W-1:0] query_head
);

  localparam int TN = `WBL_NUM_TENANT;
  localparam int N = `L2A_N;

  wire [2:0] tenant = s4_header[`L2H_TENANT_LSB+:3];
  wire release_marker = (s4_header[`L2H_KIND_LSB+:`L2K_W] == `L2K_PICK) &&
      (s4_header[`L2H_OP_LSB+:`WBL_OP_W] == `WBL_OP_MARKER) &&
      (s4_header[`L2H_SEM_LSB+:`WBL_SEM_W] == `WBL_SEM_RELEASE) &&
      (s4_header[`L2H_SCOPE_LSB+:`WBL_SCOPE_W] == `WBL_SCOPE_SYS);
  wire [`L2A_W-1:0] release_slot = query_head[`L2T_SLOT_LSB+:`L2A_W];

  // parked atomics with a result for memory, by operand slot
  logic [N-1:0] parked;
  logic [2:0] parked_tenant[N];
  // those parked when the tenant's waiting marker first reached commit
  logic [N-1:0] ahead[TN];
  logic [TN-1:0] waiting;

  function automatic logic [N-1:0] parked_of(input logic [2:0] t);
    logic [N-1:0] mask;
    for (int k = 0; k < N; k++) mask[k] = parked[k] && (parked_tenant[k] == t);
    return mask;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      parked <= '0;
      waiting <= '0;
      foreach (ahead[t]) ahead[t] <= '0;
    end else begin
      if (slot_release) begin
        parked[release_slot] <= 1'b0;
        foreach (ahead[t]) ahead[t][release_slot] <= 1'b0;
      end
      if (slot_write && amo_through) begin
        parked[slot_free] <= 1'b1;
        parked_tenant[slot_free] <= tenant;
      end
      if (release_marker && squash && !waiting[tenant]) begin
        waiting[tenant] <= 1'b1;
        ahead[tenant] <= parked_of(tenant);
      end
      if (release_marker && commit) begin
        waiting[tenant] <= 1'b0;
      end
    end
  end

  wire [N-1:0] before_ack = waiting[tenant] ? ahead[tenant] : parked_of(tenant);

  // a system release is answered only after the atomics parked before it
  a_release_after_parked :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_marker && commit |-> (before_ack == '0))
  else $error("release: system marker of tenant %0d answered with atomics parked before it, slots %b",
              tenant, before_ack);

  // The tenant's channel is held behind its squashed marker, so no atomic of the tenant parks
  // while the marker waits and every parked atomic of the tenant is ordered before it.
  a_no_park_behind_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_write && amo_through |-> !waiting[tenant])
  else $error("release: atomic of tenant %0d parked behind its waiting system marker", tenant);

endmodule

bind wbl_l2_commit wbl_l2_release_chk u_wbl_l2_release_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .s4_header   (s4_header),
    .commit      (commit),
    .squash      (squash),
    .slot_write  (slot_write),
    .slot_free   (slot_free),
    .amo_through (amo_through),
    .slot_release(slot_release),
    .query_head  (query_head)
);
