`include "wbl_defs.vh"

module wbl_tenant_apply (
    input  wire                                      clk,
    input  wire                                      rst_n,
    input  wire [               `WBL_NUM_TENANT-1:0] start,
    input  wire [   `WBL_NUM_SM*`WBL_NUM_TENANT-1:0] l1_tenant_idle,
    input  wire [`WBL_NUM_SLICE*`WBL_NUM_TENANT-1:0] slice_tenant_idle,
    output wire [               `WBL_NUM_TENANT-1:0] busy,
    output wire [               `WBL_NUM_TENANT-1:0] copy
);

  localparam TENANTS = `WBL_NUM_TENANT;
  localparam SMS = `WBL_NUM_SM;
  localparam SLICES = `WBL_NUM_SLICE;
  localparam [1:0] SETTLED = 2'd3;

  integer                      u;
  integer                      t;

  reg     [   SMS*TENANTS-1:0] l1_idle_reg;
  reg     [SLICES*TENANTS-1:0] slice_idle_reg;
  reg     [       TENANTS-1:0] all_idle_reg;
  reg     [       TENANTS-1:0] all_idle;
  reg     [       TENANTS-1:0] busy_reg;
  reg     [               1:0] settle_reg     [0:TENANTS-1];

  // idle reports, registered and then reduced per tenant
  always @(posedge clk) begin
    if (!rst_n) begin
      l1_idle_reg    <= {(SMS * TENANTS) {1'b0}};
      slice_idle_reg <= {(SLICES * TENANTS) {1'b0}};
      all_idle_reg   <= {TENANTS{1'b0}};
    end else begin
      l1_idle_reg    <= l1_tenant_idle;
      slice_idle_reg <= slice_tenant_idle;
      all_idle_reg   <= all_idle;
    end
  end

  always @(*) begin
    all_idle = {TENANTS{1'b1}};
    for (t = 0; t < TENANTS; t = t + 1) begin
      for (u = 0; u < SMS; u = u + 1) begin
        all_idle[t] = all_idle[t] && l1_idle_reg[u*TENANTS+t];
      end
      for (u = 0; u < SLICES; u = u + 1) begin
        all_idle[t] = all_idle[t] && slice_idle_reg[u*TENANTS+t];
      end
    end
  end

  // the reduced idle flag lags the hold by two cycles, so it is trusted only
  // from the third cycle of the hold, when every l1 has seen the hold
  genvar g;
  generate
    for (g = 0; g < TENANTS; g = g + 1) begin : g_tenant
      assign copy[g] = busy_reg[g] && (settle_reg[g] == SETTLED) && all_idle_reg[g];

      always @(posedge clk) begin
        if (!rst_n) begin
          busy_reg[g]   <= 1'b0;
          settle_reg[g] <= 2'd0;
        end else if (!busy_reg[g]) begin
          busy_reg[g]   <= start[g];
          settle_reg[g] <= 2'd0;
        end else if (copy[g]) begin
          busy_reg[g] <= 1'b0;
        end else if (settle_reg[g] != SETTLED) begin
          settle_reg[g] <= settle_reg[g] + 2'd1;
        end
      end
    end
  endgenerate

  assign busy = busy_reg;

endmodule
