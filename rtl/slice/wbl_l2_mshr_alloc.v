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
  // (the allocation takes a_id, the free names the queried entry). The choice is formed for
  // each of the four cases of the two valids, which come late from the commit decision, and
  // the valids select one of them as the last step.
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
  wire free_is_taken = (a_id == free_id);

  // cases: bit 1 the allocation, bit 0 the free
  reg [TN-1:0] avail_case[0:3];
  reg [IDW-1:0] id_case[0:3][0:TN-1];
  reg allocating;
  reg free_counts;
  reg base_any;
  reg [IDW-1:0] base_offset;
  reg free_first;
  reg shared_any;
  reg [IDW-1:0] shared_id;
  reg [IDW-1:0] slot;
  reg [3:0] rsv_free;
  reg [1:0] rsv_enc;
  integer c;
  integer t;
  integer k;
  always @(*) begin
    for (c = 0; c < 4; c = c + 1) begin
      allocating = c[1];
      free_counts = c[0] && !(allocating && free_is_taken);

      // shared entries
      base_any = allocating ? take_any : keep_any;
      base_offset = allocating ? take_offset : keep_offset;
      free_first = free_counts && (allocating ? free_first_take : free_first_keep);
      shared_any = base_any || free_first;
      shared_id = (free_first ? free_offset : base_offset) + RSV;

      // reserved entries, four per tenant
      for (t = 0; t < TN; t = t + 1) begin
        for (k = 0; k < 4; k = k + 1) begin
          slot = {2'b00, t[2:0], k[1:0]};
          rsv_free[k] = (!valid[slot] || (free_counts && (free_id == slot))) &&
              !(allocating && (a_id == slot));
        end
        casez (rsv_free)
          4'b???1: rsv_enc = 2'd0;
          4'b??10: rsv_enc = 2'd1;
          4'b?100: rsv_enc = 2'd2;
          default: rsv_enc = 2'd3;
        endcase
        avail_case[c][t] = (|rsv_free) || shared_any;
        id_case[c][t] = (|rsv_free) ? {2'b00, t[2:0], rsv_enc} : shared_id;
      end
    end
  end

  wire [1:0] change = {alloc_valid, free_valid};

  integer t1;
  always @(posedge clk) begin
    if (!rst_n) begin
      avail_reg <= {TN{1'b1}};
      for (t1 = 0; t1 < TN; t1 = t1 + 1) begin
        id_reg[t1] <= {2'b00, t1[2:0], 2'b00};
      end
    end else begin
      avail_reg <= avail_case[change];
      for (t1 = 0; t1 < TN; t1 = t1 + 1) begin
        id_reg[t1] <= id_case[change][t1];
      end
    end
  end

endmodule
