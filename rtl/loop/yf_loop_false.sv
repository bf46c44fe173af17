// False-lock check: nearest multiple of 1/(2T), its loss and the carrier step.
module yf_loop_false
  import yf_loop_tables_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    input  logic signed [15:0] i_ef,     // 2^-6 Hz
    input  logic        [15:0] i_two_t,  // 2^-16 s
    input  logic        [15:0] i_tol,    // 2^-16 of a step
    input  logic        [31:0] i_step,   // 2^-42 cycle per sample
    output logic               o_flag,
    output logic signed [ 7:0] o_k,
    output logic        [15:0] o_atten,  // 0.01 dB
    output logic signed [31:0] o_step    // correction, 2^-42 cycle per sample
);

  // The configuration is read over the three cycles after i_valid, so the
  // caller holds it that long.
  logic [3:0] stage_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
    end else begin
      stage_r <= {stage_r[2:0], i_valid};
    end
  end

  logic signed [32:0] false_product_r;
  logic signed [32:0] false_shifted;
  logic signed [10:0] false_nearest_r;
  logic signed [21:0] false_dist_r;
  logic signed [25:0] step_low_r;
  logic signed [25:0] step_high_r;
  logic signed [ 8:0] false_j;
  logic signed [25:0] step_top;
  logic signed [22:0] tolerance;

  assign false_shifted = false_product_r + 33'sd2097152;
  assign tolerance     = $signed({1'b0, i_tol, 6'b0});
  assign step_top      = step_high_r + (step_low_r >>> 16);
  assign false_j       = o_flag ? -9'(o_k) : 9'sd0;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      false_product_r <= i_ef * $signed({1'b0, i_two_t});
    end
    if (stage_r[0]) begin
      false_nearest_r <= 11'(false_shifted >>> 22);
      false_dist_r    <= {~false_shifted[21], false_shifted[20:0]};
    end
    if (stage_r[1]) begin
      o_flag <= false_nearest_r != '0 && false_nearest_r <= 11'sd127 &&
                      false_nearest_r >= -11'sd127 && 23'(false_dist_r) <= tolerance &&
                      23'(false_dist_r) >= -tolerance;
      o_k <= -8'(false_nearest_r);
    end
    if (stage_r[2]) begin
      o_atten <= o_flag ? false_lock_loss(7'(o_k < 0 ? -o_k : o_k)) : '0;
      step_low_r <= false_j * $signed({1'b0, i_step[15:0]});
      step_high_r <= false_j * $signed({1'b0, i_step[31:16]});
    end
    if (stage_r[3]) begin
      if (step_top > 26'sd32767) begin
        o_step <= 32'sh7FFF_FFFF;
      end else if (step_top < -26'sd32768) begin
        o_step <= -32'sh8000_0000;
      end else begin
        o_step <= {step_top[15:0], step_low_r[15:0]};
      end
    end
  end

  // ASSERTIONS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid));

`ifndef SYNTHESIS
  yf_gap_check #(
      .CYCLES(4)
  ) u_spacing (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_trigger(i_valid),
      .i_event  (i_valid)
  );
`endif

endmodule
