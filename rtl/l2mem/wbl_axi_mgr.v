`include "wbl_defs.vh"

module wbl_axi_mgr (
    input wire clk,
    input wire rst_n,

    // line reads for mshrs
    input  wire                         s_rd_valid,
    output wire                         s_rd_ready,
    input  wire [       `WBL_RID_W-1:0] s_rd_id,
    input  wire [`WBL_LOCAL_LINE_W-1:0] s_rd_local,
    input  wire [                  1:0] s_rd_halves,
    input  wire [    `WBL_TENANT_W-1:0] s_rd_tenant,
    output wire [  `WBL_NUM_TENANT-1:0] m_rd_space_ok,

    // tag-line reads
    input  wire                       s_trd_valid,
    output wire                       s_trd_ready,
    input  wire [                6:0] s_trd_line,
    input  wire [`WBL_AXI_ADDR_W-1:0] s_trd_addr,

    // write tracking gate
    output wire [`WBL_LOCAL_LINE_W-1:0] m_gate_local,
    input  wire                         s_gate_busy,

    // fills to the pipeline
    output wire                       m_fill_valid,
    input  wire                       m_fill_ready,
    output wire [     `WBL_RID_W-1:0] m_fill_id,
    output wire                       m_fill_half,
    output wire                       m_fill_last,
    output wire                       m_fill_error,
    output wire [`WBL_AXI_DATA_W-1:0] m_fill_data,

    // tag-line fills to the tag cache
    output wire                       m_tfill_valid,
    input  wire                       m_tfill_ready,
    output wire [                6:0] m_tfill_line,
    output wire                       m_tfill_error,
    output wire [`WBL_AXI_DATA_W-1:0] m_tfill_data,

    // axi read channels
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    output wire [  `WBL_AXI_ID_W-1:0] m_axi_arid,
    output wire [`WBL_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [                7:0] m_axi_arlen,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,
    input  wire [  `WBL_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`WBL_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    input  wire                       m_axi_rlast
);

  // fill buffer: four lines reserved per tenant, the rest shared
  localparam TENANTS = `WBL_NUM_TENANT;
  localparam SLOTS = 100;
  localparam SLOT_W = 7;
  localparam HALF_SLOTS = SLOTS / 2;
  localparam BANK_DEPTH = SLOTS;
  localparam CNT_W = 7;
  localparam [CNT_W-1:0] SHARED = 7'd68;
  localparam [CNT_W-1:0] RESERVED = 7'd4;
  localparam IDS = 128;
  localparam DATA_W = `WBL_AXI_DATA_W;
  localparam ADDR_W = `WBL_AXI_ADDR_W;
  localparam ID_W = `WBL_RID_W;
  localparam LINE_W = `WBL_LOCAL_LINE_W;
  localparam TAG_DEPTH = 16;

  // read request: tag flag, id, address, two beats, fill-buffer line
  localparam REQ_W = 1 + ID_W + ADDR_W + 1 + SLOT_W;

  // mshr reads waiting for issue
  reg  [ SLOTS-1:0] slot_issue_reg;
  reg  [ SLOTS-1:0] slot_issue_next;

  // space counters
  reg  [ CNT_W-1:0] fill_count_reg   [0:TENANTS-1];
  reg  [ CNT_W-1:0] fill_count_next  [0:TENANTS-1];
  reg  [ CNT_W-1:0] shared_reg;
  reg  [ CNT_W-1:0] shared_next;

  wire [ REQ_W-1:0] mshr_head;
  wire              mshr_pop;
  wire              recirc_valid;
  wire [SLOT_W-1:0] recirc_slot;
  wire              direct;
  wire              rd_take;
  wire              unused_tag_ready;
  wire              unused_rresp;

  // a read takes its fill-buffer line when it is accepted
  genvar gt;
  generate
    for (gt = 0; gt < TENANTS; gt = gt + 1) begin : g_space
      assign m_rd_space_ok[gt] = rst_n
          && ((fill_count_reg[gt] < RESERVED) || (shared_reg < SHARED));
    end
  endgenerate

  assign s_rd_ready = m_rd_space_ok[s_rd_tenant];
  assign rd_take = s_rd_valid && s_rd_ready;

  // read issue: mshr reads and tag-line reads through the write tracking gate to ar
  wbl_axi_issue #(
      .SLOT_W(SLOT_W),
      .REQ_W (REQ_W)
  ) u_issue (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_slot_valid  (|slot_issue_reg),
      .s_slot_ready  (mshr_pop),
      .s_slot_req    (mshr_head),
      .m_recirc_valid(recirc_valid),
      .m_recirc_slot (recirc_slot),
      .s_trd_valid   (s_trd_valid),
      .s_trd_ready   (s_trd_ready),
      .s_trd_line    (s_trd_line),
      .s_trd_addr    (s_trd_addr),
      .m_gate_local  (m_gate_local),
      .s_gate_busy   (s_gate_busy),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen)
  );

  // fill slots
  reg  [        SLOTS-1:0] slot_busy_reg;
  reg  [        SLOTS-1:0] slot_busy_next;
  reg  [       LINE_W-1:0] slot_local_reg   [0:SLOTS-1];
  wire [        SLOTS-1:0] read_grant;
  reg  [       SLOT_W-1:0] read_slot;
  reg  [              1:0] slot_halves_reg  [0:SLOTS-1];
  reg  [              1:0] slot_arrived_reg [0:SLOTS-1];
  reg  [              1:0] slot_arrived_next[0:SLOTS-1];
  reg  [              1:0] slot_error_reg   [0:SLOTS-1];
  reg  [              1:0] slot_queued_reg  [0:SLOTS-1];
  reg  [              1:0] slot_queued_next [0:SLOTS-1];
  reg  [              1:0] slot_done_reg    [0:SLOTS-1];
  reg  [              1:0] slot_done_next   [0:SLOTS-1];
  reg  [         ID_W-1:0] slot_id_reg      [0:SLOTS-1];
  reg  [`WBL_TENANT_W-1:0] slot_tenant_reg  [0:SLOTS-1];
  reg  [       SLOT_W-1:0] slot_of_id_reg   [  0:IDS-1];

  // free slot, alternating banks so that reads and writes rarely meet in one bank
  reg                      parity_reg;
  reg  [       SLOT_W-1:0] free_even;
  reg  [       SLOT_W-1:0] free_odd;
  reg                      has_even;
  reg                      has_odd;
  wire [       SLOT_W-1:0] free_slot;

  always @(*) begin : b_step_1
    integer i;

    free_even = {SLOT_W{1'b0}};
    free_odd  = {SLOT_W{1'b0}};
    has_even  = 1'b0;
    has_odd   = 1'b0;
    for (i = HALF_SLOTS - 1; i >= 0; i = i - 1) begin
      if (!slot_busy_reg[2*i]) begin
        free_even = {i[SLOT_W-2:0], 1'b0};
        has_even  = 1'b1;
      end
      if (!slot_busy_reg[2*i+1]) begin
        free_odd = {i[SLOT_W-2:0], 1'b1};
        has_odd  = 1'b1;
      end
    end
  end

  assign free_slot = ((parity_reg && has_odd) || !has_even) ? free_odd : free_even;

  // reads waiting for issue, in round robin
  wbl_rr_arb #(
      .N(SLOTS)
  ) u_read_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (slot_issue_reg),
      .advance(mshr_pop),
      .grant  (read_grant)
  );

  // slot number of a one-hot grant, one or-tree per bit over the slots with that bit set
  reg [SLOTS-1:0] slot_bit_mask[0:SLOT_W-1];

  always @(*) begin : b_step_2
    integer i;
    integer b;

    for (b = 0; b < SLOT_W; b = b + 1) begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        slot_bit_mask[b][i] = i[b];
      end
      read_slot[b] = |(read_grant & slot_bit_mask[b]);
    end
  end

  assign mshr_head = {
    1'b0,
    slot_id_reg[read_slot],
    slot_local_reg[read_slot],
    (slot_halves_reg[read_slot] == 2'b10),
    6'b0,
    (slot_halves_reg[read_slot] == 2'b11),
    read_slot
  };

  // r beats
  reg                     rready_reg;
  reg                     r_valid_reg;
  reg                     r_fill_reg;
  reg                     r_write_even_reg;
  reg                     r_write_odd_reg;
  reg [`WBL_AXI_ID_W-1:0] r_id_reg;
  reg [       DATA_W-1:0] r_data_reg;
  reg                     r_error_reg;
  reg [       SLOT_W-1:0] r_slot_reg;

  assign m_axi_rready = rready_reg;

  // the fill flag and the bank it writes are registered with the beat, because they gate the
  // offer selection at the head of its longest path
  wire r_beat_fill = m_axi_rvalid && m_axi_rready && !m_axi_rid[`WBL_AXI_ID_W-1];
  wire r_beat_odd = slot_of_id_reg[m_axi_rid[ID_W-1:0]][0];
  wire r_write_even_next = rst_n && r_beat_fill && !r_beat_odd;
  wire r_write_odd_next = rst_n && r_beat_fill && r_beat_odd;

  always @(posedge clk) begin
    if (!rst_n) begin
      rready_reg       <= 1'b0;
      r_valid_reg      <= 1'b0;
      r_fill_reg       <= 1'b0;
      r_write_even_reg <= 1'b0;
      r_write_odd_reg  <= 1'b0;
    end else begin
      rready_reg       <= 1'b1;
      r_valid_reg      <= m_axi_rvalid && m_axi_rready;
      r_fill_reg       <= r_beat_fill;
      r_write_even_reg <= r_write_even_next;
      r_write_odd_reg  <= r_write_odd_next;
    end
  end

  always @(posedge clk) begin
    r_id_reg    <= m_axi_rid;
    r_data_reg  <= m_axi_rdata;
    r_error_reg <= m_axi_rresp[1];
    r_slot_reg  <= slot_of_id_reg[m_axi_rid[ID_W-1:0]];
  end

  wire              r_tag;
  wire              r_fill;
  wire [SLOT_W-1:0] r_slot;
  wire              r_half;
  wire              tag_fifo_push;

  assign r_tag = r_id_reg[`WBL_AXI_ID_W-1];
  assign r_fill = r_fill_reg;
  assign tag_fifo_push = r_valid_reg && r_tag;
  assign r_slot = r_slot_reg;
  assign r_half = (slot_halves_reg[r_slot] == 2'b11) ? slot_arrived_reg[r_slot][0]
      : slot_halves_reg[r_slot][1];

  // m_axi_rlast is implied by the beat count of the slot
  wire unused_rlast;
  assign unused_rlast = m_axi_rlast;
  assign unused_rresp = m_axi_rresp[0];

  // one place per tag-line read in flight
  wbl_tag_fill_queue #(
      .DEPTH (TAG_DEPTH),
      .SIDE_W(7 + 1)
  ) u_tag_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(tag_fifo_push),
      .s_ready(unused_tag_ready),
      .s_side ({r_id_reg[6:0], r_error_reg}),
      .s_data (r_data_reg),
      .m_valid(m_tfill_valid),
      .m_ready(m_tfill_ready),
      .m_side ({m_tfill_line, m_tfill_error}),
      .m_data (m_tfill_data)
  );

  // offer selection
  reg  [ SLOTS-1:0] selectable;
  reg  [ SLOTS-1:0] continuing;
  reg  [ SLOTS-1:0] first_waiting;
  wire [ SLOTS-1:0] preferred;
  wire [ SLOTS-1:0] offer_req;
  reg  [ SLOTS-1:0] offer_req_reg;
  reg  [ SLOTS-1:0] first_waiting_reg;
  reg               selectable_any_reg;
  reg               preferred_any_reg;
  reg               continuing_any_reg;
  reg  [ SLOTS-1:0] refused_reg;
  reg  [ SLOTS-1:0] refused_next;
  wire [ SLOTS-1:0] offer_grant;
  reg  [SLOT_W-1:0] offer_slot;
  wire              offer_half;
  wire              offer_read;
  reg               read_valid_reg;
  reg  [SLOT_W-1:0] read_slot_reg;
  reg               read_half_reg;
  reg               out0_valid_reg;
  reg  [SLOT_W-1:0] out0_slot_reg;
  reg               out0_half_reg;
  reg  [  ID_W-1:0] out0_id_reg;
  reg               out0_last_reg;
  reg               out0_error_reg;
  reg  [DATA_W-1:0] out0_data_reg;
  wire              take;

  assign take = out0_valid_reg && m_fill_ready;

  // The outcome of an offer reaches the slot state a cycle late, so the pipeline's ready
  // drives only the offer register and these flops. Until then the beat stays queued.
  reg               settle_valid_reg;
  reg               settle_taken_reg;
  reg               settle_last_reg;
  reg  [SLOT_W-1:0] settle_slot_reg;
  reg               settle_half_reg;
  reg               drop_valid_reg;
  reg  [SLOT_W-1:0] drop_slot_reg;
  reg               drop_half_reg;

  // The requests are formed from the next state of every slot and registered, so the
  // round robin starts from a flop. They equal the requests of the current state.
  always @(*) begin : b_step_3
    integer i;

    for (i = 0; i < SLOTS; i = i + 1) begin
      first_waiting[i] = slot_arrived_next[i][0] && !slot_queued_next[i][0]
          && !slot_done_next[i][0];
      selectable[i] = slot_busy_next[i]
          && !(i[0] ? r_write_odd_next : r_write_even_next)
          && (first_waiting[i]
              || (slot_arrived_next[i][1] && !slot_queued_next[i][1] && !slot_done_next[i][1]
                  && (!slot_halves_reg[i][0] || slot_queued_next[i][0]
                      || slot_done_next[i][0])));
      continuing[i] = selectable[i] && slot_done_next[i][0] && slot_halves_reg[i][1];
    end
  end

  // the second beat of a half-taken read goes first, because the pipeline may refuse every
  // other first beat until that line is complete; a slot whose fill was refused is offered
  // again only when no other fill is waiting
  assign preferred = selectable & ~refused_next;
  assign offer_req = (|continuing) ? continuing : ((|preferred) ? preferred : selectable);

  always @(posedge clk) begin
    if (!rst_n) begin
      offer_req_reg      <= {SLOTS{1'b0}};
      first_waiting_reg  <= {SLOTS{1'b0}};
      selectable_any_reg <= 1'b0;
      preferred_any_reg  <= 1'b0;
      continuing_any_reg <= 1'b0;
    end else begin
      offer_req_reg      <= offer_req;
      first_waiting_reg  <= first_waiting;
      selectable_any_reg <= |selectable;
      preferred_any_reg  <= |preferred;
      continuing_any_reg <= |continuing;
    end
  end

  // the offer register empties every cycle, so a read never waits for it
  assign offer_read = selectable_any_reg && !direct;

  wbl_rr_arb #(
      .N(SLOTS)
  ) u_offer_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (offer_req_reg),
      .advance(offer_read),
      .grant  (offer_grant)
  );

  always @(*) begin : b_step_4
    integer b;

    for (b = 0; b < SLOT_W; b = b + 1) begin
      offer_slot[b] = |(offer_grant & slot_bit_mask[b]);
    end
  end

  assign offer_half = !(|(offer_grant & first_waiting_reg));

  // fill buffer banks, bank = slot parity, word = {slot / 2, half}
  wire [DATA_W-1:0] bank_rdata[0:1];
  genvar gb;

  generate
    for (gb = 0; gb < 2; gb = gb + 1) begin : g_bank
      wire bank_write = (gb == 1) ? r_write_odd_reg : r_write_even_reg;
      wire bank_read = offer_read && (offer_slot[0] == gb);
      wbl_ram_sp #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(DATA_W)
      ) u_ram (
          .clk  (clk),
          .en   (bank_write || bank_read),
          .we   (bank_write),
          .addr (bank_write ? {r_slot[SLOT_W-1:1], r_half} : {offer_slot[SLOT_W-1:1], offer_half}),
          .wdata(r_data_reg),
          .rdata(bank_rdata[gb])
      );
    end
  endgenerate

  // an r beat goes straight to the offer register when nothing else is waiting for it
  wire              in_order;
  wire              arriving;
  wire              incoming;
  wire [DATA_W-1:0] incoming_data;
  wire [SLOT_W-1:0] incoming_slot;
  wire              incoming_half;
  wire              settle_first;
  wire              take_first;
  wire              read_first_done;
  wire              r_first_done;
  wire              hold_back;

  assign in_order = !r_half || !slot_halves_reg[r_slot][0] || slot_queued_reg[r_slot][0]
      || slot_done_reg[r_slot][0];
  assign direct = r_fill && in_order && !preferred_any_reg && !continuing_any_reg
      && !read_valid_reg;

  assign arriving = read_valid_reg || direct;
  assign incoming_data = direct ? r_data_reg : bank_rdata[read_slot_reg[0]];
  assign incoming_slot = direct ? r_slot : read_slot_reg;
  assign incoming_half = direct ? r_half : read_half_reg;

  // A second beat enters the offer register only behind its taken first beat. One read
  // while the first was still on offer goes back to the buffer if the first is refused.
  // Both sources are looked up in parallel, so the direct decision only selects.
  assign settle_first = settle_valid_reg && settle_taken_reg && !settle_half_reg;
  assign take_first = take && !out0_half_reg;
  assign read_first_done = !read_half_reg || !slot_halves_reg[read_slot_reg][0]
      || slot_done_reg[read_slot_reg][0] || (settle_first && (settle_slot_reg == read_slot_reg))
      || (take_first && (out0_slot_reg == read_slot_reg));
  assign r_first_done = !r_half || !slot_halves_reg[r_slot][0] || slot_done_reg[r_slot][0]
      || (settle_first && (settle_slot_reg == r_slot)) || (take_first && (out0_slot_reg == r_slot));
  assign hold_back = direct ? !r_first_done : !read_first_done;
  assign incoming = arriving && !hold_back;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg   <= 1'b0;
      out0_valid_reg   <= 1'b0;
      settle_valid_reg <= 1'b0;
      drop_valid_reg   <= 1'b0;
    end else begin
      read_valid_reg   <= offer_read;
      out0_valid_reg   <= incoming;
      settle_valid_reg <= out0_valid_reg;
      drop_valid_reg   <= arriving && hold_back;
    end
  end

  always @(posedge clk) begin
    read_slot_reg    <= offer_slot;
    read_half_reg    <= offer_half;
    settle_taken_reg <= m_fill_ready;
    settle_last_reg  <= out0_last_reg;
    settle_slot_reg  <= out0_slot_reg;
    settle_half_reg  <= out0_half_reg;
    drop_slot_reg    <= incoming_slot;
    drop_half_reg    <= incoming_half;
    if (incoming) begin
      out0_slot_reg  <= incoming_slot;
      out0_half_reg  <= incoming_half;
      out0_id_reg    <= direct ? slot_id_reg[r_slot] : slot_id_reg[read_slot_reg];
      out0_last_reg  <= direct ? (r_half || (slot_halves_reg[r_slot] != 2'b11))
          : (read_half_reg || (slot_halves_reg[read_slot_reg] != 2'b11));
      out0_error_reg <= direct ? r_error_reg : slot_error_reg[read_slot_reg][read_half_reg];
      out0_data_reg  <= incoming_data;
    end
  end

  assign m_fill_valid = out0_valid_reg;
  assign m_fill_id    = out0_id_reg;
  assign m_fill_half  = out0_half_reg;
  assign m_fill_last  = out0_last_reg;
  assign m_fill_error = out0_error_reg;
  assign m_fill_data  = out0_data_reg;

  // slot state
  wire [`WBL_TENANT_W-1:0] free_tenant;
  wire                     slot_free;
  wire                     settle_take;
  wire                     settle_refuse;

  // beats are taken in order, so the last one frees the line
  assign settle_take   = settle_valid_reg && settle_taken_reg;
  assign settle_refuse = settle_valid_reg && !settle_taken_reg;
  assign slot_free     = settle_take && settle_last_reg;
  assign free_tenant   = slot_tenant_reg[settle_slot_reg];

  always @(*) begin : b_step_5
    integer i;

    slot_busy_next  = slot_busy_reg;
    slot_issue_next = slot_issue_reg;
    refused_next    = refused_reg;

    // the grants set and clear their slots directly, without the slot number
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (mshr_pop && read_grant[i]) begin
        slot_issue_next[i] = 1'b0;
      end
    end

    if (recirc_valid) begin
      slot_issue_next[recirc_slot] = 1'b1;
    end
    for (i = 0; i < SLOTS; i = i + 1) begin
      slot_arrived_next[i] = slot_arrived_reg[i];
      slot_queued_next[i]  = slot_queued_reg[i];
      slot_done_next[i]    = slot_done_reg[i];
    end

    // a refused beat and a second beat held back behind it go back to the buffer
    if (settle_refuse) begin
      refused_next[settle_slot_reg] = 1'b1;
      slot_queued_next[settle_slot_reg][settle_half_reg] = 1'b0;
    end
    if (drop_valid_reg) begin
      slot_queued_next[drop_slot_reg][drop_half_reg] = 1'b0;
    end

    for (i = 0; i < SLOTS; i = i + 1) begin
      if (offer_read && offer_grant[i]) begin
        slot_queued_next[i][offer_half] = 1'b1;
      end
    end

    if (direct) begin
      slot_queued_next[r_slot][r_half] = 1'b1;
    end

    if (settle_take) begin
      slot_queued_next[settle_slot_reg][settle_half_reg] = 1'b0;
      slot_done_next[settle_slot_reg][settle_half_reg]   = 1'b1;
    end

    if (slot_free) begin
      slot_busy_next[settle_slot_reg] = 1'b0;
    end

    if (r_fill) begin
      slot_arrived_next[r_slot][r_half] = 1'b1;
    end

    if (rd_take) begin
      slot_issue_next[free_slot]   = 1'b1;
      refused_next[free_slot]      = 1'b0;
      slot_busy_next[free_slot]    = 1'b1;
      slot_arrived_next[free_slot] = 2'b00;
      slot_queued_next[free_slot]  = 2'b00;
      slot_done_next[free_slot]    = 2'b00;
    end
  end

  always @(posedge clk) begin : b_step_6
    integer i;

    if (!rst_n) begin
      slot_busy_reg <= {SLOTS{1'b0}};
      slot_issue_reg <= {SLOTS{1'b0}};
      refused_reg   <= {SLOTS{1'b0}};
      parity_reg    <= 1'b0;
      for (i = 0; i < SLOTS; i = i + 1) begin
        slot_arrived_reg[i] <= 2'b00;
        slot_queued_reg[i]  <= 2'b00;
        slot_done_reg[i]    <= 2'b00;
      end
    end else begin
      slot_busy_reg <= slot_busy_next;
      slot_issue_reg <= slot_issue_next;
      refused_reg <= refused_next;
      if (rd_take) begin
        parity_reg <= !free_slot[0];
      end
      for (i = 0; i < SLOTS; i = i + 1) begin
        slot_arrived_reg[i] <= slot_arrived_next[i];
        slot_queued_reg[i]  <= slot_queued_next[i];
        slot_done_reg[i]    <= slot_done_next[i];
      end
    end
  end

  always @(posedge clk) begin
    if (rd_take) begin
      slot_halves_reg[free_slot] <= s_rd_halves;
      slot_local_reg[free_slot]  <= s_rd_local;
      slot_error_reg[free_slot]  <= 2'b00;
      slot_id_reg[free_slot]     <= s_rd_id;
      slot_tenant_reg[free_slot] <= s_rd_tenant;
      slot_of_id_reg[s_rd_id]    <= free_slot;
    end
    if (r_fill && r_error_reg) begin
      slot_error_reg[r_slot][r_half] <= 1'b1;
    end
  end

  // space accounting, shared use is every line a tenant holds beyond its reserved four
  // A freed line is counted a cycle after its release, which only holds space back, so the
  // count stays off the tenant lookup of the released line.
  reg                     release_valid_reg;
  reg [`WBL_TENANT_W-1:0] release_tenant_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      release_valid_reg <= 1'b0;
    end else begin
      release_valid_reg <= slot_free;
    end
    release_tenant_reg <= free_tenant;
  end

  wire release_same = rd_take && release_valid_reg && (s_rd_tenant == release_tenant_reg);
  wire shared_up = rd_take && !release_same && (fill_count_reg[s_rd_tenant] >= RESERVED);
  wire shared_down = release_valid_reg && !release_same
      && (fill_count_reg[release_tenant_reg] > RESERVED);

  always @(*) begin : b_step_7
    integer i;

    shared_next = shared_reg + {{(CNT_W - 1) {1'b0}}, shared_up}
        - {{(CNT_W - 1) {1'b0}}, shared_down};
    for (i = 0; i < TENANTS; i = i + 1) begin
      fill_count_next[i] = fill_count_reg[i];
      if (rd_take && (s_rd_tenant == i[`WBL_TENANT_W-1:0])) begin
        fill_count_next[i] = fill_count_next[i] + 1'b1;
      end
      if (release_valid_reg && (release_tenant_reg == i[`WBL_TENANT_W-1:0])) begin
        fill_count_next[i] = fill_count_next[i] - 1'b1;
      end
    end
  end

  always @(posedge clk) begin : b_step_8
    integer i;

    if (!rst_n) begin
      for (i = 0; i < TENANTS; i = i + 1) begin
        fill_count_reg[i] <= {CNT_W{1'b0}};
      end
      shared_reg <= {CNT_W{1'b0}};
    end else begin
      for (i = 0; i < TENANTS; i = i + 1) begin
        fill_count_reg[i] <= fill_count_next[i];
      end
      shared_reg <= shared_next;
    end
  end

endmodule
