module wbl_fp32_add (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        s_valid,
    input  wire [31:0] s_a,
    input  wire [31:0] s_b,
    output wire        m_valid,
    output wire [31:0] m_sum
);

  localparam EXP_W = 8;
  localparam FRAC_W = 23;
  localparam MANT_W = 24;
  localparam ALIGN_W = 27;
  localparam SUM_W = 28;
  localparam SHIFT_W = 5;
  localparam [EXP_W-1:0] EXP_ONE = 8'd1;
  localparam [EXP_W-1:0] EXP_MAX = 8'hff;
  localparam [EXP_W-1:0] ALIGN_LIMIT = 8'd27;
  localparam [SHIFT_W-1:0] ALL_ZERO = 5'd28;
  localparam [SHIFT_W-1:0] TOP_ZEROS = 5'd27;
  localparam [31:0] DEFAULT_NAN = 32'h7fc0_0000;

  // operand fields
  wire a_sign = s_a[31];
  wire b_sign = s_b[31];
  wire [EXP_W-1:0] a_exp = s_a[30:23];
  wire [EXP_W-1:0] b_exp = s_b[30:23];
  wire [FRAC_W-1:0] a_frac = s_a[22:0];
  wire [FRAC_W-1:0] b_frac = s_b[22:0];

  wire a_exp_zero = (a_exp == {EXP_W{1'b0}});
  wire b_exp_zero = (b_exp == {EXP_W{1'b0}});
  wire a_exp_max = (a_exp == EXP_MAX);
  wire b_exp_max = (b_exp == EXP_MAX);
  wire a_nan = a_exp_max && (a_frac != {FRAC_W{1'b0}});
  wire b_nan = b_exp_max && (b_frac != {FRAC_W{1'b0}});
  wire a_inf = a_exp_max && (a_frac == {FRAC_W{1'b0}});
  wire b_inf = b_exp_max && (b_frac == {FRAC_W{1'b0}});

  // subnormals take scale 1 and a zero hidden bit
  wire [MANT_W-1:0] a_mant = {!a_exp_zero, a_frac};
  wire [MANT_W-1:0] b_mant = {!b_exp_zero, b_frac};
  wire [EXP_W-1:0] a_scale = a_exp_zero ? EXP_ONE : a_exp;
  wire [EXP_W-1:0] b_scale = b_exp_zero ? EXP_ONE : b_exp;

  // stage 1: align the operand of lower scale, order by magnitude in parallel
  wire a_larger = (s_a[30:0] >= s_b[30:0]);
  wire [EXP_W:0] diff_ab = {1'b0, a_scale} - {1'b0, b_scale};
  wire [EXP_W-1:0] diff_ba = b_scale - a_scale;
  wire b_scale_above = diff_ab[EXP_W];
  wire scale_equal = (a_scale == b_scale);

  wire big_sign = a_larger ? a_sign : b_sign;
  wire [EXP_W-1:0] big_scale = a_larger ? a_scale : b_scale;
  wire [MANT_W-1:0] big_mant = a_larger ? a_mant : b_mant;
  wire [MANT_W-1:0] shift_mant = b_scale_above ? a_mant : b_mant;
  wire [EXP_W-1:0] align_diff = b_scale_above ? diff_ba : diff_ab[EXP_W-1:0];

  wire [SHIFT_W-1:0] align_shift = (align_diff > ALIGN_LIMIT) ? ALIGN_LIMIT[SHIFT_W-1:0] :
      align_diff[SHIFT_W-1:0];
  wire [2*ALIGN_W-1:0] align_wide = {shift_mant, 3'b000, {ALIGN_W{1'b0}}} >> align_shift;
  wire [ALIGN_W-1:0] shifted = {
    align_wide[2*ALIGN_W-1:ALIGN_W+1],
    align_wide[ALIGN_W] | (align_wide[ALIGN_W-1:0] != {ALIGN_W{1'b0}})
  };

  // equal scales leave both unshifted, so b may be the larger one
  wire [ALIGN_W-1:0] small_aligned = (a_larger || !scale_equal) ? shifted : {a_mant, 3'b000};

  reg s1_valid_reg;
  reg s1_nan_reg;
  reg s1_inf_reg;
  reg s1_inf_sign_reg;
  reg s1_big_sign_reg;
  reg s1_zero_sign_reg;
  reg s1_subtract_reg;
  reg [EXP_W-1:0] s1_big_scale_reg;
  reg [MANT_W-1:0] s1_big_mant_reg;
  reg [ALIGN_W-1:0] s1_small_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      s1_nan_reg       <= a_nan || b_nan || (a_inf && b_inf && (a_sign != b_sign));
      s1_inf_reg       <= a_inf || b_inf;
      s1_inf_sign_reg  <= a_inf ? a_sign : b_sign;
      s1_big_sign_reg  <= big_sign;
      s1_zero_sign_reg <= a_sign && b_sign;
      s1_subtract_reg  <= a_sign ^ b_sign;
      s1_big_scale_reg <= big_scale;
      s1_big_mant_reg  <= big_mant;
      s1_small_reg     <= small_aligned;
    end
  end

  // stage 2: add and count leading zeros
  wire    [  SUM_W-1:0] big_wide = {1'b0, s1_big_mant_reg, 3'b000};
  wire    [  SUM_W-1:0] small_wide = {1'b0, s1_small_reg};
  wire    [  SUM_W-1:0] sum = s1_subtract_reg ? big_wide - small_wide : big_wide + small_wide;

  reg     [SHIFT_W-1:0] lead_zeros;
  reg     [SHIFT_W-1:0] zeros;
  integer               i;

  always @(*) begin
    lead_zeros = ALL_ZERO;
    zeros = TOP_ZEROS;
    for (i = 0; i < SUM_W; i = i + 1) begin
      if (sum[i]) begin
        lead_zeros = zeros;
      end
      zeros = zeros - 1'b1;
    end
  end

  reg               s2_valid_reg;
  reg               s2_nan_reg;
  reg               s2_inf_reg;
  reg               s2_inf_sign_reg;
  reg               s2_big_sign_reg;
  reg               s2_zero_sign_reg;
  reg [  EXP_W-1:0] s2_big_scale_reg;
  reg [  SUM_W-1:0] s2_sum_reg;
  reg [SHIFT_W-1:0] s2_lead_zeros_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_nan_reg        <= s1_nan_reg;
      s2_inf_reg        <= s1_inf_reg;
      s2_inf_sign_reg   <= s1_inf_sign_reg;
      s2_big_sign_reg   <= s1_big_sign_reg;
      s2_zero_sign_reg  <= s1_zero_sign_reg;
      s2_big_scale_reg  <= s1_big_scale_reg;
      s2_sum_reg        <= sum;
      s2_lead_zeros_reg <= lead_zeros;
    end
  end

  // stage 3: normalize and round
  wire carry = s2_sum_reg[SUM_W-1];
  wire sum_zero = (s2_lead_zeros_reg == ALL_ZERO);
  wire [SHIFT_W-1:0] zeros_below = s2_lead_zeros_reg - 1'b1;
  wire [EXP_W-1:0] scale_room = s2_big_scale_reg - EXP_ONE;

  // the left shift stops at scale 1, which leaves a subnormal
  wire [SHIFT_W-1:0] left_shift = ({{(EXP_W - SHIFT_W) {1'b0}}, zeros_below} < scale_room) ?
      zeros_below : scale_room[SHIFT_W-1:0];
  wire [ALIGN_W-1:0] sum_left = s2_sum_reg[ALIGN_W-1:0] << left_shift;

  wire [ALIGN_W-1:0] norm = carry ? s2_sum_reg[SUM_W-1:1] : sum_left;
  wire [  EXP_W-1:0] norm_scale = carry ? s2_big_scale_reg + EXP_ONE :
      s2_big_scale_reg - {{(EXP_W - SHIFT_W) {1'b0}}, left_shift};
  wire sticky_extra = carry && s2_sum_reg[0];

  wire [MANT_W-1:0] mant = norm[ALIGN_W-1:3];
  wire guard = norm[2];
  wire sticky = norm[1] || norm[0] || sticky_extra;
  wire round_up = guard && (sticky || mant[0]);
  wire [EXP_W-1:0] exp_field = mant[MANT_W-1] ? norm_scale : {EXP_W{1'b0}};
  wire overflow = carry && (norm_scale == EXP_MAX);

  // rounding increment with one and-tree per bit, to keep it off a ripple chain
  wire [FRAC_W-1:0] frac = mant[FRAC_W-1:0];
  reg [FRAC_W-1:0] frac_carry;
  integer k;

  always @(*) begin
    for (k = 0; k < FRAC_W; k = k + 1) begin
      frac_carry[k] = &(frac | ({FRAC_W{1'b1}} << k));
    end
  end

  // a carry out of the fraction moves into the exponent field
  wire frac_overflow = round_up && (&frac);
  wire [EXP_W-1:0] exp_next = exp_field + EXP_ONE;
  wire [FRAC_W-1:0] frac_rounded = frac ^ (frac_carry & {FRAC_W{round_up}});
  wire [30:0] rounded = {frac_overflow ? exp_next : exp_field, frac_rounded};

  reg [31:0] result;

  always @(*) begin
    if (s2_nan_reg) begin
      result = DEFAULT_NAN;
    end else if (s2_inf_reg) begin
      result = {s2_inf_sign_reg, EXP_MAX, {FRAC_W{1'b0}}};
    end else if (sum_zero) begin
      result = {s2_zero_sign_reg, 31'b0};
    end else if (overflow) begin
      result = {s2_big_sign_reg, EXP_MAX, {FRAC_W{1'b0}}};
    end else begin
      result = {s2_big_sign_reg, rounded};
    end
  end

  reg        s3_valid_reg;
  reg [31:0] s3_sum_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s2_valid_reg) begin
      s3_sum_reg <= result;
    end
  end

  assign m_valid = s3_valid_reg;
  assign m_sum   = s3_sum_reg;

endmodule
