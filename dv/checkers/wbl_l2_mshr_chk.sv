module wbl_l2_mshr_chk (
    input wire          clk,
    input wire          rst_n,
    input wire [95:0]   valid_reg,
    input wire [95:0]   tag_only_reg,
    input wire [29:0]   local_reg[0:95],
    input wire [ 2:0]   a_tenant,
    input wire          a_ok,
    input wire [ 6:0]   a_id,
    input wire          c_alloc_valid,
    input wire [29:0]   c_alloc_local,
    input wire          c_park_valid,
    input wire [ 6:0]   c_park_id,
    input wire          c_pop_valid,
    input wire [ 6:0]   c_pop_id,
    input wire [ 2:0]   q_count,
    input wire [ 6:0]   q_id,
    input wire [27:0]   q_head,
    input wire [127:0]  tgt_row[0:95],
    input wire [ 1:0]   head_reg[0:95],
    input wire [ 2:0]   head_tenant_reg[0:95],
    input wire [95:0]   head_amo_reg,
    input wire [95:0]   head_wbb_reg,
    input wire          c_free_valid,
    input wire          free_now,
    input wire          m_rd_valid,
    input wire [ 6:0]   m_rd_id,
    input wire [95:0]   rd_pend_reg,
    input wire          s_fill_valid,
    input wire          s_fill_ready,
    input wire [ 6:0]   s_fill_id,
    input wire          d_take,
    input wire          d_valid,
    input wire [ 6:0]   d_id,
    input wire          d_with_data,
    input wire [1023:0] d_data,
    input wire [1023:0] fb_mem[0:7],
    input wire [287:0]  fb_index,
    input wire [95:0]   inflight_reg,
    input wire          c_inst_valid,
    input wire [ 6:0]   freed_id,
    input wire [29:0]   free_local,
    input wire [55:0]   cfg_quota,
    input wire [ 6:0]   owned_reg[0:7],
    input wire [ 2:0]   tenant_reg[0:95],
    input wire [95:0]   stale_reg,
    input wire [95:0]   done_reg,
    input wire [95:0]   tag_err_reg,
    input wire [95:0]   data_err_reg,
    input wire [95:0]   installed_reg,
    input wire [95:0]   has_amo_reg,
    input wire [95:0]   alloc_reg,
    input wire [95:0]   tag_own_reg,
    input wire [95:0]   tag_foreign_reg,
    input wire [95:0]   tag_wait_reg,
    input wire [ 2:0]   count_reg[0:95],
    input wire [ 3:0]   way_reg[0:95],
    input wire [ 3:0]   fetched_reg[0:95],
    input wire [15:0]   atags_reg[0:95],
    input wire [28:0]   entry_reg[0:95],
    input wire          q_valid,
    input wire [ 2:0]   q_tenant,
    input wire          q_tag_only,
    input wire          q_stale,
    input wire          q_done,
    input wire          q_error,
    input wire          q_installed,
    input wire          q_has_amo,
    input wire          q_alloc,
    input wire [ 3:0]   q_way,
    input wire [ 3:0]   q_fetched,
    input wire          q_waiting_tags,
    input wire [15:0]   q_atags,
    input wire [28:0]   q_entry
);

  // allocation within quota, into a free entry, reserved entries to their own tenant
  a_alloc_ok :
  assert property (@(posedge clk) disable iff (!rst_n) c_alloc_valid |-> a_ok && !valid_reg[a_id])
  else $error("mshr allocated beyond quota or into a busy entry %0d", a_id);

  a_reserved_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_alloc_valid && (a_id < 7'd32) |-> (a_id[4:2] == a_tenant))
  else $error("reserved mshr %0d given to tenant %0d", a_id, a_tenant);

  // one live mshr per line: a new one only for a line without one
  logic [95:0] same_line;
  always_comb begin
    for (int i = 0; i < 96; i++) begin
      same_line[i] = valid_reg[i] && (local_reg[i] == c_alloc_local);
    end
  end

  a_one_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) c_alloc_valid && !free_now |-> same_line == 96'd0)
  else $error("second mshr for line %h", c_alloc_local);

  // no two live entries hold one line
  logic line_twice;
  always_comb begin
    line_twice = 1'b0;
    for (int i = 0; i < 96; i++) begin
      for (int j = i + 1; j < 96; j++) begin
        if (valid_reg[i] && valid_reg[j] && (local_reg[i] == local_reg[j])) begin
          line_twice = 1'b1;
        end
      end
    end
  end

  a_line_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !line_twice)
  else $error("two live mshrs hold one line");

  // target slots
  a_park_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_park_valid |-> valid_reg[c_park_id] && !tag_only_reg[c_park_id] && (q_id == c_park_id) && (q_count < 3'd4))
  else $error("park into a full, free or tag-only mshr %0d", c_park_id);

  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) c_pop_valid |-> valid_reg[c_pop_id] && (q_count != 3'd0))
  else $error("answer popped from an empty mshr %0d", c_pop_id);

  a_free_live :
  assert property (@(posedge clk) disable iff (!rst_n) c_free_valid |-> valid_reg[q_id] && tag_only_reg[q_id])
  else $error("free of an idle or data mshr %0d", q_id);

  // the offered read belongs to a live entry that still waits for it; a refused offer may change
  a_rd_pending :
  assert property (@(posedge clk) disable iff (!rst_n) m_rd_valid |-> valid_reg[m_rd_id] && rd_pend_reg[m_rd_id])
  else $error("line read offered for mshr %0d that has no read pending", m_rd_id);

  // fill beats belong to live data mshrs
  a_fill_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_fill_valid && s_fill_ready |-> valid_reg[s_fill_id] && !tag_only_reg[s_fill_id])
  else $error("fill beat for idle or tag-only mshr %0d", s_fill_id);

  // the head read a cycle early is the head of the entry queried now
  a_head_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_reg[q_id] && (q_count != 3'd0) |-> q_head == tgt_row[q_id][head_reg[q_id]*28+:28])
  else $error("head of mshr %0d read early does not match its target list", q_id);

  // one slot write per cycle, and every list change names the queried entry
  a_one_slot_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(c_alloc_valid && c_park_valid))
  else $error("park and allocation in one cycle");

  a_pop_queried :
  assert property (@(posedge clk) disable iff (!rst_n) c_pop_valid |-> c_pop_id == q_id)
  else $error("answer popped from mshr %0d while %0d is queried", c_pop_id, q_id);

  // the head fields kept for the drain follow the head of every list
  logic head_fields_ok;
  always_comb begin
    head_fields_ok = 1'b1;
    for (int i = 0; i < 96; i++) begin
      if (valid_reg[i] && (count_reg[i] != 3'd0)) begin
        if ((head_tenant_reg[i] != tgt_row[i][head_reg[i]*28+11+:3]) ||
            (head_amo_reg[i] != tgt_row[i][head_reg[i]*28+23]) ||
            (head_wbb_reg[i] != tgt_row[i][head_reg[i]*28+24])) begin
          head_fields_ok = 1'b0;
        end
      end
    end
  end

  a_head_fields :
  assert property (@(posedge clk) disable iff (!rst_n) head_fields_ok)
  else $error("head fields of an mshr differ from its target list");

  a_drain_take :
  assert property (@(posedge clk) disable iff (!rst_n) d_take |-> d_valid)
  else $error("drain slot taken while none offered");

  // the offer loaded in the cycle of a take leaves out the entry taken
  a_drain_next :
  assert property (@(posedge clk) disable iff (!rst_n) d_take ##1 d_valid |-> d_id != $past(d_id))
  else $error("mshr %0d offered again right after its drain slot was taken", d_id);

  // an offer with data carries the buffer line of its entry
  a_drain_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      d_valid && d_with_data |-> d_data == fb_mem[fb_index[d_id*3+:3]])
  else $error("drain offer of mshr %0d carries another buffer line", d_id);

  // answers and installs free entries in flight, which the drain offer never loads
  a_drain_commit_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) c_pop_valid || c_inst_valid |-> inflight_reg[q_id])
  else $error("answer or install committed for mshr %0d, which has no drain slot", q_id);

  // the freed line is the copy selected with the head, so it must be the queried entry's
  a_free_queried :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_now |-> (freed_id == q_id) && (free_local == local_reg[q_id]))
  else $error("mshr %0d freed while %0d is queried", freed_id, q_id);

  // The queried entry's state is registered a cycle early with the changes of that cycle
  // forwarded, so it equals the live entry. The tag attributes of an entry allocated in that
  // cycle are read from another entry and are only defined once it is installed.
  a_query_valid :
  assert property (@(posedge clk) disable iff (!rst_n) q_valid == valid_reg[q_id])
  else $error("registered valid of mshr %0d differs from the entry", q_id);

  a_query_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_reg[q_id] |-> (q_tenant == tenant_reg[q_id]) && (q_tag_only == tag_only_reg[q_id]) &&
      (q_stale == stale_reg[q_id]) && (q_done == done_reg[q_id]) &&
      (q_error == (tag_err_reg[q_id] || data_err_reg[q_id])) && (q_installed == installed_reg[q_id]) &&
      (q_has_amo == has_amo_reg[q_id]) && (q_count == count_reg[q_id]) && (q_alloc == alloc_reg[q_id]) &&
      (q_way == way_reg[q_id]) && (q_fetched == fetched_reg[q_id]) && (q_entry == entry_reg[q_id]) &&
      (q_waiting_tags == (tag_own_reg[q_id] || tag_foreign_reg[q_id] || tag_wait_reg[q_id])))
  else $error("registered state of mshr %0d differs from the entry", q_id);

  a_query_atags :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_reg[q_id] && installed_reg[q_id] |-> q_atags == atags_reg[q_id])
  else $error("registered tags of mshr %0d differ from the entry", q_id);

  // The allocation choice is registered per tenant with the last cycle's allocation and free
  // forwarded, so it equals the choice made from the live entries.
  logic       ref_ok;
  logic [6:0] ref_id;
  always_comb begin
    logic rsv_any;
    logic shared_any;
    logic [6:0] rsv_id;
    logic [6:0] shared_id;
    rsv_any = 1'b0;
    rsv_id = 7'd0;
    for (int k = 3; k >= 0; k--) begin
      if (!valid_reg[{2'b00, a_tenant, k[1:0]}]) begin
        rsv_any = 1'b1;
        rsv_id = {2'b00, a_tenant, k[1:0]};
      end
    end
    shared_any = 1'b0;
    shared_id = 7'd0;
    for (int i = 95; i >= 32; i--) begin
      if (!valid_reg[i]) begin
        shared_any = 1'b1;
        shared_id = 7'(i);
      end
    end
    ref_ok = (owned_reg[a_tenant] < cfg_quota[a_tenant*7+:7]) && (rsv_any || shared_any);
    ref_id = rsv_any ? rsv_id : shared_id;
  end

  a_alloc_choice :
  assert property (@(posedge clk) disable iff (!rst_n) (a_ok == ref_ok) && (!ref_ok || (a_id == ref_id)))
  else $error("allocation choice %0d/%0d for tenant %0d differs from the live entries", a_ok, a_id, a_tenant);

  a_alloc_twice :
  assert property (@(posedge clk) disable iff (!rst_n) c_alloc_valid ##1 c_alloc_valid |-> a_id != $past(a_id))
  else $error("mshr %0d allocated in two cycles in a row", a_id);

endmodule

bind wbl_l2_mshr wbl_l2_mshr_chk u_wbl_l2_mshr_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .valid_reg    (valid_reg),
    .tag_only_reg (tag_only_reg),
    .local_reg    (local_reg),
    .a_tenant     (a_tenant),
    .a_ok         (a_ok),
    .a_id         (a_id),
    .c_alloc_valid(c_alloc_valid),
    .c_alloc_local(c_alloc_local),
    .c_park_valid (c_park_valid),
    .c_park_id    (c_park_id),
    .c_pop_valid  (c_pop_valid),
    .c_pop_id     (c_pop_id),
    .q_count      (q_count),
    .q_id         (q_id),
    .q_head       (q_head),
    .tgt_row      (u_targets.u_slots.g_flop.mem),
    .head_reg     (u_targets.head_reg),
    .head_tenant_reg(u_targets.head_tenant_reg),
    .head_amo_reg (u_targets.head_amo_reg),
    .head_wbb_reg (u_targets.head_wbb_reg),
    .c_free_valid (c_free_valid),
    .free_now     (free_now),
    .m_rd_valid   (m_rd_valid),
    .m_rd_id      (m_rd_id),
    .rd_pend_reg  (rd_pend_reg),
    .s_fill_valid (s_fill_valid),
    .s_fill_ready (s_fill_ready),
    .s_fill_id    (s_fill_id),
    .d_take       (d_take),
    .d_valid      (d_valid),
    .d_id         (d_id),
    .d_with_data  (d_with_data),
    .d_data       (d_data),
    .fb_mem       (u_fill.u_data.g_flop.mem),
    .fb_index     (u_fill.fb_index),
    .inflight_reg (inflight_reg),
    .c_inst_valid (c_inst_valid),
    .freed_id     (freed_id),
    .free_local   (free_local),
    .cfg_quota      (cfg_quota),
    .owned_reg      (u_tenants.owned_reg),
    .tenant_reg     (tenant_reg),
    .stale_reg      (stale_reg),
    .done_reg       (done_reg),
    .tag_err_reg    (tag_err_reg),
    .data_err_reg   (data_err_reg),
    .installed_reg  (installed_reg),
    .has_amo_reg    (has_amo_reg),
    .alloc_reg      (alloc_reg),
    .tag_own_reg    (tag_own_reg),
    .tag_foreign_reg(tag_foreign_reg),
    .tag_wait_reg   (tag_wait_reg),
    .count_reg      (count_reg),
    .way_reg        (way_reg),
    .fetched_reg    (fetched_reg),
    .atags_reg      (atags_reg),
    .entry_reg      (entry_reg),
    .q_valid        (q_valid),
    .q_tenant       (q_tenant),
    .q_tag_only     (q_tag_only),
    .q_stale        (q_stale),
    .q_done         (q_done),
    .q_error        (q_error),
    .q_installed    (q_installed),
    .q_has_amo      (q_has_amo),
    .q_alloc        (q_alloc),
    .q_way          (q_way),
    .q_fetched      (q_fetched),
    .q_waiting_tags (q_waiting_tags),
    .q_atags        (q_atags),
    .q_entry        (q_entry)
);
