`include "wbl_defs.vh"

module wbl_atomic_alu #(
    parameter TAG_W = 16
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  s_valid,
    input  wire [`WBL_AMO_W-1:0] s_op,
    input  wire                  s_wide,
    input  wire [          63:0] s_old,
    input  wire [          63:0] s_operand,
    input  wire [          63:0] s_compare,
    input  wire [     TAG_W-1:0] s_tag,
    output wire                  m_valid,
    output wire [          63:0] m_new,
    output wire                  m_write,
    output wire [          63:0] m_old,
    output wire [     TAG_W-1:0] m_tag
);

  localparam HALF_W = 32;
  localparam ELEM_W = 64;
  localparam [HALF_W-1:0] HALF_ZERO = 32'd0;

  // stage 1: low add and half compares
  wire [      HALF_W:0] low_sum = {1'b0, s_old[HALF_W-1:0]} + {1'b0, s_operand[HALF_W-1:0]};
  wire [    HALF_W-1:0] old_low = s_old[HALF_W-1:0];
  wire [    HALF_W-1:0] old_high = s_old[ELEM_W-1:HALF_W];
  wire [    HALF_W-1:0] operand_low = s_operand[HALF_W-1:0];
  wire [    HALF_W-1:0] operand_high = s_operand[ELEM_W-1:HALF_W];

  wire                  low_less_unsigned = (old_low < operand_low);
  wire                  low_less_signed = ($signed(old_low) < $signed(operand_low));
  wire                  high_less_unsigned = (old_high < operand_high);
  wire                  high_less_signed = ($signed(old_high) < $signed(operand_high));
  wire                  high_equal = (old_high == operand_high);
  wire                  compare_low_equal = (old_low == s_compare[HALF_W-1:0]);
  wire                  compare_high_equal = (old_high == s_compare[ELEM_W-1:HALF_W]);
  wire                  compare_equal = compare_low_equal && (compare_high_equal || !s_wide);

  reg                   s1_valid_reg;
  reg  [`WBL_AMO_W-1:0] s1_op_reg;
  reg                   s1_wide_reg;
  reg  [     TAG_W-1:0] s1_tag_reg;
  reg  [    ELEM_W-1:0] s1_old_reg;
  reg  [    ELEM_W-1:0] s1_operand_reg;
  reg  [    HALF_W-1:0] s1_low_sum_reg;
  reg                   s1_low_carry_reg;
  reg                   s1_low_less_unsigned_reg;
  reg                   s1_low_less_signed_reg;
  reg                   s1_high_less_unsigned_reg;
  reg                   s1_high_less_signed_reg;
  reg                   s1_high_equal_reg;
  reg                   s1_compare_equal_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      s1_op_reg                 <= s_op;
      s1_wide_reg               <= s_wide;
      s1_tag_reg                <= s_tag;
      s1_old_reg                <= s_old;
      s1_operand_reg            <= s_operand;
      s1_low_sum_reg            <= low_sum[HALF_W-1:0];
      s1_low_carry_reg          <= low_sum[HALF_W];
      s1_low_less_unsigned_reg  <= low_less_unsigned;
      s1_low_less_signed_reg    <= low_less_signed;
      s1_high_less_unsigned_reg <= high_less_unsigned;
      s1_high_less_signed_reg   <= high_less_signed;
      s1_high_equal_reg         <= high_equal;
      s1_compare_equal_reg      <= compare_equal;
    end
  end

  // stage 2: high add, min and max select, logic ops
  wire [HALF_W-1:0] high_sum = s1_old_reg[ELEM_W-1:HALF_W] + s1_operand_reg[ELEM_W-1:HALF_W] +
      {{(HALF_W - 1) {1'b0}}, s1_low_carry_reg};

  wire less_unsigned = s1_wide_reg ?
      (s1_high_less_unsigned_reg || (s1_high_equal_reg && s1_low_less_unsigned_reg)) :
      s1_low_less_unsigned_reg;
  wire less_signed = s1_wide_reg ?
      (s1_high_less_signed_reg || (s1_high_equal_reg && s1_low_less_unsigned_reg)) :
      s1_low_less_signed_reg;

  reg [ELEM_W-1:0] int_result;
  reg int_write;

  always @(*) begin
    int_write = 1'b1;
    case (s1_op_reg)
      `WBL_AMO_ADD:  int_result = {high_sum, s1_low_sum_reg};
      `WBL_AMO_SMIN: int_result = less_signed ? s1_old_reg : s1_operand_reg;
      `WBL_AMO_SMAX: int_result = less_signed ? s1_operand_reg : s1_old_reg;
      `WBL_AMO_UMIN: int_result = less_unsigned ? s1_old_reg : s1_operand_reg;
      `WBL_AMO_UMAX: int_result = less_unsigned ? s1_operand_reg : s1_old_reg;
      `WBL_AMO_AND:  int_result = s1_old_reg & s1_operand_reg;
      `WBL_AMO_OR:   int_result = s1_old_reg | s1_operand_reg;
      `WBL_AMO_XOR:  int_result = s1_old_reg ^ s1_operand_reg;
      `WBL_AMO_XCHG: int_result = s1_operand_reg;
      `WBL_AMO_CAS: begin
        int_result = s1_operand_reg;
        int_write  = s1_compare_equal_reg;
      end
      `WBL_AMO_FADD: int_result = {ELEM_W{1'b0}};
      default: begin
        int_result = s1_old_reg;
        int_write  = 1'b0;
      end
    endcase
  end

  // a 32-bit element returns zero in the upper half of both values
  wire [HALF_W-1:0] new_high = s1_wide_reg ? int_result[ELEM_W-1:HALF_W] : HALF_ZERO;
  wire [HALF_W-1:0] old_return_high = s1_wide_reg ? s1_old_reg[ELEM_W-1:HALF_W] : HALF_ZERO;

  reg               s2_valid_reg;
  reg  [ TAG_W-1:0] s2_tag_reg;
  reg  [ELEM_W-1:0] s2_new_reg;
  reg               s2_write_reg;
  reg  [ELEM_W-1:0] s2_old_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
      s2_write_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
      s2_write_reg <= s1_valid_reg && int_write;
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_tag_reg <= s1_tag_reg;
      s2_new_reg <= {new_high, int_result[HALF_W-1:0]};
      s2_old_reg <= {old_return_high, s1_old_reg[HALF_W-1:0]};
    end
  end

  // fp32 add runs beside the integer stages
  wire              fp_valid;
  wire [HALF_W-1:0] fp_sum;

  wbl_fp32_add u_fp32_add (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid && (s_op == `WBL_AMO_FADD)),
      .s_a    (s_old[HALF_W-1:0]),
      .s_b    (s_operand[HALF_W-1:0]),
      .m_valid(fp_valid),
      .m_sum  (fp_sum)
  );

  // stage 3: align the integer result with the fp32 sum
  reg              s3_valid_reg;
  reg              s3_write_reg;
  reg [ TAG_W-1:0] s3_tag_reg;
  reg [ELEM_W-1:0] s3_new_reg;
  reg [ELEM_W-1:0] s3_old_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg <= 1'b0;
      s3_write_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
      s3_write_reg <= s2_write_reg;
    end
  end

  always @(posedge clk) begin
    if (s2_valid_reg) begin
      s3_tag_reg <= s2_tag_reg;
      s3_new_reg <= s2_new_reg;
      s3_old_reg <= s2_old_reg;
    end
  end

  assign m_valid = s3_valid_reg;
  assign m_write = s3_write_reg;
  assign m_new   = fp_valid ? {HALF_ZERO, fp_sum} : s3_new_reg;
  assign m_old   = s3_old_reg;
  assign m_tag   = s3_tag_reg;

endmodule
