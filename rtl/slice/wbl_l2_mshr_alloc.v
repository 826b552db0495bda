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

    // changes of the cycle; a free takes the commit's entry, else the answered one, else the
    // installed one
    input wire                 alloc_valid,
    input wire                 free_valid,
    input wire                 free_commit,
    input wire                 free_pop,
    input wire [`L2M_ID_W-1:0] commit_id,
    input wire [`L2M_ID_W-1:0] pop_id,
    input wire [`L2M_ID_W-1:0] inst_id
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

  // The next choice forwards this cycle's allocation and free. Every entry they can name is
  // known early (the allocation takes a_id, a free one of three entry inputs). The choice is
  // formed for each case of the allocation and of the free's source, and the valids, which
  // come late from the commit decision, select one of them as the last step.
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

  // cases: bit 2 the allocation, bits 1:0 the free's source (none, commit, pop, install)
  reg [TN-1:0] avail_case[0:7];
  reg [IDW-1:0] id_case[0:7][0:TN-1];
  reg allocating;
  reg [IDW-1:0] free_id;
  reg [IDW-1:0] free_offset;
  reg free_shared;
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
    for (c = 0; c < 8; c = c + 1) begin
      allocating = c[2];
      case (c[1:0])
        2'd1: free_id = commit_id;
        2'd2: free_id = pop_id;
        default: free_id = inst_id;
      endcase
      free_counts = (c[1:0] != 2'd0) && !(allocating && (a_id == free_id));

      // shared entries
      free_offset = free_id - RSV;
      free_shared = (free_id >= RSV) && (free_id < N);
      base_any = allocating ? take_any : keep_any;
      base_offset = allocating ? take_offset : keep_offset;
      free_first = free_counts && free_shared && (!base_any || (free_offset < base_offset));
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

  wire [1:0] source = !free_valid ? 2'd0 : free_commit ? 2'd1 : free_pop ? 2'd2 : 2'd3;
  wire [2:0] change = {alloc_valid, source};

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
