// Two-stage product of a 16-bit error and an unsigned 32-bit gain, rounded by 2^-16.
module yf_loop_gain (
    input  logic               i_clk,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               i_rst_n,  // the stages hold no control state
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic signed [15:0] i_error,
    input  logic        [31:0] i_gain,
    output logic signed [31:0] o_term
);

  logic signed [32:0] low_r;  // error times gain[15:0]
  logic signed [32:0] high_r;  // error times gain[31:16]

  // PARTIAL PRODUCTS
  always_ff @(posedge i_clk) begin
    low_r  <= i_error * $signed({1'b0, i_gain[15:0]});
    high_r <= i_error * $signed({1'b0, i_gain[31:16]});
  end

  // SUM AND ROUNDING
  always_ff @(posedge i_clk) begin
    o_term <= 32'(high_r + (low_r >>> 16) + $signed({32'b0, low_r[15]}));
  end

endmodule
