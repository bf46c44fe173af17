// Loop discriminators: normalization, CORDIC, code and lock quotients, powers, phase and frequency errors.
module yf_loop_disc
  import yf_pkg::*;
  import yf_loop_pkg::*;
  import yf_loop_tables_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic        [LIVE_W-1:0] i_live,           // request schedule
    input  logic                     i_fire,           // request taken
    input  item_t                    i_req,
    input  logic                     i_costas,
    input  logic        [      15:0] i_fll_gain,
    input  logic        [      15:0] i_eml_gain,
    input  logic                     i_no_pairs,       // both FLL sums of the request zero
    output logic signed [      15:0] o_phase_err,      // 2^-16 cycle
    output logic signed [      31:0] o_freq_err,       // 2^-16 Hz
    output logic signed [      15:0] o_ef,             // 2^-6 Hz
    output logic signed [      15:0] o_code_err,       // 2^-14 chip
    output logic        [      14:0] o_lock_quotient,
    output logic                     o_lock_negative,
    output logic        [      31:0] o_pp,             // prompt power
    output logic        [      31:0] o_pn,             // noise power
    output logic signed [       6:0] o_power_shift     // normalization shift of the powers
);

  localparam int unsigned CORDIC_LATENCY = CORDIC_STEPS + 1;

  // INTERVAL SUMS
  logic signed [BSUM_W-1:0] sums_el_r[4];
  logic signed [BSUM_W-1:0] sums_p_r [2];
  logic signed [BSUM_W-1:0] sums_pn_r[4];
  logic signed [BSUM_W-1:0] sums_f_r [2];

  always_ff @(posedge i_clk) begin
    if (i_fire) begin
      sums_el_r[0] <= i_req.sums[CORR_E].i;
      sums_el_r[1] <= i_req.sums[CORR_E].q;
      sums_el_r[2] <= i_req.sums[CORR_L].i;
      sums_el_r[3] <= i_req.sums[CORR_L].q;
      sums_p_r[0]  <= i_req.sums[CORR_P].i;
      sums_p_r[1]  <= i_req.sums[CORR_P].q;
      sums_pn_r[0] <= i_req.sums[CORR_P].i;
      sums_pn_r[1] <= i_req.sums[CORR_P].q;
      sums_pn_r[2] <= i_req.sums[CORR_N].i;
      sums_pn_r[3] <= i_req.sums[CORR_N].q;
      sums_f_r[0]  <= i_req.fll_cross;
      sums_f_r[1]  <= i_req.fll_dot;
    end
  end

  // NORMALIZATION
  logic signed [31:0] norm_el[4];
  logic signed [31:0] norm_p[2];
  logic signed [31:0] norm_pn[4];
  logic signed [31:0] norm_f[2];
  logic signed [6:0] shift_pn;
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [6:0] shift_el, shift_p, shift_f;  // only group PN needs its shift
  /* verilator lint_on UNUSEDSIGNAL */
  logic norm_valid_el, norm_valid_p, norm_valid_pn, norm_valid_f;

  yf_loop_norm #(
      .COUNT(4),
      .IN_W (BSUM_W)
  ) u_norm_el (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_live[A_NORM]),
      .i_values(sums_el_r),
      .o_valid(norm_valid_el),
      .o_values(norm_el),
      .o_shift(shift_el)
  );

  yf_loop_norm #(
      .COUNT(2),
      .IN_W (BSUM_W)
  ) u_norm_p (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_live[A_NORM]),
      .i_values(sums_p_r),
      .o_valid(norm_valid_p),
      .o_values(norm_p),
      .o_shift(shift_p)
  );

  yf_loop_norm #(
      .COUNT(4),
      .IN_W (BSUM_W)
  ) u_norm_pn (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_live[A_NORM]),
      .i_values(sums_pn_r),
      .o_valid(norm_valid_pn),
      .o_values(norm_pn),
      .o_shift(shift_pn)
  );

  yf_loop_norm #(
      .COUNT(2),
      .IN_W (BSUM_W)
  ) u_norm_f (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_live[A_NORM]),
      .i_values(sums_f_r),
      .o_valid(norm_valid_f),
      .o_values(norm_f),
      .o_shift(shift_f)
  );

  // CORDIC ISSUE
  logic cordic_in_valid;
  logic signed [31:0] cordic_x, cordic_y;
  logic        cordic_valid;
  logic [31:0] cordic_z;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] cordic_magnitude;  // the two low bits are dropped
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    cordic_in_valid = 1'b1;
    cordic_x        = '0;
    cordic_y        = '0;
    if (i_live[A_ISSUE_E]) begin
      cordic_x = norm_el[0];
      cordic_y = norm_el[1];
    end else if (i_live[A_ISSUE_L]) begin
      cordic_x = norm_el[2];
      cordic_y = norm_el[3];
    end else if (i_live[A_ISSUE_P]) begin
      cordic_x = norm_p[0];
      cordic_y = norm_p[1];
    end else if (i_live[A_ISSUE_F]) begin
      cordic_x = norm_f[1];
      cordic_y = norm_f[0];
    end else begin
      cordic_in_valid = 1'b0;
    end
  end

  yf_loop_cordic u_cordic (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(cordic_in_valid),
      .i_x(cordic_x),
      .i_y(cordic_y),
      .o_valid(cordic_valid),
      .o_angle(cordic_z),
      .o_magnitude(cordic_magnitude)
  );

  logic [29:0] mag_e_r, mag_l_r;  // magnitudes >> 2
  logic [31:0] angle_p_r, angle_f_r;

  always_ff @(posedge i_clk) begin
    if (i_live[A_ISSUE_E+CORDIC_LATENCY]) mag_e_r <= cordic_magnitude[31:2];
    if (i_live[A_ISSUE_L+CORDIC_LATENCY]) mag_l_r <= cordic_magnitude[31:2];
    if (i_live[A_ISSUE_P+CORDIC_LATENCY]) angle_p_r <= cordic_z;
    if (i_live[A_ISSUE_F+CORDIC_LATENCY]) angle_f_r <= cordic_z;
  end

  // LOCK METRIC TERMS
  logic signed [15:0] lock_i, lock_q;
  logic [31:0] lock_ii_r, lock_qq_r;
  logic signed [31:0] lock_num_r;
  logic        [31:0] lock_den_r;

  assign lock_i = 16'(norm_p[0] >>> 14);
  assign lock_q = 16'(norm_p[1] >>> 14);

  always_ff @(posedge i_clk) begin
    if (i_live[A_LOCK_SQUARES]) begin
      lock_ii_r <= 32'(lock_i * lock_i);
      lock_qq_r <= 32'(lock_q * lock_q);
    end
    if (i_live[A_LOCK_TERMS]) begin
      lock_num_r <= $signed(lock_ii_r) - $signed(lock_qq_r);
      lock_den_r <= lock_ii_r + lock_qq_r;
    end
  end

  logic        lock_div_valid;
  logic [14:0] lock_quotient;
  logic        lock_negative;

  yf_loop_div #(
      .FRAC(14)
  ) u_lock_div (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_live[A_LOCK_DIV]),
      .i_num(lock_num_r),
      .i_den(lock_den_r),
      .o_valid(lock_div_valid),
      .o_quotient(lock_quotient),
      .o_negative(lock_negative)
  );

  // POWERS
  logic signed [15:0] power_v   [4];
  logic        [31:0] power_sq_r[4];
  logic signed [6:0] power_shift_r, power_shift_2_r;
  logic [31:0] pp_r, pn_r;

  always_comb begin
    for (int j = 0; j < 4; j++) begin
      power_v[j] = 16'(norm_pn[j] >>> 13);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_live[A_POWER_SQUARES]) begin
      for (int j = 0; j < 4; j++) begin
        power_sq_r[j] <= 32'(power_v[j] * power_v[j]);
      end
      power_shift_r <= shift_pn;
    end
    if (i_live[A_POWERS]) begin
      pp_r            <= power_sq_r[0] + power_sq_r[1];
      pn_r            <= power_sq_r[2] + power_sq_r[3];
      power_shift_2_r <= power_shift_r;
    end
  end

  // EARLY MINUS LATE
  logic signed [31:0] eml_num_r;
  logic        [31:0] eml_den_r;
  logic               eml_div_valid;
  logic        [15:0] eml_quotient;
  logic               eml_negative;

  always_ff @(posedge i_clk) begin
    if (i_live[A_EML]) begin
      eml_num_r <= $signed({2'b0, mag_e_r}) - $signed({2'b0, mag_l_r});
      eml_den_r <= {2'b0, mag_e_r} + {2'b0, mag_l_r};
    end
  end

  yf_loop_div #(
      .FRAC(15)
  ) u_eml_div (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_live[A_EML_DIV]),
      .i_num(eml_num_r),
      .i_den(eml_den_r),
      .o_valid(eml_div_valid),
      .o_quotient(eml_quotient),
      .o_negative(eml_negative)
  );

  // PHASE AND FREQUENCY
  logic        [31:0] phase_angle;
  logic        [31:0] freq_angle;
  logic        [15:0] phase_round;
  logic        [15:0] freq_round;
  logic signed [15:0] phase_err_r;
  logic signed [15:0] theta_r;
  logic signed [31:0] freq_product_r;
  logic signed [31:0] freq_err_r;
  logic signed [15:0] ef_r;
  logic signed [31:0] ef_wide;

  assign phase_angle = i_costas ? {angle_p_r[30], angle_p_r[30:0]} : angle_p_r;
  assign phase_round = 16'((phase_angle + 32'h8000) >> 16);
  assign freq_angle  = i_costas ? {angle_f_r[30], angle_f_r[30:0]} : angle_f_r;
  assign freq_round  = 16'((freq_angle + 32'h8000) >> 16);
  assign ef_wide     = (freq_err_r + 32'sd512) >>> 10;

  always_ff @(posedge i_clk) begin
    if (i_live[A_ANGLES]) begin
      phase_err_r <= phase_round;
      // An interval without a prompt pair has no frequency measurement, and the CORDIC of
      // (0, 0) would report a large false angle.
      theta_r     <= i_no_pairs ? '0 : freq_round;
    end
    if (i_live[A_FREQ_PRODUCT]) begin
      freq_product_r <= theta_r * $signed({1'b0, i_fll_gain});
    end
    if (i_live[A_FREQ]) begin
      freq_err_r <= (freq_product_r + 32'sd8) >>> 4;
    end
    if (i_live[A_EF]) begin
      if (ef_wide > 32'sd32767) ef_r <= 16'sh7FFF;
      else if (ef_wide < -32'sd32768) ef_r <= -16'sh8000;
      else ef_r <= 16'(ef_wide);
    end
  end

  // CODE ERROR
  logic        [31:0] code_product_r;
  logic signed [15:0] code_err_r;
  logic        [31:0] code_round;

  assign code_round = (code_product_r + 32'h8000) >> 16;

  always_ff @(posedge i_clk) begin
    if (i_live[A_CODE_PRODUCT]) begin
      code_product_r <= eml_quotient * i_eml_gain;
    end
    if (i_live[A_CODE]) begin
      if (code_round > 32'd32767) begin
        code_err_r <= eml_negative ? -16'sd32767 : 16'sd32767;
      end else begin
        code_err_r <= eml_negative ? -16'(code_round) : 16'(code_round);
      end
    end
  end

  // OUTPUTS
  assign o_phase_err     = phase_err_r;
  assign o_freq_err      = freq_err_r;
  assign o_ef            = ef_r;
  assign o_code_err      = code_err_r;
  assign o_lock_quotient = lock_quotient;
  assign o_lock_negative = lock_negative;
  assign o_pp            = pp_r;
  assign o_pn            = pn_r;
  assign o_power_shift   = power_shift_2_r;

  // The request fields other than the sums are the unit's.
  logic unused;
  assign unused = ^{i_req};

  // ASSERTIONS
  a_cordic_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_live[A_ISSUE_E+CORDIC_LATENCY] |-> cordic_valid);

  a_dividers_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_live[A_EML_DIV_OUT] || eml_div_valid) && (!i_live[A_LOCK_DIV+16] || lock_div_valid));

  a_normalized_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_live[A_ISSUE_E] |-> norm_valid_el && norm_valid_p && norm_valid_pn && norm_valid_f);

endmodule
