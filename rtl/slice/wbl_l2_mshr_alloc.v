`include "wbl_defs.vh"
`include "wbl_l2_fields.vh"

module wbl_l2_mshr_alloc #(
    parameter N = `L2M_N
) (
    input wire                                    clk,
    input wire                                    rst_n,
    input wire [`WBL_NUM_TENANT*`WBL_QUOTA_W-1:0] cfg_quota,
    input wire [                           N-1:0] valid,
    input wire [          `WBL_NUM_TENANT*7-1:0] owned,

    // allocation for the committing tenant
    input  wire [`WBL_TENANT_W-1:0] a_tenant,
    output wire                     a_ok,
    output wire [    `L2M_ID_W-1:0] a_id,

    // changes of the cycle
    input wire                 alloc_valid,
    input wire                 free_valid,
    input wire [`L2M_ID_W-1:0] free_id
);

  localparam IDW = `L2M_ID_W;
  localparam TN = `WBL_NUM_TENANT;
  localparam RSV = `L2M_RSV;
  localparam SH = N - RSV;

  // choice per tenant, registered
  reg [ TN-1:0] avail_reg;
  reg [IDW-1:0] id_reg    [0:TN-1];

  // Only the quota is compared live, against counts that are registered already, so the
  // tenant selects one precomputed bit.
  wire [TN-1:0] quota_ok;
  genvar g;
  generate
    for (g = 0; g < TN; g = g + 1) begin : g_quota
      assign quota_ok[g] = owned[g*7+:7] < cfg_quota[g*`WBL_QUOTA_W+:`WBL_QUOTA_W];
    end
  endgenerate

  assign a_ok = quota_ok[a_tenant] && avail_reg[a_tenant];
  assign a_id = id_reg[a_tenant];

  // The next choice forwards this cycle's allocation and free. Both name entries known early
  // (the allocation takes a_id, the free names the queried entry), so the late valids only
  // select between choices made with and without them.
  wire free_counts = free_valid && !(alloc_valid && (a_id == free_id));

  // shared entries
  wire [SH-1:0] shared_free = ~valid[N-1:RSV];
  wire [SH-1:0] shared_taken = (a_id >= RSV) ? ({{(SH - 1) {1'b0}}, 1'b1} << (a_id - RSV)) :
      {SH{1'b0}};
  wire [IDW-1:0] keep_offset;
  wire keep_any;
  wire [IDW-1:0] take_offset;
  wire take_any;

  wbl_first_set #(
      .N(SH),
      .W(IDW)
  ) u_keep_enc (
      .bits (shared_free),
      .any  (keep_any),
      .index(keep_offset)
  );

  wbl_first_set #(
      .N(SH),
      .W(IDW)
  ) u_take_enc (
      .bits (shared_free & ~shared_taken),
      .any  (take_any),
      .index(take_offset)
  );

  wire [IDW-1:0] free_offset = free_id - RSV;
  wire free_shared = (free_id >= RSV) && (free_id < N);
  wire free_first_keep = free_shared && (!keep_any || (free_offset < keep_offset));
  wire free_first_take = free_shared && (!take_any || (free_offset < take_offset));
  wire base_any = alloc_valid ? take_any : keep_any;
  wire [IDW-1:0] base_offset = alloc_valid ? take_offset : keep_offset;
  wire free_first = free_counts && (alloc_valid ? free_first_take : free_first_keep);
  wire shared_any = base_any || free_first;
  wire [IDW-1:0] shared_id = (free_first ? free_offset : base_offset) + RSV;

  // reserved entries, four per tenant
  reg [TN-1:0] avail_next;
  reg [IDW-1:0] id_next[0:TN-1];
  reg [IDW-1:0] slot;
  reg [3:0] rsv_free;
  reg [1:0] rsv_enc;
  integer t;
  integer k;
  always @(*) begin
    for (t = 0; t < TN; t = t + 1) begin
      for (k = 0; k < 4; k = k + 1) begin
        slot = {2'b00, t[2:0], k[1:0]};
        rsv_free[k] = (!valid[slot] || (free_counts && (free_id == slot))) &&
            !(alloc_valid && (a_id == slot));
      end
      casez (rsv_free)
        4'b???1: rsv_enc = 2'd0;
        4'b??10: rsv_enc = 2'd1;
        4'b?100: rsv_enc = 2'd2;
        default: rsv_enc = 2'd3;
      endcase
      avail_next[t] = (|rsv_free) || shared_any;
      id_next[t] = (|rsv_free) ? {2'b00, t[2:0], rsv_enc} : shared_id;
    end
  end

  integer t1;
  always @(posedge clk) begin
    if (!rst_n) begin
      avail_reg <= {TN{1'b1}};
      for (t1 = 0; t1 < TN; t1 = t1 + 1) begin
        id_reg[t1] <= {2'b00, t1[2:0], 2'b00};
      end
    end else begin
      avail_reg <= avail_next;
      for (t1 = 0; t1 < TN; t1 = t1 + 1) begin
        id_reg[t1] <= id_next[t1];
      end
    end
  end

endmodule
