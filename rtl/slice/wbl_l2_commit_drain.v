`include "wbl_defs.vh"
`include "wbl_l2_fields.vh"

module wbl_l2_commit_drain (
    // slot at commit; only the kind, tenant, line tag, requester and fill flag are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [          `L2H_W-1:0] s4_header,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [                 3:0] s4_way,
    input wire [          `L2E_W-1:0] s4_entry,
    input wire [       `L2M_ID_W-1:0] s4_mshr_id,
    input wire                        s4_tag_cache_hit,
    input wire [`WBL_LINE_ATAG_W-1:0] s4_tag_cache_tags,
    input wire [                 1:0] tag_path,
    input wire                        tag_refused,

    // mshr being drained
    input wire                        query_stale,
    input wire                        query_error,
    input wire                        query_has_amo,
    input wire [                 2:0] query_count,
    input wire                        query_alloc,
    input wire [                 3:0] query_way,
    input wire [                 3:0] query_fetched,
    input wire                        query_waiting_tags,
    input wire [`WBL_LINE_ATAG_W-1:0] query_atags,
    input wire [                28:0] query_entry,
    // the head's atomic slot number is read by the slot store
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [          `L2T_W-1:0] query_head,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [       `L2M_ID_W-1:0] alloc_id,
    input wire                        slot_sys,

    input wire [`WBL_NUM_TENANT-1:0] egress_space_ok,
    input wire [`WBL_NUM_TENANT-1:0] wbb_space_ok,

    // answer of the head target
    output reg  [                 1:0] reserve_flits,
    output reg                         rsp_valid,
    output reg  [   `WBL_TENANT_W-1:0] rsp_tenant,
    output reg  [       `WBL_SM_W-1:0] rsp_dst,
    output reg  [      `WBL_RID_W-1:0] rsp_rid,
    output reg  [   `WBL_STATUS_W-1:0] rsp_status,
    output reg  [                 3:0] rsp_sectors,
    output reg  [`WBL_LINE_ATAG_W-1:0] rsp_atags,
    output reg  [                 1:0] rsp_fault_sector,
    output reg  [     `WBL_ATAG_W-1:0] rsp_fault_atag,
    output reg                         amo_valid,
    output reg                         amo_ram,
    output reg                         amo_wbb,
    output reg                         amo_fill,
    output reg                         wbb_sys,
    output reg  [                 3:0] read_mask,
    output reg  [                 3:0] write_mask,
    output reg  [                 3:0] pipe_mask,
    output reg  [                 3:0] data_way,
    output wire                        head_amo,

    // tag ram and tag cache
    output reg                   tag_write,
    output reg  [           3:0] tag_write_way,
    output reg  [    `L2E_W-1:0] tag_write_entry,
    output reg                   tag_alloc,
    output reg  [ `L2M_ID_W-1:0] tag_alloc_id,

    // mshr actions
    output reg        mshr_rearm_valid,
    output reg  [1:0] mshr_rearm_tag_state,
    output reg        mshr_install_valid,
    output reg        mshr_install_ok,
    output reg        mshr_install_written,
    output reg        mshr_pop_valid,
    output reg        mshr_entry_valid,
    output reg [28:0] mshr_entry
);

  `include "wbl_l2_sector_functions.vh"

  localparam ENTRY_DIRTY = `L2E_DIRTY_LSB - `L2E_OWNER_LSB;
  localparam ENTRY_VALID = `L2E_VALID_LSB - `L2E_OWNER_LSB;
  localparam ENTRY_ATAGS = `L2E_ATAGS_LSB - `L2E_OWNER_LSB;

  // slot fields
  wire [`L2K_W-1:0] kind = s4_header[`L2H_KIND_LSB+:`L2K_W];
  wire [2:0] tenant = s4_header[`L2H_TENANT_LSB+:3];
  wire [`L2E_TAG_W-1:0] line_tag = s4_header[`L2H_LINE_LSB+3+8+:`L2E_TAG_W];
  wire with_data = s4_header[`L2H_FILLDATA];

  // head target
  wire [3:0] head_sect = query_head[`L2T_SECT_LSB+:4];
  wire [2:0] head_tenant = query_head[`L2T_TENANT_LSB+:3];
  wire [3:0] head_ptag = query_head[`L2T_PTAG_LSB+:4];
  wire head_check = query_head[`L2T_CHK];
  wire head_wbb = query_head[`L2T_WBB];
  wire [3:0] head_mismatch = tag_mismatch(query_atags, head_ptag) & head_sect;
  wire [3:0] install_mismatch = tag_mismatch(s4_tag_cache_tags, head_ptag) & head_sect;
  wire [1:0] head_fault_sector = first_sector(head_mismatch);
  wire [1:0] install_fault_sector = first_sector(install_mismatch);
  wire [1:0] head_flits = sector_flits(head_sect);
  wire head_space = egress_space_ok[head_tenant];
  assign head_amo = query_head[`L2T_AMO];

  // line entry after an atomic answer or an install
  wire [28:0] amo_entry = {
    query_entry[28:ENTRY_DIRTY+4],
    query_entry[ENTRY_DIRTY+:4] | (slot_sys ? 4'd0 : head_sect),
    query_entry[ENTRY_DIRTY-1:0]
  };
  wire [28:0] install_entry = {
    query_entry[28:ENTRY_ATAGS+16],
    s4_tag_cache_tags,
    query_entry[ENTRY_VALID+4+:ENTRY_ATAGS-ENTRY_VALID-4],
    query_entry[ENTRY_VALID+:4] | query_fetched,
    query_entry[ENTRY_VALID-1:0]
  };
  // An install that leaves targets keeps its way pending, because their answer slots read the
  // line from the way and a victim choice could otherwise take it first. The last answer writes
  // the entry from the MSHR's copy, as for atomics.
  wire install_pop = (query_count != 3'd0) && head_space && !head_amo;
  wire install_keeps = query_has_amo || ((query_count > {2'b00, install_pop}) && !query_stale);
  wire answer_last = query_alloc && !query_error && (query_count == 3'd1);
  // the way of a stale line is dropped after its last answer, so an atomic on it goes to memory too
  wire amo_out = head_wbb || query_stale;
  // a dropped way keeps the sectors that another tenant wrote into the line before the miss
  wire [3:0] query_written = query_entry[ENTRY_DIRTY+:4] & query_entry[ENTRY_VALID+:4];
  wire [`L2E_W-1:0] stale_entry = (query_written == 4'd0) ? {`L2E_W{1'b0}} :
      {1'b0, query_entry[28:ENTRY_VALID+4], query_written, query_entry[ENTRY_VALID-1:0], line_tag};

  always @(*) begin
    reserve_flits = 2'd1;
    rsp_valid = 1'b0;
    rsp_tenant = tenant;
    rsp_dst = s4_header[`L2H_SRC_LSB+:4];
    rsp_rid = s4_header[`L2H_RID_LSB+:7];
    rsp_status = `WBL_ST_OKAY;
    rsp_sectors = 4'd0;
    rsp_atags = 16'd0;
    rsp_fault_sector = 2'd0;
    rsp_fault_atag = 4'd0;
    amo_valid = 1'b0;
    amo_ram = 1'b0;
    amo_wbb = 1'b0;
    amo_fill = 1'b0;
    wbb_sys = 1'b0;
    read_mask = 4'd0;
    write_mask = 4'd0;
    pipe_mask = 4'd0;
    data_way = s4_way;
    tag_write = 1'b0;
    tag_write_way = s4_way;
    tag_write_entry = s4_entry;
    tag_alloc = 1'b0;
    tag_alloc_id = alloc_id;
    mshr_rearm_valid = 1'b0;
    mshr_rearm_tag_state = tag_path;
    mshr_install_valid = 1'b0;
    mshr_install_ok = 1'b0;
    mshr_install_written = 1'b0;
    mshr_pop_valid = 1'b0;
    mshr_entry_valid = 1'b0;
    mshr_entry = query_entry;

    if (kind == `L2K_INSTALL) begin
      mshr_install_valid = 1'b1;
      rsp_tenant = head_tenant;
      rsp_dst = query_head[`L2T_SRC_LSB+:4];
      rsp_rid = query_head[`L2T_RID_LSB+:7];
      data_way = query_way;
      tag_write_way = query_way;
      tag_write_entry = {1'b1, query_entry, line_tag};
      if (query_error) begin
        mshr_install_ok = 1'b1;
        tag_write = query_alloc;
        tag_write_entry[`L2E_PEND] = 1'b0;
        if ((query_count != 3'd0) && head_space) begin
          mshr_pop_valid = 1'b1;
          rsp_valid = 1'b1;
          rsp_status = `WBL_ST_BUS_ERROR;
        end
      end else begin
        mshr_install_written = query_alloc && with_data;
        write_mask = (query_alloc && with_data) ? query_fetched : 4'd0;
        if (s4_tag_cache_hit) begin
          mshr_install_ok = 1'b1;
          tag_write = query_alloc && !install_keeps;
          tag_write_entry[`L2E_PEND] = 1'b0;
          tag_write_entry[`L2E_VALID_LSB+:4] = query_entry[`L2E_VALID_LSB-22+:4] | query_fetched;
          tag_write_entry[`L2E_ATAGS_LSB+:16] = s4_tag_cache_tags;
          mshr_entry_valid = install_keeps;
          mshr_entry = install_entry;
          if (install_pop) begin
            mshr_pop_valid = 1'b1;
            rsp_valid = 1'b1;
            rsp_atags = s4_tag_cache_tags;
            if (head_check && (|install_mismatch)) begin
              rsp_status = `WBL_ST_TAG_FAULT;
              rsp_fault_sector = install_fault_sector;
              rsp_fault_atag = s4_tag_cache_tags[4*install_fault_sector+:4];
            end else begin
              reserve_flits = head_flits;
              rsp_sectors = head_sect;
              pipe_mask = with_data ? query_fetched : 4'd0;
              read_mask = head_sect & ~(with_data ? query_fetched : 4'd0);
            end
          end
        end else if (!query_waiting_tags) begin
          // The tag line left the tag cache before the install. A refused lookup is retried at
          // once, because no tag fill is on its way to end a foreign wait.
          mshr_rearm_valid = 1'b1;
          mshr_rearm_tag_state = tag_refused ? `L2TS_OK : tag_path;
          tag_alloc = (tag_path == `L2TS_OWN);
          tag_alloc_id = s4_mshr_id;
        end
      end
      // a stale line keeps its pending way while its parked targets read it, then frees it
      if (query_stale && mshr_install_ok) begin
        tag_write = query_alloc &&
            (query_error || (query_count == 3'd0) || ((query_count == 3'd1) && mshr_pop_valid));
        tag_write_entry = stale_entry;
      end
    end else if (kind == `L2K_TALLOC) begin
      // the waiting mshr's tag line is allocated now, or found present or pending
      mshr_rearm_valid = 1'b1;
      mshr_rearm_tag_state = s4_tag_cache_hit ? `L2TS_OK : tag_path;
      tag_alloc = !s4_tag_cache_hit && (tag_path == `L2TS_OWN);
      tag_alloc_id = s4_mshr_id;
    end else if (kind == `L2K_ANSWER) begin
      rsp_tenant = head_tenant;
      rsp_dst = query_head[`L2T_SRC_LSB+:4];
      rsp_rid = query_head[`L2T_RID_LSB+:7];
      data_way = query_way;
      tag_write_way = query_way;
      tag_write_entry = {1'b0, amo_entry, line_tag};
      if ((query_count != 3'd0) && head_space &&
          !(head_amo && amo_out && !query_error && !wbb_space_ok[tenant])) begin
        mshr_pop_valid = 1'b1;
        rsp_atags = query_atags;
        if (query_error) begin
          rsp_valid = 1'b1;
          rsp_status = `WBL_ST_BUS_ERROR;
        end else if (head_check && (|head_mismatch)) begin
          rsp_valid = 1'b1;
          rsp_status = `WBL_ST_TAG_FAULT;
          rsp_fault_sector = head_fault_sector;
          rsp_fault_atag = query_atags[4*head_fault_sector+:4];
        end else if (head_amo) begin
          // performed on the line as installed, or on the fill data when no way was taken
          amo_valid = 1'b1;
          amo_ram = query_alloc;
          amo_wbb = amo_out;
          amo_fill = !query_alloc;
          wbb_sys = slot_sys;
          read_mask = query_alloc ? head_sect : 4'd0;
          mshr_entry_valid = query_alloc;
          mshr_entry = amo_entry;
        end else begin
          rsp_valid = 1'b1;
          reserve_flits = head_flits;
          rsp_sectors = head_sect;
          pipe_mask = query_alloc ? 4'd0 : 4'hf;
          read_mask = query_alloc ? head_sect : 4'd0;
        end
        if (!(head_amo && !query_error && !(head_check && (|head_mismatch)))) begin
          tag_write_entry = {1'b0, query_entry, line_tag};
        end
        tag_write = answer_last;
        if (query_stale) begin
          tag_write_entry = stale_entry;
        end
      end
    end
  end

endmodule
