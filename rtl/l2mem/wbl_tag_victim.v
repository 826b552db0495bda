`include "wbl_defs.vh"

module wbl_tag_victim (
    input wire clk,
    input wire rst_n,

    // ways of the allocation's set
    input wire [7:0] s_way_valid,
    input wire [7:0] s_way_pending,
    input wire [7:0] s_way_used,
    input wire [7:0] s_way_dirty,
    input wire [7:0] s_way_dirty_line,
    input wire [7:0] s_way_protect,
    input wire [7:0] s_way_fresh,

    // way choice of the allocation, with the claim of the allocation ahead of it
    input  wire [`WBL_TENANT_W-1:0] s_alloc_tenant,
    input  wire                     s_claim_ahead,
    input  wire [`WBL_TENANT_W-1:0] s_claim_tenant,
    output wire [              3:0] m_victim,
    output wire [              3:0] m_victim_aged,
    output wire                     m_slot_wait,

    // victim slots
    input  wire                       s_claim_valid,
    input  wire                       s_release_valid,
    input  wire [  `WBL_TENANT_W-1:0] s_release_tenant,
    input  wire [`WBL_NUM_TENANT-1:0] s_slot_free,
    output wire [`WBL_NUM_TENANT-1:0] m_slot_busy,
    output wire [`WBL_NUM_TENANT-1:0] m_slot_freed
);

  localparam WAYS = 8;
  localparam WAY_W = 3;
  localparam TENANTS = `WBL_NUM_TENANT;

  // way choice, never pending: invalid, then clean and not recently used, then clean, then not
  // recently used, then any
  function [WAY_W:0] victim_of;
    input [WAYS-1:0] valid_ways;
    input [WAYS-1:0] pending_ways;
    input [WAYS-1:0] used_ways;
    input [WAYS-1:0] dirty_ways;
    integer k;
    integer pass;
    reg found;
    reg [WAYS-1:0] allowed;
    begin
      victim_of = {1'b0, {WAY_W{1'b0}}};
      found = 1'b0;
      for (pass = 0; pass < 5; pass = pass + 1) begin
        case (pass)
          0: allowed = ~pending_ways & ~valid_ways;
          1: allowed = ~pending_ways & ~dirty_ways & ~used_ways;
          2: allowed = ~pending_ways & ~dirty_ways;
          3: allowed = ~pending_ways & ~used_ways;
          default: allowed = ~pending_ways;
        endcase
        for (k = 0; k < WAYS; k = k + 1) begin
          if (!found && allowed[k]) begin
            victim_of = {1'b1, k[WAY_W-1:0]};
            found = 1'b1;
          end
        end
      end
    end
  endfunction

  wire [WAY_W:0] victim_free;
  wire [WAY_W:0] victim_any;
  wire [WAY_W:0] victim_base;
  wire [WAY_W:0] victim_clean;
  wire [WAY_W:0] victim_clean_free;
  wire [WAY_W:0] victim_clean_any;
  wire           slot_held;
  reg  [TENANTS-1:0] slot_claim_reg;
  reg  [TENANTS-1:0] slot_busy_reg;

  // lines hit by requests still ahead of their commit are kept, because a tag store may follow
  assign victim_free = victim_of(s_way_valid, s_way_pending | s_way_protect, s_way_used,
                                 s_way_dirty);
  assign victim_any = victim_of(s_way_valid, s_way_pending, s_way_used, s_way_dirty);
  assign victim_base = victim_free[WAY_W] ? victim_free : victim_any;

  // A dirty victim is copied out through its tenant's slot. While the slot holds the tenant's
  // previous victim only a clean way may be taken, and without one the allocation completes
  // at once and its mshr tries again. Clean ways that no lookup in flight has hit come first.
  assign victim_clean_free = victim_of(
      s_way_valid, s_way_pending | s_way_dirty_line | s_way_fresh | s_way_protect, s_way_used,
      s_way_dirty
  );
  assign victim_clean_any = victim_of(
      s_way_valid, s_way_pending | s_way_dirty_line | s_way_fresh, s_way_used, s_way_dirty
  );
  assign victim_clean = victim_clean_free[WAY_W] ? victim_clean_free : victim_clean_any;
  assign slot_held = m_slot_busy[s_alloc_tenant] ||
      (s_claim_ahead && (s_claim_tenant == s_alloc_tenant));
  assign m_slot_wait = victim_base[WAY_W] && s_way_dirty_line[victim_base[WAY_W-1:0]] && slot_held;
  assign m_victim = m_slot_wait ? victim_clean : victim_base;

  // the way that recency alone would have chosen
  assign m_victim_aged = victim_of(s_way_valid, s_way_pending | s_way_protect, s_way_used,
                                   {WAYS{1'b0}});

  // A slot is claimed by a dirty victim until its write-back is in the buffer, which then holds
  // it until the write response.
  always @(posedge clk) begin : b_slot
    integer i;

    if (!rst_n) begin
      slot_claim_reg <= {TENANTS{1'b0}};
      slot_busy_reg  <= {TENANTS{1'b0}};
    end else begin
      for (i = 0; i < TENANTS; i = i + 1) begin
        if (s_claim_valid && (s_claim_tenant == i[`WBL_TENANT_W-1:0])) begin
          slot_claim_reg[i] <= 1'b1;
        end else if (s_release_valid && (s_release_tenant == i[`WBL_TENANT_W-1:0])) begin
          slot_claim_reg[i] <= 1'b0;
        end
      end
      slot_busy_reg <= m_slot_busy;
    end
  end

  assign m_slot_busy  = slot_claim_reg | ~s_slot_free;
  assign m_slot_freed = slot_busy_reg & ~m_slot_busy;

endmodule
