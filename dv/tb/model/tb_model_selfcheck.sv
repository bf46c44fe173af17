// Reports the reference model's self-check, run by the test generator, as a testbench result.
`include "yf_tb_pkg.svh"

module tb_model_selfcheck;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  `YF_WATCHDOG(clk, 100000)

  initial begin
    string dir;
    string line;
    int fd;
    int lines;

    lines = 0;
    if (!$value$plusargs("test_dir=%s", dir)) dir = ".";
    fd = $fopen({dir, "/selfcheck.txt"}, "r");
    `YF_CHECK(fd != 0, "selfcheck.txt missing");
    if (fd != 0) begin
      while ($fgets(line, fd) > 0) begin
        lines++;
        `YF_CHECK(line.substr(0, 4) == "PASS ", line);
      end
      $fclose(fd);
    end
    `YF_CHECK(lines > 0, "selfcheck.txt empty");
    `YF_FINISH
  end

endmodule
