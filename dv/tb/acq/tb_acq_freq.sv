// Bin carrier words of yf_acq_freq against the specification's formula in 64-bit arithmetic.
`include "yf_tb_pkg.svh"

module tb_acq_freq;

  import yf_acq_pkg::*;

  logic               clk = 1'b0;
  logic               rst_n;
  logic               start;
  logic signed [31:0] hz;
  logic               done;
  logic        [31:0] word;

  always #1 clk = !clk;

  yf_acq_freq u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_start(start),
      .i_hz   (hz),
      .o_done (done),
      .o_word (word)
  );

  `YF_WATCHDOG(clk, 200_000)

  task automatic one_bin(int value);
    longint product = longint'(value) * 64'sd68719477;
    logic [31:0] expected = 32'(product >>> 16);
    hz <= value;
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    @(negedge clk);
    while (!done) @(negedge clk);
    `YF_CHECK_EQ(word, expected, $sformatf("word of %0d Hz", value));
  endtask

  initial begin
    int unsigned seed;
    automatic int edges[8] = '{-2048000, 2047999, 0, 1, -1, 500, -10000, 10000};
    seed = yf_tb_pkg::seed_from_plusargs();
    rst_n = 1'b0;
    start = 1'b0;
    hz = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    foreach (edges[index]) one_bin(edges[index]);
    `YF_CHECK_EQ(word, 32'h00A00000, "10 kHz word");
    for (int run = 0; run < 2000; run++) begin
      one_bin($urandom_range(0, 4095999) - 2048000);
    end
    `YF_FINISH
  end

endmodule
