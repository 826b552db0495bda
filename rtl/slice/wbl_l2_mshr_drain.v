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

    // fill buffer lines
    input wire [             FB-1:0] fb_full,
    input wire [FB*`L2M_ID_W-1:0] fb_id,
    input wire [              N-1:0] fb_owned,

    // commit actions on entries that are not in flight
    input wire                 c_rearm_valid,
    input wire [`L2M_ID_W-1:0] c_rearm_id,
    input wire                 free_now,
    input wire [`L2M_ID_W-1:0] freed_id,

    // offer
    output wire                          d_valid,
    output wire [            `L2K_W-1:0] d_kind,
    output wire                          d_amo,
    output wire [         `L2M_ID_W-1:0] d_id,
    output wire [     `WBL_TENANT_W-1:0] d_tenant,
    output wire [ `WBL_LOCAL_LINE_W-1:0] d_local,
    output wire                          d_with_data,
    output wire                          d_release,
    output wire [       $clog2(FB)-1:0] d_fb_entry,
    output wire                          d_soon,
    output wire [     `WBL_TENANT_W-1:0] d_owner,
    input  wire                          d_take,
    output wire [       $clog2(FB)-1:0] fb_rd_addr
);

  localparam IDW = `L2M_ID_W;
  localparam TW = `WBL_TENANT_W;
  localparam LLW = `WBL_LOCAL_LINE_W;
  localparam FB_W = $clog2(FB);

  // Candidates are formed from the entry state of this cycle. The offer register they load
  // ends the path, so they need no register of their own.
  reg [N-1:0] inst_live;
  reg [N-1:0] ans_live;
  reg [N-1:0] talloc_live;
  integer i;
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      talloc_live[i] = valid[i] && !inflight[i] && tag_wait[i] && tag_try[i];
      inst_live[i] = valid[i] && !inflight[i] && !tag_only[i] && !installed[i] &&
          ((fb_owned[i] && (alloc[i] || tag_ok[i] || tag_err[i] || data_err[i])) ||
           (written[i] && (tag_ok[i] || tag_err[i])));
      ans_live[i] = valid[i] && !inflight[i] && installed[i] && !count_zero[i] &&
          egress_space_ok[head_tenant[i*TW+:TW]] &&
          (!head_wbb[i] || wbb_space_ok[head_tenant[i*TW+:TW]]);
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
  reg load_fb_owner;
  reg [FB_W-1:0] load_fb_entry;
  integer e;
  always @(*) begin
    load_fb_owner = 1'b0;
    load_fb_entry = {FB_W{1'b0}};
    for (e = 0; e < FB; e = e + 1) begin
      if (fb_full[e] && (fb_id[e*IDW+:IDW] == load_id)) begin
        load_fb_owner = 1'b1;
        load_fb_entry = e[FB_W-1:0];
      end
    end
  end

  // A pick commit can rearm or free a waiting tag-only entry that is not in flight, in the
  // cycle its offer is loaded. That offer is dropped for a cycle rather than chosen again.
  wire load_kill = (c_rearm_valid && (c_rearm_id == load_id)) || (free_now && (freed_id == load_id));

  // offer register
  reg              valid_reg;
  reg [`L2K_W-1:0] kind_reg;
  reg              amo_reg;
  reg [   IDW-1:0] id_reg;
  reg [    TW-1:0] tenant_reg;
  reg [   LLW-1:0] local_reg;
  reg              with_data_reg;
  reg              release_reg;
  reg [  FB_W-1:0] fb_entry_reg;
  reg              soon_reg;
  reg [    TW-1:0] owner_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= load_any && !load_kill;
    end
    kind_reg <= load_kind;
    amo_reg <= load_ans && head_amo[load_id];
    id_reg <= load_id;
    tenant_reg <= (!load_ans || count_zero[load_id]) ? tenant[load_id*TW+:TW] :
        head_tenant[load_id*TW+:TW];
    local_reg <= line[load_id*LLW+:LLW];
    with_data_reg <= load_fb_owner;
    release_reg <= load_inst && load_fb_owner && (alloc[load_id] || data_err[load_id]);
    fb_entry_reg <= load_fb_entry;
    soon_reg <= load_inst ? (count_zero[load_id] || count_one[load_id]) : (load_ans && count_one[load_id]);
    owner_reg <= tenant[load_id*TW+:TW];
  end

  // the buffer line is read in the cycle the offer is loaded, so its data comes with the offer
  assign fb_rd_addr = load_fb_entry;

  assign d_valid = valid_reg;
  assign d_kind = kind_reg;
  assign d_amo = amo_reg;
  assign d_id = id_reg;
  assign d_tenant = tenant_reg;
  assign d_local = local_reg;
  assign d_with_data = with_data_reg;
  assign d_release = release_reg;
  assign d_fb_entry = fb_entry_reg;
  assign d_soon = soon_reg;
  assign d_owner = owner_reg;

endmodule
