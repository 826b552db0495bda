`include "wbl_defs.vh"

module wbl_tag_done (
    input wire clk,
    input wire rst_n,

    // completion sources, highest priority first
    input wire                  s_imm_valid,
    input wire [`WBL_RID_W-1:0] s_imm_id,
    input wire                  s_imm_error,
    input wire                  s_join_valid,
    input wire [`WBL_RID_W-1:0] s_join_id,
    input wire                  s_join_error,
    input wire                  s_fill_valid,
    input wire [`WBL_RID_W-1:0] s_fill_id,
    input wire                  s_fill_error,

    // wake causes besides completions
    input wire                       s_refused_valid,
    input wire [  `WBL_TENANT_W-1:0] s_refused_tenant,
    input wire [`WBL_NUM_TENANT-1:0] s_slot_freed,
    input wire                       s_fresh_end,
    input wire [`WBL_NUM_TENANT-1:0] s_clean_room,

    output wire                       m_tcf_valid,
    output wire [     `WBL_RID_W-1:0] m_tcf_id,
    output wire                       m_tcf_error,
    output wire [`WBL_NUM_TENANT-1:0] m_wake,
    output wire [`WBL_NUM_TENANT-1:0] m_room
);

  localparam ID_W = `WBL_RID_W;
  localparam TENANTS = `WBL_NUM_TENANT;

  reg               tcf_valid_reg;
  reg [   ID_W-1:0] tcf_id_reg;
  reg               tcf_error_reg;
  reg [TENANTS-1:0] wake_reg;
  reg [TENANTS-1:0] room_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tcf_valid_reg <= 1'b0;
      tcf_id_reg    <= {ID_W{1'b0}};
      tcf_error_reg <= 1'b0;
      wake_reg      <= {TENANTS{1'b0}};
      room_reg      <= {TENANTS{1'b0}};
    end else begin
      tcf_valid_reg <= s_imm_valid || s_join_valid || s_fill_valid;
      if (s_imm_valid) begin
        tcf_id_reg    <= s_imm_id;
        tcf_error_reg <= s_imm_error;
      end else if (s_join_valid) begin
        tcf_id_reg    <= s_join_id;
        tcf_error_reg <= s_join_error;
      end else begin
        tcf_id_reg    <= s_fill_id;
        tcf_error_reg <= s_fill_error;
      end

      // every completion and every end of a fresh line wakes all tenants, a refusal or a freed
      // slot only its own
      if (s_imm_valid || s_join_valid || s_fill_valid || s_fresh_end) begin
        wake_reg <= {TENANTS{1'b1}};
      end else begin
        wake_reg <= s_slot_freed;
        if (s_refused_valid) begin
          wake_reg[s_refused_tenant] <= 1'b1;
        end
      end

      // Room for a waiting allocation: a freed slot, the end of a fresh line, or a way made clean
      // for a tenant whose slot is held. No refusal or retry causes it, so the retries it starts
      // never feed each other.
      room_reg <= s_slot_freed | {TENANTS{s_fresh_end}} | s_clean_room;
    end
  end

  assign m_tcf_valid = tcf_valid_reg;
  assign m_tcf_id    = tcf_id_reg;
  assign m_tcf_error = tcf_error_reg;
  assign m_wake      = wake_reg;
  assign m_room      = room_reg;

endmodule
