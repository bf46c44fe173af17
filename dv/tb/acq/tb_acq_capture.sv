// Captures of random window samples on yf_acq_capture against a decimator model in the testbench.
`include "yf_tb_pkg.svh"

module tb_acq_capture;

  import yf_pkg::*;
  import yf_acq_pkg::*;

  logic                  clk = 1'b0;
  logic                  rst_n;
  logic                  start;
  logic [   BLOCK_W-1:0] blocks;
  logic [           2:0] shift;
  logic                  busy;
  logic                  done;
  rx_time_t              first_time;
  logic                  sat;
  logic                  window_start;
  sample_t               sample;
  rx_time_t              window_time;
  logic                  rd_valid;
  logic [CAP_ADDR_W-1:0] rd_addr;
  logic [          31:0] rd_data;

  always #1 clk = !clk;

  yf_acq_capture u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_start       (start),
      .i_abort       (1'b0),
      .i_blocks      (blocks),
      .i_shift       (shift),
      .o_busy        (busy),
      .o_done        (done),
      .o_first_time  (first_time),
      .o_sat         (sat),
      .i_window_start(window_start),
      .i_sample      (sample),
      .i_window_time (window_time),
      .i_rd_valid    (rd_valid),
      .i_rd_addr     (rd_addr),
      .o_rd_data     (rd_data)
  );

  `YF_WATCHDOG(clk, 4_000_000)

  // WINDOW SOURCE
  // Windows come every 8 to 11 cycles with random samples. The spread sets how
  // often the capture requantization saturates.
  int spread = 8;
  bit windows_on = 1'b0;

  initial begin
    window_start = 1'b0;
    sample = '0;
    window_time = '0;
    forever begin
      @(posedge clk);
      window_start <= 1'b0;
      if (windows_on) begin
        repeat ($urandom_range(7, 10)) @(posedge clk);
        window_start <= 1'b1;
        window_time <= window_time + 1;
        sample.i <= 4'($urandom_range(8 - spread / 2, 7 + spread / 2) - 8);
        sample.q <= 4'($urandom_range(8 - spread / 2, 7 + spread / 2) - 8);
      end
    end
  end

  // MODEL
  // Follows the decimation rule of the specification from the window after the start.
  int        model_theta;
  int        model_sum_i;
  int        model_sum_q;
  int        model_target;
  bit        model_armed;
  bit        model_active;
  bit        model_sat;
  rx_time_t  model_first;
  byte       model_samples[$];

  function automatic int rq(int value, int s, output bit saturated);
    int rounded = (s > 0) ? value + (1 << (s - 1)) : value;
    int shifted = rounded >>> s;
    saturated = 1'b0;
    if (shifted > 7) begin
      saturated = 1'b1;
      return 7;
    end
    if (shifted < -7) begin
      saturated = 1'b1;
      return -7;
    end
    return shifted;
  endfunction

  always @(posedge clk) begin
    if (start) begin
      model_armed = 1'b1;
      model_active = 1'b0;
      model_theta = 0;
      model_sum_i = 0;
      model_sum_q = 0;
      model_sat = 1'b0;
      model_target = 4096 * blocks;
      model_samples.delete();
    end else if (window_start && (model_armed || model_active)
                 && model_samples.size() < model_target) begin
      if (model_armed) model_first = window_time;
      model_armed = 1'b0;
      model_active = 1'b1;
      model_sum_i += int'(sample.i);
      model_sum_q += int'(sample.q);
      model_theta += 512;
      if (model_theta >= 9375) begin
        bit sat_i;
        bit sat_q;
        int qi;
        int qq;
        model_theta -= 9375;
        qi = rq(model_sum_i, shift, sat_i);
        qq = rq(model_sum_q, shift, sat_q);
        model_sat |= sat_i | sat_q;
        model_samples.push_back(byte'({qq[3:0], qi[3:0]}));
        model_sum_i = 0;
        model_sum_q = 0;
      end
    end
  end

  // ONE CAPTURE
  task automatic capture(int unsigned count, int unsigned s, int spread_value);
    spread = spread_value;
    repeat ($urandom_range(0, 30)) @(posedge clk);
    blocks <= BLOCK_W'(count);
    shift <= 3'(s);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    @(negedge clk);
    `YF_CHECK(busy, "busy after the start");
    while (!done) @(posedge clk);
    @(negedge clk);
    `YF_CHECK(!busy, "idle after done");
    `YF_CHECK_EQ(model_samples.size(), 4096 * count, "model sample count");
    `YF_CHECK_EQ(first_time, model_first, "time of the first captured sample");
    `YF_CHECK_EQ(sat, model_sat, "saturation flag");
    $display("capture of %0d ms, shift %0d, spread %0d, saturated %0d", count, s, spread_value,
             model_sat);

    // read back
    for (int word = 0; word < 1024 * count; word++) begin
      rd_valid <= 1'b1;
      rd_addr <= CAP_ADDR_W'(word);
      @(posedge clk);
      rd_valid <= 1'b0;
      @(negedge clk);
      for (int index = 0; index < 4; index++) begin
        `YF_CHECK_EQ(rd_data[8*index+:8], model_samples[4*word+index],
                     $sformatf("captured sample %0d", 4 * word + index));
      end
    end
  endtask

  initial begin
    int unsigned seed;
    automatic int unsigned first_blocks = 1;
    seed = yf_tb_pkg::seed_from_plusargs();
    void'($value$plusargs("blocks=%d", first_blocks));
    rst_n = 1'b0;
    start = 1'b0;
    blocks = '0;
    shift = '0;
    rd_valid = 1'b0;
    rd_addr = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    windows_on = 1'b1;
    repeat (100) @(posedge clk);

    capture(first_blocks, 2, 8);
    capture(1, 0, 4);
    capture(1, 3, 16);
    `YF_FINISH
  end

endmodule
