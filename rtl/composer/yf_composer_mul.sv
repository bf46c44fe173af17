// Signed 33x33 product in four stages of 17x17 partial products.
module yf_composer_mul (
    input  logic               i_clk,
    input  logic signed [32:0] i_left,
    input  logic signed [32:0] i_right,
    output logic signed [65:0] o_product  // four cycles after the operands
);

  // STAGE 1: PARTIAL PRODUCTS
  logic        [31:0] pp_ll_r;
  logic signed [33:0] pp_lh_r;
  logic signed [33:0] pp_hl_r;
  logic signed [33:0] pp_hh_r;

  always_ff @(posedge i_clk) begin
    pp_ll_r <= 32'(i_left[15:0]) * 32'(i_right[15:0]);
    pp_lh_r <= 34'(signed'({1'b0, i_left[15:0]})) * 34'(signed'(i_right[32:16]));
    pp_hl_r <= 34'(signed'(i_left[32:16])) * 34'(signed'({1'b0, i_right[15:0]}));
    pp_hh_r <= 34'(signed'(i_left[32:16])) * 34'(signed'(i_right[32:16]));
  end

  // STAGE 2: MIDDLE SUM
  logic        [31:0] ll_2_r;
  logic signed [33:0] hh_2_r;
  logic signed [34:0] mid_r;

  always_ff @(posedge i_clk) begin
    ll_2_r <= pp_ll_r;
    hh_2_r <= pp_hh_r;
    mid_r  <= 35'(pp_lh_r) + 35'(pp_hl_r);
  end

  // STAGE 3: LOW HALF
  logic signed [33:0] hh_3_r;
  logic        [32:0] low_r;
  logic signed [18:0] mid_high_r;

  always_ff @(posedge i_clk) begin
    hh_3_r     <= hh_2_r;
    low_r      <= 33'(ll_2_r) + {1'b0, mid_r[15:0], 16'd0};
    mid_high_r <= 19'(mid_r >>> 16);
  end

  // STAGE 4: HIGH HALF
  always_ff @(posedge i_clk) begin
    o_product <= {hh_3_r + 34'(mid_high_r) + 34'(low_r[32]), low_r[31:0]};
  end

endmodule
