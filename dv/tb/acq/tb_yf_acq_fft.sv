// Streams frames through the acquisition FFT pipelines and compares them with numpy.fft and the model.
`include "yf_tb_pkg.svh"

module tb_yf_acq_fft;
  import yf_acq_fft_pkg::*;

  parameter int unsigned MODE = 0;  // 0 forward, 1 inverse, 2 forward then inverse
  parameter int unsigned IN_W = 8;

  localparam int unsigned FWD_OUT_W = IN_W + 13;
  localparam int unsigned OUT_W = (MODE == 2) ? FWD_OUT_W + 13 : FWD_OUT_W;
  localparam longint POINTS = 64'(FFT_POINTS);
  localparam longint LATENCY = 64'(FFT_LATENCY);
  localparam longint PIPE_LATENCY = (MODE == 2) ? 2 * LATENCY : LATENCY;

  typedef struct {
    real sample_bound;  // of each rail's error
    real energy_bound;  // of the frame's L2 error
    real re[FFT_POINTS];  // exact DFT from numpy, natural index order
    real im[FFT_POINTS];
    longint model_re[FFT_POINTS];  // fixed-point model of the dataflow
    longint model_im[FFT_POINTS];
  } frame_t;

  logic                    clk = 1'b0;
  logic                    rst_n = 1'b0;
  logic                    valid = 1'b0;
  logic signed [ IN_W-1:0] in_re;
  logic signed [ IN_W-1:0] in_im;
  logic                    out_valid;
  logic signed [OUT_W-1:0] out_re;
  logic signed [OUT_W-1:0] out_im;
  logic [FFT_LOG2-1:0]     out_index;

  always #1 clk = ~clk;

  `YF_WATCHDOG(clk, 400000)

  // DESIGN
  if (MODE == 0) begin : g_forward
    yf_acq_fft_fwd #(
        .IN_W(IN_W),
        .OUT_W(OUT_W)
    ) u_dut (
        .i_clk(clk),
        .i_rst_n(rst_n),
        .i_valid(valid),
        .i_re(in_re),
        .i_im(in_im),
        .o_valid(out_valid),
        .o_re(out_re),
        .o_im(out_im),
        .o_index(out_index)
    );
  end else if (MODE == 1) begin : g_inverse
    yf_acq_fft_inv #(
        .IN_W(IN_W),
        .OUT_W(OUT_W)
    ) u_dut (
        .i_clk(clk),
        .i_rst_n(rst_n),
        .i_valid(valid),
        .i_re(in_re),
        .i_im(in_im),
        .o_valid(out_valid),
        .o_re(out_re),
        .o_im(out_im),
        .o_index(out_index)
    );
  end else begin : g_round_trip
    logic                        spectrum_valid;
    logic signed [FWD_OUT_W-1:0] spectrum_re;
    logic signed [FWD_OUT_W-1:0] spectrum_im;
    logic [FFT_LOG2-1:0]         spectrum_index;

    yf_acq_fft_fwd #(
        .IN_W(IN_W),
        .OUT_W(FWD_OUT_W)
    ) u_forward (
        .i_clk(clk),
        .i_rst_n(rst_n),
        .i_valid(valid),
        .i_re(in_re),
        .i_im(in_im),
        .o_valid(spectrum_valid),
        .o_re(spectrum_re),
        .o_im(spectrum_im),
        .o_index(spectrum_index)
    );

    yf_acq_fft_inv #(
        .IN_W(FWD_OUT_W),
        .OUT_W(OUT_W)
    ) u_inverse (
        .i_clk(clk),
        .i_rst_n(rst_n),
        .i_valid(spectrum_valid),
        .i_re(spectrum_re),
        .i_im(spectrum_im),
        .o_valid(out_valid),
        .o_re(out_re),
        .o_im(out_im),
        .o_index(out_index)
    );
  end

  // VECTORS
  longint sample_re[];
  longint sample_im[];
  frame_t expected[2][];  // per epoch, the reset separating the two

  task automatic load(string test_dir);
    int fd;
    int count;
    int frames[2];
    longint re;
    longint im;
    fd = $fopen({test_dir, "/fft_inputs.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/fft_inputs.txt", test_dir);
    if ($fscanf(fd, "%d", count) != 1) $fatal(1, "no sample count");
    sample_re = new[count];
    sample_im = new[count];
    for (int i = 0; i < count; i++) begin
      if ($fscanf(fd, "%d %d", re, im) != 2) $fatal(1, "unreadable input sample %0d", i);
      sample_re[i] = re;
      sample_im[i] = im;
    end
    $fclose(fd);

    fd = $fopen({test_dir, "/fft_expected.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/fft_expected.txt", test_dir);
    if ($fscanf(fd, "%d %d", frames[0], frames[1]) != 2) $fatal(1, "no frame counts");
    for (int epoch = 0; epoch < 2; epoch++) begin
      expected[epoch] = new[frames[epoch]];
      for (int f = 0; f < frames[epoch]; f++) begin
        if ($fscanf(fd, "%f %f", expected[epoch][f].sample_bound, expected[epoch][f].energy_bound)
            != 2) begin
          $fatal(1, "unreadable bounds of frame %0d", f);
        end
        for (int k = 0; k < FFT_POINTS; k++) begin
          if ($fscanf(fd, "%f %f %d %d", expected[epoch][f].re[k], expected[epoch][f].im[k],
                      expected[epoch][f].model_re[k], expected[epoch][f].model_im[k]) != 4) begin
            $fatal(1, "unreadable expected value %0d of frame %0d", k, f);
          end
        end
      end
    end
    $fclose(fd);
    $display("%0d input samples, %0d frames before and %0d after the reset", count, frames[0],
             frames[1]);
  endtask

  // OUTPUT CHECK
  // Outputs are counted from each reset. Output j follows input beat j + latency, has stream
  // position j mod 4096 and belongs to frame j / 4096 of the epoch.
  int     epoch = 0;
  longint beats = 0;  // input beats since reset, including the one sampled at this edge
  longint outputs = 0;
  real    frame_energy = 0.0;
  real    worst_ratio = 0.0;  // largest error seen against its bound

  always @(posedge clk) begin
    if (!rst_n) begin
      beats <= 0;
    end else if (valid) begin
      beats <= beats + 1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      `YF_CHECK(out_valid !== 1'b1 || MODE == 2, "output during reset");
      outputs = 0;
      frame_energy = 0.0;
    end else if (out_valid) begin
      automatic longint frame = outputs / POINTS;
      automatic int unsigned position = 32'(outputs % POINTS);
      automatic logic [FFT_LOG2-1:0] index = (MODE == 0) ? bit_reverse(FFT_LOG2'(position))
                                                           : FFT_LOG2'(position);
      `YF_CHECK(!$isunknown({out_re, out_im, out_index}), "unknown output");
      `YF_CHECK_EQ(out_index, index, $sformatf("index of output %0d", outputs));
      if (MODE != 2) begin
        `YF_CHECK_EQ(beats, outputs + PIPE_LATENCY + 1, $sformatf("latency of output %0d", outputs));
      end
      if (frame < longint'(expected[epoch].size())) begin
        automatic real error_re = real'(longint'(out_re)) - expected[epoch][frame].re[out_index];
        automatic real error_im = real'(longint'(out_im)) - expected[epoch][frame].im[out_index];
        automatic real bound = expected[epoch][frame].sample_bound;
        automatic real error = (error_re < 0 ? -error_re : error_re) > (error_im < 0 ? -error_im : error_im)
                             ? (error_re < 0 ? -error_re : error_re) : (error_im < 0 ? -error_im : error_im);
        `YF_CHECK(error <= bound, $sformatf(
                  "epoch %0d frame %0d index %0d: got %0d %0d, expected %f %f, bound %f", epoch,
                  frame, out_index, longint'(out_re), longint'(out_im),
                  expected[epoch][frame].re[out_index], expected[epoch][frame].im[out_index], bound));
        if (error / bound > worst_ratio) worst_ratio = error / bound;
        `YF_CHECK_EQ(longint'(out_re), expected[epoch][frame].model_re[out_index], $sformatf(
                     "epoch %0d frame %0d index %0d: real part against the model", epoch, frame,
                     out_index));
        `YF_CHECK_EQ(longint'(out_im), expected[epoch][frame].model_im[out_index], $sformatf(
                     "epoch %0d frame %0d index %0d: imaginary part against the model", epoch,
                     frame, out_index));
        frame_energy += error_re * error_re + error_im * error_im;
        if (position == FFT_POINTS - 1) begin
          `YF_CHECK($sqrt(frame_energy) <= expected[epoch][frame].energy_bound, $sformatf(
                    "epoch %0d frame %0d: L2 error %f above %f", epoch, frame, $sqrt(frame_energy),
                    expected[epoch][frame].energy_bound));
          $display("epoch %0d frame %0d: L2 error %.2f, bound %.2f", epoch, frame,
                   $sqrt(frame_energy), expected[epoch][frame].energy_bound);
          frame_energy = 0.0;
        end
      end else begin
        `YF_CHECK(0, $sformatf("epoch %0d: output %0d beyond the frames fed", epoch, outputs));
      end
      outputs++;
    end
  end

  // STIMULUS
  int unsigned idle_percent = 0;
  longint      reset_after = 0;  // input beats before the reset in mid-frame, 0 for none
  bit          busy_reset = 0;  // i_valid high with random samples during the reset

  task automatic send(longint re, longint im);
    while ($urandom_range(99) < idle_percent) begin
      valid <= 1'b0;
      in_re <= 'x;
      in_im <= 'x;
      @(posedge clk);
    end
    valid <= 1'b1;
    in_re <= IN_W'(re);
    in_im <= IN_W'(im);
    @(posedge clk);
  endtask

  initial begin
    automatic string  test_dir = ".";
    automatic longint next = 0;
    automatic longint first_epoch_outputs;
    void'(yf_tb_pkg::seed_from_plusargs());
    void'($value$plusargs("test_dir=%s", test_dir));
    void'($value$plusargs("idle=%d", idle_percent));
    void'($value$plusargs("reset_after=%d", reset_after));
    void'($value$plusargs("busy_reset=%d", busy_reset));
    load(test_dir);
    epoch = (reset_after > 0) ? 0 : 1;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    if (reset_after > 0) begin
      while (next < reset_after) begin
        send(sample_re[next], sample_im[next]);
        next++;
      end
      valid <= 1'b0;
      in_re <= 'x;
      in_im <= 'x;
      repeat (2) @(posedge clk);
      first_epoch_outputs = outputs;
      `YF_CHECK_EQ(first_epoch_outputs, reset_after > LATENCY ? reset_after - LATENCY : 0,
                   "outputs before the reset");
      rst_n <= 1'b0;
      for (int i = 0; i < 3; i++) begin
        if (busy_reset) begin
          valid <= 1'b1;
          in_re <= IN_W'($urandom);
          in_im <= IN_W'($urandom);
        end
        @(posedge clk);
      end
      rst_n <= 1'b1;
      epoch = 1;
    end

    while (next < longint'(sample_re.size())) begin
      send(sample_re[next], sample_im[next]);
      next++;
    end
    for (longint i = 0; i < PIPE_LATENCY; i++) begin
      send(0, 0);
    end
    valid <= 1'b0;
    in_re <= 'x;
    in_im <= 'x;
    repeat (4) @(posedge clk);

    `YF_CHECK_EQ(outputs, longint'(expected[epoch].size()) * POINTS, "outputs after the last reset");
    $display("%0d outputs checked in the last epoch, worst error %.3f of its bound", outputs,
             worst_ratio);
    `YF_FINISH
  end

endmodule
