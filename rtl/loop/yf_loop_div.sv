// Pipelined non-restoring divider for a ratio of magnitude at most one, a quotient bit a stage.
module yf_loop_div #(
    parameter int unsigned FRAC = 15,
    parameter int unsigned W    = 31
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_valid,
    input  logic signed [  31:0] i_num,
    input  logic        [  31:0] i_den,
    output logic                 o_valid,
    output logic        [FRAC:0] o_quotient,  // floor(|num| 2^FRAC / den), 0 for den 0
    output logic                 o_negative
);

  localparam int unsigned STEPS = FRAC + 1;
  localparam int unsigned LOW = (W + 1) / 2;  // low half of a carry-select add

  logic                 valid_r   [STEPS+1];
  logic signed [   W:0] rest_r    [STEPS+1];  // twice the last difference, or the dividend
  logic                 up_r      [STEPS+1];  // the last difference was not negative
  logic        [ W-1:0] den_r     [STEPS+1];
  logic        [FRAC:0] quot_r    [STEPS+1];
  logic                 negative_r[STEPS+1];
  logic                 zero_r    [STEPS+1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s <= STEPS; s++) begin
        valid_r[s] <= 1'b0;
      end
    end else begin
      valid_r[0] <= i_valid;
      for (int s = 1; s <= STEPS; s++) begin
        valid_r[s] <= valid_r[s-1];
      end
    end
  end

  // OPERANDS
  logic [W-1:0] magnitude;
  assign magnitude = W'(i_num < 0 ? -i_num : i_num);

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      rest_r[0]     <= {1'b0, magnitude};
      up_r[0]       <= 1'b1;
      den_r[0]      <= W'(i_den);
      negative_r[0] <= i_num < 0;
      zero_r[0]     <= i_den == '0;
    end
  end

  // Carry-select add of two halves
  function automatic logic [W:0] add_split(logic [W:0] left, logic [W:0] right, logic carry);
    logic [  LOW:0] low;
    logic [W-LOW:0] high;
    logic [W-LOW:0] high_carry;
    low = (LOW + 1)'(left[LOW-1:0]) + (LOW + 1)'(right[LOW-1:0]) + (LOW + 1)'(carry);
    high = left[W:LOW] + right[W:LOW];
    high_carry = left[W:LOW] + right[W:LOW] + 1'b1;
    return low[LOW] ? {high_carry, low[LOW-1:0]} : {high, low[LOW-1:0]};
  endfunction

  // QUOTIENT BITS
  // The divisor is added back in the next stage instead of restoring the remainder, so no
  // multiplexer follows the subtract. The quotient bits are those of the restoring divider.
  // Both the difference and the sum are formed as carry-select adds and the last sign only picks
  // one, so that the sign and its fan-out stay off the head of a 32-bit carry chain.
  for (genvar j = 0; j < STEPS; j++) begin : g_step
    logic [W:0] divisor;
    logic [W:0] minus;
    logic [W:0] plus;
    logic signed [W:0] difference;
    logic [FRAC-1:0] quot_in;
    assign divisor = {1'b0, den_r[j]};
    assign minus = add_split(rest_r[j], ~divisor, 1'b1);
    assign plus = add_split(rest_r[j], divisor, 1'b0);
    assign difference = up_r[j] ? minus : plus;
    assign quot_in = (j == 0) ? '0 : quot_r[j][FRAC-1:0];

    always_ff @(posedge i_clk) begin
      if (valid_r[j]) begin
        den_r[j+1]      <= den_r[j];
        negative_r[j+1] <= negative_r[j];
        zero_r[j+1]     <= zero_r[j];
        rest_r[j+1]     <= difference <<< 1;
        up_r[j+1]       <= !difference[W];
        quot_r[j+1]     <= {quot_in, !difference[W]};
      end
    end
  end

  assign o_valid    = valid_r[STEPS];
  assign o_quotient = zero_r[STEPS] ? '0 : quot_r[STEPS];
  assign o_negative = negative_r[STEPS];

  // ASSERTIONS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid));

  a_ratio_at_most_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> (i_num < 0 ? -33'(i_num) : 33'(i_num)) <= $signed(
      {1'b0, i_den}
  ));

  a_den_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_den < (32'd1 << (W - 1)));

endmodule
