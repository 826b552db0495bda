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
    // the queried entry is registered from q_next_id; q_id is read by the bound checkers
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [       `L2M_ID_W-1:0] q_id,
    /* verilator lint_on UNUSEDSIGNAL */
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
    input  wire [`WBL_NUM_TENANT-1:0] s_tcl_room,

    // status
    output wire [`WBL_NUM_TENANT-1:0] tenant_busy,
    output wire                       tag_done_event,
    output wire [`WBL_NUM_TENANT-1:0] tag_ready_wake
);

  localparam IDW = `L2M_ID_W;
  localparam TN = `WBL_NUM_TENANT;
  localparam LLW = `WBL_LOCAL_LINE_W;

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
  reg [    2:0] count_reg       [  0:N-1];

  // fill buffer lines
  localparam FB = 8;
  localparam FB_W = 3;

  // fill events, from the fill buffer
  wire fill_fire;
  wire fill_err;

  // line match
  reg     [  N-1:0] match_reg;
  integer           i;
  genvar            g;
  always @(posedge clk) begin
    if (!rst_n) begin
      match_reg <= {N{1'b0}};
    end else begin
      for (i = 0; i < N; i = i + 1) begin
        match_reg[i] <= lookup_valid && valid_reg[i] && (local_reg[i] == lookup_local);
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

  // The commit stage reads the queried entry from registers, so its state is selected and its
  // target row read a cycle early from q_next_id, and corrected for this cycle's changes. The front passes
  // q_next_alloc when the next query takes the entry being allocated now.
  wire next_new = q_next_alloc || (c_alloc_valid && (a_id == q_next_id));
  reg [LLW-1:0] q_local_reg;
  always @(posedge clk) begin
    if (next_new) begin
      q_local_reg <= c_alloc_local;
    end else begin
      q_local_reg <= local_reg[q_next_id];
    end
  end

  // target lists
  wire [N*3-1:0] head_tenant_flat;
  wire [  N-1:0] head_amo;
  wire [  N-1:0] head_wbb;

  wbl_l2_mshr_targets #(
      .N(N)
  ) u_targets (
      .clk          (clk),
      .rst_n        (rst_n),
      .c_alloc_valid(c_alloc_valid),
      .a_id         (a_id),
      .c_alloc_tgt  (c_alloc_tgt),
      .c_park_valid (c_park_valid),
      .c_park_id    (c_park_id),
      .q_count      (q_count[1:0]),
      .c_park_tgt   (c_park_tgt),
      .c_pop_valid  (c_pop_valid),
      .c_pop_id     (c_pop_id),
      .head_tenant  (head_tenant_flat),
      .head_amo     (head_amo),
      .head_wbb     (head_wbb),
      .q_next_id    (q_next_id),
      .q_next_new   (next_new),
      .q_head       (q_head)
  );

  // Free on the last answer, or when an install leaves no target. Answers and installs name the
  // queried entry, so its count and install come from the registered query.
  wire pop_frees = c_pop_valid && (q_count == 3'd1) && (q_installed || (c_inst_valid && c_inst_ok));
  wire inst_frees = c_inst_valid && c_inst_ok && !c_pop_valid && (q_count == 3'd0);
  wire [IDW-1:0] auto_free_id = c_pop_valid ? c_pop_id : c_inst_id;
  wire auto_free = pop_frees || inst_frees;
  wire [IDW-1:0] freed_id = c_free_valid ? c_free_id : auto_free_id;
  assign free_now = auto_free || c_free_valid;

  // The free leaves the module and clears the entry in its own cycle, because the front marks
  // the younger slots of the line and the next lookup must not match the entry. The allocation
  // choice also takes it at once, so that a tenant below its reserve gets the entry in the next
  // cycle. The tenant counts and the fill buffer line take it a cycle late from this register.
  reg free_late_reg;
  reg [IDW-1:0] freed_late_id_reg;
  reg [2:0] freed_late_tenant_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      free_late_reg <= 1'b0;
    end else begin
      free_late_reg <= free_now;
    end
    freed_late_id_reg <= freed_id;
    freed_late_tenant_reg <= tenant_reg[freed_id];
  end
  // Every commit action names the queried entry, so a freed entry's line and tenant are
  // taken from the copies selected a cycle early with the head.
  assign free_local = q_local_reg;
  assign free_tenant = q_tenant;


  // registered state of the queried entry
  wbl_l2_mshr_query u_query (
      .clk              (clk),
      .rst_n            (rst_n),
      .next_id          (q_next_id),
      .next_new         (next_new),
      .base_valid       (valid_reg[q_next_id]),
      .base_tenant      (tenant_reg[q_next_id]),
      .base_tag_only    (tag_only_reg[q_next_id]),
      .base_stale       (stale_reg[q_next_id]),
      .base_sys         (sys_reg[q_next_id]),
      .base_tag_own     (tag_own_reg[q_next_id]),
      .base_tag_foreign (tag_foreign_reg[q_next_id]),
      .base_tag_err     (tag_err_reg[q_next_id]),
      .base_tag_wait    (tag_wait_reg[q_next_id]),
      .base_data_err    (data_err_reg[q_next_id]),
      .base_installed   (installed_reg[q_next_id]),
      .base_done        (done_reg[q_next_id]),
      .base_has_amo     (has_amo_reg[q_next_id]),
      .base_alloc       (alloc_reg[q_next_id]),
      .base_way         (way_reg[q_next_id]),
      .base_fetched     (fetched_reg[q_next_id]),
      .base_atags       (atags_reg[q_next_id]),
      .base_entry       (entry_reg[q_next_id]),
      .base_count       (count_reg[q_next_id]),
      .a_tenant         (a_tenant),
      .c_alloc_way_valid(c_alloc_way_valid),
      .c_alloc_way      (c_alloc_way),
      .c_alloc_tag_only (c_alloc_tag_only),
      .c_alloc_tstate   (c_alloc_tstate),
      .c_alloc_fetched  (c_alloc_fetched),
      .c_alloc_entry    (c_alloc_entry),
      .c_alloc_tgt_valid(c_alloc_tgt_valid),
      .c_alloc_tgt_amo  (c_alloc_tgt[`L2T_AMO]),
      .c_park_valid     (c_park_valid),
      .c_park_id        (c_park_id),
      .c_park_tgt_amo   (c_park_tgt[`L2T_AMO]),
      .c_rearm_valid    (c_rearm_valid),
      .c_rearm_id       (c_rearm_id),
      .c_rearm_tstate   (c_rearm_tstate),
      .c_inst_valid     (c_inst_valid),
      .c_inst_id        (c_inst_id),
      .c_inst_ok        (c_inst_ok),
      .c_inst_atags     (c_inst_atags),
      .c_pop_valid      (c_pop_valid),
      .c_pop_id         (c_pop_id),
      .c_entry_valid    (c_entry_valid),
      .c_entry_id       (c_entry_id),
      .c_entry          (c_entry),
      .free_now         (free_now),
      .freed_id         (freed_id),
      .s_flip_valid     (s_flip_valid),
      .s_flip_tenant    (s_flip_tenant),
      .s_tcf_valid      (s_tcf_valid),
      .s_tcf_id         (s_tcf_id),
      .s_tcf_error      (s_tcf_error),
      .s_tcl_any        (|s_tcl_wake),
      .fill_last        (fill_fire && s_fill_last),
      .s_fill_id        (s_fill_id),
      .fill_err         (fill_err),
      .q_valid          (q_valid),
      .q_tenant         (q_tenant),
      .q_tag_only       (q_tag_only),
      .q_stale          (q_stale),
      .q_done           (q_done),
      .q_error          (q_error),
      .q_park_ok        (q_park_ok),
      .q_installed      (q_installed),
      .q_has_amo        (q_has_amo),
      .q_count          (q_count),
      .q_alloc          (q_alloc),
      .q_way            (q_way),
      .q_fetched        (q_fetched),
      .q_waiting_tags   (q_waiting_tags),
      .q_atags          (q_atags),
      .q_entry          (q_entry)
  );

  // allocation choice: own reserved entries first, then shared
  wire [TN*7-1:0] owned_flat;

  wbl_l2_mshr_alloc #(
      .N(N)
  ) u_alloc (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_quota  (cfg_quota),
      .valid      (valid_reg),
      .owned      (owned_flat),
      .a_tenant   (a_tenant),
      .a_ok       (a_ok),
      .a_id       (a_id),
      .alloc_valid(c_alloc_valid),
      .free_valid (free_now),
      .free_commit(c_free_valid),
      .free_pop   (c_pop_valid),
      .commit_id  (c_free_id),
      .pop_id     (c_pop_id),
      .inst_id    (c_inst_id)
  );

  // drain offer
  wire [   N*3-1:0] tenant_flat;
  wire [ N*LLW-1:0] local_flat;
  wire [     N-1:0] count_zero;
  wire [     N-1:0] count_one;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_flat
      assign tenant_flat[g*3+:3] = tenant_reg[g];
      assign local_flat[g*LLW+:LLW] = local_reg[g];
      assign count_zero[g] = (count_reg[g] == 3'd0);
      assign count_one[g] = (count_reg[g] == 3'd1);
    end
  endgenerate

  wire [     N-1:0] fb_owned;
  wire [N*FB_W-1:0] fb_index;
  wire [  FB_W-1:0] fb_line;
  wire              load_with_data;
  wire [  FB_W-1:0] load_line;

  wbl_l2_mshr_drain #(
      .N (N),
      .FB(FB)
  ) u_drain (
      .clk            (clk),
      .rst_n          (rst_n),
      .valid          (valid_reg),
      .inflight       (inflight_reg),
      .installed      (installed_reg),
      .tag_only       (tag_only_reg),
      .tag_ok         (tag_ok_reg),
      .tag_err        (tag_err_reg),
      .tag_wait       (tag_wait_reg),
      .tag_try        (tag_try_reg),
      .data_err       (data_err_reg),
      .alloc          (alloc_reg),
      .written        (written_reg),
      .count_zero     (count_zero),
      .count_one      (count_one),
      .tenant         (tenant_flat),
      .line           (local_flat),
      .head_tenant    (head_tenant_flat),
      .head_amo       (head_amo),
      .head_wbb       (head_wbb),
      .egress_space_ok(egress_space_ok),
      .wbb_space_ok   (wbb_space_ok),
      .fb_owned       (fb_owned),
      .fb_index       (fb_index),
      .fb_line        (fb_line),
      .c_rearm_valid  (c_rearm_valid),
      .c_rearm_id     (c_rearm_id),
      .c_free_valid   (c_free_valid),
      .c_free_id      (c_free_id),
      .d_valid        (d_valid),
      .d_kind         (d_kind),
      .d_amo          (d_amo),
      .d_id           (d_id),
      .d_tenant       (d_tenant),
      .d_local        (d_local),
      .d_with_data    (d_with_data),
      .free_soon      (free_soon),
      .free_soon_tenant(free_soon_tenant),
      .d_take         (d_take),
      .load_with_data (load_with_data),
      .load_line      (load_line)
  );


  // the buffer line is released once an allocating or failed fill carries its data into the pipe
  wire fb_release = d_take && (d_kind == `L2K_INSTALL) && d_with_data &&
      (alloc_reg[d_id] || data_err_reg[d_id]);

  // fill buffers
  wbl_l2_mshr_fill #(
      .N (N),
      .FB(FB)
  ) u_fill (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc        (alloc_reg),
      .s_fill_valid (s_fill_valid),
      .s_fill_ready (s_fill_ready),
      .s_fill_id    (s_fill_id),
      .s_fill_half  (s_fill_half),
      .s_fill_last  (s_fill_last),
      .s_fill_error (s_fill_error),
      .s_fill_data  (s_fill_data),
      .fill_fire    (fill_fire),
      .fill_err     (fill_err),
      .fb_owned     (fb_owned),
      .fb_index     (fb_index),
      .release_valid (fb_release),
      .free_late     (free_late_reg),
      .freed_late_id (freed_late_id_reg),
      .load_with_data(load_with_data),
      .load_line     (load_line),
      .rd_line       (fb_line),
      .rd_data       (d_data)
  );

  // line reads
  wire [N*2-1:0] halves_flat;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_halves
      assign halves_flat[g*2+:2] = halves_reg[g];
    end
  endgenerate

  wire rd_fire;

  wbl_l2_mshr_reads #(
      .N(N)
  ) u_reads (
      .clk        (clk),
      .rst_n      (rst_n),
      .rd_pend    (rd_pend_reg),
      .tenant     (tenant_flat),
      .line       (local_flat),
      .halves     (halves_flat),
      .rd_space_ok(rd_space_ok),
      .m_rd_valid (m_rd_valid),
      .m_rd_ready (m_rd_ready),
      .m_rd_id    (m_rd_id),
      .m_rd_local (m_rd_local),
      .m_rd_halves(m_rd_halves),
      .m_rd_tenant(m_rd_tenant),
      .rd_fire    (rd_fire)
  );

  assign tag_done_event = s_tcf_valid;

  // tag-only entries made done without a completion
  wire rearm_ready = c_rearm_valid && tag_only_reg[c_rearm_id] && (c_rearm_tstate == `L2TS_OK);

  // entries and targets per tenant
  wire [TN-1:0] room_seen;

  wbl_l2_mshr_tenants #(
      .N(N)
  ) u_tenants (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_valid     (c_alloc_valid),
      .alloc_tenant    (a_tenant),
      .free_late       (free_late_reg),
      .free_late_tenant(freed_late_tenant_reg),
      .alloc_tgt_valid (c_alloc_tgt_valid),
      .alloc_tgt_tenant(c_alloc_tgt[`L2T_TENANT_LSB+:3]),
      .park_valid      (c_park_valid),
      .park_tenant     (c_park_tgt[`L2T_TENANT_LSB+:3]),
      .pop_valid       (c_pop_valid),
      .pop_tenant      (head_tenant_flat[c_pop_id*3+:3]),
      .foreign_tonly   (valid_reg & tag_only_reg & tag_foreign_reg),
      .tenant          (tenant_flat),
      .tcl_any         (|s_tcl_wake),
      .tcl_room        (s_tcl_room),
      .rearm_ready     (rearm_ready),
      .rearm_tenant    (tenant_reg[c_rearm_id]),
      .owned           (owned_flat),
      .tenant_busy     (tenant_busy),
      .tag_ready_wake  (tag_ready_wake),
      .room_seen       (room_seen)
  );

  // entry updates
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
        count_reg[i]  <= 3'd0;
        tenant_reg[i] <= 3'd0;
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

      // Waiting entries try their tag-line allocation again after any completion and after room
      // for their tenant, which can each leave a way for them. A refused lookup retries only the
      // entry it was made for, because waking every entry of the tenant let refusals among its
      // own allocation slots feed each other.
      for (i = 0; i < N; i = i + 1) begin
        if (valid_reg[i] && tag_wait_reg[i] && (s_tcf_valid || s_tcl_room[tenant_reg[i]])) begin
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
        rd_pend_reg[m_rd_id] <= 1'b0;
      end

      // drain slot in flight
      if (d_take) begin
        inflight_reg[d_id] <= 1'b1;
        if (d_kind == `L2K_TALLOC) begin
          tag_try_reg[d_id] <= 1'b0;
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
        count_reg[c_pop_id] <= count_reg[c_pop_id] - 3'd1;
      end

      // park
      if (c_park_valid) begin
        if (c_park_tgt[`L2T_AMO]) begin
          has_amo_reg[c_park_id] <= 1'b1;
        end
        count_reg[c_park_id] <= count_reg[c_park_id] + 3'd1;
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
          tag_try_reg[c_rearm_id] <= c_tag_try || s_tcf_valid ||
              s_tcl_wake[tenant_reg[c_rearm_id]] || room_seen[tenant_reg[c_rearm_id]];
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
        tag_try_reg[a_id] <= c_tag_try || s_tcf_valid || s_tcl_wake[a_tenant] ||
            room_seen[a_tenant];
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
        count_reg[a_id] <= {2'b00, c_alloc_tgt_valid};
        has_amo_reg[a_id] <= c_alloc_tgt_valid && c_alloc_tgt[`L2T_AMO];
      end
    end
  end

endmodule
