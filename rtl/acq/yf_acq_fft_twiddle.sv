// Twiddle multiplier between two radix-2^2 stage pairs, with its own table lookup.
module yf_acq_fft_twiddle
  import yf_acq_fft_pkg::*;
  import yf_acq_twiddle_pkg::*;
#(
    parameter int unsigned WIDTH = 16,  // bits per rail in and out
    parameter int unsigned QUARTER_LOG2 = 2,  // log2 of a quarter of the span that the factors cover
    parameter bit INVERSE = 1'b0,  // conjugate factors
    parameter int unsigned OFFSET = 0  // beats from the pipeline input to this multiplier's input
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_beat,
    input  logic                    i_live,
    input  logic signed [WIDTH-1:0] i_re,
    input  logic signed [WIDTH-1:0] i_im,
    output logic                    o_live,
    output logic signed [WIDTH-1:0] o_re,
    output logic signed [WIDTH-1:0] o_im
);

  localparam int unsigned PART_W = 16;  // low part of a rail in the partial products
  localparam int unsigned EXT_W = (WIDTH > PART_W) ? WIDTH : PART_W + 1;
  localparam int unsigned HIGH_W = EXT_W - PART_W;
  localparam int unsigned LOW_PRODUCT_W = PART_W + 1 + TWIDDLE_W;
  localparam int unsigned HIGH_PRODUCT_W = HIGH_W + TWIDDLE_W;
  localparam int unsigned UPPER_W = EXT_W + 1;  // product bits above the low part
  localparam int unsigned RESULT_W = UPPER_W + 1 + PART_W - TWIDDLE_FRACTION;
  localparam int unsigned INDEX_SHIFT = FFT_LOG2 - 2 - QUARTER_LOG2;
  localparam int unsigned QUARTER_W = FFT_LOG2 - 2;
  localparam logic signed [LOW_PRODUCT_W-1:0] ROUND_HALF = LOW_PRODUCT_W'(1) <<< (TWIDDLE_FRACTION - 1);

  if (WIDTH > 2 * PART_W || QUARTER_LOG2 < 2 || QUARTER_LOG2 > FFT_LOG2 - 2) begin : g_size_check
    $error(
        "yf_acq_fft_twiddle takes at most %0d bits per rail and a quarter of 4 to %0d points",
        2 * PART_W,
        FFT_POINTS / 4
    );
  end

  typedef logic signed [TWIDDLE_W-1:0] twiddle_t;
  typedef logic signed [LOW_PRODUCT_W-1:0] low_product_t;
  typedef logic signed [HIGH_PRODUCT_W-1:0] high_product_t;
  typedef logic signed [UPPER_W-1:0] upper_t;

  // TWIDDLE LOOKUP
  // Positions advance by one per beat from reset on, so the lookup can run TWIDDLE_LEAD positions
  // ahead and have the factor of a sample ready when the sample arrives.
  localparam int unsigned AHEAD_RESET = (FFT_POINTS - OFFSET % FFT_POINTS + TWIDDLE_LEAD) % FFT_POINTS;

  logic [QUARTER_LOG2+1:0] ahead_r;  // quarter and offset of the position TWIDDLE_LEAD on
  logic [QUARTER_LOG2+1:0] exponent;  // offset in the quarter times the reversed quarter
  logic [FFT_LOG2-1:0] index_r;  // angle 2 pi index_r / FFT_POINTS, below 3/4 turn
  logic [QUARTER_LOG2-1:0] offset;
  logic [1:0] quarter;
  logic [QUARTER_W-1:0] angle;
  logic [TWIDDLE_MAGNITUDE_W-1:0] cos_angle;
  logic [TWIDDLE_MAGNITUDE_W-1:0] sin_angle;  // cos of a quarter turn less the angle
  logic [TWIDDLE_MAGNITUDE_W-1:0] magnitude_cos_r;
  logic [TWIDDLE_MAGNITUDE_W-1:0] magnitude_sin_r;
  logic negate_cos_r;
  logic negate_sin_r;
  twiddle_t twiddle_re_r;
  twiddle_t twiddle_im_r;

  assign offset  = ahead_r[QUARTER_LOG2-1:0];
  assign quarter = ahead_r[QUARTER_LOG2+1-:2];

  always_comb begin
    case (quarter)
      2'd1:    exponent = (QUARTER_LOG2 + 2)'({offset, 1'b0});
      2'd2:    exponent = (QUARTER_LOG2 + 2)'(offset);
      2'd3:    exponent = (QUARTER_LOG2 + 2)'(offset) + {offset, 1'b0};
      default: exponent = '0;
    endcase
  end

  // The table stops short of the quarter turn, whose cosine is zero.
  assign angle = index_r[QUARTER_W-1:0];
  assign cos_angle = QUARTER_COSINE[angle];
  assign sin_angle = (angle == '0) ? '0 : QUARTER_COSINE[QUARTER_W'(0)-angle];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_r <= (QUARTER_LOG2 + 2)'(AHEAD_RESET);
      index_r <= '0;
    end else if (i_beat) begin
      ahead_r <= ahead_r + (QUARTER_LOG2 + 2)'(1);
      index_r <= FFT_LOG2'(exponent) << INDEX_SHIFT;
    end
  end

  // cos and sin of the angle from the first-quadrant table, by quadrant
  always_ff @(posedge i_clk) begin
    if (i_beat) begin
      if (index_r[FFT_LOG2-1-:2] == 2'd1) begin
        magnitude_cos_r <= sin_angle;
        magnitude_sin_r <= cos_angle;
      end else begin
        magnitude_cos_r <= cos_angle;
        magnitude_sin_r <= sin_angle;
      end
      negate_cos_r <= index_r[FFT_LOG2-1-:2] != 2'd0;
      negate_sin_r <= (index_r[FFT_LOG2-1-:2] == 2'd2) ^ !INVERSE;
      twiddle_re_r <= negate_cos_r ? -twiddle_t'(magnitude_cos_r) : twiddle_t'(magnitude_cos_r);
      twiddle_im_r <= negate_sin_r ? -twiddle_t'(magnitude_sin_r) : twiddle_t'(magnitude_sin_r);
    end
  end

  // STAGE 1: PARTIAL PRODUCTS
  // (a + jb)(c + jd) = (ac - bd) + j(ad + bc). One half is added into ac and ad, so the final
  // truncation rounds half up.
  logic signed [ EXT_W-1:0] a;
  logic signed [ EXT_W-1:0] b;
  logic signed [  PART_W:0] a_low;
  logic signed [  PART_W:0] b_low;
  logic signed [HIGH_W-1:0] a_high;
  logic signed [HIGH_W-1:0] b_high;

  assign a = EXT_W'(i_re);
  assign b = EXT_W'(i_im);
  assign a_low = {1'b0, a[PART_W-1:0]};
  assign b_low = {1'b0, b[PART_W-1:0]};
  assign a_high = a[EXT_W-1:PART_W];
  assign b_high = b[EXT_W-1:PART_W];

  low_product_t  ac_low_r;
  low_product_t  bd_low_r;
  low_product_t  ad_low_r;
  low_product_t  bc_low_r;
  high_product_t ac_high_r;
  high_product_t bd_high_r;
  high_product_t ad_high_r;
  high_product_t bc_high_r;

  always_ff @(posedge i_clk) begin
    if (i_beat) begin
      ac_low_r  <= a_low * twiddle_re_r + ROUND_HALF;
      bd_low_r  <= b_low * twiddle_im_r;
      ad_low_r  <= a_low * twiddle_im_r + ROUND_HALF;
      bc_low_r  <= b_low * twiddle_re_r;
      ac_high_r <= a_high * twiddle_re_r;
      bd_high_r <= b_high * twiddle_im_r;
      ad_high_r <= a_high * twiddle_im_r;
      bc_high_r <= b_high * twiddle_re_r;
    end
  end

  // STAGE 2: UPPER PARTS AND LOW HALVES
  upper_t            ac_upper_r;
  upper_t            bd_upper_r;
  upper_t            ad_upper_r;
  upper_t            bc_upper_r;
  logic   [PART_W:0] re_low_r;  // ac - bd on the low parts, bit PART_W is the borrow
  logic   [PART_W:0] im_low_r;  // ad + bc on the low parts, bit PART_W is the carry

  function automatic upper_t upper(high_product_t high, low_product_t low);
    return UPPER_W'(high) + UPPER_W'(low >>> PART_W);
  endfunction

  always_ff @(posedge i_clk) begin
    if (i_beat) begin
      ac_upper_r <= upper(ac_high_r, ac_low_r);
      bd_upper_r <= upper(bd_high_r, bd_low_r);
      ad_upper_r <= upper(ad_high_r, ad_low_r);
      bc_upper_r <= upper(bc_high_r, bc_low_r);
      re_low_r   <= {1'b0, ac_low_r[PART_W-1:0]} - {1'b0, bd_low_r[PART_W-1:0]};
      im_low_r   <= {1'b0, ad_low_r[PART_W-1:0]} + {1'b0, bc_low_r[PART_W-1:0]};
    end
  end

  // STAGE 3: SUMS AND ROUNDING
  logic signed [UPPER_W:0] re_upper;
  logic signed [UPPER_W:0] im_upper;
  logic signed [RESULT_W-1:0] re_result;
  logic signed [RESULT_W-1:0] im_result;
  logic signed [WIDTH-1:0] re_r;
  logic signed [WIDTH-1:0] im_r;

  // a borrow of the low half takes one from the upper sum
  assign re_upper = (UPPER_W + 1)'(ac_upper_r) + (UPPER_W + 1)'(~bd_upper_r)
      + (UPPER_W + 1)'(!re_low_r[PART_W]);
  assign im_upper = (UPPER_W + 1)'(ad_upper_r) + (UPPER_W + 1)'(bc_upper_r)
      + (UPPER_W + 1)'(im_low_r[PART_W]);
  assign re_result = {re_upper, re_low_r[PART_W-1:TWIDDLE_FRACTION]};
  assign im_result = {im_upper, im_low_r[PART_W-1:TWIDDLE_FRACTION]};

  always_ff @(posedge i_clk) begin
    if (i_beat) begin
      re_r <= WIDTH'(re_result);
      im_r <= WIDTH'(im_result);
    end
  end

  // SIDE BAND
  logic live_r[1:MULTIPLIER_LATENCY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 1; s <= MULTIPLIER_LATENCY; s++) begin
        live_r[s] <= 1'b0;
      end
    end else if (i_beat) begin
      live_r[1] <= i_live;
      for (int s = 2; s <= MULTIPLIER_LATENCY; s++) begin
        live_r[s] <= live_r[s-1];
      end
    end
  end

  assign o_live = live_r[MULTIPLIER_LATENCY];
  assign o_re = re_r;
  assign o_im = im_r;

  // ASSERTIONS
  // verilog_format: off
  a_beat_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_beat, i_live}));

  a_angle_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat |-> index_r[FFT_LOG2-1-:2] != 2'd3);

  // A turned sample keeps the growth bound of its stage, so the rounded result fits WIDTH bits.
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live_r[MULTIPLIER_LATENCY-1] && i_beat |->
    re_result == RESULT_W'(signed'(WIDTH'(re_result))) && im_result == RESULT_W'(signed'(WIDTH'(im_result))));
  // verilog_format: on

endmodule
