`include "wbl_defs.vh"

module wbl_l2_amo (
    input wire clk,
    input wire rst_n,

    // atomic in s6, with its line as read in s5 or as carried from the fill buffer
    input wire                         s_valid,
    input wire [       `WBL_AMO_W-1:0] s_op,
    input wire                         s_wide,
    input wire [                  4:0] s_word,
    input wire [                  7:0] s_set,
    input wire [                  3:0] s_way,
    input wire [    `WBL_TENANT_W-1:0] s_tenant,
    input wire [        `WBL_SM_W-1:0] s_dst,
    input wire [       `WBL_RID_W-1:0] s_rid,
    input wire [ `WBL_LINE_ATAG_W-1:0] s_atags,
    input wire [                 63:0] s_operand,
    input wire [                 63:0] s_compare,
    input wire [   `WBL_LINE_BITS-1:0] s_line,
    input wire                         s_fill,
    input wire [   `WBL_LINE_BITS-1:0] s_fill_line,
    input wire                         s_ram,
    input wire                         s_wbb,
    input wire                         s_sys,
    input wire [`WBL_LOCAL_LINE_W-1:0] s_local,

    // element write-back
    output wire         m_write_valid,
    output wire [  7:0] m_write_set,
    output wire [  3:0] m_write_way,
    output wire [  1:0] m_write_sector,
    output reg  [255:0] m_write_data,

    // write-around or write-through, its push foreseen a cycle ahead
    output wire                         m_wbb_soon,
    output wire [    `WBL_TENANT_W-1:0] m_wbb_tenant,
    output wire [`WBL_LOCAL_LINE_W-1:0] m_wbb_local,
    output wire [   `WBL_LINE_BITS-1:0] m_wbb_data,
    output reg  [  `WBL_LINE_BYTES-1:0] m_wbb_strb,
    output wire                         m_wbb_sys,

    // answer, foreseen a cycle ahead
    output wire                        m_rsp_soon,
    output wire [   `WBL_TENANT_W-1:0] m_rsp_tenant,
    output wire [       `WBL_SM_W-1:0] m_rsp_dst,
    output wire [      `WBL_RID_W-1:0] m_rsp_rid,
    output wire                        m_rsp_half,
    output reg  [`WBL_LINE_ATAG_W-1:0] m_rsp_atags,
    output wire [                63:0] m_rsp_old
);

  localparam SECTOR_BITS = 256;
  localparam WORDS = `WBL_LINE_BITS / 32;
  localparam TAG_W = `WBL_ATAG_W + `WBL_TENANT_W + `WBL_SM_W + `WBL_RID_W;

  // element select from the line read
  wire [`WBL_LINE_BITS-1:0] line = s_fill ? s_fill_line : s_line;
  reg [31:0] old_low;
  reg [31:0] old_high;
  integer w;
  always @(*) begin
    old_low  = 32'd0;
    old_high = 32'd0;
    for (w = 0; w < WORDS; w = w + 1) begin
      if (s_word == w[4:0]) begin
        old_low = line[32*w+:32];
      end
      if (s_word + 5'd1 == w[4:0]) begin
        old_high = line[32*w+:32];
      end
    end
  end

  // alu inputs
  reg                         alu_valid_reg;
  reg [       `WBL_AMO_W-1:0] alu_op_reg;
  reg                         alu_wide_reg;
  reg [                 63:0] alu_old_reg;
  reg [                 63:0] alu_operand_reg;
  reg [                 63:0] alu_compare_reg;
  reg [            TAG_W-1:0] alu_tag_reg;

  // element position and sector, held until the result returns
  reg [                  4:0] word_reg;
  reg [                  7:0] set_reg;
  reg [                  3:0] way_reg;
  reg [      SECTOR_BITS-1:0] sector_reg;
  reg                         ram_reg;
  reg                         wbb_reg;
  reg                         sys_reg;
  reg [`WBL_LOCAL_LINE_W-1:0] local_reg;

  // The alu has a fixed latency, so a copy of its valid chain foresees the result. The
  // consumers of the push and answer select take registers loaded from it, and the alu's own
  // result valid drives none of them.
  reg [1:0] ahead_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      alu_valid_reg <= 1'b0;
      ahead_reg <= 2'd0;
    end else begin
      alu_valid_reg <= s_valid;
      ahead_reg <= {ahead_reg[0], alu_valid_reg};
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      alu_op_reg <= s_op;
      alu_wide_reg <= s_wide;
      alu_old_reg <= {s_wide ? old_high : 32'd0, old_low};
      alu_operand_reg <= s_operand;
      alu_compare_reg <= s_compare;
      alu_tag_reg <= {s_atags[`WBL_ATAG_W*s_word[4:3]+:`WBL_ATAG_W], s_tenant, s_dst, s_rid};
      word_reg <= s_word;
      set_reg <= s_set;
      way_reg <= s_way;
      sector_reg <= line[SECTOR_BITS*s_word[4:3]+:SECTOR_BITS];
      ram_reg <= s_ram;
      wbb_reg <= s_wbb;
      sys_reg <= s_sys;
      local_reg <= s_local;
    end
  end

  wire             result_valid;
  wire [     63:0] result_new;
  wire             result_write;
  wire [     63:0] result_old;
  wire [TAG_W-1:0] result_tag;

  wbl_atomic_alu #(
      .TAG_W(TAG_W)
  ) u_alu (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid  (alu_valid_reg),
      .s_op     (alu_op_reg),
      .s_wide   (alu_wide_reg),
      .s_old    (alu_old_reg),
      .s_operand(alu_operand_reg),
      .s_compare(alu_compare_reg),
      .s_tag    (alu_tag_reg),
      .m_valid  (result_valid),
      .m_new    (result_new),
      .m_write  (result_write),
      .m_old    (result_old),
      .m_tag    (result_tag)
  );

  // result merged into the held sector
  integer k;
  always @(*) begin
    m_write_data = sector_reg;
    for (k = 0; k < SECTOR_BITS / 32; k = k + 1) begin
      if (word_reg[2:0] == k[2:0]) begin
        m_write_data[32*k+:32] = result_new[31:0];
      end
      if (alu_wide_reg && ({1'b0, word_reg[2:0]} + 4'd1 == k[3:0])) begin
        m_write_data[32*k+:32] = result_new[63:32];
      end
    end
  end

  // a failed compare-swap still pushes its reserved entry, with no strobe set
  integer b;
  always @(*) begin
    m_wbb_strb = {`WBL_LINE_BYTES{1'b0}};
    for (b = 0; b < `WBL_LINE_BYTES; b = b + 1) begin
      if ((b[6:2] == word_reg) || (alu_wide_reg && (b[6:2] == word_reg + 5'd1))) begin
        m_wbb_strb[b] = result_write;
      end
    end
  end

  // the element's fields stay in place from the alu input to the result
  assign m_wbb_soon = ahead_reg[1] && wbb_reg;
  assign m_wbb_tenant = alu_tag_reg[TAG_W-`WBL_ATAG_W-1-:`WBL_TENANT_W];
  assign m_wbb_local = local_reg;
  assign m_wbb_data = {(`WBL_LINE_BITS / SECTOR_BITS) {m_write_data}};
  assign m_wbb_sys = sys_reg;

  assign m_write_valid = result_valid && result_write && ram_reg;
  assign m_write_set = set_reg;
  assign m_write_way = way_reg;
  assign m_write_sector = word_reg[4:3];

  assign m_rsp_soon = ahead_reg[1];
  assign {m_rsp_tenant, m_rsp_dst, m_rsp_rid} = result_tag[TAG_W-`WBL_ATAG_W-1:0];
  assign m_rsp_half = word_reg[4];

  // the answer carries the allocation tag of the element's sector only
  always @(*) begin
    m_rsp_atags = {`WBL_LINE_ATAG_W{1'b0}};
    m_rsp_atags[`WBL_ATAG_W*word_reg[4:3]+:`WBL_ATAG_W] = result_tag[TAG_W-1-:`WBL_ATAG_W];
  end
  assign m_rsp_old = result_old;

endmodule
