`include "wbl_defs.vh"
`include "wbl_l2_fields.vh"

module wbl_l2_commit_amo (
    input wire clk,
    input wire rst_n,

    // slot at commit; only the kind, tenant, line and atomic fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [        `L2H_W-1:0] s4_header,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`WBL_LINE_BYTES-1:0] s4_be,
    input wire [              127:0] s4_operands,
    input wire                       s4_sys,

    // operand slots
    output wire                       slot_ok,
    output wire [       `L2A_W-1:0] slot_free,
    input  wire                       slot_write,
    input  wire                       slot_through,
    input  wire [       `L2A_W-1:0] slot_head,
    output wire                       slot_sys,
    input  wire                       slot_release,
    output wire [`WBL_NUM_TENANT-1:0] through_busy,

    // line whose result goes around the l2
    input  wire around_start,
    output wire around_busy,
    output wire around_done,

    // operands to the data stages
    output reg [`WBL_AMO_W-1:0] s5_amo_op,
    output reg                  s5_amo_wide,
    output reg [           4:0] s5_amo_word,
    output reg [          63:0] s5_amo_operand,
    output reg [          63:0] s5_amo_compare
);

  // commit of an atomic answer to its write-back push (t + 4 to t + 10)
  localparam AMO_PUSH_DELAY = 6;

  // slot fields
  wire [`L2K_W-1:0] kind = s4_header[`L2H_KIND_LSB+:`L2K_W];
  wire [2:0] tenant = s4_header[`L2H_TENANT_LSB+:3];
  wire [`WBL_LOCAL_LINE_W-1:0] local_line = s4_header[`L2H_LINE_LSB+3+:`WBL_LOCAL_LINE_W];
  wire [`WBL_AMO_W-1:0] op = s4_header[`L2H_AMO_LSB+:`WBL_AMO_W];
  wire wide = s4_header[`L2H_AMOW];
  wire is_pick = (kind == `L2K_PICK);

  // element of an atomic pick, from its byte enables
  reg [4:0] pick_word;
  integer e;
  always @(*) begin
    pick_word = 5'd0;
    for (e = `WBL_LINE_BYTES / 4 - 1; e >= 0; e = e - 1) begin
      if (|s4_be[4*e+:4]) begin
        pick_word = e[4:0];
      end
    end
  end

  // operands of parked atomics
  wire [`WBL_AMO_W-1:0] slot_op;
  wire slot_wide;
  wire [4:0] slot_word;
  wire [63:0] slot_operand;
  wire [63:0] slot_compare;

  wbl_l2_amo_slots u_slots (
      .clk            (clk),
      .rst_n          (rst_n),
      .m_free_ok      (slot_ok),
      .m_free_slot    (slot_free),
      .s_write_valid  (slot_write),
      .s_write_op     (op),
      .s_write_wide   (wide),
      .s_write_word   (pick_word),
      .s_write_sys    (s4_sys),
      .s_write_through(slot_through),
      .s_write_tenant (tenant),
      .s_write_operand(s4_operands[63:0]),
      .s_write_compare(s4_operands[127:64]),
      .s_read_slot    (slot_head),
      .m_read_op      (slot_op),
      .m_read_wide    (slot_wide),
      .m_read_word    (slot_word),
      .m_read_sys     (slot_sys),
      .m_read_operand (slot_operand),
      .m_read_compare (slot_compare),
      .s_release_valid(slot_release),
      .s_release_slot (slot_head),
      .m_through_busy (through_busy)
  );

  // write-around hold
  reg                         around_hold_reg;
  reg [                  2:0] around_count_reg;
  reg [`WBL_LOCAL_LINE_W-1:0] around_local_reg;
  assign around_busy = around_hold_reg && (around_local_reg == local_line);
  assign around_done = around_hold_reg && (around_count_reg == 3'd1);

  always @(posedge clk) begin
    if (!rst_n) begin
      around_hold_reg  <= 1'b0;
      around_count_reg <= 3'd0;
    end else if (around_start) begin
      around_hold_reg  <= 1'b1;
      around_count_reg <= AMO_PUSH_DELAY[2:0];
    end else if (around_hold_reg) begin
      around_hold_reg  <= !around_done;
      around_count_reg <= around_count_reg - 3'd1;
    end
  end

  always @(posedge clk) begin
    if (around_start) begin
      around_local_reg <= local_line;
    end
  end

  // a pick carries its own operands, a drained target reads them from its slot
  always @(posedge clk) begin
    if (is_pick) begin
      s5_amo_op      <= op;
      s5_amo_wide    <= wide;
      s5_amo_word    <= pick_word;
      s5_amo_operand <= s4_operands[63:0];
      s5_amo_compare <= s4_operands[127:64];
    end else begin
      s5_amo_op      <= slot_op;
      s5_amo_wide    <= slot_wide;
      s5_amo_word    <= slot_word;
      s5_amo_operand <= slot_operand;
      s5_amo_compare <= slot_compare;
    end
  end

endmodule
