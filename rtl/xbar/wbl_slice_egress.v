`include "wbl_defs.vh"

module wbl_slice_egress (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [`WBL_NUM_TENANT*`WBL_WEIGHT_W-1:0] cfg_weight,
    output wire [`WBL_NUM_TENANT-1:0] space_ok,
    input  wire                       s_reserve_valid,
    input  wire [  `WBL_TENANT_W-1:0] s_reserve_tenant,
    input  wire [                1:0] s_reserve_flits,
    input  wire                       s_push_valid,
    input  wire [  `WBL_TENANT_W-1:0] s_push_tenant,
    input  wire                       s_push_two,
    input  wire [`WBL_RSP_FLIT_W-1:0] s_push_flit0,
    input  wire [`WBL_RSP_FLIT_W-1:0] s_push_flit1,
    output wire [`WBL_NUM_TENANT-1:0] m_space_freed,
    output wire [    `WBL_NUM_SM-1:0] m_nonempty,
    output wire [    `WBL_NUM_SM-1:0] m_multiple,
    input  wire                       s_grant_valid,
    input  wire [      `WBL_SM_W-1:0] s_grant_dst,
    output wire                       m_flit_valid,
    output wire [`WBL_RSP_FLIT_W-1:0] m_flit
);

  localparam TENANTS = `WBL_NUM_TENANT;
  localparam DSTS = `WBL_NUM_SM;
  localparam FLIT_W = `WBL_RSP_FLIT_W;
  localparam ROWS = 16;
  localparam ROW_W = 4;
  localparam ENTRIES = 2 * ROWS;
  localparam ENTRY_W = ROW_W + 1;
  localparam COUNT_W = ENTRY_W + 1;
  localparam [COUNT_W-1:0] MIN_SHARE = 6'd2;
  localparam [COUNT_W-1:0] SHARED = 6'd16;
  localparam WEIGHT_W = `WBL_WEIGHT_W;
  localparam SUM_W = WEIGHT_W + 3;
  localparam PRODUCT_W = SUM_W + 5;
  localparam EXTRA_W = 4;
  localparam PENDING = 8;
  localparam PENDING_PTR_W = 3;
  localparam PENDING_COUNT_W = 4;
  localparam [PENDING_COUNT_W-1:0] PENDING_OPEN = 4'd3;
  localparam [PENDING_COUNT_W-1:0] PENDING_HIGH = 4'd5;

  // space accounting
  reg     [        COUNT_W-1:0] used_reg           [0:TENANTS-1];
  reg     [        COUNT_W-1:0] used_next          [0:TENANTS-1];
  reg     [        COUNT_W-1:0] shared_reg;
  reg     [        COUNT_W-1:0] shared_next;
  reg     [        TENANTS-1:0] space_ok_reg;
  reg     [        TENANTS-1:0] space_ok_next;
  reg     [        TENANTS-1:0] freed_reg;

  // share cap, from the weights
  reg     [       WEIGHT_W-1:0] weight_reg         [0:TENANTS-1];
  reg     [          SUM_W-1:0] weight_sum_reg;
  reg     [        EXTRA_W-1:0] extra_reg          [0:TENANTS-1];
  reg     [        COUNT_W-1:0] cap_reg            [0:TENANTS-1];
  reg     [          SUM_W-1:0] weight_sum;
  reg     [        EXTRA_W-1:0] extra_next         [0:TENANTS-1];
  reg     [        COUNT_W:0] kept               [0:TENANTS-1];

  // free rows and destination queues
  reg     [           ROWS-1:0] free_reg           [        0:1];
  reg     [           ROWS-1:0] free_next          [        0:1];
  reg     [        ENTRY_W-1:0] link_reg           [0:ENTRIES-1];
  reg     [        ENTRY_W-1:0] link_next          [0:ENTRIES-1];
  reg     [  `WBL_TENANT_W-1:0] owner_reg          [0:ENTRIES-1];
  reg     [        ENTRY_W-1:0] head_reg           [   0:DSTS-1];
  reg     [        ENTRY_W-1:0] head_next          [   0:DSTS-1];
  reg     [        ENTRY_W-1:0] tail_reg           [   0:DSTS-1];
  reg     [        ENTRY_W-1:0] tail_next          [   0:DSTS-1];
  reg     [        COUNT_W-1:0] queued_reg         [   0:DSTS-1];
  reg     [        COUNT_W-1:0] queued_next        [   0:DSTS-1];

  // pending writes
  reg     [         FLIT_W-1:0] pending_flit_reg   [0:PENDING-1];
  reg     [  `WBL_TENANT_W-1:0] pending_tenant_reg [0:PENDING-1];
  reg     [  PENDING_PTR_W-1:0] pending_read_reg;
  reg     [PENDING_COUNT_W-1:0] pending_count_reg;
  reg     [PENDING_COUNT_W-1:0] pending_count_next;
  reg     [                1:0] mask_reg;
  reg     [                1:0] mask_next;

  // read pipeline
  reg                           read_valid_reg;
  reg     [        ENTRY_W-1:0] read_entry_reg;
  reg                           out_valid_reg;
  reg                           out_bank_reg;

  // write candidates, oldest first
  reg                           candidate_valid    [        0:1];
  reg     [         FLIT_W-1:0] candidate_flit     [        0:1];
  reg     [  `WBL_TENANT_W-1:0] candidate_tenant   [        0:1];
  reg     [                1:0] incoming;
  reg     [                1:0] pending_taken;
  reg     [                1:0] in_written;
  reg     [                1:0] in_to_pending;

  reg     [                1:0] bank_avail;
  reg     [          ROW_W-1:0] free_row           [        0:1];
  reg                           write_valid        [        0:1];
  reg                           write_bank         [        0:1];
  reg     [        ENTRY_W-1:0] write_entry        [        0:1];
  reg     [                1:0] bank_write;
  reg     [         FLIT_W-1:0] bank_wdata         [        0:1];
  reg     [          ROW_W-1:0] bank_wrow          [        0:1];
  wire    [                1:0] bank_read;
  wire    [         FLIT_W-1:0] rdata              [        0:1];

  wire                          read_now;
  wire                          read_bank;
  wire    [  `WBL_TENANT_W-1:0] read_owner;
  wire    [  PENDING_PTR_W-1:0] pending_second;
  wire    [  PENDING_PTR_W-1:0] pending_write;
  reg     [        TENANTS-1:0] freed_next;
  reg     [        COUNT_W-1:0] used_left          [0:TENANTS-1];
  reg     [        COUNT_W-1:0] over_left          [0:TENANTS-1];
  reg     [        COUNT_W-1:0] shared_left;
  reg     [                1:0] grow               [0:TENANTS-1][1:2];
  reg     [                1:0] grow_other;
  reg                           ok_none            [0:TENANTS-1];
  reg                           ok_self            [0:TENANTS-1][1:2];
  reg                           ok_other           [0:TENANTS-1][0:2];
  reg     [           DSTS-1:0] nonempty;
  reg     [           DSTS-1:0] multiple;
  reg     [           DSTS-1:0] popped;
  reg     [        ENTRY_W-1:0] head_link          [   0:DSTS-1];
  reg     [        COUNT_W-1:0] queued_less        [   0:DSTS-1];
  reg     [      `WBL_SM_W-1:0] dst;

  genvar b;

  assign read_now = read_valid_reg;
  assign read_bank = read_entry_reg[0];
  assign read_owner = owner_reg[read_entry_reg];
  assign bank_read = {read_now && read_bank, read_now && !read_bank};
  assign pending_second = pending_read_reg + 1'b1;
  assign pending_write = pending_read_reg + pending_count_reg[PENDING_PTR_W-1:0];

  // candidates: pending flits, then the flits pushed this cycle
  always @(*) begin
    incoming = !s_push_valid ? 2'd0 : s_push_two ? 2'd2 : 2'd1;
    candidate_valid[0] = 1'b0;
    candidate_valid[1] = 1'b0;
    candidate_flit[0] = s_push_flit0;
    candidate_flit[1] = s_push_flit1;
    candidate_tenant[0] = s_push_tenant;
    candidate_tenant[1] = s_push_tenant;
    if (pending_count_reg == 4'd0) begin
      candidate_valid[0] = s_push_valid;
      candidate_valid[1] = s_push_valid && s_push_two;
    end else if (pending_count_reg == 4'd1) begin
      candidate_valid[0]  = 1'b1;
      candidate_flit[0]   = pending_flit_reg[pending_read_reg];
      candidate_tenant[0] = pending_tenant_reg[pending_read_reg];
      candidate_valid[1]  = s_push_valid;
      candidate_flit[1]   = s_push_flit0;
    end else begin
      candidate_valid[0]  = 1'b1;
      candidate_flit[0]   = pending_flit_reg[pending_read_reg];
      candidate_tenant[0] = pending_tenant_reg[pending_read_reg];
      candidate_valid[1]  = 1'b1;
      candidate_flit[1]   = pending_flit_reg[pending_second];
      candidate_tenant[1] = pending_tenant_reg[pending_second];
    end
  end

  // lowest free row of each bank
  always @(*) begin : b_step_1
    integer i, k;

    for (k = 0; k < 2; k = k + 1) begin
      free_row[k] = {ROW_W{1'b0}};
      for (i = ROWS - 1; i >= 0; i = i - 1) begin
        if (free_reg[k][i]) begin
          free_row[k] = i[ROW_W-1:0];
        end
      end
      bank_avail[k] = !bank_read[k] && (|free_reg[k]);
    end
  end

  // writes go to whichever bank the read leaves free, in order
  always @(*) begin
    write_valid[0] = candidate_valid[0] && (|bank_avail);
    write_bank[0] = !bank_avail[0];
    write_valid[1] = write_valid[0] && candidate_valid[1] && (&bank_avail);
    write_bank[1] = 1'b1;
    write_entry[0] = {free_row[write_bank[0]], write_bank[0]};
    write_entry[1] = {free_row[1], 1'b1};

    bank_write = 2'b00;
    bank_wdata[0] = candidate_flit[0];
    bank_wdata[1] = candidate_flit[0];
    bank_wrow[0] = free_row[0];
    bank_wrow[1] = free_row[1];
    if (write_valid[0]) begin
      bank_write[write_bank[0]] = 1'b1;
    end
    if (write_valid[1]) begin
      bank_write[1] = 1'b1;
      bank_wdata[1] = candidate_flit[1];
    end

    pending_taken = 2'd0;
    if (pending_count_reg >= 4'd2) begin
      pending_taken = {1'b0, write_valid[0]} + {1'b0, write_valid[1]};
    end else if (pending_count_reg == 4'd1) begin
      pending_taken = {1'b0, write_valid[0]};
    end
    in_written = {1'b0, write_valid[0]} + {1'b0, write_valid[1]} - pending_taken;
    in_to_pending = incoming - in_written;
    pending_count_next = pending_count_reg - {2'b0, pending_taken} + {2'b0, in_to_pending};
  end

  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      wbl_ram_sp #(
          .DEPTH(ROWS),
          .WIDTH(FLIT_W)
      ) u_ram (
          .clk  (clk),
          .en   (bank_read[b] || bank_write[b]),
          .we   (bank_write[b]),
          .addr (bank_write[b] ? bank_wrow[b] : read_entry_reg[ENTRY_W-1:1]),
          .wdata(bank_wdata[b]),
          .rdata(rdata[b])
      );
    end
  endgenerate

  // every queue's dequeue is prepared from registers, and the grant only selects
  always @(*) begin : b_dequeue
    integer i;

    for (i = 0; i < DSTS; i = i + 1) begin
      head_link[i]   = link_reg[head_reg[i]];
      queued_less[i] = queued_reg[i] - 1'b1;
      popped[i]      = s_grant_valid && (s_grant_dst == i[`WBL_SM_W-1:0]);
    end
  end

  // queue links: dequeue on grant, then enqueue the writes in order
  always @(*) begin : b_step_2
    integer i, k;

    for (i = 0; i < DSTS; i = i + 1) begin
      head_next[i]   = popped[i] ? head_link[i] : head_reg[i];
      tail_next[i]   = tail_reg[i];
      queued_next[i] = popped[i] ? queued_less[i] : queued_reg[i];
    end
    for (i = 0; i < ENTRIES; i = i + 1) begin
      link_next[i] = link_reg[i];
    end

    for (k = 0; k < 2; k = k + 1) begin
      dst = candidate_flit[k][`WBL_RS_DST_MSB:`WBL_RS_DST_LSB];
      if (write_valid[k]) begin
        if (queued_next[dst] == {COUNT_W{1'b0}}) begin
          head_next[dst] = write_entry[k];
        end else begin
          link_next[tail_next[dst]] = write_entry[k];
        end
        tail_next[dst]   = write_entry[k];
        queued_next[dst] = queued_next[dst] + 1'b1;
      end
    end
  end

  // free rows
  always @(*) begin : b_step_3
    integer k;

    free_next[0] = free_reg[0];
    free_next[1] = free_reg[1];
    if (read_now) begin
      free_next[read_bank][read_entry_reg[ENTRY_W-1:1]] = 1'b1;
    end
    for (k = 0; k < 2; k = k + 1) begin
      if (write_valid[k]) begin
        free_next[write_entry[k][0]][write_entry[k][ENTRY_W-1:1]] = 1'b0;
      end
    end
  end

  // A tenant's hold on the shared pool is capped so that, while it holds all it may, every
  // other tenant keeps the flits that its weight share needs over a 16-cycle release loop, that
  // is ceil(16 * weight / sum of weights) flits, of which two are its own.
  always @(*) begin : b_step_cap
    integer j;
    integer n;
    reg [PRODUCT_W-1:0] scaled;

    weight_sum = {SUM_W{1'b0}};
    for (j = 0; j < TENANTS; j = j + 1) begin
      weight_sum = weight_sum + {3'd0, cfg_weight[j*WEIGHT_W+:WEIGHT_W]};
    end
    for (j = 0; j < TENANTS; j = j + 1) begin
      scaled = {{(PRODUCT_W - WEIGHT_W - 4) {1'b0}}, weight_reg[j], 4'd0};
      extra_next[j] = {EXTRA_W{1'b0}};
      for (n = 2; n < 16; n = n + 1) begin
        if (scaled > weight_sum_reg * n[4:0]) begin
          extra_next[j] = extra_next[j] + 1'b1;
        end
      end
    end
    for (j = 0; j < TENANTS; j = j + 1) begin
      kept[j] = {(COUNT_W + 1) {1'b0}};
      for (n = 0; n < TENANTS; n = n + 1) begin
        if (n != j) begin
          kept[j] = kept[j] + {3'd0, extra_reg[n]};
        end
      end
    end
  end

  always @(posedge clk) begin : b_step_cap_reg
    integer j;

    if (!rst_n) begin
      weight_sum_reg <= {SUM_W{1'b0}};
      for (j = 0; j < TENANTS; j = j + 1) begin
        weight_reg[j] <= {WEIGHT_W{1'b0}};
        extra_reg[j]  <= {EXTRA_W{1'b0}};
        cap_reg[j]    <= SHARED;
      end
    end else begin
      weight_sum_reg <= weight_sum;
      for (j = 0; j < TENANTS; j = j + 1) begin
        weight_reg[j] <= cfg_weight[j*WEIGHT_W+:WEIGHT_W];
        extra_reg[j]  <= extra_next[j];
        cap_reg[j]    <= (kept[j] < {1'b0, SHARED}) ? SHARED - kept[j][COUNT_W-1:0] : {COUNT_W{1'b0}};
      end
    end
  end

  // tenant space: own minimum first, then the shared pool
  function space_fits;
    input [COUNT_W-1:0] used;
    input [COUNT_W-1:0] over;
    input [COUNT_W-1:0] shared;
    input [COUNT_W-1:0] cap;
    reg [COUNT_W-1:0] own;
    reg [COUNT_W-1:0] pool;
    reg [COUNT_W-1:0] room;
    begin
      own = (used < MIN_SHARE) ? MIN_SHARE - used : {COUNT_W{1'b0}};
      pool = SHARED - shared;
      room = (over < cap) ? cap - over : {COUNT_W{1'b0}};
      space_fits = (own + ((room < pool) ? room : pool)) >= 6'd2;
    end
  endfunction

  function [COUNT_W-1:0] over_of;
    input [COUNT_W-1:0] used;
    begin
      over_of = (used > MIN_SHARE) ? used - MIN_SHARE : {COUNT_W{1'b0}};
    end
  endfunction

  // every outcome of this cycle's reserve is formed from registers, and the reserve only
  // selects one, because it comes late from the commit decision
  always @(*) begin : b_step_4
    integer k;
    integer g;

    shared_left = shared_reg;
    freed_next  = {TENANTS{1'b0}};
    for (k = 0; k < TENANTS; k = k + 1) begin
      used_left[k] = used_reg[k];
      if (read_now && (read_owner == k[`WBL_TENANT_W-1:0])) begin
        used_left[k]  = used_reg[k] - 1'b1;
        freed_next[k] = 1'b1;
        if (used_reg[k] > MIN_SHARE) begin
          shared_left = shared_reg - 1'b1;
        end
      end
      over_left[k] = over_of(used_left[k]);
      grow[k][1] = (used_left[k] >= MIN_SHARE) ? 2'd1 : 2'd0;
      grow[k][2] = (used_left[k] >= MIN_SHARE) ? 2'd2 : (used_left[k] == MIN_SHARE - 1'b1) ? 2'd1 : 2'd0;
    end

    for (k = 0; k < TENANTS; k = k + 1) begin
      ok_none[k] = space_fits(used_left[k], over_left[k], shared_left, cap_reg[k]);
      ok_self[k][1] = space_fits(used_left[k] + 6'd1, over_left[k] + {4'd0, grow[k][1]},
                                 shared_left + {4'd0, grow[k][1]}, cap_reg[k]);
      ok_self[k][2] = space_fits(used_left[k] + 6'd2, over_left[k] + {4'd0, grow[k][2]},
                                 shared_left + {4'd0, grow[k][2]}, cap_reg[k]);
      for (g = 0; g < 3; g = g + 1) begin
        ok_other[k][g] = space_fits(used_left[k], over_left[k], shared_left + g[COUNT_W-1:0],
                                    cap_reg[k]);
      end
    end

    // reserve
    grow_other = s_reserve_flits[1] ? grow[s_reserve_tenant][2] : grow[s_reserve_tenant][1];
    shared_next = shared_left;
    for (k = 0; k < TENANTS; k = k + 1) begin
      used_next[k] = used_left[k];
      if (s_reserve_valid && (s_reserve_tenant == k[`WBL_TENANT_W-1:0])) begin
        used_next[k] = used_left[k] + {4'd0, s_reserve_flits};
      end
    end
    if (s_reserve_valid) begin
      shared_next = shared_left + {4'd0, grow_other};
    end

    for (k = 0; k < TENANTS; k = k + 1) begin
      if (!s_reserve_valid) begin
        space_ok_next[k] = ok_none[k];
      end else if (s_reserve_tenant == k[`WBL_TENANT_W-1:0]) begin
        space_ok_next[k] = s_reserve_flits[1] ? ok_self[k][2] : ok_self[k][1];
      end else begin
        space_ok_next[k] = ok_other[k][grow_other];
      end
      space_ok_next[k] = space_ok_next[k] && (pending_count_next <= PENDING_OPEN);
    end
  end

  // keep reads off a bank that pending writes need
  always @(*) begin : b_step_5
    integer k;

    for (k = 0; k < 2; k = k + 1) begin
      mask_next[k] = (|free_next[k]) &&
          ((pending_count_next >= PENDING_HIGH) || ((pending_count_next != 4'd0) && !(|free_next[1-k])));
    end
  end

  always @(*) begin : b_step_6
    integer k;

    for (k = 0; k < DSTS; k = k + 1) begin
      nonempty[k] = (queued_reg[k] != {COUNT_W{1'b0}}) && !mask_reg[head_reg[k][0]];
      multiple[k] = (queued_reg[k] > {{(COUNT_W - 1) {1'b0}}, 1'b1});
    end
  end

  always @(posedge clk) begin : b_step_7
    integer k;

    if (!rst_n) begin
      for (k = 0; k < TENANTS; k = k + 1) begin
        used_reg[k] <= {COUNT_W{1'b0}};
      end
      for (k = 0; k < DSTS; k = k + 1) begin
        queued_reg[k] <= {COUNT_W{1'b0}};
      end
      shared_reg        <= {COUNT_W{1'b0}};
      space_ok_reg      <= {TENANTS{1'b0}};
      freed_reg         <= {TENANTS{1'b0}};
      free_reg[0]       <= {ROWS{1'b1}};
      free_reg[1]       <= {ROWS{1'b1}};
      pending_read_reg  <= {PENDING_PTR_W{1'b0}};
      pending_count_reg <= {PENDING_COUNT_W{1'b0}};
      mask_reg          <= 2'b00;
      read_valid_reg    <= 1'b0;
      out_valid_reg     <= 1'b0;
    end else begin
      for (k = 0; k < TENANTS; k = k + 1) begin
        used_reg[k] <= used_next[k];
      end
      for (k = 0; k < DSTS; k = k + 1) begin
        queued_reg[k] <= queued_next[k];
      end
      shared_reg        <= shared_next;
      space_ok_reg      <= space_ok_next;
      freed_reg         <= freed_next;
      free_reg[0]       <= free_next[0];
      free_reg[1]       <= free_next[1];
      pending_read_reg  <= pending_read_reg + {1'b0, pending_taken};
      pending_count_reg <= pending_count_next;
      mask_reg          <= mask_next;
      read_valid_reg    <= s_grant_valid;
      out_valid_reg     <= read_valid_reg;
    end
  end

  always @(posedge clk) begin : b_step_8
    integer k;

    for (k = 0; k < DSTS; k = k + 1) begin
      head_reg[k] <= head_next[k];
      tail_reg[k] <= tail_next[k];
    end
    for (k = 0; k < ENTRIES; k = k + 1) begin
      link_reg[k] <= link_next[k];
    end
    for (k = 0; k < 2; k = k + 1) begin
      if (write_valid[k]) begin
        owner_reg[write_entry[k]] <= candidate_tenant[k];
      end
    end
    if (s_grant_valid) begin
      read_entry_reg <= head_reg[s_grant_dst];
    end
    if (read_now) begin
      out_bank_reg <= read_bank;
    end

    // flits that found no bank wait in arrival order
    if (in_to_pending == 2'd2) begin
      pending_flit_reg[pending_write]        <= s_push_flit0;
      pending_tenant_reg[pending_write]      <= s_push_tenant;
      pending_flit_reg[pending_write+1'b1]   <= s_push_flit1;
      pending_tenant_reg[pending_write+1'b1] <= s_push_tenant;
    end else if (in_to_pending == 2'd1) begin
      pending_flit_reg[pending_write]   <= (incoming == 2'd2) ? s_push_flit1 : s_push_flit0;
      pending_tenant_reg[pending_write] <= s_push_tenant;
    end
  end

  assign space_ok = space_ok_reg;
  assign m_space_freed = freed_reg;
  assign m_nonempty = nonempty;
  assign m_multiple = multiple;
  assign m_flit_valid = out_valid_reg;
  assign m_flit = out_bank_reg ? rdata[1] : rdata[0];

endmodule
