`include "wbl_defs.vh"
`include "wbl_l2_fields.vh"

module wbl_l2_mshr_targets #(
    parameter N = `L2M_N
) (
    input wire clk,
    input wire rst_n,

    // list changes
    input wire                 c_alloc_valid,
    input wire [`L2M_ID_W-1:0] a_id,
    input wire [   `L2T_W-1:0] c_alloc_tgt,
    input wire                 c_park_valid,
    input wire [`L2M_ID_W-1:0] c_park_id,
    input wire [          1:0] park_count,
    input wire [   `L2T_W-1:0] c_park_tgt,
    input wire                 c_pop_valid,
    input wire [`L2M_ID_W-1:0] c_pop_id,

    // head of every entry
    output wire [N*`WBL_TENANT_W-1:0] head_tenant,
    output wire [              N-1:0] head_amo,
    output wire [              N-1:0] head_wbb,

    // head of the entry queried next
    input  wire [`L2M_ID_W-1:0] q_next_id,
    input  wire                 q_next_new,
    input  wire [          1:0] q_next_count,
    output reg  [   `L2T_W-1:0] q_head
);

  localparam IDW = `L2M_ID_W;
  localparam TGW = `L2T_W;
  localparam TW = `WBL_TENANT_W;

  // four slots per entry in arrival order from the head
  reg [TGW-1:0] tgt_reg [0:4*N-1];
  reg [    1:0] head_reg[  0:N-1];

  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_head
      wire [IDW+1:0] row = {g[IDW-1:0], head_reg[g]};
      assign head_tenant[g*TW+:TW] = tgt_reg[row][`L2T_TENANT_LSB+:TW];
      assign head_amo[g] = tgt_reg[row][`L2T_AMO];
      assign head_wbb[g] = tgt_reg[row][`L2T_WBB];
    end
  endgenerate

  // The head for the next query is selected a cycle early and corrected for this cycle's
  // answer, park and allocation.
  wire [TGW-1:0] next_row[0:3];
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_next_row
      assign next_row[g] = tgt_reg[{q_next_id, g[1:0]}];
    end
  endgenerate

  wire [1:0] next_ptr = head_reg[q_next_id];
  wire [TGW-1:0] next_kept = next_row[next_ptr];
  wire [TGW-1:0] next_popped = next_row[next_ptr+2'd1];
  wire next_pop = c_pop_valid && (c_pop_id == q_next_id);
  wire next_park = c_park_valid && (c_park_id == q_next_id) && (q_next_count == {1'b0, next_pop});
  always @(posedge clk) begin
    if (q_next_new) begin
      q_head <= c_alloc_tgt;
    end else if (next_park) begin
      q_head <= c_park_tgt;
    end else if (next_pop) begin
      q_head <= next_popped;
    end else begin
      q_head <= next_kept;
    end
  end

  // list updates
  wire [1:0] park_ptr = head_reg[c_park_id] + park_count;
  integer i;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < N; i = i + 1) begin
        head_reg[i] <= 2'd0;
      end
    end else begin
      if (c_pop_valid) begin
        head_reg[c_pop_id] <= head_reg[c_pop_id] + 2'd1;
      end
      if (c_alloc_valid) begin
        head_reg[a_id] <= 2'd0;
      end
    end
  end

  always @(posedge clk) begin
    if (c_park_valid) begin
      tgt_reg[{c_park_id, park_ptr}] <= c_park_tgt;
    end
    if (c_alloc_valid) begin
      tgt_reg[{a_id, 2'd0}] <= c_alloc_tgt;
    end
  end

endmodule
