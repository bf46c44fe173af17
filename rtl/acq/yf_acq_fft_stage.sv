// Radix-2 single-delay feedback butterfly stage with an optional turn by -j or +j.
module yf_acq_fft_stage
  import yf_acq_fft_pkg::*;
#(
    parameter int unsigned DELAY = 2048,  // beats, half the butterfly span
    parameter int unsigned IN_W = 8,
    parameter int unsigned OUT_W = 10,
    parameter bit ROTATE = 1'b0,  // turn the second operand in quarter 3
    parameter int unsigned ROTATE_LSB = 0,  // position bits [ROTATE_LSB+1:ROTATE_LSB] give the quarter
    parameter bit INVERSE = 1'b0,  // turn by +j instead of -j
    parameter int unsigned OFFSET = 0  // beats from the pipeline input to this stage's input
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_beat,
    input  logic                    i_live,   // the input belongs to a frame
    input  logic signed [ IN_W-1:0] i_re,
    input  logic signed [ IN_W-1:0] i_im,
    output logic                    o_live,
    output logic signed [OUT_W-1:0] o_re,
    output logic signed [OUT_W-1:0] o_im
);

  localparam int unsigned PHASE_BIT = $clog2(DELAY);

  if (2 ** PHASE_BIT != DELAY || PHASE_BIT >= FFT_LOG2 || OUT_W < IN_W
      || (ROTATE && ROTATE_LSB + 1 >= FFT_LOG2)) begin : g_size_check
    $error(
        "yf_acq_fft_stage: bad delay %0d, widths %0d to %0d or quarter bit %0d",
        DELAY,
        IN_W,
        OUT_W,
        ROTATE_LSB
    );
  end

  typedef logic signed [OUT_W-1:0] rail_t;

  // POSITION
  // The input position runs OFFSET beats behind the pipeline input, from reset on.
  localparam logic [FFT_LOG2-1:0] POS_RESET = FFT_LOG2'(FFT_POINTS - OFFSET % FFT_POINTS);

  logic [FFT_LOG2-1:0] pos_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_r <= POS_RESET;
    end else if (i_beat) begin
      pos_r <= pos_r + FFT_LOG2'(1);
    end
  end

  // PHASE
  // The first half of a span fills the delay line and sends out the differences of the last
  // span, the second half adds and subtracts.
  logic second_half;
  logic rotate;

  assign second_half = pos_r[PHASE_BIT];
  assign rotate = ROTATE && pos_r[ROTATE_LSB+1-:2] == 2'b11;

  // BUTTERFLY
  logic        [2*OUT_W-1:0] delayed;
  rail_t                     a_re;
  rail_t                     a_im;
  rail_t                     b_re;
  rail_t                     b_im;
  rail_t                     operand_re;  // b, or b turned by -j or +j
  rail_t                     operand_im;
  logic                      negate_re;
  logic                      negate_im;
  logic signed [    OUT_W:0] sum_re;
  logic signed [    OUT_W:0] sum_im;
  logic signed [    OUT_W:0] difference_re;
  logic signed [    OUT_W:0] difference_im;

  assign {a_im, a_re} = delayed;
  assign b_re = rail_t'(i_re);
  assign b_im = rail_t'(i_im);

  // -j b = b_im - j b_re and +j b = -b_im + j b_re
  assign operand_re = rotate ? b_im : b_re;
  assign operand_im = rotate ? b_re : b_im;
  assign negate_re = rotate && INVERSE;
  assign negate_im = rotate && !INVERSE;

  always_comb begin
    if (negate_re) begin
      sum_re        = (OUT_W + 1)'(a_re) - (OUT_W + 1)'(operand_re);
      difference_re = (OUT_W + 1)'(a_re) + (OUT_W + 1)'(operand_re);
    end else begin
      sum_re        = (OUT_W + 1)'(a_re) + (OUT_W + 1)'(operand_re);
      difference_re = (OUT_W + 1)'(a_re) - (OUT_W + 1)'(operand_re);
    end
    if (negate_im) begin
      sum_im        = (OUT_W + 1)'(a_im) - (OUT_W + 1)'(operand_im);
      difference_im = (OUT_W + 1)'(a_im) + (OUT_W + 1)'(operand_im);
    end else begin
      sum_im        = (OUT_W + 1)'(a_im) + (OUT_W + 1)'(operand_im);
      difference_im = (OUT_W + 1)'(a_im) - (OUT_W + 1)'(operand_im);
    end
  end

  // DELAY LINE
  logic [2*OUT_W-1:0] line_in;

  assign line_in = second_half ? {rail_t'(difference_im), rail_t'(difference_re)} : {b_im, b_re};

  yf_acq_fft_delay #(
      .DEPTH(DELAY),
      .WIDTH(2 * OUT_W)
  ) u_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_beat (i_beat),
      .i_data (line_in),
      .o_data (delayed)
  );

  // OUTPUT
  // The output runs DELAY positions behind the input. It belongs to a frame once a live input
  // has reached the second half of a span.
  logic  started_r;
  logic  live_r;
  rail_t re_r;
  rail_t im_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
      live_r    <= 1'b0;
    end else if (i_beat) begin
      started_r <= started_r || (i_live && second_half);
      live_r    <= i_live && (started_r || second_half);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_beat) begin
      re_r <= second_half ? rail_t'(sum_re) : a_re;
      im_r <= second_half ? rail_t'(sum_im) : a_im;
    end
  end

  assign o_live = live_r;
  assign o_re = re_r;
  assign o_im = im_r;

  // ASSERTIONS
  // verilog_format: off
  a_beat_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_beat, i_live}));

  a_rotate_second_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat && rotate |-> second_half);

  a_live_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat && !i_live |-> !started_r);

  // Full growth leaves headroom, so a sum of live samples always fits OUT_W bits.
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat && i_live && second_half |->
    sum_re[OUT_W] == sum_re[OUT_W-1] && sum_im[OUT_W] == sum_im[OUT_W-1] &&
    difference_re[OUT_W] == difference_re[OUT_W-1] && difference_im[OUT_W] == difference_im[OUT_W-1]);
  // verilog_format: on

endmodule
