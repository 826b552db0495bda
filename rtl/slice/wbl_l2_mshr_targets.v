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
    input wire [          1:0] q_count,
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
  localparam PAD_W = 128 - 4 * TGW;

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

  // Four slots per entry in arrival order from the head, one row per entry. A park names the
  // queried entry, so its slot follows from the queried head pointer and count, and it writes
  // that entry's row as read with the new slot in place. The whole row is written, because a
  // slot's write enable would drive 28 mask pins of the macro. The commit parks or allocates,
  // never both, so one write port is enough.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      127:0] row_read;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [4*TGW-1:0] row;
  reg  [      1:0] ptr_reg;
  reg              fwd_valid_reg;
  reg  [      1:0] fwd_slot_reg;
  reg  [  TGW-1:0] fwd_tgt_reg;
  reg  [4*TGW-1:0] park_row;
  wire [      1:0] park_ptr = ptr_reg + q_count;
  integer k;
  always @(*) begin
    for (k = 0; k < 4; k = k + 1) begin
      if (c_park_valid && (park_ptr == k[1:0])) begin
        park_row[k*TGW+:TGW] = c_park_tgt;
      end else begin
        park_row[k*TGW+:TGW] = row[k*TGW+:TGW];
      end
    end
  end

  wire           wr_any = c_alloc_valid || c_park_valid;
  wire [IDW-1:0] wr_id = c_alloc_valid ? a_id : c_park_id;
  wire [4*TGW-1:0] wr_row = c_alloc_valid ? {4{c_alloc_tgt}} : park_row;

  wbl_rf_1r1w #(
      .DEPTH (N),
      .WIDTH (128),
      .GROUPS(1)
  ) u_slots (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(q_next_id[RW-1:0]),
      .rd_data(row_read),
      .wr_en  (wr_any),
      .wr_addr(wr_id[RW-1:0]),
      .wr_data({{PAD_W{1'b0}}, wr_row})
  );

  // The row of the entry queried next is read a cycle early, so it misses the write of that
  // cycle. That write is kept with the head pointer and replaces the slot it lands in.
  wire           next_pop = c_pop_valid && (c_pop_id == q_next_id);
  wire           next_write = q_next_new || (c_park_valid && (c_park_id == q_next_id));
  wire [    1:0] next_slot = q_next_new ? 2'd0 : park_ptr;
  wire [    1:0] next_ptr = q_next_new ? 2'd0 : head_reg[q_next_id] + {1'b0, next_pop};
  always @(posedge clk) begin
    ptr_reg <= next_ptr;
    fwd_valid_reg <= next_write;
    fwd_slot_reg <= next_slot;
    fwd_tgt_reg <= q_next_new ? c_alloc_tgt : c_park_tgt;
  end

  genvar s0;
  generate
    for (s0 = 0; s0 < 4; s0 = s0 + 1) begin : g_slot
      assign row[s0*TGW+:TGW] = (fwd_valid_reg && (fwd_slot_reg == s0)) ? fwd_tgt_reg :
          row_read[s0*TGW+:TGW];
    end
  endgenerate

  wire [1:0] second_ptr = ptr_reg + 2'd1;
  // the target behind the head gives the head fields after an answer, and nothing else
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TGW-1:0] second = row[second_ptr*TGW+:TGW];
  /* verilator lint_on UNUSEDSIGNAL */
  assign q_head = row[ptr_reg*TGW+:TGW];

  // list updates
  // An answer names the queried entry, whose next target is the second slot of its row.
  wire park_head = c_park_valid && (q_count == {1'b0, c_pop_valid && (c_pop_id == c_park_id)});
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
