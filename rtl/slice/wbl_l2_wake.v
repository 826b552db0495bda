`include "wbl_defs.vh"
`include "wbl_l2_fields.vh"

module wbl_l2_wake (
    input wire clk,
    input wire rst_n,

    // squash at commit
    input wire                     s_squash_valid,
    input wire [`WBL_TENANT_W-1:0] s_squash_tenant,
    input wire [      `L2W_W-1:0] s_squash_reason,

    // events
    input wire                       line_now,
    input wire                       free_now,
    input wire [  `WBL_TENANT_W-1:0] free_tenant,
    input wire                       free_soon,
    input wire [  `WBL_TENANT_W-1:0] free_soon_tenant,
    input wire                       tag_done_event,
    input wire [`WBL_NUM_TENANT-1:0] tag_ready_wake,
    input wire [`WBL_NUM_TENANT-1:0] wbb_space_ok,
    input wire [`WBL_NUM_TENANT-1:0] egress_space_ok,
    input wire [`WBL_NUM_TENANT-1:0] release_wake,
    input wire [`WBL_NUM_TENANT-1:0] through_busy,
    input wire [`WBL_NUM_TENANT-1:0] walk_busy,

    output wire                       tag_event,
    output wire [`WBL_NUM_TENANT-1:0] m_wake
);

  localparam TN = `WBL_NUM_TENANT;
  localparam WW = `L2W_W;
  localparam RECENT = 4;

  // events of the last few cycles, newer than the lookups of the slot at commit
  reg [RECENT-1:0] line_recent_reg;
  reg [RECENT-1:0] tag_recent_reg;
  wire line_event = free_now || (|line_recent_reg);
  assign tag_event = tag_done_event || (|tag_recent_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      line_recent_reg <= {RECENT{1'b0}};
      tag_recent_reg  <= {RECENT{1'b0}};
    end else begin
      line_recent_reg <= {line_recent_reg[RECENT-2:0], line_now};
      tag_recent_reg  <= {tag_recent_reg[RECENT-2:0], tag_done_event};
    end
  end

  // one wait reason per tenant
  reg [WW-1:0] wait_reg[0:TN-1];
  wire [WW-1:0] condition[0:TN-1];

  genvar g;
  generate
    for (g = 0; g < TN; g = g + 1) begin : g_wake
      wire mine = s_squash_valid && (s_squash_tenant == g);
      wire [WW-1:0] waiting = mine ? s_squash_reason : wait_reg[g];

      assign condition[g] = {
        !walk_busy[g],
        release_wake[g] && !through_busy[g],
        tag_event || tag_ready_wake[g],
        line_event,
        (free_now && (free_tenant == g)) || (free_soon && (free_soon_tenant == g)),
        wbb_space_ok[g],
        egress_space_ok[g],
        1'b1
      };
      assign m_wake[g] = |(waiting & condition[g]);

      always @(posedge clk) begin
        if (!rst_n) begin
          wait_reg[g] <= {WW{1'b0}};
        end else if (m_wake[g]) begin
          wait_reg[g] <= {WW{1'b0}};
        end else if (mine) begin
          wait_reg[g] <= s_squash_reason;
        end
      end
    end
  endgenerate

endmodule
