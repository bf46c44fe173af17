// Pipelined vectoring CORDIC giving the angle and the scaled magnitude of a pair.
module yf_loop_cordic
  import yf_loop_tables_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    input  logic signed [31:0] i_x,
    input  logic signed [31:0] i_y,
    output logic               o_valid,
    output logic        [31:0] o_angle,     // 2^-32 cycle
    output logic        [31:0] o_magnitude  // with the CORDIC gain
);

  localparam int unsigned STAGES = CORDIC_STEPS + 1;

  logic               valid_r[STAGES];
  logic signed [31:0] x_r    [STAGES];
  logic signed [31:0] y_r    [STAGES];
  logic        [31:0] z_r    [STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < STAGES; s++) begin
        valid_r[s] <= 1'b0;
      end
    end else begin
      valid_r[0] <= i_valid;
      for (int s = 1; s < STAGES; s++) begin
        valid_r[s] <= valid_r[s-1];
      end
    end
  end

  // LEFT HALF-PLANE
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      if (i_x < 0) begin
        x_r[0] <= -i_x;
        y_r[0] <= -i_y;
        z_r[0] <= 32'h8000_0000;
      end else begin
        x_r[0] <= i_x;
        y_r[0] <= i_y;
        z_r[0] <= '0;
      end
    end
  end

  // ITERATIONS
  for (genvar i = 0; i < CORDIC_STEPS; i++) begin : g_step
    localparam logic [31:0] ANGLE = cordic_angle(5'(i));

    always_ff @(posedge i_clk) begin
      if (valid_r[i]) begin
        if (y_r[i] >= 0) begin
          x_r[i+1] <= x_r[i] + (y_r[i] >>> i);
          y_r[i+1] <= y_r[i] - (x_r[i] >>> i);
          z_r[i+1] <= z_r[i] + ANGLE;
        end else begin
          x_r[i+1] <= x_r[i] - (y_r[i] >>> i);
          y_r[i+1] <= y_r[i] + (x_r[i] >>> i);
          z_r[i+1] <= z_r[i] - ANGLE;
        end
      end
    end
  end

  assign o_valid     = valid_r[STAGES-1];
  assign o_angle     = z_r[STAGES-1];
  assign o_magnitude = x_r[STAGES-1];

  // ASSERTIONS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid));

  a_input_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> (i_x >= -(32'sd1 <<< 28)) && (i_x < (32'sd1 <<< 28)) &&
                (i_y >= -(32'sd1 <<< 28)) && (i_y < (32'sd1 <<< 28)));

  a_magnitude_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !o_magnitude[31]);

endmodule
