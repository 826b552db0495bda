`include "wbl_defs.vh"
`include "wbl_l2_fields.vh"

module wbl_l2_mshr_tenants #(
    parameter N = `L2M_N
) (
    input wire clk,
    input wire rst_n,

    // entries allocated and freed
    input wire                     alloc_valid,
    input wire [`WBL_TENANT_W-1:0] alloc_tenant,
    input wire                     free_late,
    input wire [`WBL_TENANT_W-1:0] free_late_tenant,

    // targets parked and answered
    input wire                     alloc_tgt_valid,
    input wire [`WBL_TENANT_W-1:0] alloc_tgt_tenant,
    input wire                     park_valid,
    input wire [`WBL_TENANT_W-1:0] park_tenant,
    input wire                     pop_valid,
    input wire [`WBL_TENANT_W-1:0] pop_tenant,

    // tag-only entries waiting on another tenant's fetch, and rearms that find the line
    input wire [              N-1:0] foreign_tonly,
    input wire [N*`WBL_TENANT_W-1:0] tenant,
    input wire                       tcl_any,
    input wire [`WBL_NUM_TENANT-1:0] tcl_room,
    input wire                       rearm_ready,
    input wire [  `WBL_TENANT_W-1:0] rearm_tenant,

    output wire [`WBL_NUM_TENANT*7-1:0] owned,
    output wire [  `WBL_NUM_TENANT-1:0] tenant_busy,
    output wire [  `WBL_NUM_TENANT-1:0] tag_ready_wake,
    output wire [  `WBL_NUM_TENANT-1:0] room_seen
);

  localparam TN = `WBL_NUM_TENANT;
  localparam TW = `WBL_TENANT_W;

  // Entries owned and targets parked per tenant. The busy flags are registered from the counts
  // being written, so they read the same as the counts do.
  reg [6:0] owned_reg[0:TN-1];
  reg [6:0] parked_reg[0:TN-1];
  reg [6:0] owned_next[0:TN-1];
  reg [6:0] parked_next[0:TN-1];
  reg [TN-1:0] tenant_busy_reg;
  integer t;
  always @(*) begin
    for (t = 0; t < TN; t = t + 1) begin
      owned_next[t] = owned_reg[t] + {6'd0, alloc_valid && (alloc_tenant == t[2:0])} -
          {6'd0, free_late && (free_late_tenant == t[2:0])};
      if (alloc_valid && alloc_tgt_valid && (alloc_tgt_tenant == t[2:0])) begin
        parked_next[t] = parked_reg[t] + 7'd1;
      end else if (park_valid && (park_tenant == t[2:0])) begin
        parked_next[t] = parked_reg[t] + 7'd1;
      end else if (pop_valid && (pop_tenant == t[2:0])) begin
        parked_next[t] = parked_reg[t] - 7'd1;
      end else begin
        parked_next[t] = parked_reg[t];
      end
    end
  end

  integer t1;
  always @(posedge clk) begin
    if (!rst_n) begin
      tenant_busy_reg <= {TN{1'b0}};
      for (t1 = 0; t1 < TN; t1 = t1 + 1) begin
        owned_reg[t1]  <= 7'd0;
        parked_reg[t1] <= 7'd0;
      end
    end else begin
      for (t1 = 0; t1 < TN; t1 = t1 + 1) begin
        owned_reg[t1] <= owned_next[t1];
        parked_reg[t1] <= parked_next[t1];
        tenant_busy_reg[t1] <= (owned_next[t1] != 7'd0) || (parked_next[t1] != 7'd0);
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < TN; g = g + 1) begin : g_owned
      assign owned[g*7+:7] = owned_reg[g];
    end
  endgenerate

  assign tenant_busy = tenant_busy_reg;

  // A tag-only entry made done by an allocation slot that finds its tag line present, or by another
  // tenant's refusal, wakes its own tenant here. Nothing else would wake the store that sleeps on
  // it. The pulse comes a cycle late, when a replay can see the entry done.
  reg [TN-1:0] foreign_wait;
  integer i;
  always @(*) begin
    foreign_wait = {TN{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (foreign_tonly[i]) begin
        foreign_wait[tenant[i*TW+:TW]] = 1'b1;
      end
    end
  end

  reg [TN-1:0] tag_ready_wake_reg;
  integer t2;
  always @(posedge clk) begin
    if (!rst_n) begin
      tag_ready_wake_reg <= {TN{1'b0}};
    end else begin
      for (t2 = 0; t2 < TN; t2 = t2 + 1) begin
        tag_ready_wake_reg[t2] <= (tcl_any && foreign_wait[t2]) || (rearm_ready && (rearm_tenant == t2[2:0]));
      end
    end
  end

  assign tag_ready_wake = tag_ready_wake_reg;

  // Room pulses of the last four cycles. A lookup from S1 may have missed them, so an entry that
  // starts or goes on waiting in S4 is retried when its tenant had one.
  localparam RECENT = 4;
  reg [RECENT-1:0] room_recent_reg[0:TN-1];
  integer t3;
  always @(posedge clk) begin
    for (t3 = 0; t3 < TN; t3 = t3 + 1) begin
      if (!rst_n) begin
        room_recent_reg[t3] <= {RECENT{1'b0}};
      end else begin
        room_recent_reg[t3] <= {room_recent_reg[t3][RECENT-2:0], tcl_room[t3]};
      end
    end
  end

  generate
    for (g = 0; g < TN; g = g + 1) begin : g_room
      assign room_seen[g] = tcl_room[g] || (|room_recent_reg[g]);
    end
  endgenerate

endmodule
