// Inverse 4096-point FFT without the 1/4096, radix-2^2 SDF in decimation in time, bit-reversed input.
module yf_acq_fft_inv
  import yf_acq_fft_pkg::*;
#(
    parameter int unsigned IN_W  = 8,
    parameter int unsigned OUT_W = IN_W + 13
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_valid,
    input  logic signed [    IN_W-1:0] i_re,
    input  logic signed [    IN_W-1:0] i_im,
    output logic                       o_valid,
    output logic signed [   OUT_W-1:0] o_re,
    output logic signed [   OUT_W-1:0] o_im,
    output logic        [FFT_LOG2-1:0] o_index
);

  localparam int unsigned FULL_W = stage_width(IN_W, FFT_LOG2);
  localparam bit INVERSE = 1'b1;
  localparam string NAME = "yf_acq_fft_inv";

  if (IN_W < 2 || IN_W > 19 || OUT_W < FULL_W) begin : g_size_check
    $error("%s takes IN_W 2 to 19 and OUT_W of at least IN_W + 13", NAME);
  end

  // LATENCY
  localparam int unsigned LAST_DELAY = INVERSE ? 2 ** (FFT_LOG2 - 1) : 1;
  localparam int unsigned LATENCY = stage_offset(INVERSE, FFT_LOG2) + LAST_DELAY;

  if (LATENCY != FFT_LATENCY) begin : g_latency_check
    $error("%s has a latency of %0d beats, FFT_LATENCY is %0d", NAME, LATENCY, FFT_LATENCY);
  end

  // OUTPUT POSITION
  // After input beat b the last stage holds output position b - FFT_LATENCY.
  localparam logic [FFT_LOG2-1:0] OUT_POS_RESET = FFT_LOG2'(FFT_POINTS - (FFT_LATENCY + 1) % FFT_POINTS);

  logic [FFT_LOG2-1:0] out_pos_r;
  logic                beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_pos_r <= OUT_POS_RESET;
      beat_r    <= 1'b0;
    end else begin
      if (i_valid) begin
        out_pos_r <= out_pos_r + FFT_LOG2'(1);
      end
      beat_r <= i_valid;
    end
  end

  // STAGES
  // Stage s has a delay of 2^(s-1). A twiddle multiplier leads every pair but the first, and the
  // second stage of each pair turns quarter 3 by +j.
  for (genvar s = 0; s <= FFT_LOG2; s++) begin : g_stage
    localparam int unsigned W = stage_width(IN_W, s);

    logic                live;
    logic signed [W-1:0] re;
    logic signed [W-1:0] im;

    if (s == 0) begin : g_input
      assign live = 1'b1;
      assign re   = i_re;
      assign im   = i_im;
    end else begin : g_butterfly
      localparam int unsigned DELAY = 2 ** (s - 1);
      localparam int unsigned W_IN = stage_width(IN_W, s - 1);
      localparam bit PAIR_END = s % 2 == 0;

      logic                   live_stage;
      logic signed [W_IN-1:0] re_stage;
      logic signed [W_IN-1:0] im_stage;

      if (!PAIR_END && s > 1) begin : g_twiddle
        yf_acq_fft_twiddle #(
            .WIDTH(W_IN),
            .QUARTER_LOG2(s - 1),
            .INVERSE(1'b1),
            .OFFSET(stage_offset(INVERSE, s) - MULTIPLIER_LATENCY)
        ) u_twiddle (
            .i_clk(i_clk),
            .i_rst_n(i_rst_n),
            .i_beat(i_valid),
            .i_live(g_stage[s-1].live),
            .i_re(g_stage[s-1].re),
            .i_im(g_stage[s-1].im),
            .o_live(live_stage),
            .o_re(re_stage),
            .o_im(im_stage)
        );
      end else begin : g_direct
        assign live_stage = g_stage[s-1].live;
        assign re_stage   = g_stage[s-1].re;
        assign im_stage   = g_stage[s-1].im;
      end

      yf_acq_fft_stage #(
          .DELAY(DELAY),
          .IN_W(W_IN),
          .OUT_W(W),
          .ROTATE(PAIR_END),
          .ROTATE_LSB(PAIR_END ? s - 2 : 0),
          .INVERSE(1'b1),
          .OFFSET(stage_offset(INVERSE, s))
      ) u_stage (
          .i_clk(i_clk),
          .i_rst_n(i_rst_n),
          .i_beat(i_valid),
          .i_live(live_stage),
          .i_re(re_stage),
          .i_im(im_stage),
          .o_live(live),
          .o_re(re),
          .o_im(im)
      );
    end
  end

  // OUTPUT
  assign o_valid = beat_r && g_stage[FFT_LOG2].live;
  assign o_re = OUT_W'(g_stage[FFT_LOG2].re);
  assign o_im = OUT_W'(g_stage[FFT_LOG2].im);
  assign o_index = out_pos_r;

  // ASSERTIONS
  // verilog_format: off
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid));

  a_input_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown({i_re, i_im}));

  a_output_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown({o_re, o_im, o_index}));
  // verilog_format: on

endmodule
