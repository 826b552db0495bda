module wbl_tag_cache_chk (
    input wire         clk,
    input wire         rst_n,
    input wire         s_tcu_valid,
    input wire         u_valid_reg,
    input wire         u_enqueue,
    input wire         u_redirect,
    input wire         s_tca_valid,
    input wire [  7:0] a_present,
    input wire [  7:0] a_waiting,
    input wire [  3:0] a_victim,
    input wire         a_join,
    input wire         a_dirty_victim,
    input wire         fill_done,
    input wire [  6:0] fill_index,
    input wire [127:0] pending_reg,
    input wire [127:0] valid_reg,
    input wire [127:0] dirty_reg,
    input wire [127:0] fetch_held,
    input wire         q_valid,
    input wire [  2:0] q_tenant,
    input wire [  6:0] a_join_index,
    input wire         lookup_read,
    input wire         op_port,
    input wire         fill_write,
    input wire         tcf_imm,
    input wire         a_alloc,
    input wire [  7:0] a_valid,
    input wire [  7:0] a_pending,
    input wire [  7:0] a_protect,
    input wire [  7:0] a_dirty,
    input wire [  7:0] a_dirty_line,
    input wire [  7:0] a_fresh,
    input wire [  6:0] a_index,
    input wire         find_hit,
    input wire         fetch_load,
    input wire [  6:0] fetch_index,
    input wire         m_trd_valid,
    input wire         m_trd_ready,
    input wire [  2:0] s_tca_tenant,
    input wire         a_slot_wait,
    input wire [  7:0] slot_busy,
    input wire [  7:0] slot_claim_reg,
    input wire         m_wb_valid,
    input wire         m_wb_ready,
    input wire [  4:0] m_wb_pool,
    input wire [  2:0] s_wb_track_free,
    input wire [  7:0] place_next,
    input wire [127:0] line_place_reg
);

  // a tag store only goes to a present tag line
  a_store_present :
  assert property (@(posedge clk) disable iff (!rst_n) u_valid_reg |-> u_enqueue || u_redirect)
  else $error("tag store to a tag line that is not present");

  // an allocation always finds a way (or the line)
  a_alloc_way :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_tca_valid |-> (|a_present) || (|a_waiting) || a_victim[3] || a_slot_wait)
  else $error("tag allocation without a way");

  a_one_op :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {u_enqueue, u_redirect, a_dirty_victim}
  ))
  else $error("tag store and victim in one cycle");

  // A tag store and an allocation never share a cycle in s4, so in s5 one op is queued and one
  // way hold is set at a time.
  a_store_or_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) !(s_tcu_valid && s_tca_valid))
  else $error("tag store and tag allocation in one cycle");

  // a join goes to a line still pending, whose fill then drains it
  a_join_pending :
  assert property (@(posedge clk) disable iff (!rst_n) a_join |-> pending_reg[a_join_index])
  else $error("tag-line join to a line that is not pending");

  // every allocation in s5 acts or completes
  a_s5_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      q_valid |-> $onehot({a_alloc, a_join, tcf_imm}))
  else $error("tag allocation in s5 without exactly one action");

  a_fill_pending :
  assert property (@(posedge clk) disable iff (!rst_n) fill_done |-> pending_reg[fill_index])
  else $error("tag fill for a line that is not pending");

  a_state_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (valid_reg & pending_reg) == 128'd0)
  else $error("line both valid and pending");

  // one ram access per cycle
  a_ram_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({lookup_read, op_port, fill_write}))
  else $error("two tag ram accesses in one cycle");

  // a dirty way is chosen only when no invalid or clean way is free, so a fetch waits behind a
  // write-back only when the set offers nothing clean
  wire [7:0] free_ways = ~a_pending & ~a_protect;
  wire       chose_dirty = s_tca_valid && !(|a_present) && !(|a_waiting) && a_victim[3] &&
      a_dirty[a_victim[2:0]];
  a_clean_victim_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      chose_dirty |-> ((free_ways & ~a_dirty) == 8'd0))
  else $error("dirty tag-line victim chosen beside a free clean way");

  // with its slot held, a tenant takes a clean way that no lookup in flight has hit if it can
  wire [7:0] clean_free = free_ways & ~a_dirty_line & ~a_fresh;
  a_slot_wait_unprotected :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_tca_valid && a_slot_wait && (clean_free != 8'd0) |-> a_victim[3] && clean_free[a_victim[2:0]])
  else $error("held-slot allocation took a protected clean way beside a free one");

  // tag-line reads in flight, from the pick of the line to the fill taken
  localparam int OWN_PLACES = 1;
  localparam int SHARED_PLACES = 8;
  bit       in_flight[128];
  bit [2:0] line_tenant[128];
  int       flight_count[8];
  int       flight_shared;
  int       flight_total;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (in_flight[i]) in_flight[i] <= 1'b0;
    end else begin
      if (fill_done) in_flight[fill_index] <= 1'b0;
      if (fetch_load) in_flight[fetch_index] <= 1'b1;
    end
    if (a_alloc) line_tenant[a_index] <= q_tenant;
  end

  always_comb begin
    foreach (flight_count[t]) flight_count[t] = 0;
    foreach (in_flight[i]) if (in_flight[i]) flight_count[line_tenant[i]] += 1;
    flight_shared = 0;
    flight_total  = 0;
    foreach (flight_count[t]) flight_total += flight_count[t];
    foreach (flight_count[t])
      if (flight_count[t] > OWN_PLACES) flight_shared += flight_count[t] - OWN_PLACES;
  end

  a_fetch_twice :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_load |-> !in_flight[fetch_index])
  else $error("tag line %0d picked while its read is in flight", fetch_index);

  a_fill_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) fill_done |-> in_flight[fill_index])
  else $error("tag fill of line %0d without a read in flight", fill_index);

  // the registered mask follows the place flag of each line's owner
  bit [  7:0] place_ok;
  bit [127:0] owned;

  always @(posedge clk) begin
    if (!rst_n) begin
      place_ok <= 8'hff;
      owned    <= '0;
    end else begin
      place_ok <= place_next;
      if (a_alloc) owned[a_index] <= 1'b1;
    end
  end

  wire [127:0] owner_place;

  for (genvar i = 0; i < 128; i++) begin : g_owner_place
    assign owner_place[i] = place_ok[line_tenant[i]];
  end

  a_line_place :
  assert property (@(posedge clk) disable iff (!rst_n) (line_place_reg & owned) ==
      (owner_place & owned))
  else $error("tag-line place mask differs from the place of the line's tenant");

  a_reads_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      flight_total <= 8 * OWN_PLACES + SHARED_PLACES)
  else $error("more than %0d tag-line reads in flight", 8 * OWN_PLACES + SHARED_PLACES);

  a_shared_places :
  assert property (@(posedge clk) disable iff (!rst_n) flight_shared <= SHARED_PLACES)
  else $error("%0d tag-line reads in flight beyond the tenants' own places", flight_shared);

  cp_shared_places_full :
  cover property (@(posedge clk) disable iff (!rst_n) flight_shared == SHARED_PLACES);

  // A line allocated over a clean way, with no write-back of its own tag line queued, waits for
  // no write-back. Its read request is loaded within FETCH_BOUND cycles in which the memory side
  // takes tag reads and its tenant has a place among the tag reads in flight, so its miss waits
  // for that place and then one tag-line round trip.
  localparam int FETCH_BOUND = 128;
  bit          fetch_wait_on[128];
  int unsigned fetch_wait   [128];
  bit          fetch_late;
  wire         read_blocked = m_trd_valid && !m_trd_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (fetch_wait_on[i]) fetch_wait_on[i] <= 1'b0;
    end else begin
      foreach (fetch_wait_on[i]) begin
        if (fetch_wait_on[i] && !read_blocked && place_ok[line_tenant[i]])
          fetch_wait[i] <= fetch_wait[i] + 1;
      end
      if (fetch_load) fetch_wait_on[fetch_index] <= 1'b0;
      if (a_alloc && !(valid_reg[a_index] && (dirty_reg[a_index] || fetch_held[a_index])) &&
          !find_hit) begin
        fetch_wait_on[a_index] <= 1'b1;
        fetch_wait[a_index] <= 0;
      end
    end
  end

  always_comb begin
    fetch_late = 1'b0;
    foreach (fetch_wait_on[i]) begin
      if (fetch_wait_on[i] && (fetch_wait[i] > FETCH_BOUND)) fetch_late = 1'b1;
    end
  end

  a_clean_fetch_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !fetch_late)
  else $error("tag-line read over a clean way not loaded within %0d open cycles", FETCH_BOUND);

  // a dirty victim is taken only while its tenant's slot is free
  a_victim_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) a_dirty_victim |-> !slot_busy[q_tenant])
  else $error("dirty tag-line victim of tenant %0d taken with its slot held", q_tenant);

  // A dirty victim waits for no room, because its slot is free. Its write-back enters the
  // write-back buffer within VICTIM_BOUND cycles, not counting the cycles in which a pipeline
  // push takes the buffer's port.
  localparam int VICTIM_BOUND = 128;
  int unsigned victim_wait[8];
  bit          victim_late;
  wire         victim_refused = m_wb_valid && !m_wb_ready && m_wb_pool[4];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (victim_wait[i]) victim_wait[i] <= 0;
    end else begin
      foreach (victim_wait[i]) begin
        if (!slot_claim_reg[i]) victim_wait[i] <= 0;
        else if (!victim_refused) victim_wait[i] <= victim_wait[i] + 1;
      end
    end
  end

  always_comb begin
    victim_late = 1'b0;
    foreach (victim_wait[i]) if (victim_wait[i] > VICTIM_BOUND) victim_late = 1'b1;
  end

  a_victim_slot_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !victim_late)
  else $error("dirty tag-line victim not in the write-back buffer within %0d cycles", VICTIM_BOUND);

  // Every shared write-back (clean op or redirected tag store) had its tracking entry counted
  // before it was queued, so the head of the op queue never waits for one.
  a_shared_wb_track :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_wb_valid && !m_wb_pool[4] |-> s_wb_track_free != 3'd0)
  else $error("shared tag write-back at the head of the op queue without a tracking entry");

  c_slot_wait :
  cover property (@(posedge clk) disable iff (!rst_n) s_tca_valid && a_slot_wait);
  c_join :
  cover property (@(posedge clk) disable iff (!rst_n) a_join);
  c_imm :
  cover property (@(posedge clk) disable iff (!rst_n) tcf_imm);
  c_redirect :
  cover property (@(posedge clk) disable iff (!rst_n) u_redirect);
  cp_dirty_tag_evicted :
  cover property (@(posedge clk) disable iff (!rst_n) a_alloc && a_dirty_victim);

