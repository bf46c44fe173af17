// Two adaptive complex notch filters in series, one sample per eight cycles on one complex multiplier.
module yf_cond_notch #(
    parameter int unsigned Y_W = 18,
    parameter int unsigned NUM_NOTCH = 2,
    parameter int unsigned POWER_W = 16
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    // configuration
    input  logic        [NUM_NOTCH-1:0]              i_enable,
    input  logic        [NUM_NOTCH-1:0][        3:0] i_radius_shift,
    input  logic        [NUM_NOTCH-1:0][        4:0] i_step_shift,
    input  logic        [NUM_NOTCH-1:0]              i_freq_write,
    input  logic        [         31:0]              i_freq_wdata,
    output logic        [NUM_NOTCH-1:0][       31:0] o_freq,
    // input sample, taken when valid and ready
    input  logic                                     i_valid,
    output logic                                     o_ready,
    input  logic                                     i_blank,
    input  logic signed [      Y_W-1:0]              i_y_i,
    input  logic signed [      Y_W-1:0]              i_y_q,
    // filtered sample, held until taken
    output logic                                     o_valid,
    output logic signed [      Y_W-1:0]              o_y_i,
    output logic signed [      Y_W-1:0]              o_y_q,
    output logic        [NUM_NOTCH-1:0][POWER_W-1:0] o_power,
    input  logic                                     i_take,
    output logic                                     o_busy
);

  localparam int unsigned MUL_W = 16;  // multiplier operands
  localparam int unsigned PRODUCT_W = 2 * MUL_W;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int unsigned ROUND_SHIFT = 12;
  localparam int unsigned POWER_SHIFT = 16;
  localparam int unsigned OPERAND_SHIFT = Y_W - MUL_W;
  localparam int unsigned LAST_PHASE = 7;

  if (NUM_NOTCH != 2 || Y_W != 18) begin : g_size_check
    $error("yf_cond_notch schedules exactly two notches on 18-bit samples");
  end

  typedef logic signed [Y_W-1:0] value_t;
  typedef logic signed [MUL_W-1:0] operand_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // SCHEDULE
  // Phase 0 follows the accepting edge. Notch 1 subtracts at the accept and
  // notch 2 in phase 0. The squares use the multiplier in phase 0, notch 1's
  // rotation in phase 4 and notch 2's in phase 5, so notch 1's estimate is
  // ready in phase 7 and notch 2's at the next accept, which it first needs in
  // the phase 0 after it.
  logic       run_r;
  logic [2:0] phase_r;
  logic       accept;
  logic       free;
  // Phases 2 and 3 act only inside the rotation pipeline, which runs freely.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [7:0] step;  // one-hot phase of the running sample
  /* verilator lint_on UNUSEDSIGNAL */

  assign free    = !run_r || 32'(phase_r) == LAST_PHASE;
  assign o_ready = free && (!o_valid || i_take);
  assign accept  = i_valid && o_ready;
  assign o_busy  = run_r || o_valid;

  always_comb begin
    step = '0;
    if (run_r) begin
      step[phase_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r   <= 1'b0;
      phase_r <= '0;
    end else if (accept) begin
      run_r   <= 1'b1;
      phase_r <= '0;
    end else if (run_r) begin
      run_r   <= 32'(phase_r) != LAST_PHASE;
      phase_r <= phase_r + 1'b1;
    end
  end

  // ARITHMETIC HELPERS
  function automatic value_t saturate(logic signed [Y_W+2:0] value);
    if (value > (Y_W + 3)'(2 ** (Y_W - 1) - 1)) begin
      return value_t'(2 ** (Y_W - 1) - 1);
    end else if (value < -(Y_W + 3)'(2 ** (Y_W - 1))) begin
      return value_t'(-(2 ** (Y_W - 1)));
    end
    return value[Y_W-1:0];
  endfunction

  function automatic value_t subtract(value_t value, value_t estimate);
    return saturate((Y_W + 3)'(value) - (Y_W + 3)'(estimate));
  endfunction

  // the step times -g/2 of the sign-sign rule, so -1, 0 or +1 times it
  function automatic logic [31:0] freq_step(value_t out_i, value_t out_q, value_t est_i,
                                            value_t est_q, logic [4:0] shift);
    logic minus_a;
    logic minus_b;
    minus_a = out_i[Y_W-1] ^ est_q[Y_W-1];
    minus_b = out_q[Y_W-1] ^ est_i[Y_W-1];
    if (!minus_a && minus_b) begin
      return -(32'd1 << shift);
    end else if (minus_a && !minus_b) begin
      return 32'd1 << shift;
    end
    return '0;
  endfunction

  // e + floor(y' / 2^p), which lies between e and y' and never overflows
  function automatic value_t leak(value_t estimate, value_t out, logic [3:0] shift);
    return estimate + (out >>> shift);
  endfunction

  // STATE
  value_t        est_i_r  [NUM_NOTCH];
  value_t        est_q_r  [NUM_NOTCH];
  logic   [31:0] freq_r   [NUM_NOTCH];

  // SUBTRACTION
  logic          blank_r;
  value_t        out1_i_r;
  value_t        out1_q_r;
  value_t        out2_i_r;
  value_t        out2_q_r;

  always_ff @(posedge i_clk) begin
    if (accept) begin
      blank_r  <= i_blank;
      out1_i_r <= i_blank ? '0 : subtract(i_y_i, est_i_r[0]);
      out1_q_r <= i_blank ? '0 : subtract(i_y_q, est_q_r[0]);
    end
    if (step[0]) begin
      out2_i_r <= blank_r ? '0 : subtract(out1_i_r, est_i_r[1]);
      out2_q_r <= blank_r ? '0 : subtract(out1_q_r, est_q_r[1]);
    end
  end

  assign o_y_i = out2_i_r;
  assign o_y_q = out2_q_r;

  // FREQUENCY UPDATE
  logic [31:0] freq_nxt[NUM_NOTCH];
  logic        adapt   [NUM_NOTCH];

  assign freq_nxt[0] = freq_r[0] + freq_step(
      out1_i_r, out1_q_r, est_i_r[0], est_q_r[0], i_step_shift[0]
  );
  assign freq_nxt[1] = freq_r[1] + freq_step(
      out2_i_r, out2_q_r, est_i_r[1], est_q_r[1], i_step_shift[1]
  );
  assign adapt[0] = step[0] && i_enable[0] && !blank_r;
  assign adapt[1] = step[1] && i_enable[1] && !blank_r;

  for (genvar n = 0; n < NUM_NOTCH; n++) begin : g_freq
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        freq_r[n] <= '0;
      end else if (i_freq_write[n]) begin
        freq_r[n] <= i_freq_wdata;
      end else if (adapt[n]) begin
        freq_r[n] <= freq_nxt[n];
      end
    end
    assign o_freq[n] = freq_r[n];
  end

  // LEAKAGE
  value_t leak_i_r[NUM_NOTCH];
  value_t leak_q_r[NUM_NOTCH];

  always_ff @(posedge i_clk) begin
    if (step[0]) begin
      leak_i_r[0] <= leak(est_i_r[0], out1_i_r, i_radius_shift[0]);
      leak_q_r[0] <= leak(est_q_r[0], out1_q_r, i_radius_shift[0]);
    end
    if (step[1]) begin
      leak_i_r[1] <= leak(est_i_r[1], out2_i_r, i_radius_shift[1]);
      leak_q_r[1] <= leak(est_q_r[1], out2_q_r, i_radius_shift[1]);
    end
  end

  // ROTATION
  // Notch 1 presents its frequency in phase 1 and notch 2 in phase 2, and
  // their rotations arrive in phase 4 and 5.
  logic [12:0] freq_top;
  operand_t    rot_i;
  operand_t    rot_q;

  assign freq_top = step[1] ? freq_r[0][31:19] : freq_r[1][31:19];

  yf_cond_rotation u_rotation (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_freq_top(freq_top),
      .o_rot_i   (rot_i),
      .o_rot_q   (rot_q)
  );

  // COMPLEX MULTIPLIER
  // Four 16x16 products per use: the squares of both estimates in phase 0,
  // then (A_I S_I, A_Q S_Q, A_I S_Q, A_Q S_I) for notch 1 and notch 2.
  operand_t mul_a    [4];
  operand_t mul_b    [4];
  product_t product_r[4];
  operand_t scaled_i;
  operand_t scaled_q;

  assign scaled_i = operand_t'(step[4] ? leak_i_r[0] >>> OPERAND_SHIFT : leak_i_r[1] >>> OPERAND_SHIFT);
  assign scaled_q = operand_t'(step[4] ? leak_q_r[0] >>> OPERAND_SHIFT : leak_q_r[1] >>> OPERAND_SHIFT);

  always_comb begin
    if (step[0]) begin
      mul_a[0] = operand_t'(est_i_r[0] >>> OPERAND_SHIFT);
      mul_a[1] = operand_t'(est_q_r[0] >>> OPERAND_SHIFT);
      mul_a[2] = operand_t'(est_i_r[1] >>> OPERAND_SHIFT);
      mul_a[3] = operand_t'(est_q_r[1] >>> OPERAND_SHIFT);
      mul_b    = mul_a;
    end else begin
      mul_a[0] = rot_i;
      mul_b[0] = scaled_i;
      mul_a[1] = rot_q;
      mul_b[1] = scaled_q;
      mul_a[2] = rot_i;
      mul_b[2] = scaled_q;
      mul_a[3] = rot_q;
      mul_b[3] = scaled_i;
    end
  end

  always_ff @(posedge i_clk) begin
    if (step[0] || step[4] || step[5]) begin
      for (int k = 0; k < 4; k++) begin
        product_r[k] <= mul_a[k] * mul_b[k];
      end
    end
  end

  // REMOVED POWER
  // Each square is at most 2^30, so the unsigned sum of two holds q in [31:16].
  logic        valid_r;
  logic [31:0] power_sum[NUM_NOTCH];

  assign power_sum[0] = 32'(product_r[0]) + 32'(product_r[1]);
  assign power_sum[1] = 32'(product_r[2]) + 32'(product_r[3]);

  always_ff @(posedge i_clk) begin
    if (step[1]) begin
      for (int n = 0; n < NUM_NOTCH; n++) begin
        o_power[n] <= power_sum[n][POWER_SHIFT+POWER_W-1:POWER_SHIFT];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else if (step[1]) begin
      valid_r <= 1'b1;
    end else if (i_take) begin
      valid_r <= 1'b0;
    end
  end

  assign o_valid = valid_r;

  // ROTATED SUMS
  sum_t sum_i_r;
  sum_t sum_q_r;

  always_ff @(posedge i_clk) begin
    if (step[5] || step[6]) begin
      sum_i_r <= sum_t'(product_r[0]) - sum_t'(product_r[1]);
      sum_q_r <= sum_t'(product_r[2]) + sum_t'(product_r[3]);
    end
  end

  // ESTIMATE UPDATE
  // The sums stay within 2^31, so the top bits of the rounded value only copy its sign.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic value_t round_estimate(sum_t sum);
    logic signed [SUM_W:0] wide;
    wide = ((SUM_W + 1)'(sum) + (SUM_W + 1)'(2 ** (ROUND_SHIFT - 1))) >>> ROUND_SHIFT;
    return saturate(wide[Y_W+2:0]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar n = 0; n < NUM_NOTCH; n++) begin : g_estimate
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !i_enable[n]) begin
        est_i_r[n] <= '0;
        est_q_r[n] <= '0;
      end else if (step[6+n]) begin
        est_i_r[n] <= round_estimate(sum_i_r);
        est_q_r[n] <= round_estimate(sum_q_r);
      end
    end
  end

  // ASSERTIONS
  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_take |=> o_valid && $stable(
      o_y_i
  ) && $stable(
      o_y_q
  ) && $stable(
      o_power
  ));

  a_disabled_estimate_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_enable[0] |=> est_i_r[0] == '0 && est_q_r[0] == '0);

  a_disabled_estimate_zero_2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_enable[1] |=> est_i_r[1] == '0 && est_q_r[1] == '0);

`ifndef SYNTHESIS
  yf_gap_check #(
      .CYCLES(7)
  ) u_accept_spacing (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_trigger(accept),
      .i_event  (accept)
  );

`ifdef VERILATOR
  // Under Verilator the check reads a shift register of the accepted samples instead of a delay in
  // a sequence, which it runs as a state machine at a high cost every cycle. Like its own
  // sequences, the register takes the reset as sampled at the clock edge.
  logic [2:0] accepted_r;  // samples accepted in the last three cycles

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_r <= '0;
    end else begin
      accepted_r <= {accepted_r[1:0], accept};
    end
  end

  a_result_before_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_rst_n && ((accepted_r[1] && o_valid) || (accepted_r[2] && !o_valid))));
`else
  a_result_before_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |=> ##1 !o_valid ##1 o_valid);
`endif
`endif

endmodule
