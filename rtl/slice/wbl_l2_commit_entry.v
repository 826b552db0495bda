`include "wbl_defs.vh"
`include "wbl_l2_fields.vh"

module wbl_l2_commit_entry (
    // slot at commit; only the kind, tenant, op, sectors, pointer tag and line tag are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [          `L2H_W-1:0] s4_header,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [                 3:0] s4_be_sectors,
    input wire [                 3:0] s4_full_sectors,
    input wire                        s4_present,
    input wire [          `L2E_W-1:0] s4_entry,
    input wire [`WBL_LINE_ATAG_W-1:0] s4_tag_cache_tags,
    input wire                        s4_sys,
    input wire                        amo_hit,
    input wire [ `WBL_NUM_TENANT-1:0] epoch,

    output reg [`L2E_W-1:0] m_entry
);

  // slot fields
  wire [`L2K_W-1:0] kind = s4_header[`L2H_KIND_LSB+:`L2K_W];
  wire [2:0] tenant = s4_header[`L2H_TENANT_LSB+:3];
  wire [2:0] op = s4_header[`L2H_OP_LSB+:3];
  wire [3:0] sect = s4_header[`L2H_SECT_LSB+:4];
  wire [3:0] ptag = s4_header[`L2H_PTAG_LSB+:4];
  wire [`L2E_TAG_W-1:0] line_tag = s4_header[`L2H_LINE_LSB+3+8+:`L2E_TAG_W];

  wire is_pick = (kind == `L2K_PICK);
  wire is_store = is_pick && (op == `WBL_OP_STORE);
  wire is_tstore = is_pick && (op == `WBL_OP_TAG_STORE);
  wire is_atomic = is_pick && (op == `WBL_OP_ATOMIC);

  wire [3:0] entry_valid = s4_entry[`L2E_VALID_LSB+:4];
  wire [3:0] entry_dirty = s4_entry[`L2E_DIRTY_LSB+:4];
  wire [3:0] store_update = s4_be_sectors & (entry_valid | s4_full_sectors);
  integer j;

  // Every tag write of a slot depends on its kind, op and the line's presence only, so the
  // entry is formed beside the decision, which only says whether it is written. A line that is
  // not present is written only by an allocation on the victim, which takes the slot's tenant as
  // owner. The mshr keeps the same entry, and an mshr without a way never writes it back.
  always @(*) begin
    m_entry = s4_entry;
    if (kind == `L2K_WALK) begin
      m_entry = {`L2E_W{1'b0}};
    end else if ((kind == `L2K_MAINT) || (kind == `L2K_PROBE)) begin
      m_entry[`L2E_VALID_LSB+:4] = 4'd0;
      m_entry[`L2E_DIRTY_LSB+:4] = 4'd0;
    end else if (!s4_present) begin
      if (is_store) begin
        m_entry = {1'b0, 1'b0, 1'b0, s4_tag_cache_tags, s4_be_sectors, s4_be_sectors, tenant, line_tag};
      end else begin
        m_entry = {1'b1, s4_sys && epoch[tenant], s4_sys, 16'd0, 4'd0, 4'd0, tenant, line_tag};
      end
    end else if (is_tstore) begin
      for (j = 0; j < 4; j = j + 1) begin
        if (sect[j]) begin
          m_entry[`L2E_ATAGS_LSB+4*j+:4] = ptag;
        end
      end
    end else if (is_store) begin
      m_entry[`L2E_VALID_LSB+:4] = entry_valid | (s4_be_sectors & s4_full_sectors);
      m_entry[`L2E_DIRTY_LSB+:4] = s4_sys ? entry_dirty : (entry_dirty | store_update);
    end else if (is_atomic && amo_hit) begin
      m_entry[`L2E_DIRTY_LSB+:4] = entry_dirty | (s4_sys ? 4'd0 : sect);
    end else begin
      // a load or atomic that misses on a present way allocates it
      m_entry[`L2E_PEND] = 1'b1;
    end
  end

endmodule
