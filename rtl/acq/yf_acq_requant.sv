// Rounding right shift with symmetric saturation, rq(v, s, w), in two pipeline stages.
module yf_acq_requant #(
    parameter int unsigned IN_W    = 23,
    parameter int unsigned OUT_W   = 16,
    parameter int unsigned SHIFT_W = 4
) (
    input  logic                      i_clk,
    input  logic signed [   IN_W-1:0] i_value,
    input  logic        [SHIFT_W-1:0] i_shift,
    output logic signed [  OUT_W-1:0] o_value,  // two cycles after i_value
    output logic                      o_sat     // with o_value
);

  localparam logic signed [IN_W:0] LIMIT = (IN_W + 1)'(2 ** (OUT_W - 1) - 1);

  // STAGE 1: round
  logic signed [     IN_W:0] rounded_r;
  logic        [SHIFT_W-1:0] shift_r;
  logic signed [     IN_W:0] half;

  assign half = (i_shift == '0) ? '0 : (IN_W + 1)'(1) <<< (i_shift - 1'b1);

  always_ff @(posedge i_clk) begin
    rounded_r <= (IN_W + 1)'(i_value) + half;
    shift_r   <= i_shift;
  end

  // STAGE 2: shift and saturate
  logic signed [IN_W:0] shifted;

  assign shifted = rounded_r >>> shift_r;

  always_ff @(posedge i_clk) begin
    if (shifted > LIMIT) begin
      o_value <= OUT_W'(LIMIT);
      o_sat   <= 1'b1;
    end else if (shifted < -LIMIT) begin
      o_value <= OUT_W'(-LIMIT);
      o_sat   <= 1'b1;
    end else begin
      o_value <= OUT_W'(shifted);
      o_sat   <= 1'b0;
    end
  end

endmodule
