// Every index of the notch rotation against trunc(16384 cos) and trunc(16384 sin) in real arithmetic.
`include "yf_tb_pkg.svh"

module tb_cond_rotation;

  localparam int unsigned LATENCY = 3;
  localparam real PI = 3.14159265358979323846;

  logic               clk = 1'b0;
  logic               rst_n = 1'b0;
  logic        [12:0] freq_top = '0;
  logic signed [15:0] rot_i;
  logic signed [15:0] rot_q;

  always #1 clk = !clk;

  yf_cond_rotation u_dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_freq_top(freq_top),
      .o_rot_i   (rot_i),
      .o_rot_q   (rot_q)
  );

  `YF_WATCHDOG(clk, 100000)

  // Values within 1e-6 of an integer occur only at the multiples of 1024,
  // where they are exactly 0 or 16384.
  function automatic int scaled(real value);
    real exact = 16384.0 * value;
    if (exact < 1e-6 && exact > -1e-6) return 0;
    return exact < 0.0 ? -int'($floor(-exact)) : int'($floor(exact));
  endfunction

  int presented[$];
  int compared = 0;

  always @(posedge clk) begin
    if (rst_n && presented.size() > LATENCY) begin
      automatic int index = presented.pop_front();
      automatic real angle = 2.0 * PI * index / 4096.0;
      `YF_CHECK_EQ(int'(rot_i), scaled($cos(angle)), $sformatf("A_I of index %0d", index));
      `YF_CHECK_EQ(int'(rot_q), scaled($sin(angle)), $sformatf("A_Q of index %0d", index));
      compared++;
    end
  end

  // Index i comes from bits [31:19] of 2i (rounding down) or 2i - 1 (rounding up).
  task automatic present(int index, bit round_up);
    @(negedge clk);
    freq_top = round_up ? 13'(2 * index - 1) : 13'(2 * index);
    presented.push_back(index);
  endtask

  initial begin
    void'(yf_tb_pkg::seed_from_plusargs());
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    presented.delete();
    for (int index = 0; index < 4096; index++) begin
      present(index, 1'b0);
      present(index, 1'b1);
    end
    repeat (200) present($urandom_range(4095), 1'($urandom_range(1)));
    // the last LATENCY indices only push the earlier ones out
    repeat (LATENCY) present(0, 1'b0);
    @(negedge clk);
    `YF_CHECK_EQ(compared, 2 * 4096 + 200, "every index compared");
    `YF_FINISH
  end

endmodule
