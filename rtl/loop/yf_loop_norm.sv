// Shifts a group of interval sums so that the largest has its leading one at bit 27.
module yf_loop_norm #(
    parameter int unsigned COUNT = 2,
    parameter int unsigned IN_W  = 40
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_valid,
    input  logic signed [IN_W-1:0] i_values[COUNT],
    output logic                   o_valid,
    output logic signed [    31:0] o_values[COUNT],
    output logic signed [     6:0] o_shift
);

  localparam int TOP = 27;

  logic                   valid_r;
  logic signed [IN_W-1:0] values_r  [COUNT];
  logic signed [     6:0] shift_r;
  logic        [IN_W-1:0] magnitude;
  logic signed [     6:0] shift;

  // LEADING ONE
  always_comb begin
    magnitude = '0;
    for (int j = 0; j < COUNT; j++) begin
      magnitude = magnitude | (i_values[j] ^ {IN_W{i_values[j][IN_W-1]}});
    end
    shift = '0;
    for (int b = 0; b < IN_W; b++) begin
      if (magnitude[b]) begin
        shift = 7'(TOP - b);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      o_valid <= 1'b0;
    end else begin
      valid_r <= i_valid;
      o_valid <= valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      values_r <= i_values;
      shift_r  <= shift;
    end
  end

  // SHIFT
  always_ff @(posedge i_clk) begin
    if (valid_r) begin
      o_shift <= shift_r;
      for (int j = 0; j < COUNT; j++) begin
        if (shift_r >= 0) begin
          o_values[j] <= 32'(values_r[j] <<< shift_r);
        end else begin
          o_values[j] <= 32'(values_r[j] >>> (-shift_r));
        end
      end
    end
  end

  // ASSERTIONS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid));

endmodule
