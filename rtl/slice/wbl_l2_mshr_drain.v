`include "wbl_defs.vh"
`include "wbl_l2_fields.vh"

module wbl_l2_mshr_drain #(
    parameter N  = `L2M_N,
    parameter FB = 8
) (
    input wire clk,
    input wire rst_n,

    // entry state
    input wire [                    N-1:0] valid,
    input wire [                    N-1:0] inflight,
    input wire [                    N-1:0] installed,
    input wire [                    N-1:0] tag_only,
    input wire [                    N-1:0] tag_ok,
    input wire [                    N-1:0] tag_err,
    input wire [                    N-1:0] tag_wait,
    input wire [                    N-1:0] tag_try,
    input wire [                    N-1:0] data_err,
    input wire [                    N-1:0] alloc,
    input wire [                    N-1:0] written,
    input wire [                    N-1:0] count_zero,
    input wire [                    N-1:0] count_one,
    input wire [    N*`WBL_TENANT_W-1:0] tenant,
    input wire [N*`WBL_LOCAL_LINE_W-1:0] line,
    input wire [    N*`WBL_TENANT_W-1:0] head_tenant,
    input wire [                    N-1:0] head_amo,
    input wire [                    N-1:0] head_wbb,
    input wire [     `WBL_NUM_TENANT-1:0] egress_space_ok,
    input wire [     `WBL_NUM_TENANT-1:0] wbb_space_ok,

    // fill buffer lines, and the line read now
    input wire [              N-1:0] fb_owned,
    input wire [   N*$clog2(FB)-1:0] fb_index,
    input wire [     $clog2(FB)-1:0] fb_line,

    // pick commit actions on entries that are not in flight
    input wire                 c_rearm_valid,
    input wire [`L2M_ID_W-1:0] c_rearm_id,
    input wire                 c_free_valid,
    input wire [`L2M_ID_W-1:0] c_free_id,

    // offer
    output wire                          d_valid,
    output wire [            `L2K_W-1:0] d_kind,
    output wire                          d_amo,
    output wire [         `L2M_ID_W-1:0] d_id,
    output wire [     `WBL_TENANT_W-1:0] d_tenant,
    output wire [ `WBL_LOCAL_LINE_W-1:0] d_local,
    output wire                          d_with_data,
    output wire                          free_soon,
    output wire [     `WBL_TENANT_W-1:0] free_soon_tenant,
    input  wire                          d_take,
    output wire                          load_with_data,
    output wire [       $clog2(FB)-1:0] load_line
);

  localparam IDW = `L2M_ID_W;
  localparam TW = `WBL_TENANT_W;
  localparam LLW = `WBL_LOCAL_LINE_W;
  localparam FB_W = $clog2(FB);

  // The egress space of each entry's head target is registered, which keeps the space inputs
  // and the head selection off the encoders. The commit checks the space again.
  reg [N-1:0] space_reg;
  integer i;
  always @(posedge clk) begin
    for (i = 0; i < N; i = i + 1) begin
      space_reg[i] <= egress_space_ok[head_tenant[i*TW+:TW]] &&
          (!head_wbb[i] || wbb_space_ok[head_tenant[i*TW+:TW]]);
    end
  end

  // candidates
  reg [N-1:0] inst_live;
  reg [N-1:0] ans_live;
  reg [N-1:0] talloc_live;
  integer i1;
  always @(*) begin
    for (i1 = 0; i1 < N; i1 = i1 + 1) begin
      talloc_live[i1] = valid[i1] && !inflight[i1] && tag_wait[i1] && tag_try[i1];
      inst_live[i1] = valid[i1] && !inflight[i1] && !tag_only[i1] && !installed[i1] &&
          ((fb_owned[i1] && (alloc[i1] || tag_ok[i1] || tag_err[i1] || data_err[i1])) ||
           (written[i1] && (tag_ok[i1] || tag_err[i1])));
      ans_live[i1] = valid[i1] && !inflight[i1] && installed[i1] && !count_zero[i1] && space_reg[i1];
    end
  end

  // The offer is chosen twice: once over every live candidate, for a cycle in which it is kept,
  // and once without the entry offered now, for a cycle in which it is taken. The take only
  // selects between the two.
  wire [N-1:0] offered = {{(N - 1) {1'b0}}, d_valid} << d_id;

  wire [IDW-1:0] keep_id;
  wire [`L2K_W-1:0] keep_kind;
  wire keep_any;
  wire [IDW-1:0] next_id;
  wire [`L2K_W-1:0] next_kind;
  wire next_any;

  wbl_l2_mshr_pick #(
      .N(N)
  ) u_keep (
      .inst  (inst_live),
      .ans   (ans_live),
      .talloc(talloc_live),
      .any   (keep_any),
      .kind  (keep_kind),
      .id    (keep_id)
  );

  wbl_l2_mshr_pick #(
      .N(N)
  ) u_next (
      .inst  (inst_live & ~offered),
      .ans   (ans_live & ~offered),
      .talloc(talloc_live & ~offered),
      .any   (next_any),
      .kind  (next_kind),
      .id    (next_id)
  );

  wire           load_any = d_take ? next_any : keep_any;
  wire [IDW-1:0] load_id = d_take ? next_id : keep_id;
  wire [`L2K_W-1:0] load_kind = d_take ? next_kind : keep_kind;

  // fields of the loaded entry
  wire load_inst = (load_kind == `L2K_INSTALL);
  wire load_ans = (load_kind == `L2K_ANSWER);
  // the buffer line of both choices is selected ahead of the take
  wire load_fb_owner = d_take ? fb_owned[next_id] : fb_owned[keep_id];
  wire [FB_W-1:0] load_fb_entry = d_take ? fb_index[next_id*FB_W+:FB_W] : fb_index[keep_id*FB_W+:FB_W];

  // A pick commit can rearm or free a waiting tag-only entry that is not in flight, in the
  // cycle its offer is loaded. That offer is dropped for a cycle rather than chosen again. The
  // frees of answers and installs name entries in flight, which are never loaded.
  wire load_kill = (c_rearm_valid && (c_rearm_id == load_id)) || (c_free_valid && (c_free_id == load_id));

  // An offer with data is valid once the buffer line read in this cycle is its own, so that the
  // line comes with the offer. Otherwise it is loaded again in the next cycle with its line read.
  wire load_ready = !load_fb_owner || (fb_line == load_fb_entry);

  // offer register
  reg              valid_reg;
  reg [`L2K_W-1:0] kind_reg;
  reg              amo_reg;
  reg [   IDW-1:0] id_reg;
  reg [    TW-1:0] tenant_reg;
  reg [   LLW-1:0] local_reg;
  reg              with_data_reg;
  reg              soon_reg;
  reg [    TW-1:0] owner_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= load_any && !load_kill && load_ready;
    end
    kind_reg <= load_kind;
    amo_reg <= load_ans && head_amo[load_id];
    id_reg <= load_id;
    tenant_reg <= (!load_ans || count_zero[load_id]) ? tenant[load_id*TW+:TW] :
        head_tenant[load_id*TW+:TW];
    local_reg <= line[load_id*LLW+:LLW];
    with_data_reg <= load_fb_owner;
    soon_reg <= load_inst ? (count_zero[load_id] || count_one[load_id]) : (load_ans && count_one[load_id]);
    owner_reg <= tenant[load_id*TW+:TW];
  end

  assign load_with_data = load_fb_owner;
  assign load_line = load_fb_entry;

  assign d_valid = valid_reg;
  assign d_kind = kind_reg;
  assign d_amo = amo_reg;
  assign d_id = id_reg;
  assign d_tenant = tenant_reg;
  assign d_local = local_reg;
  assign d_with_data = with_data_reg;

  // A drain slot that will likely free its entry at commit, three cycles ahead. The hint is
  // registered, since a late wake only costs a replay.
  reg free_soon_reg;
  reg [TW-1:0] free_soon_tenant_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      free_soon_reg <= 1'b0;
    end else begin
      free_soon_reg <= d_take && soon_reg;
    end
    free_soon_tenant_reg <= owner_reg;
  end

  assign free_soon = free_soon_reg;
  assign free_soon_tenant = free_soon_tenant_reg;

endmodule
