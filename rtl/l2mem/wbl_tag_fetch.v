`include "wbl_defs.vh"

module wbl_tag_fetch (
    input wire clk,
    input wire rst_n,

    input wire [`WBL_AXI_ADDR_W-1:0] cfg_tag_base,

    // lines waiting for their fetch
    input  wire [                127:0] s_ready,
    input  wire [128*`WBL_TENANT_W-1:0] s_owner,
    output wire                         m_load,
    output reg  [                  6:0] m_index,
    output wire [                  6:0] m_number_index,
    input  wire [                 24:0] s_number,

    // a way waits for a queued write-back of its old line or of its new tag line
    input  wire         s_hold_valid,
    input  wire [  6:0] s_hold_index,
    input  wire [  2:0] s_hold_slot,
    input  wire         s_release_valid,
    input  wire [  2:0] s_release_slot,
    output wire [127:0] m_held,

    // tag-line read request
    output wire                       m_trd_valid,
    input  wire                       m_trd_ready,
    output wire [                6:0] m_trd_line,
    output wire [`WBL_AXI_ADDR_W-1:0] m_trd_addr,

    // tag-line fills taken, each freeing its place
    input wire       s_fill_valid,
    input wire [6:0] s_fill_index,

    // an allocation sets the owner of its way
    input wire                     s_alloc_valid,
    input wire [              6:0] s_alloc_index,
    input wire [`WBL_TENANT_W-1:0] s_alloc_owner
);

  `include "wbl_functions.vh"

  localparam LINES = 128;
  localparam INDEX_W = 7;
  localparam SLOT_W = 3;
  localparam TENANTS = `WBL_NUM_TENANT;
  localparam TENANT_W = `WBL_TENANT_W;

  // places among the tag-line reads in flight: one per tenant, eight shared
  localparam PLACE_W = 4;
  localparam [PLACE_W-1:0] SHARED_PLACES = 4'd8;

  reg                pick_valid_reg;
  reg  [INDEX_W-1:0] pick_line_reg;
  wire               pick_take;
  reg                trd_valid_reg;
  reg  [INDEX_W-1:0] trd_line_reg;
  reg  [`WBL_AXI_ADDR_W-1:0] trd_addr_reg;
  wire [  LINES-1:0] grant;
  reg  [  LINES-1:0] hold_reg;
  reg  [ SLOT_W-1:0] hold_slot_reg [0:LINES-1];
  wire [  LINES-1:0] request;

  // write-back holds, each released when its op leaves the queue
  always @(posedge clk) begin : b_hold
    integer i;

    if (!rst_n) begin
      hold_reg <= {LINES{1'b0}};
    end else begin
      for (i = 0; i < LINES; i = i + 1) begin
        if (s_hold_valid && (s_hold_index == i[INDEX_W-1:0])) begin
          hold_reg[i] <= 1'b1;
        end else if (s_release_valid && (hold_slot_reg[i] == s_release_slot)) begin
          hold_reg[i] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (s_hold_valid) begin
      hold_slot_reg[s_hold_index] <= s_hold_slot;
    end
  end

  // place counts
  reg  [ PLACE_W-1:0] own_reg  [0:TENANTS-1];
  reg  [ PLACE_W-1:0] own_next [0:TENANTS-1];
  reg  [ PLACE_W-1:0] shared_reg;
  reg  [ PLACE_W-1:0] shared_next;
  reg                 claim_valid_reg;
  reg  [TENANT_W-1:0] claim_tenant_reg;
  reg                 release_valid_reg;
  reg  [TENANT_W-1:0] release_tenant_reg;
  reg  [ TENANTS-1:0] uses_shared_reg;
  reg  [ TENANTS-1:0] uses_shared_next;
  reg  [ TENANTS-1:0] place_next;
  reg  [   LINES-1:0] line_place_reg;
  reg  [   LINES-1:0] line_place_next;
  reg  [TENANT_W-1:0] grant_tenant;
  wire                pick_shared;
  wire                shared_room;
  wire                shared_room_after;

  assign request    = s_ready & ~hold_reg & line_place_reg;
  assign m_held     = hold_reg;
  assign m_load     = (|request) && (!pick_valid_reg || pick_take);

  // round robin, so a line is never passed over by later allocations
  wbl_rr_arb #(
      .N(LINES)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (request),
      .advance(m_load),
      .grant  (grant)
  );

  always @(*) begin : b_index
    integer i;

    m_index = {INDEX_W{1'b0}};
    grant_tenant = {TENANT_W{1'b0}};
    for (i = 0; i < LINES; i = i + 1) begin
      if (grant[i]) begin
        m_index = i[INDEX_W-1:0];
      end
      grant_tenant = grant_tenant | ({TENANT_W{grant[i]}} & s_owner[i*TENANT_W+:TENANT_W]);
    end
  end

  // a place is freed a cycle after its fill is taken
  always @(posedge clk) begin
    if (!rst_n) begin
      claim_valid_reg   <= 1'b0;
      release_valid_reg <= 1'b0;
    end else begin
      claim_valid_reg   <= m_load;
      release_valid_reg <= s_fill_valid;
    end
    claim_tenant_reg   <= grant_tenant;
    release_tenant_reg <= s_owner[s_fill_index*TENANT_W+:TENANT_W];
  end

  wire release_same = claim_valid_reg && release_valid_reg
      && (claim_tenant_reg == release_tenant_reg);
  wire shared_up = claim_valid_reg && !release_same && uses_shared_reg[claim_tenant_reg];
  wire shared_down = release_valid_reg && !release_same
      && (own_reg[release_tenant_reg] > {{(PLACE_W - 1) {1'b0}}, 1'b1});

  always @(*) begin : b_count
    integer t;

    shared_next = shared_reg + {{(PLACE_W - 1) {1'b0}}, shared_up}
        - {{(PLACE_W - 1) {1'b0}}, shared_down};
    for (t = 0; t < TENANTS; t = t + 1) begin
      own_next[t] = own_reg[t];
      if (claim_valid_reg && (claim_tenant_reg == t[TENANT_W-1:0])) begin
        own_next[t] = own_next[t] + 1'b1;
      end
      if (release_valid_reg && (release_tenant_reg == t[TENANT_W-1:0])) begin
        own_next[t] = own_next[t] - 1'b1;
      end
      uses_shared_next[t] = (own_next[t] != {PLACE_W{1'b0}});
    end
  end

  always @(posedge clk) begin : b_count_reg
    integer t;

    if (!rst_n) begin
      for (t = 0; t < TENANTS; t = t + 1) begin
        own_reg[t] <= {PLACE_W{1'b0}};
      end
      shared_reg      <= {PLACE_W{1'b0}};
      uses_shared_reg <= {TENANTS{1'b0}};
    end else begin
      for (t = 0; t < TENANTS; t = t + 1) begin
        own_reg[t] <= own_next[t];
      end
      shared_reg      <= shared_next;
      uses_shared_reg <= uses_shared_next;
    end
  end

  // The place mask of the next pick is registered per line. It is formed from the counts after
  // the pending claim and from the tenant of this cycle's pick, so the arbiter starts from a
  // register and the next pick still sees every place taken before it.
  assign pick_shared       = m_load && uses_shared_next[grant_tenant];
  assign shared_room       = (shared_next < SHARED_PLACES);
  assign shared_room_after = (shared_next < SHARED_PLACES - 1'b1);

  always @(*) begin : b_place
    integer t;

    for (t = 0; t < TENANTS; t = t + 1) begin
      place_next[t] = (!uses_shared_next[t] && !(m_load && (grant_tenant == t[TENANT_W-1:0])))
          || (pick_shared ? shared_room_after : shared_room);
    end
  end

  // an allocation gives its way a new owner in this cycle
  always @(*) begin : b_line_place
    integer i;

    for (i = 0; i < LINES; i = i + 1) begin
      if (s_alloc_valid && (s_alloc_index == i[INDEX_W-1:0])) begin
        line_place_next[i] = place_next[s_alloc_owner];
      end else begin
        line_place_next[i] = place_next[s_owner[i*TENANT_W+:TENANT_W]];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      line_place_reg <= {LINES{1'b1}};
    end else begin
      line_place_reg <= line_place_next;
    end
  end

  // The picked line is registered before its tag-line number and address are formed, so the
  // pick and the address tag read fall in different cycles. The number stays valid, because a
  // pending line keeps its address tag.
  assign pick_take = pick_valid_reg && (!trd_valid_reg || m_trd_ready);
  assign m_number_index = pick_line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_reg <= 1'b0;
      trd_valid_reg  <= 1'b0;
    end else begin
      if (m_load) begin
        pick_valid_reg <= 1'b1;
      end else if (pick_take) begin
        pick_valid_reg <= 1'b0;
      end
      if (pick_take) begin
        trd_valid_reg <= 1'b1;
      end else if (m_trd_ready) begin
        trd_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (m_load) begin
      pick_line_reg <= m_index;
    end
    if (pick_take) begin
      trd_line_reg <= pick_line_reg;
      trd_addr_reg <= wbl_tag_line_addr(cfg_tag_base, {s_number, 5'b0});
    end
  end

  assign m_trd_valid = trd_valid_reg;
  assign m_trd_line  = trd_line_reg;
  assign m_trd_addr  = trd_addr_reg;

endmodule
