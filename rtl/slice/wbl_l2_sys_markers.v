`include "wbl_defs.vh"
`include "wbl_l2_fields.vh"

module wbl_l2_sys_markers (
    input wire clk,
    input wire rst_n,

    // slot at commit
    input wire [       `L2K_W-1:0] s4_kind,
    input wire [`WBL_TENANT_W-1:0] s4_tenant,
    input wire [    `WBL_SM_W-1:0] s4_src,
    input wire [   `WBL_RID_W-1:0] s4_rid,
    input wire [              4:0] s4_index,
    input wire                     s_park_valid,
    input wire                     s_answer_valid,
    input wire                     s_flip_valid,

    // tenant state
    input wire [`WBL_NUM_TENANT-1:0] walk_busy,
    input wire [`WBL_NUM_TENANT-1:0] egress_space_ok,

    // to the commit decision
    output wire [    `WBL_NUM_SM-1:0] m_room,
    output wire                       m_ready,
    output wire [`WBL_NUM_TENANT-1:0] m_busy,

    // answer slot offer
    output wire                     m_offer_valid,
    output wire [              4:0] m_offer_index,
    output wire [`WBL_TENANT_W-1:0] m_offer_tenant,
    output wire [   `WBL_RID_W-1:0] m_offer_rid,
    input  wire                     s_offer_take
);

  localparam SM = `WBL_NUM_SM;
  localparam TN = `WBL_NUM_TENANT;
  localparam N = 2 * SM;

  // two entries per sm, one for each marker round an l1 can run
  reg [N-1:0] valid_reg;
  reg [N-1:0] ready_reg;
  reg [N-1:0] flight_reg;
  reg [`WBL_TENANT_W-1:0] tenant_reg[0:N-1];
  reg [`WBL_RID_W-1:0] rid_reg[0:N-1];
  reg offer_valid_reg;
  reg [4:0] offer_index_reg;
  reg [`WBL_TENANT_W-1:0] offer_tenant_reg;
  reg [`WBL_RID_W-1:0] offer_rid_reg;

  wire answer_slot = (s4_kind == `L2K_MARKER);
  wire [4:0] park_index = {s4_src, valid_reg[{s4_src, 1'b0}]};
  wire [N-1:0] one = {{(N - 1) {1'b0}}, 1'b1};
  wire [N-1:0] parked = s_park_valid ? (one << park_index) : {N{1'b0}};
  wire [N-1:0] at_commit = answer_slot ? (one << s4_index) : {N{1'b0}};
  wire [N-1:0] answered = s_answer_valid ? at_commit : {N{1'b0}};
  wire [N-1:0] taken = (s_offer_take && offer_valid_reg) ? (one << offer_index_reg) : {N{1'b0}};

  integer e;
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg  <= {N{1'b0}};
      ready_reg  <= {N{1'b0}};
      flight_reg <= {N{1'b0}};
    end else begin
      for (e = 0; e < N; e = e + 1) begin
        if (parked[e]) begin
          valid_reg[e] <= 1'b1;
          ready_reg[e] <= 1'b0;
        end else if (answered[e]) begin
          valid_reg[e] <= 1'b0;
          ready_reg[e] <= 1'b0;
        end else if (s_flip_valid && valid_reg[e] && (tenant_reg[e] == s4_tenant)) begin
          // every parked marker of the tenant arrived before this flip, which covers it
          ready_reg[e] <= 1'b1;
        end
        if (taken[e]) begin
          flight_reg[e] <= 1'b1;
        end else if (at_commit[e]) begin
          flight_reg[e] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (s_park_valid) begin
      tenant_reg[park_index] <= s4_tenant;
      rid_reg[park_index] <= s4_rid;
    end
  end

  // answer slot offer
  // an entry is offered once a flip has covered it or the tenant's walk has ended
  reg [N-1:0] eligible;
  reg choice_valid;
  reg [4:0] choice;
  integer c;

  always @(*) begin
    for (c = 0; c < N; c = c + 1) begin
      eligible[c] = valid_reg[c] && !flight_reg[c] && !taken[c] &&
          (ready_reg[c] || !walk_busy[tenant_reg[c]]) && egress_space_ok[tenant_reg[c]];
    end
    choice_valid = 1'b0;
    choice = 5'd0;
    for (c = N - 1; c >= 0; c = c - 1) begin
      if (eligible[c]) begin
        choice_valid = 1'b1;
        choice = c[4:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      offer_valid_reg <= 1'b0;
    end else begin
      offer_valid_reg <= choice_valid;
    end
  end

  always @(posedge clk) begin
    offer_index_reg <= choice;
    offer_tenant_reg <= tenant_reg[choice];
    offer_rid_reg <= rid_reg[choice];
  end

  // room, readiness of the slot at commit and tenants with a parked marker
  reg [TN-1:0] busy;
  integer t;

  always @(*) begin
    busy = {TN{1'b0}};
    for (t = 0; t < N; t = t + 1) begin
      if (valid_reg[t]) begin
        busy[tenant_reg[t]] = 1'b1;
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < SM; g = g + 1) begin : g_room
      assign m_room[g] = !(valid_reg[2*g] && valid_reg[2*g+1]);
    end
  endgenerate

  assign m_ready = ready_reg[s4_index];
  assign m_busy = busy;
  assign m_offer_valid = offer_valid_reg;
  assign m_offer_index = offer_index_reg;
  assign m_offer_tenant = offer_tenant_reg;
  assign m_offer_rid = offer_rid_reg;

endmodule
