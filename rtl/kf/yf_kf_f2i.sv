// Binary32 to signed 32-bit integer, round to nearest even, saturated, in four stages.
module yf_kf_f2i
  import yf_kf_pkg::*;
(
    input  logic             i_clk,
    input  logic      [31:0] i_value,
    output logic      [31:0] o_result,
    output fp_flags_t        o_flags
);

  localparam int unsigned MANT_W = 24;
  localparam int unsigned WIDE_W = MANT_W + 32;  // mantissa above 32 guard and sticky bits
  localparam logic [7:0] EXP_UNIT = 8'd150;  // exponent of a mantissa LSB worth one
  localparam logic [7:0] EXP_LIMIT = 8'd158;  // first exponent at or above 2^31
  localparam logic [5:0] MAX_RIGHT = 6'd33;

  // DECODE
  logic              sign;
  logic [       7:0] exponent;
  logic [MANT_W-1:0] mant;
  logic              nan;
  logic              min_int;

  assign sign     = i_value[31];
  assign exponent = i_value[30:23];
  assign mant     = {exponent != '0, i_value[22:0]};
  assign nan      = exponent == '1 && i_value[22:0] != '0;
  assign min_int  = sign && exponent == EXP_LIMIT && i_value[22:0] == '0;

  logic              sign_1_r;
  logic              nan_1_r;
  logic              range_1_r;  // beyond the int32 range, infinities included
  logic              left_1_r;
  logic [       3:0] left_amount_1_r;
  logic [       5:0] right_amount_1_r;
  logic [MANT_W-1:0] mant_1_r;
  logic [       7:0] right_amount;

  assign right_amount = EXP_UNIT - exponent;

  always_ff @(posedge i_clk) begin
    sign_1_r         <= sign;
    nan_1_r          <= nan;
    range_1_r        <= !nan && exponent >= EXP_LIMIT && !min_int;
    left_1_r         <= exponent >= EXP_UNIT;
    left_amount_1_r  <= 4'(exponent - EXP_UNIT);
    right_amount_1_r <= (right_amount > 8'(MAX_RIGHT)) ? MAX_RIGHT : 6'(right_amount);
    mant_1_r         <= mant;
  end

  // ALIGN
  logic              sign_2_r;
  logic              nan_2_r;
  logic              range_2_r;
  logic [      31:0] int_2_r;
  logic              guard_2_r;
  logic              sticky_2_r;
  logic [WIDE_W-1:0] wide;

  assign wide = {mant_1_r, 32'b0} >> right_amount_1_r;

  always_ff @(posedge i_clk) begin
    sign_2_r  <= sign_1_r;
    nan_2_r   <= nan_1_r;
    range_2_r <= range_1_r;
    if (left_1_r) begin
      int_2_r    <= 32'(mant_1_r) << left_amount_1_r;
      guard_2_r  <= 1'b0;
      sticky_2_r <= 1'b0;
    end else begin
      int_2_r    <= 32'(wide[WIDE_W-1:32]);
      guard_2_r  <= wide[31];
      sticky_2_r <= |wide[30:0];
    end
  end

  // ROUND
  logic        sign_3_r;
  logic        nan_3_r;
  logic        range_3_r;
  logic        inexact_3_r;
  logic [31:0] mag_3_r;

  always_ff @(posedge i_clk) begin
    sign_3_r    <= sign_2_r;
    nan_3_r     <= nan_2_r;
    range_3_r   <= range_2_r;
    inexact_3_r <= guard_2_r || sticky_2_r;
    mag_3_r     <= int_2_r + 32'(guard_2_r && (sticky_2_r || int_2_r[0]));
  end

  // SIGN AND SATURATION
  always_ff @(posedge i_clk) begin
    o_flags <= '0;
    if (nan_3_r) begin
      o_result        <= '0;
      o_flags.invalid <= 1'b1;
    end else if (range_3_r) begin
      o_result        <= sign_3_r ? 32'h8000_0000 : 32'h7fff_ffff;
      o_flags.invalid <= 1'b1;
    end else begin
      o_result        <= sign_3_r ? -mag_3_r : mag_3_r;
      o_flags.inexact <= inexact_3_r;
    end
  end

endmodule
