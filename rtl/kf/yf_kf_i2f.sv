// Signed integer to binary32 conversion, round to nearest even, in six stages.
module yf_kf_i2f #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned TAG_W   = 1,
    localparam int unsigned LATENCY = 6
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_valid,
    input  logic signed [WIDTH-1:0] i_value,
    input  logic        [TAG_W-1:0] i_tag,
    output logic                    o_valid,
    output logic        [     31:0] o_result,
    output logic                    o_inexact,
    output logic        [TAG_W-1:0] o_tag
);

  localparam int unsigned LOW_W = WIDTH / 2;
  localparam int unsigned HIGH_W = WIDTH - LOW_W;
  localparam int unsigned LZ_W = $clog2(WIDTH);
  localparam int unsigned MANT_W = 24;
  localparam int unsigned ROUND_W = WIDTH - MANT_W;  // guard and sticky bits below the mantissa
  localparam logic [7:0] TOP_EXPONENT = 8'(127 + WIDTH - 1);

  // VALID AND TAG
  logic [LATENCY-1:0] valid_r;
  logic [TAG_W-1:0] tag_r[LATENCY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r[0] <= i_tag;
    for (int k = 1; k < LATENCY; k++) begin
      tag_r[k] <= tag_r[k-1];
    end
  end

  // MAGNITUDE, LOW HALF
  logic              neg_1_r;
  logic [HIGH_W-1:0] high_1_r;
  logic [ LOW_W-1:0] low_1_r;
  logic              carry_1_r;
  logic [   LOW_W:0] low_sum;

  assign low_sum = {1'b0, i_value[LOW_W-1:0] ^ {LOW_W{i_value[WIDTH-1]}}} + (LOW_W + 1)'(i_value[WIDTH-1]);

  always_ff @(posedge i_clk) begin
    neg_1_r   <= i_value[WIDTH-1];
    high_1_r  <= i_value[WIDTH-1:LOW_W];
    low_1_r   <= low_sum[LOW_W-1:0];
    carry_1_r <= low_sum[LOW_W];
  end

  // MAGNITUDE, HIGH HALF
  logic             neg_2_r;
  logic [WIDTH-1:0] mag_2_r;

  always_ff @(posedge i_clk) begin
    neg_2_r <= neg_1_r;
    mag_2_r <= {(high_1_r ^ {HIGH_W{neg_1_r}}) + HIGH_W'(carry_1_r), low_1_r};
  end

  // LEADING ZEROS
  logic             neg_3_r;
  logic [WIDTH-1:0] mag_3_r;
  logic [ LZ_W-1:0] lz_3_r;
  logic             zero_3_r;
  logic [ LZ_W-1:0] lz;

  always_comb begin
    lz = '0;
    for (int k = 0; k < WIDTH; k++) begin
      if (mag_2_r[k]) begin
        lz = LZ_W'(WIDTH - 1 - k);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    neg_3_r  <= neg_2_r;
    mag_3_r  <= mag_2_r;
    lz_3_r   <= lz;
    zero_3_r <= mag_2_r == '0;
  end

  // NORMALIZE
  logic             neg_4_r;
  logic [WIDTH-1:0] norm_4_r;
  logic [      7:0] exponent_4_r;
  logic             zero_4_r;

  always_ff @(posedge i_clk) begin
    neg_4_r      <= neg_3_r;
    norm_4_r     <= mag_3_r << lz_3_r;
    exponent_4_r <= TOP_EXPONENT - 8'(lz_3_r);
    zero_4_r     <= zero_3_r;
  end

  // ROUND
  logic [MANT_W-1:0] mant;
  logic              guard;
  logic              sticky;
  logic              neg_5_r;
  logic [  MANT_W:0] rounded_5_r;
  logic [       7:0] exponent_5_r;
  logic              zero_5_r;
  logic              inexact_5_r;

  assign mant   = norm_4_r[WIDTH-1-:MANT_W];
  assign guard  = norm_4_r[ROUND_W-1];
  assign sticky = (ROUND_W > 1) ? |norm_4_r[ROUND_W-2:0] : 1'b0;

  always_ff @(posedge i_clk) begin
    neg_5_r      <= neg_4_r;
    rounded_5_r  <= {1'b0, mant} + (MANT_W + 1)'(guard && (sticky || mant[0]));
    exponent_5_r <= exponent_4_r;
    zero_5_r     <= zero_4_r;
    inexact_5_r  <= guard || sticky;
  end

  // PACK
  // The exponent takes the mantissa's carry a stage after the rounding add, to keep the two
  // carry chains in separate cycles.
  logic [7:0] exponent;

  assign exponent = exponent_5_r + 8'(rounded_5_r[MANT_W]);

  always_ff @(posedge i_clk) begin
    if (zero_5_r) begin
      o_result <= '0;
    end else begin
      // A carry out of the mantissa leaves it all zero below the hidden bit.
      o_result <= {neg_5_r, exponent, rounded_5_r[MANT_W-2:0]};
    end
    o_inexact <= inexact_5_r;
  end

  assign o_valid = valid_r[LATENCY-1];
  assign o_tag   = tag_r[LATENCY-1];

endmodule
