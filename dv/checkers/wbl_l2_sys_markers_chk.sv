`include "wbl_defs.vh"
`include "wbl_l2_fields.vh"

module wbl_l2_sys_markers_chk (
    input wire                       clk,
    input wire                       rst_n,
    input wire [         `L2K_W-1:0] s4_kind,
    input wire [                2:0] s4_tenant,
    input wire [                4:0] s4_index,
    input wire                       s_park_valid,
    input wire                       s_answer_valid,
    input wire                       s_flip_valid,
    input wire [`WBL_NUM_TENANT-1:0] walk_busy,
    input wire [               31:0] valid_reg,
    input wire [               31:0] flight_reg,
    input wire [  `WBL_NUM_SM*2-1:0] parked
);

  // flips of its tenant seen by each entry since it parked, kept apart from the entry's own flag
  logic [31:0] covered;
  logic [2:0] owner[32];

  always @(posedge clk) begin
    if (!rst_n) begin
      covered <= '0;
    end else begin
      for (int e = 0; e < 32; e++) begin
        if (parked[e]) begin
          covered[e] <= 1'b0;
          owner[e] <= s4_tenant;
        end else if (s_flip_valid && (owner[e] == s4_tenant)) begin
          covered[e] <= 1'b1;
        end
      end
    end
  end

  // a marker parks only while its tenant's walk runs
  a_park_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n) s_park_valid |-> walk_busy[s4_tenant])
  else $error("markers: system-acquire marker of tenant %0d parked with no walk running", s4_tenant);

  // an answer follows a flip of the tenant after the marker parked, or is that flip
  a_answer_covered :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_answer_valid |-> (s4_kind == `L2K_MARKER) && valid_reg[s4_index] &&
          (covered[s4_index] || s_flip_valid))
  else $error("markers: entry %0d answered with no flip since it parked", s4_index);

  // an answer slot reaches commit only for an entry it was taken for
  a_slot_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s4_kind == `L2K_MARKER) |-> valid_reg[s4_index] && flight_reg[s4_index])
  else $error("markers: answer slot of entry %0d not in flight", s4_index);

endmodule

bind wbl_l2_sys_markers wbl_l2_sys_markers_chk u_wbl_l2_sys_markers_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s4_kind       (s4_kind),
    .s4_tenant     (s4_tenant),
    .s4_index      (s4_index),
    .s_park_valid  (s_park_valid),
    .s_answer_valid(s_answer_valid),
    .s_flip_valid  (s_flip_valid),
    .walk_busy     (walk_busy),
    .valid_reg     (valid_reg),
    .flight_reg    (flight_reg),
    .parked        (parked)
);
