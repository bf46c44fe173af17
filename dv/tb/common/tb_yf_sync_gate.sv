// Synchronizer delay and reset value, and clock gate enable, test and reset behavior.
`include "yf_tb_pkg.svh"

module tb_yf_sync_gate #(
    parameter int unsigned CYCLES = 5000
);

  localparam int unsigned WIDTH = 4;
  localparam logic [WIDTH-1:0] RESET_VALUE = 4'b1010;

  logic                    clk = 1'b0;
  logic                    rst_n;
  logic        [WIDTH-1:0] async_in;
  logic        [WIDTH-1:0] sync_out;
  logic                    enable;
  logic                    test_enable;
  logic                    gated_clk;
  logic        [     15:0] gated_count_r;

  logic        [WIDTH-1:0] history          [2];  // input seen at the last two edges
  int unsigned             expected_count;
  int unsigned             gated_edges = 0;
  int unsigned             closed_edges = 0;

  always #1 clk = !clk;

  yf_sync #(
      .WIDTH(WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_sync (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_async(async_in),
      .o_sync (sync_out)
  );

  yf_clk_gate u_gate (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_en(enable),
      .i_test_en(test_enable),
      .o_clk(gated_clk)
  );

  // Reset reaches this counter only through the open gate.
  always_ff @(posedge gated_clk) begin
    if (!rst_n) begin
      gated_count_r <= '0;
    end else begin
      gated_count_r <= gated_count_r + 1'b1;
    end
  end

  `YF_WATCHDOG(clk, 2 * CYCLES + 1000)

  // The input changes between edges, never on one.
  initial begin
    async_in = '0;
    forever begin
      @(posedge clk);
      #0.3;
      if ($urandom_range(1) == 0) begin
        async_in = WIDTH'($urandom());
      end
    end
  end

  initial begin
    void'(yf_tb_pkg::seed_from_plusargs());
    rst_n       = 1'b0;
    enable      = 1'b0;
    test_enable = 1'b0;

    // reset with the gate enable low
    repeat (4) @(posedge clk);
    `YF_CHECK_EQ(sync_out, RESET_VALUE, "synchronizer output in reset");
    `YF_CHECK_EQ(gated_count_r, 16'd0, "gated counter reset through a closed enable");
    rst_n <= 1'b1;
    expected_count = 0;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      if (cycle >= 2) begin
        `YF_CHECK_EQ(sync_out, history[1], "synchronizer output two edges late");
      end
      history[1] = history[0];
      history[0] = async_in;

      `YF_CHECK_EQ(gated_count_r, 16'(expected_count), "gated clock edges");
      if (enable || test_enable) begin
        expected_count++;
        gated_edges++;
      end else begin
        closed_edges++;
      end
      enable      <= $urandom_range(2) == 0;
      test_enable <= $urandom_range(9) == 0;
    end

    $display("gated edges %0d, closed edges %0d", gated_edges, closed_edges);
    `YF_CHECK(gated_edges > CYCLES / 4 && closed_edges > CYCLES / 4, "both gate states seen");
    `YF_FINISH
  end

endmodule
