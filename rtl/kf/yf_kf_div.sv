// Pipelined binary32 divider with a restoring radix-2 recurrence, one operation per cycle.
module yf_kf_div
  import yf_kf_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    input  logic      [31:0] i_a,
    input  logic      [31:0] i_b,
    output logic             o_valid,
    output logic      [31:0] o_result,
    output fp_flags_t        o_flags
);

  // FORMAT
  localparam int unsigned FRAC_W = 23;
  localparam int unsigned BEXP_W = 8;  // biased exponent field
  localparam int unsigned MAG_W = BEXP_W + FRAC_W;  // result without its sign
  localparam int unsigned SIG_W = FRAC_W + 1;
  localparam int unsigned QUOT_W = SIG_W + 1;  // significand and guard bit
  localparam int unsigned EXP_W = 11;  // signed biased exponent of the quotient
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned BIAS = 127;
  localparam int unsigned MAX_BEXP = 255;
  localparam int unsigned MAX_SHIFT = 31;

  localparam logic signed [EXP_W-1:0] EXP_OVERFLOW = EXP_W'(MAX_BEXP);
  localparam logic signed [EXP_W-1:0] SHIFT_LIMIT = EXP_W'(MAX_SHIFT);

  // STAGES
  // Operands, unpack, normalize and the first quotient bit take four stages,
  // then one stage per remaining quotient bit, then denormalize and round.
  localparam int unsigned STEPS = QUOT_W - 1;
  localparam int unsigned STAGES = 4 + STEPS + 2;

  if (STAGES != DIV_LATENCY) begin : g_latency_check
    $error("yf_kf_div has %0d stages, DIV_LATENCY is %0d", STAGES, DIV_LATENCY);
  end

  typedef enum logic [1:0] {
    KIND_FINITE = 2'd0,
    KIND_ZERO   = 2'd1,
    KIND_INF    = 2'd2,
    KIND_NAN    = 2'd3
  } kind_e;

  typedef struct packed {
    logic  sign;
    kind_e kind;
    logic  invalid;
    logic  div_zero;
  } head_t;

  // Range of the quotient, known from the exponent before the recurrence ends.
  // A quotient of two 24-bit significands never lies within half an ulp below
  // a power of two, so rounding never lifts a normal quotient into the next
  // binade, and overflow and tininess after rounding follow from the exponent.
  typedef struct packed {
    logic [SHIFT_W-1:0] shift;      // right shift that denormalizes a tiny quotient
    logic [BEXP_W-1:0]  exp_field;  // exponent field less the hidden bit
    logic               tiny;
    logic               overflow;
  } scale_t;

  // VALID PIPELINE
  logic [STAGES:1] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-1:1], i_valid};
    end
  end

  // OPERANDS
  logic [31:0] in_a_r;
  logic [31:0] in_b_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      in_a_r <= i_a;
      in_b_r <= i_b;
    end
  end

  // UNPACK
  function automatic logic [SHIFT_W-1:0] leading_zeros(input logic [SIG_W-1:0] value);
    leading_zeros = SHIFT_W'(SIG_W);
    for (int i = 0; i < SIG_W; i++) begin
      if (value[i]) begin
        leading_zeros = SHIFT_W'(SIG_W - 1 - i);
      end
    end
  endfunction

  logic  [BEXP_W-1:0] a_bexp;
  logic  [BEXP_W-1:0] b_bexp;
  logic  [FRAC_W-1:0] a_frac;
  logic  [FRAC_W-1:0] b_frac;
  logic               a_zero;
  logic               b_zero;
  logic               a_inf;
  logic               b_inf;
  logic               a_nan;
  logic               b_nan;
  logic               any_snan;
  head_t              unpack_head_nxt;

  assign a_bexp = in_a_r[30:23];
  assign b_bexp = in_b_r[30:23];
  assign a_frac = in_a_r[22:0];
  assign b_frac = in_b_r[22:0];
  assign a_zero = a_bexp == '0 && a_frac == '0;
  assign b_zero = b_bexp == '0 && b_frac == '0;
  assign a_inf = a_bexp == '1 && a_frac == '0;
  assign b_inf = b_bexp == '1 && b_frac == '0;
  assign a_nan = a_bexp == '1 && a_frac != '0;
  assign b_nan = b_bexp == '1 && b_frac != '0;
  assign any_snan = (a_nan && !a_frac[FRAC_W-1]) || (b_nan && !b_frac[FRAC_W-1]);

  always_comb begin
    unpack_head_nxt.sign     = in_a_r[31] ^ in_b_r[31];
    unpack_head_nxt.kind     = KIND_FINITE;
    unpack_head_nxt.invalid  = 1'b0;
    unpack_head_nxt.div_zero = 1'b0;
    if (a_nan || b_nan) begin
      unpack_head_nxt.kind    = KIND_NAN;
      unpack_head_nxt.invalid = any_snan;
    end else if ((a_inf && b_inf) || (a_zero && b_zero)) begin
      unpack_head_nxt.kind    = KIND_NAN;
      unpack_head_nxt.invalid = 1'b1;
    end else if (a_inf) begin
      unpack_head_nxt.kind = KIND_INF;
    end else if (b_zero) begin
      unpack_head_nxt.kind     = KIND_INF;
      unpack_head_nxt.div_zero = 1'b1;
    end else if (a_zero || b_inf) begin
      unpack_head_nxt.kind = KIND_ZERO;
    end
  end

  head_t               unpack_head_r;
  logic  [  SIG_W-1:0] unpack_sig_a_r;
  logic  [  SIG_W-1:0] unpack_sig_b_r;
  logic  [SHIFT_W-1:0] unpack_lz_a_r;
  logic  [SHIFT_W-1:0] unpack_lz_b_r;
  logic  [ BEXP_W-1:0] unpack_exp_a_r;  // 1 for a subnormal
  logic  [ BEXP_W-1:0] unpack_exp_b_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      unpack_head_r  <= unpack_head_nxt;
      unpack_sig_a_r <= {a_bexp != '0, a_frac};
      unpack_sig_b_r <= {b_bexp != '0, b_frac};
      unpack_lz_a_r  <= leading_zeros({a_bexp != '0, a_frac});
      unpack_lz_b_r  <= leading_zeros({b_bexp != '0, b_frac});
      unpack_exp_a_r <= (a_bexp == '0) ? BEXP_W'(1) : a_bexp;
      unpack_exp_b_r <= (b_bexp == '0) ? BEXP_W'(1) : b_bexp;
    end
  end

  // NORMALIZE
  head_t                   norm_head_r;
  logic        [SIG_W-1:0] norm_sig_a_r;
  logic        [SIG_W-1:0] norm_sig_b_r;
  logic signed [EXP_W-1:0] norm_exp_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[2]) begin
      norm_head_r <= unpack_head_r;
      norm_sig_a_r <= unpack_sig_a_r << unpack_lz_a_r;
      norm_sig_b_r <= unpack_sig_b_r << unpack_lz_b_r;
      norm_exp_r   <= EXP_W'(unpack_exp_a_r) - EXP_W'(unpack_exp_b_r) + EXP_W'(unpack_lz_b_r)
                      - EXP_W'(unpack_lz_a_r) + EXP_W'(BIAS);
    end
  end

  // FIRST QUOTIENT BIT
  // The dividend is doubled when its significand is below the divisor's, so
  // the quotient lies in [1, 2) and its leading bit is always one.
  logic [  SIG_W:0] once_diff;
  logic [SIG_W-1:0] twice_diff;  // used only when it fits
  logic             a_below_b;

  assign once_diff  = {1'b0, norm_sig_a_r} - {1'b0, norm_sig_b_r};
  assign twice_diff = {norm_sig_a_r[SIG_W-2:0], 1'b0} - norm_sig_b_r;
  assign a_below_b  = once_diff[SIG_W];

  head_t                   head_r      [STEPS+1];
  logic        [SIG_W-1:0] rem_r       [STEPS+1];  // partial remainder, below the divisor
  logic        [SIG_W-1:0] divisor_r   [STEPS+1];
  logic signed [EXP_W-1:0] first_exp_r;
  scale_t                  scale_r     [1:STEPS];

  always_ff @(posedge i_clk) begin
    if (valid_r[3]) begin
      head_r[0]    <= norm_head_r;
      rem_r[0]     <= a_below_b ? twice_diff : once_diff[SIG_W-1:0];
      divisor_r[0] <= norm_sig_b_r;
      first_exp_r  <= a_below_b ? norm_exp_r - EXP_W'(1) : norm_exp_r;
    end
  end

  // QUOTIENT RANGE
  logic signed [EXP_W-1:0] denorm_shift;
  scale_t                  scale_nxt;

  assign denorm_shift = EXP_W'(1) - first_exp_r;

  always_comb begin
    scale_nxt.tiny     = first_exp_r <= 0;
    scale_nxt.overflow = first_exp_r >= EXP_OVERFLOW;
    if (first_exp_r > 0) begin
      scale_nxt.shift     = '0;
      scale_nxt.exp_field = BEXP_W'(first_exp_r - EXP_W'(1));
    end else begin
      scale_nxt.shift     = SHIFT_W'(denorm_shift);
      scale_nxt.exp_field = '0;
      if (denorm_shift > SHIFT_LIMIT) begin
        scale_nxt.shift = SHIFT_W'(MAX_SHIFT);
      end
    end
  end

  // RECURRENCE
  for (genvar j = 0; j < STEPS; j++) begin : g_step
    logic   [SIG_W+1:0] trial;
    logic               bit_set;
    scale_t             scale_in;
    logic   [      j:0] bits_nxt;
    logic   [      j:0] bits_r;  // quotient bits below the leading one

    assign trial   = {1'b0, rem_r[j], 1'b0} - {2'b0, divisor_r[j]};
    assign bit_set = !trial[SIG_W+1];

    if (j == 0) begin : g_first
      assign scale_in = scale_nxt;
      assign bits_nxt = bit_set;
    end else begin : g_next
      assign scale_in = scale_r[j];
      assign bits_nxt = {g_step[j-1].bits_r, bit_set};
    end

    always_ff @(posedge i_clk) begin
      if (valid_r[4+j]) begin
        head_r[j+1]    <= head_r[j];
        divisor_r[j+1] <= divisor_r[j];
        scale_r[j+1]   <= scale_in;
        bits_r         <= bits_nxt;
        rem_r[j+1]     <= bit_set ? trial[SIG_W-1:0] : {rem_r[j][SIG_W-2:0], 1'b0};
      end
    end
  end

  // DENORMALIZE
  // Bits shifted out of a tiny quotient join the sticky bit, so the result is
  // rounded once, at its own precision.
  logic   [QUOT_W-1:0] final_quot;
  scale_t              final_scale;
  logic                shifted_out;

  assign final_quot  = {1'b1, g_step[STEPS-1].bits_r};
  assign final_scale = scale_r[STEPS];
  assign shifted_out = |(final_quot & ~({QUOT_W{1'b1}} << final_scale.shift));

  head_t              denorm_head_r;
  logic  [BEXP_W-1:0] denorm_exp_field_r;
  logic               denorm_overflow_r;
  logic  [QUOT_W-1:0] denorm_sig_r;  // guard bit in bit 0
  logic               denorm_sticky_r;
  logic               denorm_tiny_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[STAGES-2]) begin
      denorm_head_r      <= head_r[STEPS];
      denorm_exp_field_r <= final_scale.exp_field;
      denorm_overflow_r  <= final_scale.overflow;
      denorm_sig_r       <= final_quot >> final_scale.shift;
      denorm_sticky_r    <= shifted_out || rem_r[STEPS] != '0;
      denorm_tiny_r      <= final_scale.tiny;
    end
  end

  // ROUND
  // The hidden bit adds into the exponent field, so a subnormal that rounds
  // up to 2^-126 comes out as the smallest normal.
  logic                  guard;
  logic                  round_up;
  logic                  inexact;
  logic      [MAG_W-1:0] magnitude;
  logic      [     31:0] result_nxt;
  fp_flags_t             flags_nxt;

  assign guard = denorm_sig_r[0];
  assign round_up = guard && (denorm_sticky_r || denorm_sig_r[1]);
  assign inexact = guard || denorm_sticky_r;
  assign magnitude = {denorm_exp_field_r, FRAC_W'(0)} + MAG_W'(denorm_sig_r[QUOT_W-1:1])
                     + MAG_W'(round_up);

  always_comb begin
    flags_nxt          = '0;
    flags_nxt.invalid  = denorm_head_r.invalid;
    flags_nxt.div_zero = denorm_head_r.div_zero;
    case (denorm_head_r.kind)
      KIND_NAN:  result_nxt = CANONICAL_NAN;
      KIND_INF:  result_nxt = {denorm_head_r.sign, {BEXP_W{1'b1}}, {FRAC_W{1'b0}}};
      KIND_ZERO: result_nxt = {denorm_head_r.sign, MAG_W'(0)};
      default: begin
        if (denorm_overflow_r) begin
          result_nxt = {denorm_head_r.sign, {BEXP_W{1'b1}}, {FRAC_W{1'b0}}};
        end else begin
          result_nxt = {denorm_head_r.sign, magnitude};
        end
        flags_nxt.overflow  = denorm_overflow_r;
        flags_nxt.underflow = denorm_tiny_r && inexact;
        flags_nxt.inexact   = inexact || denorm_overflow_r;
      end
    endcase
  end

  logic [31:0] result_r;
  fp_flags_t flags_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[STAGES-1]) begin
      result_r <= result_nxt;
      flags_r  <= flags_nxt;
    end
  end

  assign o_valid  = valid_r[STAGES];
  assign o_result = result_r;
  assign o_flags  = flags_r;

  // ASSERTIONS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid));

  a_result_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(
      {o_result, o_flags}
  ));

  a_canonical_nan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && o_result[30:23] == '1 && o_result[22:0] != '0 |-> o_result == CANONICAL_NAN);

`ifndef SYNTHESIS
  yf_delay_check #(
      .CYCLES(DIV_LATENCY)
  ) u_latency (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_cause (i_valid),
      .i_effect(o_valid)
  );

  yf_delay_check #(
      .CYCLES(DIV_LATENCY)
  ) u_no_extra_result (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_cause (!i_valid),
      .i_effect(!o_valid)
  );
`endif

endmodule