endmodule

bind wbl_tag_cache wbl_tag_cache_chk u_wbl_tag_cache_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_tcu_valid   (s_tcu_valid),
    .u_valid_reg   (u_valid_reg),
    .u_enqueue     (u_enqueue),
    .u_redirect    (u_redirect),
    .s_tca_valid   (s_tca_valid),
    .a_present     (u_alloc.d_present),
    .a_waiting     (u_alloc.d_waiting),
    .a_victim      (u_alloc.d_victim),
    .a_join        (a_join),
    .a_dirty_victim(a_dirty_victim),
    .fill_done     (fill_done),
    .fill_index    (fill_index),
    .pending_reg   (pending_reg),
    .valid_reg     (valid_reg),
    .dirty_reg     (dirty_reg),
    .fetch_held    (fetch_held),
    .q_valid       (q_valid),
    .q_tenant      (q_tenant),
    .a_join_index  (a_join_index),
    .lookup_read   (lookup_read),
    .op_port       (op_port),
    .fill_write    (fill_write),
    .tcf_imm       (tcf_imm),
    .a_alloc       (a_alloc),
    .a_valid       (u_alloc.d_valid),
    .a_pending     (u_alloc.d_pending),
    .a_protect     (a_protect),
    .a_dirty       (u_alloc.d_dirty),
    .a_dirty_line  (u_alloc.d_dirty_line),
    .a_fresh       (u_alloc.d_fresh),
    .a_index       (a_index),
    .find_hit      (find_hit),
    .fetch_load    (fetch_load),
    .fetch_index   (fetch_index),
    .m_trd_valid   (m_trd_valid),
    .m_trd_ready   (m_trd_ready),
    .s_tca_tenant  (s_tca_tenant),
    .a_slot_wait   (u_alloc.d_slot_wait),
    .slot_busy     (slot_busy),
    .slot_claim_reg(u_alloc.u_victim.slot_claim_reg),
    .m_wb_valid    (m_wb_valid),
    .m_wb_ready    (m_wb_ready),
    .m_wb_pool     (m_wb_pool),
    .s_wb_track_free(s_wb_track_free),
    .place_next    (u_fetch.place_next),
    .line_place_reg(u_fetch.line_place_reg)
);
