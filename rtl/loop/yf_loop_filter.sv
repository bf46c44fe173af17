// Bilinear-transform carrier and code loop filters, one update per request.
module yf_loop_filter (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    input  logic signed [15:0] i_ep,          // 2^-16 cycle
    input  logic signed [15:0] i_ef,          // 2^-6 Hz
    input  logic signed [15:0] i_ec,          // 2^-14 chip
    input  logic        [31:0] i_c1p,
    input  logic        [31:0] i_c1f,
    input  logic        [31:0] i_c2p,
    input  logic        [31:0] i_c2f,
    input  logic        [31:0] i_c3p,
    input  logic        [31:0] i_c1c,
    input  logic        [31:0] i_c2c,
    input  logic signed [31:0] i_acc1,
    input  logic signed [31:0] i_acc2,
    input  logic signed [31:0] i_accc,
    input  logic signed [31:0] i_correction,  // false-lock step, 2^-42 cycle per sample
    output logic               o_valid,
    output logic signed [31:0] o_acc1,
    output logic signed [31:0] o_acc2,
    output logic signed [31:0] o_accc,
    output logic signed [31:0] o_car_corr,    // 2^-32 cycle per sample
    output logic signed [31:0] o_code_corr    // 2^-32 chip per sample
);

  localparam int unsigned STAGES = 9;

  function automatic logic signed [31:0] sat32(logic signed [33:0] value);
    if (value > 34'sh0_7FFF_FFFF) return 32'sh7FFF_FFFF;
    if (value < -34'sh0_8000_0000) return -32'sh8000_0000;
    return 32'(value);
  endfunction

  function automatic logic signed [31:0] add(logic signed [31:0] a, logic signed [31:0] b);
    return sat32(34'(a) + 34'(b));
  endfunction

  logic valid_r[STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < STAGES; s++) begin
        valid_r[s] <= 1'b0;
      end
    end else begin
      valid_r[0] <= i_valid;
      for (int s = 1; s < STAGES; s++) begin
        valid_r[s] <= valid_r[s-1];
      end
    end
  end

  // GAIN TERMS
  logic signed [31:0] t1p, t1f, t2p, t2f, t3p, t1c, t2c;

  yf_loop_gain u_gain_1p (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_error(i_ep),
      .i_gain (i_c1p),
      .o_term (t1p)
  );
  yf_loop_gain u_gain_1f (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_error(i_ef),
      .i_gain (i_c1f),
      .o_term (t1f)
  );
  yf_loop_gain u_gain_2p (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_error(i_ep),
      .i_gain (i_c2p),
      .o_term (t2p)
  );
  yf_loop_gain u_gain_2f (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_error(i_ef),
      .i_gain (i_c2f),
      .o_term (t2f)
  );
  yf_loop_gain u_gain_3p (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_error(i_ep),
      .i_gain (i_c3p),
      .o_term (t3p)
  );
  yf_loop_gain u_gain_1c (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_error(i_ec),
      .i_gain (i_c1c),
      .o_term (t1c)
  );
  yf_loop_gain u_gain_2c (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_error(i_ec),
      .i_gain (i_c2c),
      .o_term (t2c)
  );

  logic signed [31:0] acc1_1, acc2_1, accc_1, corr_1;
  logic signed [31:0] acc1_2, acc2_2, accc_2, corr_2;

  always_ff @(posedge i_clk) begin
    acc1_1 <= i_acc1;
    acc2_1 <= i_acc2;
    accc_1 <= i_accc;
    corr_1 <= i_correction;
    acc1_2 <= acc1_1;
    acc2_2 <= acc2_1;
    accc_2 <= accc_1;
    corr_2 <= corr_1;
  end

  // FIRST INTEGRATORS
  logic signed [31:0] inc1_3, sum2_3, accc_3, code_half_3, t3p_3, t2c_3, acc1_3, acc2_3, corr_3;

  always_ff @(posedge i_clk) begin
    inc1_3      <= add(t1p, t1f);
    sum2_3      <= add(t2p, t2f);
    accc_3      <= add(accc_2, t1c);
    code_half_3 <= add(accc_2, t1c >>> 1);
    t3p_3       <= t3p;
    t2c_3       <= t2c;
    acc1_3      <= acc1_2;
    acc2_3      <= acc2_2;
    corr_3      <= corr_2;
  end

  logic signed [31:0] acc1_4, v1_4, code_out_4, sum2_4, t3p_4, accc_4, acc2_4, corr_4;

  always_ff @(posedge i_clk) begin
    acc1_4     <= add(acc1_3, inc1_3);
    v1_4       <= add(acc1_3, inc1_3 >>> 1);
    code_out_4 <= add(code_half_3, t2c_3);
    sum2_4     <= sum2_3;
    t3p_4      <= t3p_3;
    accc_4     <= accc_3;
    acc2_4     <= acc2_3;
    corr_4     <= corr_3;
  end

  // SECOND INTEGRATOR
  logic signed [31:0] inc2_5, code_corr_5, t3p_5, acc1_5, accc_5, acc2_5, corr_5;

  always_ff @(posedge i_clk) begin
    inc2_5      <= add(v1_4, sum2_4);
    code_corr_5 <= 32'((34'(code_out_4) + 34'sd32768) >>> 16);
    t3p_5       <= t3p_4;
    acc1_5      <= acc1_4;
    accc_5      <= accc_4;
    acc2_5      <= acc2_4;
    corr_5      <= corr_4;
  end

  logic signed [31:0] acc2_6, half_6, t3p_6, acc1_6, accc_6, code_corr_6, corr_6;

  always_ff @(posedge i_clk) begin
    acc2_6      <= add(acc2_5, inc2_5);
    half_6      <= add(acc2_5, inc2_5 >>> 1);
    t3p_6       <= t3p_5;
    acc1_6      <= acc1_5;
    accc_6      <= accc_5;
    code_corr_6 <= code_corr_5;
    corr_6      <= corr_5;
  end

  // PROPORTIONAL PATH
  logic signed [31:0] out_7, acc2_7, acc1_7, accc_7, code_corr_7, corr_7;

  always_ff @(posedge i_clk) begin
    out_7       <= add(half_6, t3p_6);
    acc2_7      <= acc2_6;
    acc1_7      <= acc1_6;
    accc_7      <= accc_6;
    code_corr_7 <= code_corr_6;
    corr_7      <= corr_6;
  end

  // FALSE-LOCK STEP
  logic signed [31:0] out_8, acc2_8, acc1_8, accc_8, code_corr_8;

  always_ff @(posedge i_clk) begin
    out_8       <= add(out_7, corr_7);
    acc2_8      <= add(acc2_7, corr_7);
    acc1_8      <= acc1_7;
    accc_8      <= accc_7;
    code_corr_8 <= code_corr_7;
  end

  // OUTPUT
  always_ff @(posedge i_clk) begin
    o_car_corr  <= 32'((34'(out_8) + 34'sd512) >>> 10);
    o_acc2      <= acc2_8;
    o_acc1      <= acc1_8;
    o_accc      <= accc_8;
    o_code_corr <= code_corr_8;
  end

  assign o_valid = valid_r[STAGES-1];

  // ASSERTIONS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid));

endmodule
