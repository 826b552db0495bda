`include "wbl_defs.vh"

module wbl_tenant_counters (
    input  wire                                      clk,
    input  wire                                      rst_n,
    input  wire [`WBL_NUM_SLICE*`WBL_NUM_TENANT-1:0] hit_event,
    input  wire [`WBL_NUM_SLICE*`WBL_NUM_TENANT-1:0] miss_event,
    input  wire [               `WBL_NUM_TENANT-1:0] fault_event,
    // counter {kind, tenant}: kind 0 hits, 1 misses, 2 faults
    input  wire [                               4:0] read_index,
    input  wire                                      read_lo,
    output wire [                              31:0] count_lo,
    output wire [                              31:0] snap
);

  localparam TENANTS = `WBL_NUM_TENANT;
  localparam SLICES = `WBL_NUM_SLICE;
  localparam TENANT_W = `WBL_TENANT_W;
  localparam COUNTERS = 3 * TENANTS;
  localparam INC_W = 4;
  localparam [1:0] KIND_HIT = 2'd0;
  localparam [1:0] KIND_MISS = 2'd1;
  localparam [1:0] KIND_FAULT = 2'd2;

  integer i, j, k;

  reg [SLICES*TENANTS-1:0] hit_in_reg;
  reg [SLICES*TENANTS-1:0] miss_in_reg;
  reg [       TENANTS-1:0] fault_in_reg;
  reg [         INC_W-1:0] inc_reg      [0:COUNTERS-1];
  reg [         INC_W-1:0] inc_next     [0:COUNTERS-1];
  reg [         INC_W-1:0] hit_sum;
  reg [         INC_W-1:0] miss_sum;
  reg [              31:0] count_lo_reg [0:COUNTERS-1];
  reg [              31:0] count_hi_reg [0:COUNTERS-1];
  reg                      carry_reg    [0:COUNTERS-1];
  reg                      snap_load_reg;
  reg [               4:0] snap_index_reg;
  reg [              31:0] snap_reg;

  // counters: register the pulses, sum per tenant, add low word, carry into high word
  always @(posedge clk) begin
    if (!rst_n) begin
      hit_in_reg   <= {(SLICES * TENANTS) {1'b0}};
      miss_in_reg  <= {(SLICES * TENANTS) {1'b0}};
      fault_in_reg <= {TENANTS{1'b0}};
    end else begin
      hit_in_reg   <= hit_event;
      miss_in_reg  <= miss_event;
      fault_in_reg <= fault_event;
    end
  end

  always @(*) begin
    for (j = 0; j < TENANTS; j = j + 1) begin
      hit_sum  = {INC_W{1'b0}};
      miss_sum = {INC_W{1'b0}};
      for (k = 0; k < SLICES; k = k + 1) begin
        hit_sum  = hit_sum + {{(INC_W - 1) {1'b0}}, hit_in_reg[k*TENANTS+j]};
        miss_sum = miss_sum + {{(INC_W - 1) {1'b0}}, miss_in_reg[k*TENANTS+j]};
      end
      inc_next[{KIND_HIT, j[TENANT_W-1:0]}]   = hit_sum;
      inc_next[{KIND_MISS, j[TENANT_W-1:0]}]  = miss_sum;
      inc_next[{KIND_FAULT, j[TENANT_W-1:0]}] = {{(INC_W - 1) {1'b0}}, fault_in_reg[j]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < COUNTERS; i = i + 1) begin
        inc_reg[i]      <= {INC_W{1'b0}};
        count_lo_reg[i] <= 32'd0;
        count_hi_reg[i] <= 32'd0;
        carry_reg[i]    <= 1'b0;
      end
    end else begin
      for (i = 0; i < COUNTERS; i = i + 1) begin
        inc_reg[i] <= inc_next[i];
        {carry_reg[i], count_lo_reg[i]} <= {1'b0, count_lo_reg[i]} + {29'd0, inc_reg[i]};
        count_hi_reg[i] <= count_hi_reg[i] + {31'd0, carry_reg[i]};
      end
    end
  end

  // the high word is sampled one cycle after the low word, when a carry
  // out of the sampled low word has reached it
  always @(posedge clk) begin
    if (!rst_n) begin
      snap_load_reg <= 1'b0;
      snap_reg      <= 32'd0;
    end else begin
      snap_load_reg <= read_lo;
      if (snap_load_reg) begin
        snap_reg <= count_hi_reg[snap_index_reg];
      end
    end
  end

  always @(posedge clk) begin
    if (read_lo) begin
      snap_index_reg <= read_index;
    end
  end

  // counter 24 and above do not exist, and the register decode never selects them
  assign count_lo = count_lo_reg[read_index];
  assign snap     = snap_reg;

endmodule
