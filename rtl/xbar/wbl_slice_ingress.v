`include "wbl_defs.vh"

module wbl_slice_ingress (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire                                     s_flit_valid,
    input  wire [              `WBL_REQ_FLIT_W-1:0] s_flit,
    output wire                                     m_credit_valid,
    output wire [                `WBL_TENANT_W-1:0] m_credit_tenant,
    output wire [                              1:0] m_credit_count,
    input  wire [`WBL_NUM_TENANT*`WBL_WEIGHT_W-1:0] cfg_weight,
    output wire                                     m_pick_valid,
    input  wire                                     m_pick_ready,
    output wire                                     m_pick_walk,
    output wire [                `WBL_TENANT_W-1:0] m_pick_tenant,
    output wire [                              4:0] m_pick_slot,
    output wire [                              1:0] m_pick_flits,
    output wire [                             74:0] m_pick_hdr,
    output wire [              `WBL_LINE_BYTES-1:0] m_pick_be,
    output wire [               `WBL_LINE_BITS-1:0] m_pick_data,
    input  wire                                     s_commit_valid,
    input  wire [                `WBL_TENANT_W-1:0] s_commit_tenant,
    input  wire [                              1:0] s_commit_flits,
    input  wire                                     s_squash_valid,
    input  wire [                `WBL_TENANT_W-1:0] s_squash_tenant,
    input  wire [                              4:0] s_squash_slot,
    input  wire [              `WBL_NUM_TENANT-1:0] s_wake,
    input  wire                                     s_charge_valid,
    input  wire [                `WBL_TENANT_W-1:0] s_charge_tenant,
    input  wire [              `WBL_NUM_TENANT-1:0] s_walk_request,
    input  wire [              `WBL_NUM_TENANT-1:0] s_walk_again,
    input  wire [                 `WBL_WEIGHT_W-1:0] cfg_maint_weight,
    input  wire                                     s_maint_req,
    output wire                                     m_maint_grant,
    output wire                                     m_pick_maint
);

  localparam CHANNELS = `WBL_NUM_TENANT;
  localparam FLIT_W = `WBL_REQ_FLIT_W;
  localparam DEPTH = `WBL_CHANNEL_FLITS;
  localparam ROWS = DEPTH / 2;
  localparam BANK_DEPTH = CHANNELS * ROWS;
  localparam ADDR_W = $clog2(BANK_DEPTH);
  localparam POS_W = 5;
  localparam IDX_W = 4;
  localparam LAP = POS_W - 1;
  localparam [IDX_W-1:0] LAST_IDX = DEPTH - 1;
  localparam [IDX_W-1:0] DEPTH_IDX = DEPTH;
  localparam [IDX_W-1:0] LAST_ROW_IDX = ROWS - 1;
  localparam [IDX_W-2:0] LAST_ROW = LAST_ROW_IDX[IDX_W-2:0];
  localparam [ADDR_W-1:0] ROWS_ADDR = ROWS;
  localparam HDR_LSB = `WBL_RQ_PTAG_LSB;

  // channel positions: lap bit above an index
  function [POS_W-1:0] pos_add;
    input [POS_W-1:0] pos;
    input [1:0] step;
    reg [IDX_W:0] sum;
    begin
      sum = {1'b0, pos[IDX_W-1:0]} + {3'b0, step};
      if (sum > {1'b0, LAST_IDX}) begin
        pos_add = {!pos[LAP], sum[IDX_W-1:0] - DEPTH_IDX};
      end else begin
        pos_add = {pos[LAP], sum[IDX_W-1:0]};
      end
    end
  endfunction

  function [ADDR_W-1:0] row_addr;
    input [`WBL_TENANT_W-1:0] channel;
    input [IDX_W-2:0] row;
    begin
      row_addr = ROWS_ADDR * {{(ADDR_W - `WBL_TENANT_W) {1'b0}}, channel} +
          {{(ADDR_W - IDX_W + 1) {1'b0}}, row};
    end
  endfunction

  // channel state
  reg     [        POS_W-1:0] alloc_reg          [0:CHANNELS-1];
  reg     [        POS_W-1:0] visible_reg        [0:CHANNELS-1];
  reg     [        POS_W-1:0] read_reg           [0:CHANNELS-1];
  reg     [        POS_W-1:0] read_ahead_reg     [0:CHANNELS-1];
  reg     [        POS_W-1:0] commit_reg         [0:CHANNELS-1];
  reg     [        DEPTH-1:0] two_reg            [0:CHANNELS-1];
  reg     [     CHANNELS-1:0] asleep_reg;
  reg     [     CHANNELS-1:0] walk_turn_reg;

  // write staging
  reg                         stage_valid_reg;
  reg                         stage_waited_reg;
  reg     [`WBL_TENANT_W-1:0] stage_channel_reg;
  reg                         stage_bank_reg;
  reg     [       ADDR_W-1:0] stage_addr_reg;
  reg     [       FLIT_W-1:0] stage_flit_reg;

  // pick skid: two entries in pick order, the head at head_reg
  reg     [              1:0] entry_valid_reg;
  reg     [              1:0] entry_fresh_reg;
  reg     [              1:0] entry_walk_reg;
  reg     [              1:0] entry_maint_reg;
  reg     [              1:0] entry_two_reg;
  reg     [              1:0] entry_bank_reg;
  reg     [`WBL_TENANT_W-1:0] entry_tenant_reg   [         0:1];
  reg     [        POS_W-1:0] entry_slot_reg     [         0:1];
  reg     [       FLIT_W-1:0] entry_first_reg    [         0:1];
  reg     [      HDR_LSB-1:0] entry_second_reg   [         0:1];
  reg                         head_reg;
  reg                         squash_valid_reg;
  reg     [`WBL_TENANT_W-1:0] squash_tenant_reg;
  reg                         charge_valid_reg;
  reg     [`WBL_TENANT_W-1:0] charge_tenant_reg;

  reg                         arrive_valid_reg;
  reg     [       FLIT_W-1:0] arrive_flit_reg;

  reg                         credit_valid_reg;
  reg     [`WBL_TENANT_W-1:0] credit_tenant_reg;
  reg     [              1:0] credit_count_reg;

  // eligibility
  reg     [     CHANNELS-1:0] head_two;
  reg     [     CHANNELS-1:0] eligible;
  reg     [     CHANNELS-1:0] waiting;
  reg     [     CHANNELS-1:0] store_due;
  reg     [     CHANNELS-1:0] due_reg;
  wire    [       CHANNELS:0] drr_grant;
  wire    [       CHANNELS:0] drr_credit;
  wire    [     CHANNELS-1:0] grant;
  wire                        maint_grant;
  reg     [     CHANNELS-1:0] walk_waiting;
  reg     [     CHANNELS-1:0] walk_ok;
  reg     [     CHANNELS-1:0] walk_sel;
  wire                        pick_walk;
  reg     [`WBL_TENANT_W-1:0] pick_channel;
  wire                        pick;
  wire                        pick_two;
  wire    [        POS_W-1:0] pick_pos;
  wire                        pick_space;
  reg     [              1:0] entry_drop;
  wire                        keep_head;
  wire                        keep_other;
  wire                        fill_slot;

  // banks
  wire    [       FLIT_W-1:0] rdata              [         0:1];
  reg     [              1:0] bank_read;
  reg     [              1:0] bank_stage_write;
  reg     [              1:0] bank_arrival_write;
  reg     [       ADDR_W-1:0] bank_read_addr     [         0:1];
  reg     [       ADDR_W-1:0] channel_addr       [0:CHANNELS-1][0:1];
  reg     [     CHANNELS-1:0] channel_reads      [         0:1];

  wire    [`WBL_TENANT_W-1:0] arrival_channel;
  wire    [        IDX_W-1:0] arrival_index;
  wire                        arrival_bank;
  wire    [       ADDR_W-1:0] arrival_addr;
  wire                        arrival_write;
  wire                        arrival_to_stage;
  wire                        stage_written;
  wire                        stage_may_wait;

  wire    [       FLIT_W-1:0] first_flit;
  wire    [      HDR_LSB-1:0] second_flit;
  wire                        first_half;

  genvar b;

  // The arriving flit is registered first. Its tenant decides whether a pick may hold back the
  // staged flit, and from the port that decision and the pick did not fit in one cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      arrive_valid_reg <= 1'b0;
    end else begin
      arrive_valid_reg <= s_flit_valid;
    end
  end

  always @(posedge clk) begin
    if (s_flit_valid) begin
      arrive_flit_reg <= s_flit;
    end
  end

  // channel eligibility
  always @(*) begin : b_step_1
    integer c;

    for (c = 0; c < CHANNELS; c = c + 1) begin
      // the read position one flit ahead is kept in a register, so the flits left are known
      // from two compares with no subtraction before the arbiter
      head_two[c] = two_reg[c][read_reg[c][IDX_W-1:0]];
      waiting[c] = (alloc_reg[c] != read_reg[c]);
      eligible[c] = !asleep_reg[c] && (visible_reg[c] != read_reg[c]) &&
          (!head_two[c] || (visible_reg[c] != read_ahead_reg[c]));

      // a read may hold back the staged flit for one cycle when the arriving flit still finds a bank
      if (stage_valid_reg && (head_two[c] || (read_reg[c][0] == stage_bank_reg)) &&
          !(stage_may_wait && !(head_two[c] && arrive_valid_reg))) begin
        eligible[c] = 1'b0;
      end

      store_due[c] = !asleep_reg[c] && head_two[c] && (visible_reg[c] != read_reg[c]) &&
          (visible_reg[c] != read_ahead_reg[c]) && drr_credit[c];
    end

    // A whole-line store reads both banks, so it waits for the staged flit to be written.
    // Reads of single flits at every cycle would keep the stage full for good, so while a
    // tenant in credit has a store at its head, the other channels' reads wait and the stage
    // drains. The choice is registered to keep the deficits off the arbiter's requests.
    if (|due_reg) begin
      eligible = eligible & due_reg;
    end

    for (c = 0; c < CHANNELS; c = c + 1) begin
      // A walk step is a pick of its tenant that reads no bank, taking turns with the channel. A
      // second step may follow one still in the skid, so the tenant stays eligible while its walk
      // has steps left. The skid holds no more than one untaken step of a tenant when the arbiter
      // runs.
      walk_waiting[c] =
          (entry_valid_reg[0] && entry_walk_reg[0] && (entry_tenant_reg[0] == c[`WBL_TENANT_W-1:0])) ||
          (entry_valid_reg[1] && entry_walk_reg[1] && (entry_tenant_reg[1] == c[`WBL_TENANT_W-1:0]));
      walk_ok[c] = s_walk_request[c] && (!walk_waiting[c] || s_walk_again[c]);
      walk_sel[c] = walk_ok[c] && (!eligible[c] || walk_turn_reg[c]);
    end
  end

  // The squash reaches the skid only through a register, because the commit decision behind it
  // leaves no time for the pick handshake. A read of the squashed tenant offered in the squash
  // cycle can still be taken, and the pipeline kills it a cycle later. Reads of that tenant left
  // in the skid in the next cycle used the old position and are dropped there.
  always @(*) begin : b_drop
    integer e;

    for (e = 0; e < 2; e = e + 1) begin
      entry_drop[e] = squash_valid_reg && !entry_maint_reg[e] && !entry_walk_reg[e] &&
          (squash_tenant_reg == entry_tenant_reg[e]);
    end
  end

  // The arbiter runs while an entry is free at the start of the cycle, so neither its deficits
  // nor the ram address wait on the pick ready of the pipeline.
  assign pick_space = !(&entry_valid_reg);
  assign keep_head = m_pick_valid && !m_pick_ready;
  assign keep_other = entry_valid_reg[!head_reg] && !entry_drop[!head_reg];
  assign fill_slot = keep_head ? !head_reg : head_reg;

  // The maintenance walker is one more input of the arbiter, above the tenant channels. Every
  // grant is a pick, so the advance is tied high to keep the deficit update off the pick fanout.
  wbl_drr_arb #(
      .N        (CHANNELS + 1),
      .DEFICIT_W(12),
      .DEBT_LIMIT(1)
  ) u_drr (
      .clk         (clk),
      .rst_n       (rst_n),
      .req         ({s_maint_req, eligible | walk_ok}),
      .backlog     ({s_maint_req, waiting | s_walk_request}),
      .enable      (pick_space),
      .advance     (1'b1),
      .cost        (2'd1),
      .charge_valid(charge_valid_reg),
      .charge_index({1'b0, charge_tenant_reg}),
      .cfg_weight  ({cfg_maint_weight, cfg_weight}),
      .grant       (drr_grant),
      .credit      (drr_credit)
  );

  assign grant = drr_grant[CHANNELS-1:0];
  assign maint_grant = drr_grant[CHANNELS];
  assign m_maint_grant = maint_grant;

  always @(*) begin : b_step_2
    integer c;

    pick_channel = {`WBL_TENANT_W{1'b0}};
    for (c = 0; c < CHANNELS; c = c + 1) begin
      if (grant[c]) begin
        pick_channel = c[`WBL_TENANT_W-1:0];
      end
    end
  end

  assign pick = (|grant) || maint_grant;
  assign pick_walk = |(grant & walk_sel);
  assign pick_two = head_two[pick_channel];
  assign pick_pos = read_reg[pick_channel];

  // bank use: the read first, then the staged flit, then the arriving flit
  assign arrival_channel = arrive_flit_reg[`WBL_RQ_TENANT_MSB:`WBL_RQ_TENANT_LSB];
  assign arrival_index = alloc_reg[arrival_channel][IDX_W-1:0];
  assign arrival_bank = arrival_index[0];
  assign arrival_addr = row_addr(arrival_channel, arrival_index[IDX_W-1:1]);
  assign stage_may_wait = !stage_waited_reg &&
      (!arrive_valid_reg || ((arrival_channel != stage_channel_reg) && (arrival_bank != stage_bank_reg)));

  // Each channel's bank addresses and bank use are formed from its registers ahead of the
  // grant, which then only selects them. Both banks are addressed every cycle, so no entry
  // of the array holds its value.
  always @(*) begin : b_read
    integer c;
    reg [IDX_W-2:0] row;
    reg [IDX_W-2:0] next_row;

    for (c = 0; c < CHANNELS; c = c + 1) begin
      row = read_reg[c][IDX_W-1:1];
      next_row = !read_reg[c][0] ? row : (row == LAST_ROW) ? {(IDX_W - 1) {1'b0}} : row + 1'b1;
      channel_addr[c][0] = row_addr(c[`WBL_TENANT_W-1:0], read_reg[c][0] ? next_row : row);
      channel_addr[c][1] = row_addr(c[`WBL_TENANT_W-1:0], read_reg[c][0] ? row : next_row);
      channel_reads[0][c] = !walk_sel[c] && (!read_reg[c][0] || head_two[c]);
      channel_reads[1][c] = !walk_sel[c] && (read_reg[c][0] || head_two[c]);
    end

    bank_read = 2'b00;
    bank_read_addr[0] = {ADDR_W{1'b0}};
    bank_read_addr[1] = {ADDR_W{1'b0}};
    for (c = 0; c < CHANNELS; c = c + 1) begin
      bank_read[0] = bank_read[0] || (grant[c] && channel_reads[0][c]);
      bank_read[1] = bank_read[1] || (grant[c] && channel_reads[1][c]);
      bank_read_addr[0] = bank_read_addr[0] | (channel_addr[c][0] & {ADDR_W{grant[c]}});
      bank_read_addr[1] = bank_read_addr[1] | (channel_addr[c][1] & {ADDR_W{grant[c]}});
    end
  end

  always @(*) begin
    bank_stage_write = 2'b00;
    bank_stage_write[stage_bank_reg] = stage_valid_reg && !bank_read[stage_bank_reg];
  end

  assign stage_written = |bank_stage_write;

  assign arrival_write = arrive_valid_reg && !bank_read[arrival_bank] && !bank_stage_write[arrival_bank];
  assign arrival_to_stage = arrive_valid_reg && !arrival_write;

  always @(*) begin
    bank_arrival_write = 2'b00;
    bank_arrival_write[arrival_bank] = arrival_write;
  end

  // The write data and address pick the staged flit from registers alone. When the read takes
  // the staged flit's bank nothing is written there, so the arbiter's late decision only gates
  // the enables and never steers the wide data.
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      wire write = bank_stage_write[b] || bank_arrival_write[b];
      wire stage_here = stage_valid_reg && ((b == 0) ? !stage_bank_reg : stage_bank_reg);

      wbl_ram_sp #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(FLIT_W)
      ) u_ram (
          .clk(clk),
          .en(bank_read[b] || write),
          .we(write),
          .addr (bank_read[b] ? bank_read_addr[b] : stage_here ? stage_addr_reg : arrival_addr),
          .wdata(stage_here ? stage_flit_reg : arrive_flit_reg),
          .rdata(rdata[b])
      );
    end
  endgenerate

  // stores due, less the channel picked now
  always @(posedge clk) begin
    if (!rst_n) begin
      due_reg <= {CHANNELS{1'b0}};
    end else begin
      due_reg <= store_due & ~grant;
    end
  end

  // channel pointers
  always @(posedge clk) begin : b_step_3
    integer c;

    if (!rst_n) begin
      for (c = 0; c < CHANNELS; c = c + 1) begin
        alloc_reg[c]   <= {POS_W{1'b0}};
        visible_reg[c] <= {POS_W{1'b0}};
        read_reg[c]    <= {POS_W{1'b0}};
        read_ahead_reg[c] <= {{(POS_W - 1) {1'b0}}, 1'b1};
        commit_reg[c]  <= {POS_W{1'b0}};
      end
      asleep_reg <= {CHANNELS{1'b0}};
      walk_turn_reg <= {CHANNELS{1'b0}};
    end else begin
      for (c = 0; c < CHANNELS; c = c + 1) begin
        if (arrive_valid_reg && (arrival_channel == c[`WBL_TENANT_W-1:0])) begin
          alloc_reg[c] <= pos_add(alloc_reg[c], 2'd1);
        end
        if (s_commit_valid && (s_commit_tenant == c[`WBL_TENANT_W-1:0])) begin
          commit_reg[c] <= pos_add(commit_reg[c], s_commit_flits);
        end
        if (pick && grant[c]) begin
          walk_turn_reg[c] <= !walk_sel[c];
        end
        visible_reg[c] <= pos_add(
            visible_reg[c],
            {1'b0, stage_written && (stage_channel_reg == c[`WBL_TENANT_W-1:0])} +
            {1'b0, arrival_write && (arrival_channel == c[`WBL_TENANT_W-1:0])}
        );
        if (s_squash_valid && (s_squash_tenant == c[`WBL_TENANT_W-1:0])) begin
          read_reg[c]   <= s_squash_slot;
          read_ahead_reg[c] <= pos_add(s_squash_slot, 2'd1);
          asleep_reg[c] <= !s_wake[c];
        end else begin
          if (pick && grant[c] && !walk_sel[c]) begin
            read_reg[c] <= pos_add(read_reg[c], pick_two ? 2'd2 : 2'd1);
            read_ahead_reg[c] <= pos_add(read_reg[c], pick_two ? 2'd3 : 2'd2);
          end
          if (s_wake[c]) begin
            asleep_reg[c] <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (arrive_valid_reg) begin
      two_reg[arrival_channel][arrival_index] <= arrive_flit_reg[`WBL_RQ_TWO] && !arrive_flit_reg[`WBL_RQ_HALF];
    end
  end

  // staging register
  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg  <= 1'b0;
      stage_waited_reg <= 1'b0;
    end else begin
      stage_valid_reg  <= arrival_to_stage || (stage_valid_reg && !stage_written);
      stage_waited_reg <= stage_valid_reg && !stage_written;
    end
  end

  always @(posedge clk) begin
    if (arrival_to_stage) begin
      stage_channel_reg <= arrival_channel;
      stage_bank_reg    <= arrival_bank;
      stage_addr_reg    <= arrival_addr;
      stage_flit_reg    <= arrive_flit_reg;
    end
  end

  // pipeline charges reach the deficits a cycle late, off the slot choice of the pipeline
  always @(posedge clk) begin
    if (!rst_n) begin
      charge_valid_reg  <= 1'b0;
      charge_tenant_reg <= {`WBL_TENANT_W{1'b0}};
    end else begin
      charge_valid_reg  <= s_charge_valid;
      charge_tenant_reg <= s_charge_tenant;
    end
  end

  // skid control: a new pick goes behind the entries that stay
  always @(posedge clk) begin : b_skid
    integer e;

    if (!rst_n) begin
      entry_valid_reg   <= 2'b00;
      entry_fresh_reg   <= 2'b00;
      head_reg          <= 1'b0;
      squash_valid_reg  <= 1'b0;
      squash_tenant_reg <= {`WBL_TENANT_W{1'b0}};
    end else begin
      squash_valid_reg  <= s_squash_valid;
      squash_tenant_reg <= s_squash_tenant;
      for (e = 0; e < 2; e = e + 1) begin
        entry_fresh_reg[e] <= pick && (fill_slot == e[0]);
      end
      entry_valid_reg[head_reg]  <= keep_head || (pick && (fill_slot == head_reg));
      entry_valid_reg[!head_reg] <= keep_other || (pick && (fill_slot == !head_reg));
      if (!keep_head && keep_other) begin
        head_reg <= !head_reg;
      end
    end
  end

  // skid entries: fields at the pick, data from the ram output in the cycle after
  always @(posedge clk) begin : b_entry
    integer e;

    for (e = 0; e < 2; e = e + 1) begin
      if (pick && (fill_slot == e[0])) begin
        entry_walk_reg[e]   <= pick_walk;
        entry_maint_reg[e]  <= maint_grant;
        entry_tenant_reg[e] <= pick_channel;
        entry_slot_reg[e]   <= pick_pos;
        entry_two_reg[e]    <= pick_two;
        entry_bank_reg[e]   <= pick_pos[0];
      end
      if (entry_fresh_reg[e]) begin
        entry_first_reg[e]  <= rdata[entry_bank_reg[e]];
        entry_second_reg[e] <= rdata[!entry_bank_reg[e]][HDR_LSB-1:0];
      end
    end
  end

  assign first_flit = entry_fresh_reg[head_reg] ? rdata[entry_bank_reg[head_reg]] :
      entry_first_reg[head_reg];
  assign second_flit = entry_fresh_reg[head_reg] ? rdata[!entry_bank_reg[head_reg]][HDR_LSB-1:0] :
      entry_second_reg[head_reg];
  assign first_half = first_flit[`WBL_RQ_HALF];

  // the head is offered unless its tenant was squashed in the cycle before
  assign m_pick_valid = entry_valid_reg[head_reg] && !entry_drop[head_reg];
  assign m_pick_walk = entry_walk_reg[head_reg];
  assign m_pick_maint = entry_maint_reg[head_reg];
  assign m_pick_tenant = entry_tenant_reg[head_reg];
  assign m_pick_slot = entry_slot_reg[head_reg];
  assign m_pick_flits = entry_two_reg[head_reg] ? 2'd2 : 2'd1;
  assign m_pick_hdr = first_flit[FLIT_W-1:HDR_LSB];

  // line positioned, a one-flit request repeats its data in both halves
  assign m_pick_be[`WBL_HALF_BYTES-1:0] = (!entry_two_reg[head_reg] && first_half) ? {`WBL_HALF_BYTES{1'b0}} :
      first_flit[`WBL_RQ_BE_MSB:`WBL_RQ_BE_LSB];
  assign m_pick_be[`WBL_LINE_BYTES-1:`WBL_HALF_BYTES] = entry_two_reg[head_reg] ? second_flit[`WBL_RQ_BE_MSB:`WBL_RQ_BE_LSB] :
      first_half ? first_flit[`WBL_RQ_BE_MSB:`WBL_RQ_BE_LSB] : {`WBL_HALF_BYTES{1'b0}};
  assign m_pick_data[`WBL_HALF_BITS-1:0] = first_flit[`WBL_RQ_DATA_MSB:`WBL_RQ_DATA_LSB];
  assign m_pick_data[`WBL_LINE_BITS-1:`WBL_HALF_BITS] = entry_two_reg[head_reg] ?
      second_flit[`WBL_RQ_DATA_MSB:`WBL_RQ_DATA_LSB] : first_flit[`WBL_RQ_DATA_MSB:`WBL_RQ_DATA_LSB];

  // credits go back at commit
  always @(posedge clk) begin
    if (!rst_n) begin
      credit_valid_reg  <= 1'b0;
      credit_tenant_reg <= {`WBL_TENANT_W{1'b0}};
      credit_count_reg  <= 2'd0;
    end else begin
      credit_valid_reg  <= s_commit_valid;
      credit_tenant_reg <= s_commit_tenant;
      credit_count_reg  <= s_commit_flits;
    end
  end

  assign m_credit_valid  = credit_valid_reg;
  assign m_credit_tenant = credit_tenant_reg;
  assign m_credit_count  = credit_count_reg;

endmodule
