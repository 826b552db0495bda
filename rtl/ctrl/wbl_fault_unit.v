`include "wbl_defs.vh"

module wbl_fault_unit (
    input  wire                                      clk,
    input  wire                                      rst_n,
    // l1 fault records
    input  wire [                   `WBL_NUM_SM-1:0] s_fault_valid,
    output wire [                   `WBL_NUM_SM-1:0] s_fault_ready,
    input  wire [  `WBL_NUM_SM*`WBL_FAULT_REC_W-1:0] s_fault_rec,
    // head read for the register block
    input  wire                                      s_read_valid,
    output wire                                      s_read_ready,
    input  wire [                 `WBL_TENANT_W-1:0] s_read_tenant,
    output wire                                      m_data_valid,
    output wire                                      m_data_empty,
    output wire [`WBL_FAULT_REC_W-`WBL_TENANT_W-1:0] m_data_rec,
    // queue control
    input  wire                                      s_pop_valid,
    output wire                                      s_pop_ready,
    input  wire [                 `WBL_TENANT_W-1:0] s_pop_tenant,
    input  wire [               `WBL_NUM_TENANT-1:0] s_clear,
    // status
    output wire [             `WBL_NUM_TENANT*6-1:0] queue_count,
    output wire [            `WBL_NUM_TENANT*16-1:0] overflow_count,
    output wire [               `WBL_NUM_TENANT-1:0] fault_event,
    output wire [               `WBL_NUM_TENANT-1:0] irq_fault
);

  localparam SMS = `WBL_NUM_SM;
  localparam TENANTS = `WBL_NUM_TENANT;
  localparam TENANT_W = `WBL_TENANT_W;
  localparam REC_W = `WBL_FAULT_REC_W;
  localparam ENTRY_W = `WBL_FAULT_REC_W - `WBL_TENANT_W;
  localparam DEPTH = 32;
  localparam PTR_W = 5;
  localparam COUNT_W = 6;
  localparam OVF_W = 16;
  localparam RAM_DEPTH = TENANTS * DEPTH;
  localparam [COUNT_W-1:0] FULL = DEPTH;
  localparam [OVF_W-1:0] OVF_MAX = {OVF_W{1'b1}};

  // intake arbitration
  reg                          open_reg;
  wire [              SMS-1:0] grant;
  reg  [            REC_W-1:0] pick_rec;
  reg                          in_valid_reg;
  reg  [            REC_W-1:0] in_rec_reg;
  wire [         TENANT_W-1:0] in_tenant;

  // per-tenant decode
  wire [          TENANTS-1:0] in_hit;
  wire [          TENANTS-1:0] in_write;
  wire [          TENANTS-1:0] to_head;
  wire [          TENANTS-1:0] to_ram;
  wire [          TENANTS-1:0] refill_req;
  wire [          TENANTS-1:0] refill_grant;
  wire [          TENANTS-1:0] pop_fire;
  wire                         ram_write;
  wire                         refill;
  reg  [         TENANT_W-1:0] refill_tenant;

  // queue state; the oldest record of a queue is held in flops, the rest in the ram
  reg  [          COUNT_W-1:0] count_reg      [0:TENANTS-1];
  reg  [          COUNT_W-1:0] ram_count_reg  [0:TENANTS-1];
  reg  [            PTR_W-1:0] wr_ptr_reg     [0:TENANTS-1];
  reg  [            PTR_W-1:0] rd_ptr_reg     [0:TENANTS-1];
  reg  [            OVF_W-1:0] overflow_reg   [0:TENANTS-1];
  reg  [          TENANTS-1:0] head_valid_reg;
  reg  [          ENTRY_W-1:0] head_reg       [0:TENANTS-1];
  reg  [          TENANTS-1:0] landing_reg;
  reg  [          TENANTS-1:0] event_reg;
  reg  [          TENANTS-1:0] irq_reg;
  reg  [          TENANTS-1:0] irq_next;
  reg  [          COUNT_W-1:0] count_next;

  // head read
  wire                         read_fire;
  reg                          read_done_reg;
  reg                          read_empty_reg;
  reg  [          ENTRY_W-1:0] read_rec_reg;

  // ram port
  wire                         ram_en;
  wire [$clog2(RAM_DEPTH)-1:0] ram_addr;
  wire [          ENTRY_W-1:0] ram_rdata;

  genvar g;

  wbl_rr_arb #(
      .N(SMS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (s_fault_valid & {SMS{open_reg}}),
      .advance(open_reg),
      .grant  (grant)
  );

  assign s_fault_ready = grant;

  always @(*) begin : b_step_1
    integer i;

    pick_rec = {REC_W{1'b0}};
    for (i = 0; i < SMS; i = i + 1) begin
      pick_rec = pick_rec | (s_fault_rec[i*REC_W+:REC_W] & {REC_W{grant[i]}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg     <= 1'b0;
      in_valid_reg <= 1'b0;
    end else begin
      open_reg     <= 1'b1;
      in_valid_reg <= |grant;
    end
  end

  always @(posedge clk) begin
    if (|grant) begin
      in_rec_reg <= pick_rec;
    end
  end

  assign in_tenant = in_rec_reg[`WBL_FR_TENANT_MSB:`WBL_FR_TENANT_LSB];

  // a record goes to the head flops of an empty queue, else to the ram, or counts as overflow
  generate
    for (g = 0; g < TENANTS; g = g + 1) begin : g_decode
      assign in_hit[g] = in_valid_reg && (in_tenant == g);
      assign in_write[g] = in_hit[g] && (count_reg[g] != FULL);
      assign to_head[g] = in_write[g] && !head_valid_reg[g] && !landing_reg[g] &&
          (ram_count_reg[g] == {COUNT_W{1'b0}});
      assign to_ram[g] = in_write[g] && !to_head[g];
      assign refill_req[g] = !head_valid_reg[g] && !landing_reg[g] &&
          (ram_count_reg[g] != {COUNT_W{1'b0}});
      assign pop_fire[g] = s_pop_valid && (s_pop_tenant == g) && head_valid_reg[g];
    end
  endgenerate

  assign ram_write = |to_ram;

  // a record write always has the ram; head refills take the free cycles
  wbl_rr_arb #(
      .N(TENANTS)
  ) u_refill_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (refill_req & {TENANTS{!ram_write}}),
      .advance(1'b1),
      .grant  (refill_grant)
  );

  assign refill = |refill_grant;

  always @(*) begin : b_step_2
    integer t;

    refill_tenant = {TENANT_W{1'b0}};
    for (t = 0; t < TENANTS; t = t + 1) begin
      if (refill_grant[t]) begin
        refill_tenant = t[TENANT_W-1:0];
      end
    end
  end

  assign ram_en = ram_write || refill;
  assign ram_addr = ram_write ? {in_tenant, wr_ptr_reg[in_tenant]} :
      {refill_tenant, rd_ptr_reg[refill_tenant]};

  wbl_ram_sp #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_write),
      .addr (ram_addr),
      .wdata(in_rec_reg[ENTRY_W-1:0]),
      .rdata(ram_rdata)
  );

  // queue state
  always @(posedge clk) begin : b_step_3
    integer q;

    if (!rst_n) begin
      for (q = 0; q < TENANTS; q = q + 1) begin
        count_reg[q]     <= {COUNT_W{1'b0}};
        ram_count_reg[q] <= {COUNT_W{1'b0}};
        wr_ptr_reg[q]    <= {PTR_W{1'b0}};
        rd_ptr_reg[q]    <= {PTR_W{1'b0}};
        overflow_reg[q]  <= {OVF_W{1'b0}};
      end
      head_valid_reg <= {TENANTS{1'b0}};
      landing_reg    <= {TENANTS{1'b0}};
      event_reg      <= {TENANTS{1'b0}};
      irq_reg        <= {TENANTS{1'b0}};
    end else begin
      for (q = 0; q < TENANTS; q = q + 1) begin
        count_reg[q] <= count_reg[q] + {{(COUNT_W - 1) {1'b0}}, in_write[q]} -
            {{(COUNT_W - 1) {1'b0}}, pop_fire[q]};
        ram_count_reg[q] <= ram_count_reg[q] + {{(COUNT_W - 1) {1'b0}}, to_ram[q]} -
            {{(COUNT_W - 1) {1'b0}}, refill_grant[q]};
        if (to_ram[q]) begin
          wr_ptr_reg[q] <= wr_ptr_reg[q] + 1'b1;
        end
        if (refill_grant[q]) begin
          rd_ptr_reg[q] <= rd_ptr_reg[q] + 1'b1;
        end
        if (s_clear[q]) begin
          overflow_reg[q] <= {OVF_W{1'b0}};
        end else if (in_hit[q] && !in_write[q] && (overflow_reg[q] != OVF_MAX)) begin
          overflow_reg[q] <= overflow_reg[q] + 1'b1;
        end
        if (to_head[q] || landing_reg[q]) begin
          head_valid_reg[q] <= 1'b1;
        end else if (pop_fire[q]) begin
          head_valid_reg[q] <= 1'b0;
        end
      end
      landing_reg <= refill_grant;
      event_reg   <= in_hit;
      irq_reg     <= irq_next;
    end
  end

  always @(*) begin : b_step_4
    integer t;

    for (t = 0; t < TENANTS; t = t + 1) begin
      count_next = count_reg[t] + {{(COUNT_W - 1) {1'b0}}, in_write[t]} -
          {{(COUNT_W - 1) {1'b0}}, pop_fire[t]};
      irq_next[t] = (count_next != {COUNT_W{1'b0}});
    end
  end

  generate
    for (g = 0; g < TENANTS; g = g + 1) begin : g_head
      always @(posedge clk) begin
        if (to_head[g]) begin
          head_reg[g] <= in_rec_reg[ENTRY_W-1:0];
        end else if (landing_reg[g]) begin
          head_reg[g] <= ram_rdata;
        end
      end

      assign queue_count[g*COUNT_W+:COUNT_W] = count_reg[g];
      assign overflow_count[g*OVF_W+:OVF_W]  = overflow_reg[g];
    end
  endgenerate

  // head read and pop wait while a queue's oldest record is on its way from the ram
  assign s_read_ready = open_reg &&
      (head_valid_reg[s_read_tenant] || (count_reg[s_read_tenant] == {COUNT_W{1'b0}}));
  assign s_pop_ready = head_valid_reg[s_pop_tenant] || (count_reg[s_pop_tenant] == {COUNT_W{1'b0}});
  assign read_fire = s_read_valid && s_read_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_done_reg <= 1'b0;
    end else begin
      read_done_reg <= read_fire;
    end
  end

  always @(posedge clk) begin
    if (read_fire) begin
      read_empty_reg <= !head_valid_reg[s_read_tenant];
      read_rec_reg   <= head_valid_reg[s_read_tenant] ? head_reg[s_read_tenant] : {ENTRY_W{1'b0}};
    end
  end

  assign m_data_valid = read_done_reg;
  assign m_data_empty = read_empty_reg;
  assign m_data_rec   = read_rec_reg;
  assign fault_event  = event_reg;
  assign irq_fault    = irq_reg;

endmodule
