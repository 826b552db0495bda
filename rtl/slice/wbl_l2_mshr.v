`include "wbl_defs.vh"
`include "wbl_l2_fields.vh"

module wbl_l2_mshr #(
    parameter N = `L2M_N
) (
    input wire                                    clk,
    input wire                                    rst_n,
    input wire [`WBL_NUM_TENANT*`WBL_QUOTA_W-1:0] cfg_quota,

    // line match, issued in s1, result in s2
    input  wire                         lookup_valid,
    input  wire [`WBL_LOCAL_LINE_W-1:0] lookup_local,
    output wire                         match_hit,
    output wire [        `L2M_ID_W-1:0] match_id,

    // live state of one entry for commit
    input  wire [       `L2M_ID_W-1:0] q_id,
    input  wire [       `L2M_ID_W-1:0] q_next_id,
    input  wire                        q_next_alloc,
    output wire                        q_valid,
    output wire [   `WBL_TENANT_W-1:0] q_tenant,
    output wire                        q_tag_only,
    output wire                        q_stale,
    output wire                        q_done,
    output wire                        q_error,
    output wire                        q_park_ok,
    output wire                        q_installed,
    output wire                        q_has_amo,
    output wire [                 2:0] q_count,
    output wire                        q_alloc,
    output wire [                 3:0] q_way,
    output wire [                 3:0] q_fetched,
    output wire                        q_waiting_tags,
    output wire [`WBL_LINE_ATAG_W-1:0] q_atags,
    output wire [                28:0] q_entry,
    output wire [          `L2T_W-1:0] q_head,

    // allocation for the committing tenant
    input  wire [`WBL_TENANT_W-1:0] a_tenant,
    output wire                     a_ok,
    output wire [    `L2M_ID_W-1:0] a_id,

    // commit actions
    input  wire                         c_alloc_valid,
    input  wire [`WBL_LOCAL_LINE_W-1:0] c_alloc_local,
    input  wire                         c_alloc_way_valid,
    input  wire [                  3:0] c_alloc_way,
    input  wire                         c_alloc_tag_only,
    input  wire [                  1:0] c_alloc_tstate,
    input  wire [                  1:0] c_alloc_halves,
    input  wire [                  3:0] c_alloc_fetched,
    input  wire [                 28:0] c_alloc_entry,
    input  wire                         c_alloc_sys,
    input  wire                         c_alloc_tgt_valid,
    input  wire [           `L2T_W-1:0] c_alloc_tgt,
    input  wire                         c_park_valid,
    input  wire [        `L2M_ID_W-1:0] c_park_id,
    input  wire [           `L2T_W-1:0] c_park_tgt,
    input  wire                         c_tag_try,
    input  wire                         c_rearm_valid,
    input  wire [        `L2M_ID_W-1:0] c_rearm_id,
    input  wire [                  1:0] c_rearm_tstate,
    input  wire                         c_free_valid,
    input  wire [        `L2M_ID_W-1:0] c_free_id,
    input  wire                         c_inst_valid,
    input  wire [        `L2M_ID_W-1:0] c_inst_id,
    input  wire                         c_inst_ok,
    input  wire                         c_inst_written,
    input  wire [ `WBL_LINE_ATAG_W-1:0] c_inst_atags,
    input  wire                         c_pop_valid,
    input  wire [        `L2M_ID_W-1:0] c_pop_id,
    input  wire                         c_end_valid,
    input  wire [        `L2M_ID_W-1:0] c_end_id,
    input  wire                         c_entry_valid,
    input  wire [        `L2M_ID_W-1:0] c_entry_id,
    input  wire [                 28:0] c_entry,
    input  wire                         s_flip_valid,
    input  wire [    `WBL_TENANT_W-1:0] s_flip_tenant,
    output wire                         free_now,
    output wire [`WBL_LOCAL_LINE_W-1:0] free_local,
    output wire [    `WBL_TENANT_W-1:0] free_tenant,
    output wire                         free_soon,
    output wire [    `WBL_TENANT_W-1:0] free_soon_tenant,

    // drain slot offered to select
    input  wire [  `WBL_NUM_TENANT-1:0] egress_space_ok,
    input  wire [  `WBL_NUM_TENANT-1:0] wbb_space_ok,
    output wire                         d_valid,
    output wire [           `L2K_W-1:0] d_kind,
    output wire                         d_amo,
    output wire [        `L2M_ID_W-1:0] d_id,
    output wire [    `WBL_TENANT_W-1:0] d_tenant,
    output wire [`WBL_LOCAL_LINE_W-1:0] d_local,
    output wire                         d_with_data,
    output wire [   `WBL_LINE_BITS-1:0] d_data,
    input  wire                         d_take,

    // line reads
    output wire                         m_rd_valid,
    input  wire                         m_rd_ready,
    output wire [        `L2M_ID_W-1:0] m_rd_id,
    output wire [`WBL_LOCAL_LINE_W-1:0] m_rd_local,
    output wire [                  1:0] m_rd_halves,
    output wire [    `WBL_TENANT_W-1:0] m_rd_tenant,
    input  wire [  `WBL_NUM_TENANT-1:0] rd_space_ok,

    // fills and tag lines
    input  wire                       s_fill_valid,
    output wire                       s_fill_ready,
    input  wire [      `L2M_ID_W-1:0] s_fill_id,
    input  wire                       s_fill_half,
    input  wire                       s_fill_last,
    input  wire                       s_fill_error,
    input  wire [ `WBL_HALF_BITS-1:0] s_fill_data,
    input  wire                       s_tcf_valid,
    input  wire [      `L2M_ID_W-1:0] s_tcf_id,
    input  wire                       s_tcf_error,
    input  wire [`WBL_NUM_TENANT-1:0] s_tcl_wake,

    // status
    output wire [`WBL_NUM_TENANT-1:0] tenant_busy,
    output wire                       tag_done_event,
    output wire [`WBL_NUM_TENANT-1:0] tag_ready_wake
);

  localparam IDW = `L2M_ID_W;
  localparam TN = `WBL_NUM_TENANT;
  localparam LLW = `WBL_LOCAL_LINE_W;
  localparam TGW = `L2T_W;

  // entry state
  reg [  N-1:0] valid_reg;
  reg [    2:0] tenant_reg      [  0:N-1];
  reg [LLW-1:0] local_reg       [  0:N-1];
  reg [  N-1:0] alloc_reg;
  reg [    3:0] way_reg         [  0:N-1];
  reg [  N-1:0] tag_only_reg;
  reg [  N-1:0] sys_reg;
  reg [  N-1:0] stale_reg;
  reg [  N-1:0] tag_ok_reg;
  reg [  N-1:0] tag_own_reg;
  reg [  N-1:0] tag_foreign_reg;
  reg [  N-1:0] tag_err_reg;
  reg [  N-1:0] tag_wait_reg;
  reg [  N-1:0] tag_try_reg;
  reg [    1:0] halves_reg      [  0:N-1];
  reg [    3:0] fetched_reg     [  0:N-1];
  reg [  N-1:0] rd_pend_reg;
  reg [  N-1:0] data_err_reg;
  reg [  N-1:0] written_reg;
  reg [  N-1:0] installed_reg;
  reg [  N-1:0] done_reg;
  reg [  N-1:0] inflight_reg;
  reg [  N-1:0] has_amo_reg;
  reg [   15:0] atags_reg       [  0:N-1];
  // owner to epoch fields of the pending way, rewritten by the install
  reg [   28:0] entry_reg       [  0:N-1];
  reg [TGW-1:0] tgt_reg         [0:4*N-1];
  reg [    1:0] head_reg        [  0:N-1];
  reg [    2:0] count_reg       [  0:N-1];
  reg [    6:0] owned_reg       [ 0:TN-1];
  reg [    6:0] parked_reg      [ 0:TN-1];

  // fill buffer lines
  localparam FB = 8;
  localparam FB_W = 3;
  localparam FB_NOALLOC = 2;
  reg     [ FB-1:0] fb_collect_reg;
  reg     [ FB-1:0] fb_full_reg;
  reg     [IDW-1:0] fb_id_reg      [0:FB-1];
  reg     [ FB-1:0] fb_err_reg;

  // line match
  reg     [  N-1:0] match_reg;
  integer           i;
  integer           i0;
  integer           i3;
  integer           i5;
  always @(posedge clk) begin
    if (!rst_n) begin
      match_reg <= {N{1'b0}};
    end else begin
      for (i0 = 0; i0 < N; i0 = i0 + 1) begin
        match_reg[i0] <= lookup_valid && valid_reg[i0] && (local_reg[i0] == lookup_local);
      end
    end
  end

  wbl_first_set #(
      .N(N),
      .W(IDW)
  ) u_match_enc (
      .bits (match_reg),
      .any  (match_hit),
      .index(match_id)
  );

  // live query
  assign q_valid = valid_reg[q_id];
  assign q_tenant = tenant_reg[q_id];
  assign q_tag_only = tag_only_reg[q_id];
  assign q_done = done_reg[q_id];
  assign q_error = tag_err_reg[q_id] || data_err_reg[q_id];
  assign q_count = count_reg[q_id];
  assign q_stale = stale_reg[q_id];
  assign q_park_ok = valid_reg[q_id] && !tag_only_reg[q_id] && !stale_reg[q_id] && (count_reg[q_id] < 3'd4);
  assign q_installed = installed_reg[q_id];
  assign q_has_amo = has_amo_reg[q_id];
  assign q_alloc = alloc_reg[q_id];
  assign q_way = way_reg[q_id];
  assign q_fetched = fetched_reg[q_id];
  assign q_waiting_tags = tag_own_reg[q_id] || tag_foreign_reg[q_id] || tag_wait_reg[q_id];
  assign q_atags = atags_reg[q_id];
  assign q_entry = entry_reg[q_id];

  // head target of every entry
  wire [  2:0] head_tenant[0:N-1];
  wire [N-1:0] head_amo;
  wire [N-1:0] head_wbb;
  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_head
      wire [IDW+1:0] row = {g[IDW-1:0], head_reg[g]};
      assign head_tenant[g] = tgt_reg[row][`L2T_TENANT_LSB+:3];
      assign head_amo[g] = tgt_reg[row][`L2T_AMO];
      assign head_wbb[g] = tgt_reg[row][`L2T_WBB];
    end
  endgenerate

  // head for the next query
  // The commit stage reads q_head in the same cycle as q_id, so the head is selected a cycle
  // early from q_next_id and corrected for this cycle's answer, park and allocation. The front
  // passes q_next_alloc when the next query takes the entry being allocated now.
  wire [TGW-1:0] next_row[0:3];
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_next_row
      assign next_row[g] = tgt_reg[{q_next_id, g[1:0]}];
    end
  endgenerate

  wire [1:0] next_ptr = head_reg[q_next_id];
  wire [1:0] next_count = count_reg[q_next_id][1:0];
  wire [TGW-1:0] next_kept = next_row[next_ptr];
  wire [TGW-1:0] next_popped = next_row[next_ptr+2'd1];
  wire next_pop = c_pop_valid && (c_pop_id == q_next_id);
  wire next_park = c_park_valid && (c_park_id == q_next_id) && (next_count == {1'b0, next_pop});
  wire next_new = q_next_alloc || (c_alloc_valid && (a_id == q_next_id));
  reg [TGW-1:0] q_head_reg;
  reg [LLW-1:0] q_local_reg;
  reg [2:0] q_tenant_reg;
  always @(posedge clk) begin
    if (next_new) begin
      q_local_reg  <= c_alloc_local;
      q_tenant_reg <= a_tenant;
    end else begin
      q_local_reg  <= local_reg[q_next_id];
      q_tenant_reg <= tenant_reg[q_next_id];
    end
    if (next_new) begin
      q_head_reg <= c_alloc_tgt;
    end else if (next_park) begin
      q_head_reg <= c_park_tgt;
    end else if (next_pop) begin
      q_head_reg <= next_popped;
    end else begin
      q_head_reg <= next_kept;
    end
  end
  assign q_head = q_head_reg;

  // allocation choice: own reserved entries first, then shared
  wire [3:0] rsv_free;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_rsv
      assign rsv_free[g] = !valid_reg[{2'b00, a_tenant, g[1:0]}];
    end
  endgenerate

  wire [IDW-1:0] shared_offset;
  wire           shared_any;
  wire [IDW-1:0] shared_enc = shared_any ? shared_offset + `L2M_RSV : {IDW{1'b0}};

  wbl_first_set #(
      .N(N - `L2M_RSV),
      .W(IDW)
  ) u_shared_enc (
      .bits (~valid_reg[N-1:`L2M_RSV]),
      .any  (shared_any),
      .index(shared_offset)
  );

  reg [1:0] rsv_enc;
  always @(*) begin
    casez (rsv_free)
      4'b???1: rsv_enc = 2'd0;
      4'b??10: rsv_enc = 2'd1;
      4'b?100: rsv_enc = 2'd2;
      default: rsv_enc = 2'd3;
    endcase
  end

  wire [6:0] a_quota = cfg_quota[a_tenant*`WBL_QUOTA_W+:`WBL_QUOTA_W];
  assign a_ok = (owned_reg[a_tenant] < a_quota) && (|rsv_free || shared_any);
  assign a_id = (|rsv_free) ? {2'b00, a_tenant, rsv_enc} : shared_enc;

  generate
    for (g = 0; g < TN; g = g + 1) begin : g_busy
      assign tenant_busy[g] = (owned_reg[g] != 7'd0) || (parked_reg[g] != 7'd0);
    end
  endgenerate

  // free on the last answer, or when an install leaves no target
  wire pop_frees = c_pop_valid && (count_reg[c_pop_id] == 3'd1) &&
                   (installed_reg[c_pop_id] || (c_inst_valid && c_inst_ok && (c_inst_id == c_pop_id)));
  wire inst_frees = c_inst_valid && c_inst_ok && !c_pop_valid && (count_reg[c_inst_id] == 3'd0);
  wire [IDW-1:0] auto_free_id = c_pop_valid ? c_pop_id : c_inst_id;
  wire auto_free = pop_frees || inst_frees;
  wire [IDW-1:0] freed_id = c_free_valid ? c_free_id : auto_free_id;
  assign free_now = auto_free || c_free_valid;
  // Every commit action names the queried entry, so a freed entry's line and tenant are
  // taken from the copies selected a cycle early with the head.
  assign free_local = q_local_reg;
  assign free_tenant = q_tenant_reg;

  // fill buffer lookup
  function fb_holds;
    input [IDW-1:0] id;
    integer e;
    begin
      fb_holds = 1'b0;
      for (e = 0; e < FB; e = e + 1) begin
        if (fb_full_reg[e] && (fb_id_reg[e] == id)) begin
          fb_holds = 1'b1;
        end
      end
    end
  endfunction

  // drain candidates, registered, then masked with live state
  reg [N-1:0] inst_cand_reg;
  reg [N-1:0] ans_cand_reg;
  reg [N-1:0] talloc_cand_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      inst_cand_reg <= {N{1'b0}};
      ans_cand_reg <= {N{1'b0}};
      talloc_cand_reg <= {N{1'b0}};
    end else begin
      for (i3 = 0; i3 < N; i3 = i3 + 1) begin
        talloc_cand_reg[i3] <= valid_reg[i3] && tag_wait_reg[i3] && tag_try_reg[i3];
        inst_cand_reg[i3] <= valid_reg[i3] && !tag_only_reg[i3] && !installed_reg[i3] && ((fb_holds(
            i3[IDW-1:0]
        ) && (alloc_reg[i3] || tag_ok_reg[i3] || tag_err_reg[i3] || data_err_reg[i3])) ||
            (written_reg[i3] && (tag_ok_reg[i3] || tag_err_reg[i3])));
        ans_cand_reg[i3] <= valid_reg[i3] && installed_reg[i3] && (count_reg[i3] != 3'd0) &&
            egress_space_ok[head_tenant[i3]] && (!head_wbb[i3] || wbb_space_ok[head_tenant[i3]]);
      end
    end
  end

  wire [  N-1:0] inst_live = inst_cand_reg & ~inflight_reg & valid_reg & ~installed_reg;
  wire [  N-1:0] ans_live = ans_cand_reg & ~inflight_reg & valid_reg;
  wire [  N-1:0] talloc_live = talloc_cand_reg & ~inflight_reg & valid_reg & tag_wait_reg;
  wire [IDW-1:0] inst_enc;
  wire [IDW-1:0] ans_enc;
  wire [IDW-1:0] talloc_enc;
  wire           d_is_inst;
  wire           ans_any;
  wire           talloc_any;

  wbl_first_set #(
      .N(N),
      .W(IDW)
  ) u_inst_enc (
      .bits (inst_live),
      .any  (d_is_inst),
      .index(inst_enc)
  );

  wbl_first_set #(
      .N(N),
      .W(IDW)
  ) u_ans_enc (
      .bits (ans_live),
      .any  (ans_any),
      .index(ans_enc)
  );

  wbl_first_set #(
      .N(N),
      .W(IDW)
  ) u_talloc_enc (
      .bits (talloc_live),
      .any  (talloc_any),
      .index(talloc_enc)
  );

  // installs, then answers, then tag-line allocations of waiting entries
  wire d_is_talloc = !d_is_inst && !ans_any && talloc_any;
  wire [IDW-1:0] d_sel = d_is_inst ? inst_enc : (d_is_talloc ? talloc_enc : ans_enc);

  // Whether the offered entry holds a full buffer line is found by a second encoder over the
  // candidates that do, so the offer does not wait for the buffer number, whose net also
  // reaches the address pins of every buffer macro.
  reg [N-1:0] fb_owned;
  wire [IDW-1:0] inst_owned_enc;
  wire [IDW-1:0] ans_owned_enc;
  wire [IDW-1:0] talloc_owned_enc;
  wire inst_owned_any;
  wire ans_owned_any;
  wire talloc_owned_any;
  integer i6;
  always @(*) begin
    for (i6 = 0; i6 < N; i6 = i6 + 1) begin
      fb_owned[i6] = fb_holds(i6[IDW-1:0]);
    end
  end

  wbl_first_set #(
      .N(N),
      .W(IDW)
  ) u_inst_owned_enc (
      .bits (inst_live & fb_owned),
      .any  (inst_owned_any),
      .index(inst_owned_enc)
  );

  wbl_first_set #(
      .N(N),
      .W(IDW)
  ) u_ans_owned_enc (
      .bits (ans_live & fb_owned),
      .any  (ans_owned_any),
      .index(ans_owned_enc)
  );

  wbl_first_set #(
      .N(N),
      .W(IDW)
  ) u_talloc_owned_enc (
      .bits (talloc_live & fb_owned),
      .any  (talloc_owned_any),
      .index(talloc_owned_enc)
  );

  wire d_owned = d_is_inst ? (inst_owned_any && (inst_owned_enc == inst_enc)) :
                 d_is_talloc ? (talloc_owned_any && (talloc_owned_enc == talloc_enc)) :
                               (ans_owned_any && (ans_owned_enc == ans_enc));
  wire [2:0] d_head_tenant = head_tenant[d_sel];
  reg d_fb_owner;
  reg [FB_W-1:0] d_fb_entry;
  integer e0;
  always @(*) begin
    d_fb_owner = 1'b0;
    d_fb_entry = {FB_W{1'b0}};
    for (e0 = 0; e0 < FB; e0 = e0 + 1) begin
      if (fb_full_reg[e0] && (fb_id_reg[e0] == d_sel)) begin
        d_fb_owner = 1'b1;
        d_fb_entry = e0[FB_W-1:0];
      end
    end
  end

  // A line is offered once its buffer was read in the cycle before, while it was already full.
  // The read is matched by the entry it was made for, because the buffer number also drives the
  // address pins of every buffer macro.
  reg  [           IDW-1:0] fb_rd_id_reg;
  reg                       fb_rd_full_reg;
  wire [`WBL_LINE_BITS-1:0] fb_rd_data;
  wire                      d_data_ready = fb_rd_full_reg && (fb_rd_id_reg == d_sel);

  always @(posedge clk) begin
    if (!rst_n) begin
      fb_rd_full_reg <= 1'b0;
    end else begin
      fb_rd_full_reg <= d_fb_owner;
    end
    fb_rd_id_reg <= d_sel;
  end

  assign d_valid = (d_is_inst || ans_any || d_is_talloc) && (!d_owned || d_data_ready);
  assign d_kind = d_is_inst ? `L2K_INSTALL : (d_is_talloc ? `L2K_TALLOC : `L2K_ANSWER);
  assign d_amo = !d_is_inst && !d_is_talloc && head_amo[d_sel];
  assign d_id = d_sel;
  assign d_tenant = (d_is_inst || d_is_talloc || (count_reg[d_sel] == 3'd0)) ? tenant_reg[d_sel] : d_head_tenant;
  assign d_local = local_reg[d_sel];
  assign d_with_data = d_owned;
  assign d_data = fb_rd_data;

  // a drain slot that will likely free its entry at commit, four cycles ahead
  assign free_soon = d_take && !d_is_talloc &&
      (d_is_inst ? (count_reg[d_sel] <= 3'd1) : (count_reg[d_sel] == 3'd1));
  assign free_soon_tenant = tenant_reg[d_sel];

  // the buffer is released once an allocating or failed fill carries its data into the pipe
  wire fb_release_take = d_take && d_is_inst && d_fb_owner &&
                         (alloc_reg[d_sel] || data_err_reg[d_sel]);

  // read issue: the offer is chosen again every cycle among tenants with fill-buffer space
  reg rd_valid_reg;
  reg [IDW-1:0] rd_id_reg;
  wire rd_fire = rd_valid_reg && m_rd_ready;
  reg [N-1:0] rd_cand;
  wire [IDW-1:0] rd_enc;
  wire rd_any;
  always @(*) begin
    for (i5 = 0; i5 < N; i5 = i5 + 1) begin
      rd_cand[i5] = rd_pend_reg[i5] && rd_space_ok[tenant_reg[i5]] && !(rd_fire && (rd_id_reg == i5[IDW-1:0]));
    end
  end

  wbl_first_set #(
      .N(N),
      .W(IDW)
  ) u_rd_enc (
      .bits (rd_cand),
      .any  (rd_any),
      .index(rd_enc)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg <= 1'b0;
      rd_id_reg <= {IDW{1'b0}};
    end else begin
      rd_valid_reg <= rd_any;
      rd_id_reg <= rd_enc;
    end
  end

  assign m_rd_valid = rd_valid_reg;
  assign m_rd_id = rd_id_reg;
  assign m_rd_local = local_reg[rd_id_reg];
  assign m_rd_halves = halves_reg[rd_id_reg];
  assign m_rd_tenant = tenant_reg[rd_id_reg];

  // fill collection: a beat joins the line collecting its read, or opens a free line
  reg [FB-1:0] fb_join;
  reg [FB-1:0] fb_open;
  integer e1;
  always @(*) begin
    fb_join = {FB{1'b0}};
    fb_open = {FB{1'b0}};
    for (e1 = 0; e1 < FB; e1 = e1 + 1) begin
      fb_join[e1] = fb_collect_reg[e1] && (fb_id_reg[e1] == s_fill_id);
    end
    for (e1 = FB - 1; e1 >= 0; e1 = e1 - 1) begin
      if (!fb_collect_reg[e1] && !fb_full_reg[e1]) begin
        fb_open = {FB{1'b0}};
        fb_open[e1] = 1'b1;
      end
    end
  end

  // lines kept by misses served without allocation are capped, so other fills keep flowing
  reg [FB_W:0] fb_noalloc;
  integer e4;
  always @(*) begin
    fb_noalloc = {(FB_W + 1) {1'b0}};
    for (e4 = 0; e4 < FB; e4 = e4 + 1) begin
      if ((fb_collect_reg[e4] || fb_full_reg[e4]) && !alloc_reg[fb_id_reg[e4]]) begin
        fb_noalloc = fb_noalloc + 1'b1;
      end
    end
  end

  wire fb_open_ok = alloc_reg[s_fill_id] || (fb_noalloc < FB_NOALLOC);
  wire [FB-1:0] fb_take = (|fb_join) ? fb_join : (fb_open_ok ? fb_open : {FB{1'b0}});
  assign s_fill_ready = |fb_take;
  wire fill_fire = s_fill_valid && s_fill_ready;
  wire fill_err = s_fill_error || (|(fb_join & fb_err_reg));

  integer e2;
  always @(posedge clk) begin
    if (!rst_n) begin
      fb_collect_reg <= {FB{1'b0}};
      fb_full_reg <= {FB{1'b0}};
      fb_err_reg <= {FB{1'b0}};
    end else begin
      for (e2 = 0; e2 < FB; e2 = e2 + 1) begin
        if (fill_fire && fb_take[e2]) begin
          fb_err_reg[e2] <= fill_err;
          fb_collect_reg[e2] <= !s_fill_last;
          fb_full_reg[e2] <= s_fill_last;
        end else if (fb_full_reg[e2] && (fb_id_reg[e2] == d_sel) && fb_release_take) begin
          fb_full_reg[e2] <= 1'b0;
        end else if (fb_full_reg[e2] && (fb_id_reg[e2] == freed_id) && free_now) begin
          fb_full_reg[e2] <= 1'b0;
        end
      end
    end
  end

  integer e3;
  always @(posedge clk) begin
    for (e3 = 0; e3 < FB; e3 = e3 + 1) begin
      if (fill_fire && fb_take[e3]) begin
        fb_id_reg[e3] <= s_fill_id;
      end
    end
  end

  // Fill buffer data, written by half lines and read as whole lines. The write address leaves
  // out the open check, which only gates the enable.
  wire [FB-1:0] fb_wr_line = (|fb_join) ? fb_join : fb_open;
  reg [FB_W-1:0] fb_wr_entry;
  integer e5;
  always @(*) begin
    fb_wr_entry = {FB_W{1'b0}};
    for (e5 = 0; e5 < FB; e5 = e5 + 1) begin
      fb_wr_entry = fb_wr_entry | ({FB_W{fb_wr_line[e5]}} & e5[FB_W-1:0]);
    end
  end

  wbl_rf_1r1w #(
      .DEPTH (FB),
      .WIDTH (`WBL_LINE_BITS),
      .GROUPS(2)
  ) u_fb_data (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(d_fb_entry),
      .rd_data(fb_rd_data),
      .wr_en  ({fill_fire && s_fill_half, fill_fire && !s_fill_half}),
      .wr_addr(fb_wr_entry),
      .wr_data({s_fill_data, s_fill_data})
  );

  assign tag_done_event = s_tcf_valid;

  // A tag-only entry made done by an allocation slot that finds its tag line present, or by another
  // tenant's refusal, wakes its own tenant here. Nothing else would wake the store that sleeps on
  // it. The pulse comes a cycle late, when a replay can see the entry done.
  reg [TN-1:0] foreign_tonly;
  integer i7;
  always @(*) begin
    foreign_tonly = {TN{1'b0}};
    for (i7 = 0; i7 < N; i7 = i7 + 1) begin
      if (valid_reg[i7] && tag_only_reg[i7] && tag_foreign_reg[i7]) begin
        foreign_tonly[tenant_reg[i7]] = 1'b1;
      end
    end
  end

  wire rearm_ready = c_rearm_valid && tag_only_reg[c_rearm_id] && (c_rearm_tstate == `L2TS_OK);
  reg [TN-1:0] tag_ready_wake_reg;
  integer t7;
  always @(posedge clk) begin
    if (!rst_n) begin
      tag_ready_wake_reg <= {TN{1'b0}};
    end else begin
      for (t7 = 0; t7 < TN; t7 = t7 + 1) begin
        tag_ready_wake_reg[t7] <= ((|s_tcl_wake) && foreign_tonly[t7]) ||
            (rearm_ready && (tenant_reg[c_rearm_id] == t7[2:0]));
      end
    end
  end

  assign tag_ready_wake = tag_ready_wake_reg;

  // entry updates
  integer t;
  wire [1:0] park_ptr = head_reg[c_park_id] + count_reg[c_park_id][1:0];
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {N{1'b0}};
      alloc_reg <= {N{1'b0}};
      tag_only_reg <= {N{1'b0}};
      sys_reg <= {N{1'b0}};
      stale_reg <= {N{1'b0}};
      tag_ok_reg <= {N{1'b0}};
      tag_own_reg <= {N{1'b0}};
      tag_foreign_reg <= {N{1'b0}};
      tag_err_reg <= {N{1'b0}};
      tag_wait_reg <= {N{1'b0}};
      tag_try_reg <= {N{1'b0}};
      rd_pend_reg <= {N{1'b0}};
      data_err_reg <= {N{1'b0}};
      written_reg <= {N{1'b0}};
      installed_reg <= {N{1'b0}};
      done_reg <= {N{1'b0}};
      inflight_reg <= {N{1'b0}};
      has_amo_reg <= {N{1'b0}};
      for (i = 0; i < N; i = i + 1) begin
        head_reg[i]   <= 2'd0;
        count_reg[i]  <= 3'd0;
        tenant_reg[i] <= 3'd0;
      end
      for (t = 0; t < TN; t = t + 1) begin
        owned_reg[t]  <= 7'd0;
        parked_reg[t] <= 7'd0;
      end
    end else begin
      // system lines in flight for a tenant whose epoch flips are not installed
      if (s_flip_valid) begin
        for (i = 0; i < N; i = i + 1) begin
          if (valid_reg[i] && sys_reg[i] && !tag_only_reg[i] && (tenant_reg[i] == s_flip_tenant)) begin
            stale_reg[i] <= 1'b1;
          end
        end
      end

      // Waiting entries try their tag-line allocation again after any completion, which can leave
      // room in a set. A refused lookup retries only the entry it was made for, because waking
      // every entry of the tenant let refusals among its own allocation slots feed each other.
      for (i = 0; i < N; i = i + 1) begin
        if (valid_reg[i] && tag_wait_reg[i] && s_tcf_valid) begin
          tag_try_reg[i] <= 1'b1;
        end
      end

      // tag lines
      if (s_tcf_valid || (|s_tcl_wake)) begin
        for (i = 0; i < N; i = i + 1) begin
          if (valid_reg[i] && tag_foreign_reg[i]) begin
            tag_foreign_reg[i] <= 1'b0;
            tag_ok_reg[i] <= 1'b1;
            if (tag_only_reg[i]) begin
              done_reg[i] <= 1'b1;
            end
          end
        end
      end
      if (s_tcf_valid) begin
        if (valid_reg[s_tcf_id] && tag_own_reg[s_tcf_id]) begin
          tag_own_reg[s_tcf_id] <= 1'b0;
          tag_ok_reg[s_tcf_id]  <= !s_tcf_error;
          tag_err_reg[s_tcf_id] <= s_tcf_error;
          if (tag_only_reg[s_tcf_id]) begin
            done_reg[s_tcf_id] <= 1'b1;
          end
        end
      end

      // fills
      if (fill_fire && s_fill_last) begin
        data_err_reg[s_fill_id] <= fill_err;
      end

      // read issue
      if (rd_fire) begin
        rd_pend_reg[rd_id_reg] <= 1'b0;
      end

      // drain slot in flight
      if (d_take) begin
        inflight_reg[d_sel] <= 1'b1;
        if (d_is_talloc) begin
          tag_try_reg[d_sel] <= 1'b0;
        end
      end
      if (c_end_valid) begin
        inflight_reg[c_end_id] <= 1'b0;
      end

      // install
      if (c_inst_valid) begin
        if (c_inst_written) begin
          written_reg[c_inst_id] <= 1'b1;
        end
        if (c_inst_ok) begin
          installed_reg[c_inst_id] <= 1'b1;
          atags_reg[c_inst_id] <= c_inst_atags;
        end
      end

      // entry fields rewritten by an install or an atomic answer
      if (c_entry_valid) begin
        entry_reg[c_entry_id] <= c_entry;
      end

      // answered target
      if (c_pop_valid) begin
        head_reg[c_pop_id] <= head_reg[c_pop_id] + 2'd1;
        count_reg[c_pop_id] <= count_reg[c_pop_id] - 3'd1;
        parked_reg[head_tenant[c_pop_id]] <= parked_reg[head_tenant[c_pop_id]] - 7'd1;
      end

      // park
      if (c_park_valid) begin
        tgt_reg[{c_park_id, park_ptr}] <= c_park_tgt;
        if (c_park_tgt[`L2T_AMO]) begin
          has_amo_reg[c_park_id] <= 1'b1;
        end
        count_reg[c_park_id] <= count_reg[c_park_id] + 3'd1;
        parked_reg[c_park_tgt[`L2T_TENANT_LSB+:3]] <= parked_reg[c_park_tgt[`L2T_TENANT_LSB+:3]] + 7'd1;
      end

      // tag wait rearmed
      if (c_rearm_valid) begin
        done_reg[c_rearm_id] <= tag_only_reg[c_rearm_id] && (c_rearm_tstate == `L2TS_OK);
        tag_ok_reg[c_rearm_id] <= (c_rearm_tstate == `L2TS_OK);
        tag_own_reg[c_rearm_id] <= (c_rearm_tstate == `L2TS_OWN);
        tag_foreign_reg[c_rearm_id] <= (c_rearm_tstate == `L2TS_FOREIGN);
        tag_err_reg[c_rearm_id] <= 1'b0;
        tag_wait_reg[c_rearm_id] <= (c_rearm_tstate == `L2TS_WAIT);
        if (c_rearm_tstate == `L2TS_WAIT) begin
          tag_try_reg[c_rearm_id] <= c_tag_try || s_tcf_valid || s_tcl_wake[tenant_reg[c_rearm_id]];
        end else if (tag_wait_reg[c_rearm_id]) begin
          rd_pend_reg[c_rearm_id] <= !tag_only_reg[c_rearm_id];
        end
      end

      // free
      if (free_now) begin
        valid_reg[c_free_valid?c_free_id : auto_free_id]   <= 1'b0;
        rd_pend_reg[c_free_valid?c_free_id : auto_free_id] <= 1'b0;
      end

      // allocate
      if (c_alloc_valid) begin
        valid_reg[a_id] <= 1'b1;
        tenant_reg[a_id] <= a_tenant;
        local_reg[a_id] <= c_alloc_local;
        alloc_reg[a_id] <= c_alloc_way_valid;
        way_reg[a_id] <= c_alloc_way;
        tag_only_reg[a_id] <= c_alloc_tag_only;
        sys_reg[a_id] <= c_alloc_sys;
        stale_reg[a_id] <= 1'b0;
        tag_ok_reg[a_id] <= (c_alloc_tstate == `L2TS_OK);
        tag_own_reg[a_id] <= (c_alloc_tstate == `L2TS_OWN);
        tag_foreign_reg[a_id] <= (c_alloc_tstate == `L2TS_FOREIGN);
        tag_err_reg[a_id] <= 1'b0;
        tag_wait_reg[a_id] <= (c_alloc_tstate == `L2TS_WAIT);
        tag_try_reg[a_id] <= c_tag_try || s_tcf_valid || s_tcl_wake[a_tenant];
        halves_reg[a_id] <= c_alloc_halves;
        fetched_reg[a_id] <= c_alloc_fetched;
        entry_reg[a_id] <= c_alloc_entry;
        // the data read waits until the tag line is allocated or on its way
        rd_pend_reg[a_id] <= !c_alloc_tag_only && (c_alloc_tstate != `L2TS_WAIT);
        data_err_reg[a_id] <= 1'b0;
        written_reg[a_id] <= 1'b0;
        installed_reg[a_id] <= 1'b0;
        done_reg[a_id] <= c_alloc_tag_only && (c_alloc_tstate == `L2TS_OK);
        inflight_reg[a_id] <= 1'b0;
        head_reg[a_id] <= 2'd0;
        count_reg[a_id] <= {2'b00, c_alloc_tgt_valid};
        tgt_reg[{a_id, 2'd0}] <= c_alloc_tgt;
        has_amo_reg[a_id] <= c_alloc_tgt_valid && c_alloc_tgt[`L2T_AMO];
        if (c_alloc_tgt_valid) begin
          parked_reg[c_alloc_tgt[`L2T_TENANT_LSB+:3]] <=
              parked_reg[c_alloc_tgt[`L2T_TENANT_LSB+:3]] + 7'd1;
        end
      end

      // tenant ownership
      for (t = 0; t < TN; t = t + 1) begin
        owned_reg[t] <= owned_reg[t] + {6'd0, c_alloc_valid && (a_tenant == t[2:0])} -
            {6'd0, free_now && (tenant_reg[c_free_valid ? c_free_id : auto_free_id] == t[2:0])};
      end
    end
  end

endmodule
