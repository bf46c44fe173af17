// Pipelined binary32 fused multiply-add, a * b + c rounded once to nearest even.
module yf_kf_fma
  import yf_kf_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    input  logic      [31:0] i_a,
    input  logic      [31:0] i_b,
    input  logic      [31:0] i_c,
    output logic             o_valid,
    output logic      [31:0] o_result,
    output fp_flags_t        o_flags
);

  localparam int unsigned SIG_W = 24;  // significand with the hidden bit
  localparam int unsigned EXP_W = 11;  // signed internal exponent
  localparam int unsigned PROD_W = 2 * SIG_W;
  localparam int unsigned LOW_W = 16;  // low part of a significand in the partial products
  localparam int unsigned HIGH_W = SIG_W - LOW_W;

  // The window holds the addend in its top SIG_W bits when unshifted, two empty bits, the
  // product and three low bits. Addend bits shifted below the window are ORed into bit 0.
  localparam int unsigned PROD_LSB = 3;
  localparam int unsigned WIN_W = SIG_W + 2 + PROD_W + PROD_LSB;  // 77
  localparam int unsigned SUM_W = WIN_W + 1;  // with the carry of an addition
  localparam int unsigned ALIGN_W = WIN_W + SIG_W;  // window and the bits shifted out
  localparam int unsigned SHIFT_W = 7;
  localparam int unsigned MAX_SHIFT = WIN_W - 1;  // past it the whole addend is sticky
  localparam int unsigned CHUNK_W = 26;  // adder slice per stage
  localparam int unsigned LZ_W = 7;
  localparam int unsigned ROUND_BIT = SUM_W - SIG_W - 1;

  // The addend needs no shift when the sum of the product exponents less the addend exponent
  // equals this offset, which is the bias less 27.
  localparam int ALIGN_OFFSET = 100;

  localparam logic [31:0] INFINITY = 32'h7f800000;

  typedef logic signed [EXP_W-1:0] exp_t;

  // VALID PIPELINE
  logic valid_r[1:FMA_LATENCY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 1; s <= FMA_LATENCY; s++) begin
        valid_r[s] <= 1'b0;
      end
    end else begin
      valid_r[1] <= i_valid;
      for (int s = 2; s <= FMA_LATENCY; s++) begin
        valid_r[s] <= valid_r[s-1];
      end
    end
  end

  // STAGE 1: UNPACK, PARTIAL PRODUCTS, EXPONENTS, SPECIAL OPERANDS
  logic [SIG_W-1:0] sig_a;
  logic [SIG_W-1:0] sig_b;
  logic [SIG_W-1:0] sig_c;
  exp_t             exp_a;
  exp_t             exp_b;
  exp_t             exp_c;
  logic             zero_a;
  logic             zero_b;
  logic             zero_c;
  logic             inf_a;
  logic             inf_b;
  logic             inf_c;
  logic             nan_a;
  logic             nan_b;
  logic             nan_c;
  logic             signalling;
  logic             inf_times_zero;
  logic             inf_product;
  logic             sign_product;
  logic             special_nxt;
  logic             invalid_nxt;
  logic             special_nan_nxt;
  logic             special_sign_nxt;  // of an infinite result

  always_comb begin
    sig_a = {i_a[30:23] != '0, i_a[22:0]};
    sig_b = {i_b[30:23] != '0, i_b[22:0]};
    sig_c = {i_c[30:23] != '0, i_c[22:0]};
    exp_a = (i_a[30:23] == '0) ? exp_t'(1) : exp_t'(i_a[30:23]);
    exp_b = (i_b[30:23] == '0) ? exp_t'(1) : exp_t'(i_b[30:23]);
    exp_c = (i_c[30:23] == '0) ? exp_t'(1) : exp_t'(i_c[30:23]);
    zero_a = i_a[30:0] == '0;
    zero_b = i_b[30:0] == '0;
    zero_c = i_c[30:0] == '0;
    inf_a = i_a[30:0] == INFINITY[30:0];
    inf_b = i_b[30:0] == INFINITY[30:0];
    inf_c = i_c[30:0] == INFINITY[30:0];
    nan_a = (i_a[30:23] == '1) && (i_a[22:0] != '0);
    nan_b = (i_b[30:23] == '1) && (i_b[22:0] != '0);
    nan_c = (i_c[30:23] == '1) && (i_c[22:0] != '0);

    signalling = (nan_a && !i_a[22]) || (nan_b && !i_b[22]) || (nan_c && !i_c[22]);
    inf_times_zero = (inf_a && zero_b) || (inf_b && zero_a);
    inf_product = inf_a || inf_b;
    sign_product = i_a[31] ^ i_b[31];

    // A NaN operand a or b hides an infinite product from the infinity difference check.
    invalid_nxt = signalling || inf_times_zero ||
                  (inf_product && !nan_a && !nan_b && inf_c && (sign_product != i_c[31]));
    special_nxt = nan_a || nan_b || nan_c || inf_product || inf_c;
    special_nan_nxt = nan_a || nan_b || nan_c || invalid_nxt;
    special_sign_nxt = inf_product ? sign_product : i_c[31];
  end

  logic [     2*LOW_W-1:0] pp_low_r;  // low by low
  logic [LOW_W+HIGH_W-1:0] pp_cross_a_r;  // low of a by high of b
  logic [LOW_W+HIGH_W-1:0] pp_cross_b_r;
  logic [    2*HIGH_W-1:0] pp_high_r;
  logic [       SIG_W-1:0] sig_c_r;
  exp_t                    distance_r;  // addend shift before clamping
  exp_t                    limit_product_r;  // largest normalizing shift, product frame
  exp_t                    limit_addend_r;
  logic                    zero_product_r;
  logic                    zero_c_r;
  logic                    sign_product_r                                               [ 1:6];
  logic                    sign_c_r                                                     [ 1:6];
  logic                    subtract_r                                                   [ 1:6];
  logic                    special_r                                                    [1:10];
  logic                    invalid_r                                                    [1:10];
  logic                    special_nan_r                                                [1:10];
  logic                    special_sign_r                                               [1:10];

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      pp_low_r        <= sig_a[LOW_W-1:0] * sig_b[LOW_W-1:0];
      pp_cross_a_r    <= sig_a[LOW_W-1:0] * sig_b[SIG_W-1:LOW_W];
      pp_cross_b_r    <= sig_a[SIG_W-1:LOW_W] * sig_b[LOW_W-1:0];
      pp_high_r       <= sig_a[SIG_W-1:LOW_W] * sig_b[SIG_W-1:LOW_W];
      sig_c_r         <= sig_c;
      distance_r      <= exp_a + exp_b - exp_c - exp_t'(ALIGN_OFFSET);
      limit_product_r <= exp_a + exp_b - exp_t'(ALIGN_OFFSET);
      limit_addend_r  <= exp_c;
      zero_product_r  <= zero_a || zero_b;
      zero_c_r        <= zero_c;
    end
  end

  // SIDE BAND
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      sign_product_r[1] <= sign_product;
      sign_c_r[1]       <= i_c[31];
      subtract_r[1]     <= sign_product ^ i_c[31];
      special_r[1]      <= special_nxt;
      invalid_r[1]      <= invalid_nxt;
      special_nan_r[1]  <= special_nan_nxt;
      special_sign_r[1] <= special_sign_nxt;
    end
    for (int s = 2; s <= 10; s++) begin
      if (valid_r[s-1]) begin
        special_r[s]      <= special_r[s-1];
        invalid_r[s]      <= invalid_r[s-1];
        special_nan_r[s]  <= special_nan_r[s-1];
        special_sign_r[s] <= special_sign_r[s-1];
      end
    end
    for (int s = 2; s <= 6; s++) begin
      if (valid_r[s-1]) begin
        sign_product_r[s] <= sign_product_r[s-1];
        sign_c_r[s]       <= sign_c_r[s-1];
        subtract_r[s]     <= subtract_r[s-1];
      end
    end
  end

  // STAGE 2: CROSS PRODUCTS, ADDEND SHIFT AMOUNT
  // The window is placed on the product unless the product is zero or lies below the unshifted
  // addend. In that case the addend stays unshifted and the product acts only as a sticky bit.
  logic               product_frame;
  logic [SHIFT_W-1:0] shift_nxt;

  always_comb begin
    product_frame = zero_c_r || (!zero_product_r && !distance_r[EXP_W-1]);
    if (!product_frame || distance_r[EXP_W-1]) begin
      shift_nxt = '0;
    end else if (distance_r > exp_t'(MAX_SHIFT)) begin
      shift_nxt = SHIFT_W'(MAX_SHIFT + 1);
    end else begin
      shift_nxt = SHIFT_W'(distance_r);
    end
  end

  logic [LOW_W+HIGH_W:0] pp_cross_r;
  logic [   2*LOW_W-1:0] pp_low2_r;
  logic [  2*HIGH_W-1:0] pp_high2_r;
  logic [     SIG_W-1:0] sig_c2_r;
  logic [   SHIFT_W-1:0] shift_r;
  exp_t                  limit_r    [2:7];
  logic                  zero_c2_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      pp_cross_r <= (LOW_W + HIGH_W + 1)'(pp_cross_a_r) + (LOW_W + HIGH_W + 1)'(pp_cross_b_r);
      pp_low2_r  <= pp_low_r;
      pp_high2_r <= pp_high_r;
      sig_c2_r   <= sig_c_r;
      shift_r    <= shift_nxt;
      limit_r[2] <= product_frame ? limit_product_r : limit_addend_r;
      zero_c2_r  <= zero_c_r;
    end
    for (int s = 3; s <= 7; s++) begin
      if (valid_r[s-1]) begin
        limit_r[s] <= limit_r[s-1];
      end
    end
  end

  // STAGE 3: PRODUCT, ADDEND ALIGNMENT
  logic [ALIGN_W-1:0] aligned;
  logic               far_below;

  always_comb begin
    far_below = shift_r > SHIFT_W'(MAX_SHIFT);
    aligned   = {sig_c2_r, (ALIGN_W - SIG_W)'(0)} >> shift_r;
  end

  logic [PROD_W-1:0] product_r;
  logic [ WIN_W-1:0] addend_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[2]) begin
      product_r[LOW_W-1:0] <= pp_low2_r[LOW_W-1:0];
      product_r[PROD_W-1:LOW_W] <= {pp_high2_r, pp_low2_r[2*LOW_W-1:LOW_W]} +
                                   (PROD_W - LOW_W)'(pp_cross_r);
      addend_r[WIN_W-1:1] <= aligned[ALIGN_W-1:SIG_W+1];
      addend_r[0] <= aligned[SIG_W] || (|aligned[SIG_W-1:0]) || (far_below && !zero_c2_r);
    end
  end

  // STAGES 4 TO 6: WIDE ADDITION
  // Both differences are formed so that the magnitude needs no negation afterwards. Each stage
  // adds one slice of CHUNK_W bits and registers its carries.
  // The product ends below the top slice, so that slice only adds a carry to the addend.
  localparam int unsigned UPPER_W = SUM_W - CHUNK_W;
  localparam int unsigned TOP_W = SUM_W - 2 * CHUNK_W;
  localparam int unsigned PROD_MID_W = PROD_W + PROD_LSB - CHUNK_W;

  logic [PROD_W+PROD_LSB-1:0] product_window;
  logic [SUM_W-1:0] addend_window;
  logic [SUM_W-1:0] addend_term;  // inverted for a subtraction
  logic [CHUNK_W-1:0] product_inverse0;
  logic [CHUNK_W:0] sum_slice0;
  logic [CHUNK_W:0] diff_slice0;

  always_comb begin
    product_window = {product_r, PROD_LSB'(0)};
    addend_window = SUM_W'(addend_r);
    addend_term = subtract_r[3] ? ~addend_window : addend_window;
    product_inverse0 = ~product_window[CHUNK_W-1:0];
    sum_slice0 = (CHUNK_W + 1)'(product_window[CHUNK_W-1:0]) +
                 (CHUNK_W + 1)'(addend_term[CHUNK_W-1:0]) + (CHUNK_W + 1)'(subtract_r[3]);
    diff_slice0 = (CHUNK_W + 1)'(addend_window[CHUNK_W-1:0]) +
                  (CHUNK_W + 1)'(product_inverse0) + (CHUNK_W + 1)'(1);
  end

  logic [   CHUNK_W-1:0] sum4_r;  // product plus or minus addend
  logic [   CHUNK_W-1:0] diff4_r;  // addend minus product
  logic                  sum_carry4_r;
  logic                  diff_carry4_r;
  logic [PROD_MID_W-1:0] product_mid_r;
  logic [   UPPER_W-1:0] addend_upper_r;
  logic [   UPPER_W-1:0] addend_term_upper_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[3]) begin
      sum4_r              <= sum_slice0[CHUNK_W-1:0];
      diff4_r             <= diff_slice0[CHUNK_W-1:0];
      sum_carry4_r        <= sum_slice0[CHUNK_W];
      diff_carry4_r       <= diff_slice0[CHUNK_W];
      product_mid_r       <= product_window[PROD_W+PROD_LSB-1:CHUNK_W];
      addend_upper_r      <= addend_window[SUM_W-1:CHUNK_W];
      addend_term_upper_r <= addend_term[SUM_W-1:CHUNK_W];
    end
  end

  logic [CHUNK_W-1:0] product_slice1;
  logic [CHUNK_W-1:0] product_inverse1;
  logic [  CHUNK_W:0] sum_slice1;
  logic [  CHUNK_W:0] diff_slice1;

  always_comb begin
    product_slice1 = CHUNK_W'(product_mid_r);
    product_inverse1 = ~product_slice1;
    sum_slice1 = (CHUNK_W + 1)'(product_slice1) +
                 (CHUNK_W + 1)'(addend_term_upper_r[CHUNK_W-1:0]) + (CHUNK_W + 1)'(sum_carry4_r);
    diff_slice1 = (CHUNK_W + 1)'(addend_upper_r[CHUNK_W-1:0]) +
                  (CHUNK_W + 1)'(product_inverse1) +
                  (CHUNK_W + 1)'(diff_carry4_r);
  end

  logic [2*CHUNK_W-1:0] sum5_r;
  logic [2*CHUNK_W-1:0] diff5_r;
  logic                 sum_carry5_r;
  logic                 diff_carry5_r;
  logic [    TOP_W-1:0] addend_top_r;
  logic [    TOP_W-1:0] addend_term_top_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[4]) begin
      sum5_r            <= {sum_slice1[CHUNK_W-1:0], sum4_r};
      diff5_r           <= {diff_slice1[CHUNK_W-1:0], diff4_r};
      sum_carry5_r      <= sum_slice1[CHUNK_W];
      diff_carry5_r     <= diff_slice1[CHUNK_W];
      addend_top_r      <= addend_upper_r[UPPER_W-1:CHUNK_W];
      addend_term_top_r <= addend_term_upper_r[UPPER_W-1:CHUNK_W];
    end
  end

  logic [TOP_W-1:0] sum_slice2;
  logic [TOP_W-1:0] diff_slice2;

  always_comb begin
    sum_slice2  = addend_term_top_r + TOP_W'(sum_carry5_r);
    diff_slice2 = addend_top_r - TOP_W'(!diff_carry5_r);
  end

  logic [SUM_W-1:0] sum6_r;
  logic [SUM_W-1:0] diff6_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[5]) begin
      sum6_r  <= {sum_slice2, sum5_r};
      diff6_r <= {diff_slice2, diff5_r};
    end
  end

  // STAGE 7: MAGNITUDE, LEADING ZEROS
  logic             negative;
  logic [SUM_W-1:0] magnitude;
  logic [ LZ_W-1:0] leading_zeros;

  always_comb begin
    negative = subtract_r[6] && sum6_r[SUM_W-1];
    magnitude = negative ? diff6_r : sum6_r;

    leading_zeros = LZ_W'(SUM_W);
    for (int i = 0; i < SUM_W; i++) begin
      if (magnitude[i]) begin
        leading_zeros = LZ_W'(SUM_W - 1 - i);
      end
    end
  end

  logic [SUM_W-1:0] magnitude7_r;
  logic [SUM_W-1:0] magnitude8_r;
  logic [ LZ_W-1:0] leading_zeros_r;
  logic             exact_zero_r    [7:10];
  logic             sign_r          [7:10];

  always_ff @(posedge i_clk) begin
    if (valid_r[6]) begin
      magnitude7_r    <= magnitude;
      leading_zeros_r <= leading_zeros;
      exact_zero_r[7] <= magnitude == '0;
      // Exact cancellation gives +0, and only two zeros of the same sign keep that sign.
      if (magnitude == '0) begin
        sign_r[7] <= sign_product_r[6] && !subtract_r[6];
      end else begin
        sign_r[7] <= negative ? sign_c_r[6] : sign_product_r[6];
      end
    end
    for (int s = 8; s <= 10; s++) begin
      if (valid_r[s-1]) begin
        exact_zero_r[s] <= exact_zero_r[s-1];
        sign_r[s]       <= sign_r[s-1];
      end
    end
  end

  // STAGE 8: NORMALIZING SHIFT AND EXPONENT
  // The shift stops where the exponent reaches the subnormal range. A negative limit leaves
  // every product bit below half the smallest subnormal, so the result rounds to zero.
  logic [LZ_W-1:0] norm_shift_nxt;
  exp_t            exp_top_nxt;
  logic            below_range;

  always_comb begin
    below_range = limit_r[7][EXP_W-1];
    if (below_range) begin
      norm_shift_nxt = '0;
      exp_top_nxt    = exp_t'(1);
    end else if (exp_t'(leading_zeros_r) <= limit_r[7]) begin
      norm_shift_nxt = leading_zeros_r;
      exp_top_nxt    = limit_r[7] + exp_t'(1) - exp_t'(leading_zeros_r);
    end else begin
      norm_shift_nxt = LZ_W'(limit_r[7]);
      exp_top_nxt    = exp_t'(1);
    end
  end

  logic [LZ_W-1:0] norm_shift_r;
  exp_t            exp_top_r;
  logic            below_range_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[7]) begin
      magnitude8_r  <= magnitude7_r;
      norm_shift_r  <= norm_shift_nxt;
      exp_top_r     <= exp_top_nxt;
      below_range_r <= below_range;
    end
  end

  // STAGE 9: NORMALIZE
  logic [SUM_W-1:0] normalized_r;
  logic             lost_r;  // nonzero bits dropped below the window
  logic [      8:0] exp_field_r;  // biased exponent of the top bit, less one
  logic             exp_overflow9_r;
  logic             exp_overflow10_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[8]) begin
      normalized_r    <= below_range_r ? '0 : magnitude8_r << norm_shift_r;
      lost_r          <= below_range_r && (magnitude8_r != '0);
      exp_field_r     <= 9'(exp_top_r - exp_t'(1));
      exp_overflow9_r <= exp_top_r > exp_t'(255);
    end
  end

  // STAGE 10: ROUND
  // Tininess is judged after rounding, so a subnormal whose top 25 bits are all ones is
  // not tiny because it would round to the smallest normal with an unbounded exponent.
  logic [SIG_W-1:0] significand;
  logic             round_bit;
  logic             sticky;
  logic             round_up;

  always_comb begin
    significand = normalized_r[SUM_W-1:SUM_W-SIG_W];
    round_bit   = normalized_r[ROUND_BIT];
    sticky      = (|normalized_r[ROUND_BIT-1:0]) || lost_r;
    round_up    = round_bit && (sticky || significand[0]);
  end

  logic [31:0] rounded_r;
  logic        inexact_r;
  logic        tiny_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[9]) begin
      rounded_r        <= {exp_field_r, 23'(0)} + 32'(significand) + 32'(round_up);
      inexact_r        <= round_bit || sticky;
      tiny_r           <= !normalized_r[SUM_W-1] && !(&normalized_r[SUM_W-2:ROUND_BIT-1]);
      exp_overflow10_r <= exp_overflow9_r;
    end
  end

  // STAGE 11: OVERFLOW, RESULT SELECT
  logic             overflow;
  logic      [31:0] result_nxt;
  fp_flags_t        flags_nxt;

  always_comb begin
    overflow          = exp_overflow10_r || rounded_r[31] || (rounded_r[30:23] == '1);

    flags_nxt         = '0;
    flags_nxt.invalid = invalid_r[10];
    if (special_r[10]) begin
      result_nxt = special_nan_r[10] ? CANONICAL_NAN : {special_sign_r[10], INFINITY[30:0]};
    end else if (exact_zero_r[10]) begin
      result_nxt = {sign_r[10], 31'(0)};
    end else if (overflow) begin
      result_nxt         = {sign_r[10], INFINITY[30:0]};
      flags_nxt.overflow = 1'b1;
      flags_nxt.inexact  = 1'b1;
    end else begin
      result_nxt          = {sign_r[10], rounded_r[30:0]};
      flags_nxt.underflow = tiny_r && inexact_r;
      flags_nxt.inexact   = inexact_r;
    end
  end

  logic [31:0] result_r;
  fp_flags_t flags_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[10]) begin
      result_r <= result_nxt;
      flags_r  <= flags_nxt;
    end
  end

  assign o_valid  = valid_r[FMA_LATENCY];
  assign o_result = result_r;
  assign o_flags  = flags_r;

  // ASSERTIONS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid));

  a_no_divide_by_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !o_flags.div_zero);

  a_nan_canonical :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && (o_result[30:23] == '1) && (o_result[22:0] != '0) |-> o_result == CANONICAL_NAN);

`ifndef SYNTHESIS
  yf_delay_check #(
      .CYCLES(FMA_LATENCY)
  ) u_latency (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_cause (i_valid),
      .i_effect(o_valid)
  );

  yf_delay_check #(
      .CYCLES(FMA_LATENCY)
  ) u_no_spurious_result (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_cause (!i_valid),
      .i_effect(!o_valid)
  );
`endif

endmodule
