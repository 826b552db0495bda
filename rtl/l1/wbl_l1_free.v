`include "wbl_defs.vh"

module wbl_l1_free #(
    parameter SLOTS   = 32,
    parameter SLOT_W  = 5,
    parameter RESERVE = 5
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire [ SLOTS-1:0] busy,
    output reg  [SLOT_W-1:0] free_slot,
    output reg               free_ok
);

  localparam COUNT_W = $clog2(SLOTS + 1);
  localparam [COUNT_W-1:0] RESERVE_COUNT = RESERVE;

  reg [  SLOTS-1:0] below;
  reg [  SLOTS-1:0] first;
  reg [COUNT_W-1:0] free_count;

  // lowest free slot, with a log-depth prefix or
  always @(*) begin : b_free_slot
    integer d;
    integer i;

    below = ~busy << 1;
    for (d = 1; d < SLOTS; d = d * 2) begin
      below = below | (below << d);
    end
    first = ~busy & ~below;

    free_slot  = {SLOT_W{1'b0}};
    free_count = {COUNT_W{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      free_slot  = free_slot | ({SLOT_W{first[i]}} & i[SLOT_W-1:0]);
      free_count = free_count + {{(COUNT_W - 1) {1'b0}}, !busy[i]};
    end
  end

  // registered, so the count lags a cycle behind the reserve
  always @(posedge clk) begin
    if (!rst_n) begin
      free_ok <= 1'b1;
    end else begin
      free_ok <= (free_count >= RESERVE_COUNT);
    end
  end

endmodule
