`include "wbl_defs.vh"

module wbl_tag_ops (
    input wire clk,
    input wire rst_n,

    input wire [`WBL_AXI_ADDR_W-1:0] cfg_tag_base,

    // new op: tag store, dirty victim, tag store to a just-evicted line, or clean of a dirty line
    input wire                    s_op_valid,
    input wire [             1:0] s_op_kind,
    input wire [             6:0] s_op_index,
    input wire [             4:0] s_op_off,
    input wire [`WBL_SECTORS-1:0] s_op_sectors,
    input wire [ `WBL_ATAG_W-1:0] s_op_tag,
    input wire [            24:0] s_op_tln,
    input wire [`WBL_TENANT_W-1:0] s_op_tenant,

    // data ram port, granted in cycles the lookup does not use
    output wire                       m_port_request,
    input  wire                       s_port_grant,
    output wire                       m_ram_write,
    output wire [                6:0] m_ram_index,
    output wire [`WBL_AXI_DATA_W-1:0] m_ram_wdata,
    input  wire [`WBL_AXI_DATA_W-1:0] s_ram_rdata,

    // queued tag stores, found for a lookup in s2 and merged into its tags in s3
    input  wire [                 6:0] s_scan_index,
    input  wire [                 4:0] s_scan_off,
    input  wire [`WBL_LINE_ATAG_W-1:0] s_merge_tags,
    input  wire                        s_young_valid,
    input  wire [    `WBL_SECTORS-1:0] s_young_sectors,
    input  wire [     `WBL_ATAG_W-1:0] s_young_tag,
    output reg  [`WBL_LINE_ATAG_W-1:0] m_merge_tags,

    // occupancy
    output wire [3:0] m_count,
    output wire       m_pop,
    output wire [2:0] m_head,
    output wire [2:0] m_tail,
    output reg  [3:0] m_shared_count,

    // youngest queued write-back of a tag line or a way
    input  wire [ 6:0] s_find_index,
    input  wire [24:0] s_find_number,
    output reg         m_find_hit,
    output reg  [ 2:0] m_find_slot,

    // write-backs to the write-back buffer
    output wire                         m_wb_valid,
    input  wire                         m_wb_ready,
    output wire [                  4:0] m_wb_pool,
    output wire [`WBL_LOCAL_LINE_W-1:0] m_wb_local,
    output wire [   `WBL_LINE_BITS-1:0] m_wb_data,
    output wire [  `WBL_LINE_BYTES-1:0] m_wb_strb
);

  `include "wbl_functions.vh"

  localparam OPS = 8;
  localparam PTR_W = 3;
  localparam CNT_W = 4;
  localparam INDEX_W = 7;
  localparam OFF_W = 5;
  localparam TLN_W = 25;
  localparam DATA_W = `WBL_AXI_DATA_W;
  localparam ADDR_W = `WBL_AXI_ADDR_W;
  localparam [1:0] KIND_STORE = 2'd0;
  localparam [1:0] KIND_VICTIM = 2'd1;
  localparam [1:0] KIND_STORE_WB = 2'd2;
  localparam [4:0] SHARED_POOL = 5'd8;
  localparam [1:0] PHASE_READ = 2'd0;
  localparam [1:0] PHASE_WAIT = 2'd1;
  localparam [1:0] PHASE_DATA = 2'd2;

  integer                    i;
  integer                    j;

  reg     [             1:0] kind_reg    [0:OPS-1];
  reg     [     INDEX_W-1:0] index_reg   [0:OPS-1];
  reg     [       OFF_W-1:0] off_reg     [0:OPS-1];
  reg     [`WBL_SECTORS-1:0] sectors_reg [0:OPS-1];
  reg     [ `WBL_ATAG_W-1:0] tag_reg     [0:OPS-1];
  reg     [       TLN_W-1:0] tln_reg     [0:OPS-1];
  reg     [`WBL_TENANT_W-1:0] tenant_reg [0:OPS-1];
  reg     [         OPS-1:0] valid_reg;
  reg     [       PTR_W-1:0] head_reg;
  reg     [       PTR_W-1:0] tail_reg;
  reg     [       CNT_W-1:0] count_reg;
  reg     [             1:0] phase_reg;
  reg     [      DATA_W-1:0] data_reg;
  reg     [      ADDR_W-1:0] addr_reg;

  wire                       head_valid;
  wire    [             1:0] head_kind;
  wire                       writes_back;
  wire                       ram_read;
  wire                       push;
  wire                       pop;
  wire                       wb_pop;
  wire    [      DATA_W-1:0] modified;

  assign head_valid = (count_reg != {CNT_W{1'b0}});
  assign head_kind = kind_reg[head_reg];
  assign writes_back = (head_kind != KIND_STORE);

  // read the line, then write a tag store back or hand a victim to the buffer
  assign m_port_request = head_valid
      && ((phase_reg == PHASE_READ) || ((phase_reg == PHASE_DATA) && !writes_back));
  assign ram_read = s_port_grant && (phase_reg == PHASE_READ);
  assign m_ram_write = s_port_grant && (phase_reg == PHASE_DATA);
  assign m_ram_index = index_reg[head_reg];
  assign m_ram_wdata = data_reg;

  assign push = s_op_valid;
  assign wb_pop = head_valid && writes_back && (phase_reg == PHASE_DATA) && m_wb_ready;
  assign pop = m_ram_write || wb_pop;

  // tag store applied to a read line
  function [DATA_W-1:0] apply_store;
    input [DATA_W-1:0] line_data;
    input [OFF_W-1:0] off;
    input [`WBL_SECTORS-1:0] sectors;
    input [`WBL_ATAG_W-1:0] tag;
    integer k;
    begin
      apply_store = line_data;
      for (k = 0; k < `WBL_SECTORS; k = k + 1) begin
        if (sectors[k]) begin
          apply_store[{off, k[1:0], 2'b00}+:`WBL_ATAG_W] = tag;
        end
      end
    end
  endfunction

  assign modified = apply_store(
      s_ram_rdata, off_reg[head_reg], sectors_reg[head_reg], tag_reg[head_reg]
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {OPS{1'b0}};
      head_reg  <= {PTR_W{1'b0}};
      tail_reg  <= {PTR_W{1'b0}};
      count_reg <= {CNT_W{1'b0}};
      phase_reg <= PHASE_READ;
    end else begin
      if (push) begin
        valid_reg[tail_reg] <= 1'b1;
        tail_reg <= tail_reg + 1'b1;
      end
      if (pop) begin
        valid_reg[head_reg] <= 1'b0;
        head_reg <= head_reg + 1'b1;
      end
      count_reg <= count_reg + {3'b000, push} - {3'b000, pop};
      if (pop) begin
        phase_reg <= PHASE_READ;
      end else if (ram_read) begin
        phase_reg <= PHASE_WAIT;
      end else if (phase_reg == PHASE_WAIT) begin
        phase_reg <= PHASE_DATA;
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      kind_reg[tail_reg]    <= s_op_kind;
      index_reg[tail_reg]   <= s_op_index;
      off_reg[tail_reg]     <= s_op_off;
      sectors_reg[tail_reg] <= s_op_sectors;
      tag_reg[tail_reg]     <= s_op_tag;
      tln_reg[tail_reg]     <= s_op_tln;
      tenant_reg[tail_reg]  <= s_op_tenant;
    end
    if (phase_reg == PHASE_WAIT) begin
      data_reg <= ((head_kind == KIND_STORE) || (head_kind == KIND_STORE_WB)) ? modified : s_ram_rdata;
      addr_reg <= wbl_tag_line_addr(cfg_tag_base, {tln_reg[head_reg], 5'b0});
    end
  end

  assign m_count = count_reg;
  assign m_pop   = pop;
  assign m_head  = head_reg;
  assign m_tail  = tail_reg;

  // write-backs queued for the shared tag pool
  always @(*) begin : b_shared
    integer k;

    m_shared_count = {CNT_W{1'b0}};
    for (k = 0; k < OPS; k = k + 1) begin
      if (valid_reg[k] && (kind_reg[k] != KIND_STORE) && (kind_reg[k] != KIND_VICTIM)) begin
        m_shared_count = m_shared_count + 1'b1;
      end
    end
  end

  // the head is left out in the cycle its write-back leaves
  always @(*) begin : b_find
    integer k;
    reg [PTR_W-1:0] slot;

    m_find_hit  = 1'b0;
    m_find_slot = {PTR_W{1'b0}};
    for (k = 0; k < OPS; k = k + 1) begin
      slot = head_reg + k[PTR_W-1:0];
      if (valid_reg[slot] && (kind_reg[slot] != KIND_STORE) && !((k == 0) && wb_pop)
          && ((index_reg[slot] == s_find_index) || (tln_reg[slot] == s_find_number))) begin
        m_find_hit  = 1'b1;
        m_find_slot = slot;
      end
    end
  end

  // The youngest queued store of each sector is found in s2, counting the one queued in that
  // cycle, and registered. The entries stay in place through s3, because the hit in s2 keeps
  // the ram port from the queue.
  reg [PTR_W-1:0] scan;
  reg [`WBL_SECTORS-1:0] last_valid;
  reg [`WBL_SECTORS-1:0] last_valid_reg;
  reg [PTR_W-1:0] last_slot[0:`WBL_SECTORS-1];
  reg [PTR_W-1:0] last_slot_reg[0:`WBL_SECTORS-1];

  always @(*) begin
    for (j = 0; j < `WBL_SECTORS; j = j + 1) begin
      last_valid[j] = 1'b0;
      last_slot[j]  = {PTR_W{1'b0}};
    end
    for (i = 0; i < OPS; i = i + 1) begin
      scan = head_reg + i[PTR_W-1:0];
      if (valid_reg[scan] && (kind_reg[scan] == KIND_STORE) && (index_reg[scan] == s_scan_index)
          && (off_reg[scan] == s_scan_off)) begin
        for (j = 0; j < `WBL_SECTORS; j = j + 1) begin
          if (sectors_reg[scan][j]) begin
            last_valid[j] = 1'b1;
            last_slot[j]  = scan;
          end
        end
      end
    end
    if (push && (s_op_kind == KIND_STORE) && (s_op_index == s_scan_index)
        && (s_op_off == s_scan_off)) begin
      for (j = 0; j < `WBL_SECTORS; j = j + 1) begin
        if (s_op_sectors[j]) begin
          last_valid[j] = 1'b1;
          last_slot[j]  = tail_reg;
        end
      end
    end
  end

  always @(posedge clk) begin : b_last
    integer k;

    last_valid_reg <= last_valid;
    for (k = 0; k < `WBL_SECTORS; k = k + 1) begin
      last_slot_reg[k] <= last_slot[k];
    end
  end

  // s3 merge, then the store not yet queued
  always @(*) begin
    m_merge_tags = s_merge_tags;
    for (j = 0; j < `WBL_SECTORS; j = j + 1) begin
      if (last_valid_reg[j]) begin
        m_merge_tags[{j[1:0], 2'b00}+:`WBL_ATAG_W] = tag_reg[last_slot_reg[j]];
      end
    end
    if (s_young_valid) begin
      for (j = 0; j < `WBL_SECTORS; j = j + 1) begin
        if (s_young_sectors[j]) begin
          m_merge_tags[{j[1:0], 2'b00}+:`WBL_ATAG_W] = s_young_tag;
        end
      end
    end
  end

  // write-back, placed in its 64 B half of the 128 B write line
  wire [5:0] unused_addr_low;

  assign unused_addr_low = addr_reg[5:0];
  assign m_wb_valid = head_valid && writes_back && (phase_reg == PHASE_DATA);
  assign m_wb_local = addr_reg[ADDR_W-1:7];
  assign m_wb_pool = (head_kind == KIND_VICTIM) ? {2'b10, tenant_reg[head_reg]} : SHARED_POOL;
  assign m_wb_data = {data_reg, data_reg};
  assign m_wb_strb  = addr_reg[6] ? {{`WBL_HALF_BYTES{1'b1}}, {`WBL_HALF_BYTES{1'b0}}}
      : {{`WBL_HALF_BYTES{1'b0}}, {`WBL_HALF_BYTES{1'b1}}};

endmodule
