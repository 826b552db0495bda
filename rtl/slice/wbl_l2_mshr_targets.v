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
    output wire [   `L2T_W-1:0] q_head
);

  localparam IDW = `L2M_ID_W;
  localparam TGW = `L2T_W;
  localparam TW = `WBL_TENANT_W;
  localparam RW = $clog2(N);

  // list pointers and the head fields that the drain reads of every entry
  reg [ 1:0] head_reg       [0:N-1];
  reg [TW-1:0] head_tenant_reg[0:N-1];
  reg [N-1:0] head_amo_reg;
  reg [N-1:0] head_wbb_reg;

  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_head
      assign head_tenant[g*TW+:TW] = head_tenant_reg[g];
    end
  endgenerate

  assign head_amo = head_amo_reg;
  assign head_wbb = head_wbb_reg;

  // Four slots per entry in arrival order from the head, one row per entry with a write group
  // per slot. The commit parks or allocates, never both, so one write port is enough.
  wire [    1:0] park_ptr = head_reg[c_park_id] + park_count;
  wire           wr_any = c_alloc_valid || c_park_valid;
  wire [IDW-1:0] wr_id = c_alloc_valid ? a_id : c_park_id;
  wire [    1:0] wr_slot = c_alloc_valid ? 2'd0 : park_ptr;
  wire [TGW-1:0] wr_tgt = c_alloc_valid ? c_alloc_tgt : c_park_tgt;
  wire [4*TGW-1:0] row;

  wbl_rf_1r1w #(
      .DEPTH (N),
      .WIDTH (4 * TGW),
      .GROUPS(4)
  ) u_slots (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(q_next_id[RW-1:0]),
      .rd_data(row),
      .wr_en  ({4{wr_any}} & (4'b0001 << wr_slot)),
      .wr_addr(wr_id[RW-1:0]),
      .wr_data({4{wr_tgt}})
  );

  // The row of the entry queried next is read a cycle early, so it misses the write of that
  // cycle. That write is kept with the head pointer and replaces the slot it lands in.
  wire           next_pop = c_pop_valid && (c_pop_id == q_next_id);
  wire           next_write = q_next_new || (c_park_valid && (c_park_id == q_next_id));
  wire [    1:0] next_slot = q_next_new ? 2'd0 : park_ptr;
  wire [    1:0] next_ptr = q_next_new ? 2'd0 : head_reg[q_next_id] + {1'b0, next_pop};
  reg  [    1:0] ptr_reg;
  reg            head_fwd_reg;
  reg            second_fwd_reg;
  reg  [TGW-1:0] fwd_tgt_reg;
  always @(posedge clk) begin
    ptr_reg <= next_ptr;
    head_fwd_reg <= next_write && (next_slot == next_ptr);
    second_fwd_reg <= next_write && (next_slot == next_ptr + 2'd1);
    fwd_tgt_reg <= q_next_new ? c_alloc_tgt : c_park_tgt;
  end

  wire [1:0] second_ptr = ptr_reg + 2'd1;
  // the target behind the head gives the head fields after an answer, and nothing else
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TGW-1:0] second = second_fwd_reg ? fwd_tgt_reg : row[second_ptr*TGW+:TGW];
  /* verilator lint_on UNUSEDSIGNAL */
  assign q_head = head_fwd_reg ? fwd_tgt_reg : row[ptr_reg*TGW+:TGW];

  // list updates
  // An answer names the queried entry, whose next target is the second slot of its row.
  wire park_head = c_park_valid && (park_count == {1'b0, c_pop_valid && (c_pop_id == c_park_id)});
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
    if (c_pop_valid) begin
      head_tenant_reg[c_pop_id] <= second[`L2T_TENANT_LSB+:TW];
      head_amo_reg[c_pop_id] <= second[`L2T_AMO];
      head_wbb_reg[c_pop_id] <= second[`L2T_WBB];
    end
    if (park_head) begin
      head_tenant_reg[c_park_id] <= c_park_tgt[`L2T_TENANT_LSB+:TW];
      head_amo_reg[c_park_id] <= c_park_tgt[`L2T_AMO];
      head_wbb_reg[c_park_id] <= c_park_tgt[`L2T_WBB];
    end
    if (c_alloc_valid) begin
      head_tenant_reg[a_id] <= c_alloc_tgt[`L2T_TENANT_LSB+:TW];
      head_amo_reg[a_id] <= c_alloc_tgt[`L2T_AMO];
      head_wbb_reg[a_id] <= c_alloc_tgt[`L2T_WBB];
    end
  end

endmodule
