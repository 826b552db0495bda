`include "wbl_defs.vh"
`include "wbl_l2_fields.vh"

module wbl_l2_mshr_harness #(
    parameter N     = 34,
    parameter CHECK = 0
) (
    input wire [`L2M_ID_W-1:0] pair_first,
    input wire [`L2M_ID_W-1:0] pair_second,
    input wire clk,
    input wire rst_n,
    input wire [`WBL_NUM_TENANT*`WBL_QUOTA_W-1:0] cfg_quota,
    input wire lookup_valid,
    input wire [`WBL_LOCAL_LINE_W-1:0] lookup_local,
    input wire [`L2M_ID_W-1:0] q_id,
    input wire [`L2M_ID_W-1:0] q_next_id,
    input wire q_next_alloc,
    input wire [`WBL_TENANT_W-1:0] a_tenant,
    input wire c_alloc_valid,
    input wire [`WBL_LOCAL_LINE_W-1:0] c_alloc_local,
    input wire c_alloc_way_valid,
    input wire [3:0] c_alloc_way,
    input wire c_alloc_tag_only,
    input wire [1:0] c_alloc_tstate,
    input wire [1:0] c_alloc_halves,
    input wire [3:0] c_alloc_fetched,
    input wire [28:0] c_alloc_entry,
    input wire c_alloc_sys,
    input wire c_alloc_tgt_valid,
    input wire [`L2T_W-1:0] c_alloc_tgt,
    input wire c_park_valid,
    input wire [`L2M_ID_W-1:0] c_park_id,
    input wire [`L2T_W-1:0] c_park_tgt,
    input wire c_tag_try,
    input wire c_rearm_valid,
    input wire [`L2M_ID_W-1:0] c_rearm_id,
    input wire [1:0] c_rearm_tstate,
    input wire c_free_valid,
    input wire [`L2M_ID_W-1:0] c_free_id,
    input wire c_inst_valid,
    input wire [`L2M_ID_W-1:0] c_inst_id,
    input wire c_inst_ok,
    input wire c_inst_written,
    input wire [`WBL_LINE_ATAG_W-1:0] c_inst_atags,
    input wire c_pop_valid,
    input wire [`L2M_ID_W-1:0] c_pop_id,
    input wire c_end_valid,
    input wire [`L2M_ID_W-1:0] c_end_id,
    input wire c_entry_valid,
    input wire [`L2M_ID_W-1:0] c_entry_id,
    input wire [28:0] c_entry,
    input wire s_flip_valid,
    input wire [`WBL_TENANT_W-1:0] s_flip_tenant,
    input wire [`WBL_NUM_TENANT-1:0] egress_space_ok,
    input wire [`WBL_NUM_TENANT-1:0] wbb_space_ok,
    input wire d_take,
    input wire m_rd_ready,
    input wire [`WBL_NUM_TENANT-1:0] rd_space_ok,
    input wire s_fill_valid,
    input wire [`L2M_ID_W-1:0] s_fill_id,
    input wire s_fill_half,
    input wire s_fill_last,
    input wire s_fill_error,
    input wire [`WBL_HALF_BITS-1:0] s_fill_data,
    input wire s_tcf_valid,
    input wire [`L2M_ID_W-1:0] s_tcf_id,
    input wire s_tcf_error,
    input wire [`WBL_NUM_TENANT-1:0] s_tcl_wake,
    input wire [`WBL_NUM_TENANT-1:0] s_tcl_room
);

  // properties
  localparam CHECK_LINE = 0;
  localparam CHECK_RESERVE = 1;

  // Answers and installs never free an entry in the line proof. The commit frees on c_free, with
  // any entry in any cycle, already give every sequence of frees.
  wire installs = (CHECK != CHECK_LINE);

  wire match_hit;
  wire [`L2M_ID_W-1:0] match_id;
  wire q_valid;
  wire [`WBL_TENANT_W-1:0] q_tenant;
  wire q_tag_only;
  wire q_stale;
  wire q_done;
  wire q_error;
  wire q_park_ok;
  wire q_installed;
  wire q_has_amo;
  wire [2:0] q_count;
  wire q_alloc;
  wire [3:0] q_way;
  wire [3:0] q_fetched;
  wire q_waiting_tags;
  wire [`WBL_LINE_ATAG_W-1:0] q_atags;
  wire [28:0] q_entry;
  wire [`L2T_W-1:0] q_head;
  wire a_ok;
  wire [`L2M_ID_W-1:0] a_id;
  wire free_now;
  wire [`WBL_LOCAL_LINE_W-1:0] free_local;
  wire [`WBL_TENANT_W-1:0] free_tenant;
  wire free_soon;
  wire [`WBL_TENANT_W-1:0] free_soon_tenant;
  wire d_valid;
  wire [`L2K_W-1:0] d_kind;
  wire d_amo;
  wire [`L2M_ID_W-1:0] d_id;
  wire [`WBL_TENANT_W-1:0] d_tenant;
  wire [`WBL_LOCAL_LINE_W-1:0] d_local;
  wire d_with_data;
  wire [`WBL_LINE_BITS-1:0] d_data;
  wire m_rd_valid;
  wire [`L2M_ID_W-1:0] m_rd_id;
  wire [`WBL_LOCAL_LINE_W-1:0] m_rd_local;
  wire [1:0] m_rd_halves;
  wire [`WBL_TENANT_W-1:0] m_rd_tenant;
  wire s_fill_ready;
  wire [`WBL_NUM_TENANT-1:0] tenant_busy;
  wire tag_done_event;
  wire [`WBL_NUM_TENANT-1:0] tag_ready_wake;

  wbl_l2_mshr #(
      .N(N)
  ) u_mshr (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_quota(cfg_quota),
      .lookup_valid(lookup_valid),
      .lookup_local(lookup_local),
      .match_hit(match_hit),
      .match_id(match_id),
      .q_id(q_id),
      .q_next_id(q_next_id),
      .q_next_alloc(q_next_alloc),
      .q_valid(q_valid),
      .q_tenant(q_tenant),
      .q_tag_only(q_tag_only),
      .q_stale(q_stale),
      .q_done(q_done),
      .q_error(q_error),
      .q_park_ok(q_park_ok),
      .q_installed(q_installed),
      .q_has_amo(q_has_amo),
      .q_count(q_count),
      .q_alloc(q_alloc),
      .q_way(q_way),
      .q_fetched(q_fetched),
      .q_waiting_tags(q_waiting_tags),
      .q_atags(q_atags),
      .q_entry(q_entry),
      .q_head(q_head),
      .a_tenant(a_tenant),
      .a_ok(a_ok),
      .a_id(a_id),
      .c_alloc_valid(c_alloc_valid),
      .c_alloc_local(c_alloc_local),
      .c_alloc_way_valid(c_alloc_way_valid),
      .c_alloc_way(c_alloc_way),
      .c_alloc_tag_only(c_alloc_tag_only),
      .c_alloc_tstate(c_alloc_tstate),
      .c_alloc_halves(c_alloc_halves),
      .c_alloc_fetched(c_alloc_fetched),
      .c_alloc_entry(c_alloc_entry),
      .c_alloc_sys(c_alloc_sys),
      .c_alloc_tgt_valid(c_alloc_tgt_valid),
      .c_alloc_tgt(c_alloc_tgt),
      .c_park_valid(c_park_valid),
      .c_park_id(c_park_id),
      .c_park_tgt(c_park_tgt),
      .c_tag_try(c_tag_try),
      .c_rearm_valid(c_rearm_valid),
      .c_rearm_id(c_rearm_id),
      .c_rearm_tstate(c_rearm_tstate),
      .c_free_valid(c_free_valid),
      .c_free_id(c_free_id),
      .c_inst_valid(installs && c_inst_valid),
      .c_inst_id(c_inst_id),
      .c_inst_ok(c_inst_ok),
      .c_inst_written(c_inst_written),
      .c_inst_atags(c_inst_atags),
      .c_pop_valid(installs && c_pop_valid),
      .c_pop_id(c_pop_id),
      .c_end_valid(c_end_valid),
      .c_end_id(c_end_id),
      .c_entry_valid(c_entry_valid),
      .c_entry_id(c_entry_id),
      .c_entry(c_entry),
      .s_flip_valid(s_flip_valid),
      .s_flip_tenant(s_flip_tenant),
      .free_now(free_now),
      .free_local(free_local),
      .free_tenant(free_tenant),
      .free_soon(free_soon),
      .free_soon_tenant(free_soon_tenant),
      .egress_space_ok(egress_space_ok),
      .wbb_space_ok(wbb_space_ok),
      .d_valid(d_valid),
      .d_kind(d_kind),
      .d_amo(d_amo),
      .d_id(d_id),
      .d_tenant(d_tenant),
      .d_local(d_local),
      .d_with_data(d_with_data),
      .d_data(d_data),
      .d_take(d_take),
      .m_rd_valid(m_rd_valid),
      .m_rd_ready(m_rd_ready),
      .m_rd_id(m_rd_id),
      .m_rd_local(m_rd_local),
      .m_rd_halves(m_rd_halves),
      .m_rd_tenant(m_rd_tenant),
      .rd_space_ok(rd_space_ok),
      .s_fill_valid(s_fill_valid),
      .s_fill_ready(s_fill_ready),
      .s_fill_id(s_fill_id),
      .s_fill_half(s_fill_half),
      .s_fill_last(s_fill_last),
      .s_fill_error(s_fill_error),
      .s_fill_data(s_fill_data),
      .s_tcf_valid(s_tcf_valid),
      .s_tcf_id(s_tcf_id),
      .s_tcf_error(s_tcf_error),
      .s_tcl_wake(s_tcl_wake),
      .s_tcl_room(s_tcl_room),
      .tenant_busy(tenant_busy),
      .tag_done_event(tag_done_event),
      .tag_ready_wake(tag_ready_wake)
  );

  // reset in the first cycle
  reg started_reg = 1'b0;
  reg reset_seen_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    if (!rst_n) begin
      reset_seen_reg <= 1'b1;
    end
  end

  always @(*) begin
    if (!started_reg) begin
      assume (!rst_n);
    end
  end

  // the commit stage allocates only within the answer of the allocation port
  always @(*) begin
    if (c_alloc_valid) begin
      assume (a_ok);
    end
  end

  genvar i;

  generate
    if (CHECK == CHECK_LINE) begin : g_line
      // Lines are drawn from 64 values, more than the entries, because the MSHR only
      // compares them.
      localparam LINE_VALUES_W = 6;

      always @(*) begin
        assume (lookup_local[`WBL_LOCAL_LINE_W-1:LINE_VALUES_W] == 0);
        assume (c_alloc_local[`WBL_LOCAL_LINE_W-1:LINE_VALUES_W] == 0);
      end

      // a line is allocated after its own lookup missed, with no allocation of it in between
      reg                         last_lookup_valid_reg = 1'b0;
      reg [`WBL_LOCAL_LINE_W-1:0] last_lookup_local_reg;
      reg                         last_alloc_valid_reg = 1'b0;
      reg [`WBL_LOCAL_LINE_W-1:0] last_alloc_local_reg;

      always @(posedge clk) begin
        last_lookup_valid_reg <= lookup_valid;
        last_lookup_local_reg <= lookup_local;
        last_alloc_valid_reg  <= c_alloc_valid;
        last_alloc_local_reg  <= c_alloc_local;
      end

      always @(*) begin
        if (c_alloc_valid) begin
          assume (last_lookup_valid_reg && (last_lookup_local_reg == c_alloc_local) && !match_hit);
          assume (!(last_alloc_valid_reg && (last_alloc_local_reg == c_alloc_local)));
        end
      end

      // any two entries, chosen once for the whole trace
      reg [`L2M_ID_W-1:0] last_first_reg;
      reg [`L2M_ID_W-1:0] last_second_reg;

      always @(posedge clk) begin
        last_first_reg  <= pair_first;
        last_second_reg <= pair_second;
      end

      always @(*) begin
        assume ((pair_first < pair_second) && (pair_second < N));
        if (started_reg) begin
          assume ((pair_first == last_first_reg) && (pair_second == last_second_reg));
        end
      end

      // no two valid entries hold one line
      always @(*) begin
        if (reset_seen_reg) begin
          assert (!(u_mshr.valid_reg[pair_first] && u_mshr.valid_reg[pair_second]
                    && (u_mshr.local_reg[pair_first] == u_mshr.local_reg[pair_second])));
        end
      end
    end else begin : g_reserve
      localparam RESERVE = `L2M_RSV / `WBL_NUM_TENANT;

      // entries held by the asking tenant
      reg [6:0] held;
      integer k;

      always @(*) begin
        held = 7'd0;
        for (k = 0; k < N; k = k + 1) begin
          if (u_mshr.valid_reg[k] && (u_mshr.tenant_reg[k] == a_tenant)) begin
            held = held + 7'd1;
          end
        end
      end

      wire [6:0] a_quota = cfg_quota[a_tenant*`WBL_QUOTA_W+:`WBL_QUOTA_W];

      // a tenant below its reserve gets an entry whenever its quota allows one
      always @(*) begin
        if (reset_seen_reg && (held < RESERVE) && (u_mshr.u_tenants.owned_reg[a_tenant] < a_quota)) begin
          assert (a_ok);
        end
      end

      // The allocation choice of every tenant is registered. It matches the entries, which
      // also makes the proof above inductive.
      for (i = 0; i < `WBL_NUM_TENANT; i = i + 1) begin : g_choice
        wire [`L2M_ID_W-1:0] choice = u_mshr.u_alloc.id_reg[i];
        wire rsv_any = !(&u_mshr.valid_reg[RESERVE*i+:RESERVE]);
        wire shared_any = !(&u_mshr.valid_reg[N-1:`L2M_RSV]);

        always @(*) begin
          if (reset_seen_reg) begin
            assert (u_mshr.u_alloc.avail_reg[i] == (rsv_any || shared_any));
            assert ((choice < N) && ((choice >= `L2M_RSV) || (choice / RESERVE == i)));
            if (u_mshr.u_alloc.avail_reg[i]) begin
              assert (!u_mshr.valid_reg[choice]);
            end
          end
        end
      end

      // a reserved entry is held by its own tenant only
      for (i = 0; i < `L2M_RSV; i = i + 1) begin : g_reserved
        always @(*) begin
          if (reset_seen_reg && u_mshr.valid_reg[i]) begin
            assert (u_mshr.tenant_reg[i] == i / RESERVE);
          end
        end
      end
    end
  endgenerate

endmodule
