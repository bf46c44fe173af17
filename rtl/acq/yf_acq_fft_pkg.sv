// Sizes, twiddle format and latency of the acquisition FFT pipelines.
package yf_acq_fft_pkg;

  // FRAME
  localparam int unsigned FFT_LOG2 = 12;
  localparam int unsigned FFT_POINTS = 2 ** FFT_LOG2;
  localparam int unsigned FFT_MULTIPLIERS = FFT_LOG2 / 2 - 1;  // between the stage pairs

  // TWIDDLES
  localparam int unsigned TWIDDLE_W = 16;  // signed, 1.0 is 2^TWIDDLE_FRACTION
  localparam int unsigned TWIDDLE_FRACTION = 14;
  localparam int unsigned TWIDDLE_LEAD = 3;  // table lookup stages ahead of the data

  // LATENCY
  localparam int unsigned MULTIPLIER_LATENCY = 3;
  localparam int unsigned FFT_LATENCY = (FFT_POINTS - 1) + (FFT_LOG2 - 1)
      + FFT_MULTIPLIERS * MULTIPLIER_LATENCY;  // 4121 beats

  // Delay lines up to this size are shift registers, larger ones use the RAM wrapper.
  localparam int unsigned SHIFT_LIMIT_BITS = 512;

  // Growth bound: rails after butterfly stage s
  function automatic int unsigned stage_width(int unsigned in_width, int unsigned stage);
    return (stage == 0) ? in_width : in_width + stage + 1;
  endfunction

  // Beats from the pipeline input to the input of butterfly stage s (1 to FFT_LOG2), counting one
  // register per stage and MULTIPLIER_LATENCY per multiplier. The forward pipeline has a
  // multiplier after every even stage but the last, the inverse one before every odd stage but
  // the first.
  function automatic int unsigned stage_offset(bit inverse, int unsigned stage);
    int unsigned offset = 0;
    for (int unsigned s = 1; s <= stage; s++) begin
      if (inverse && s % 2 == 1 && s > 1) begin
        offset += MULTIPLIER_LATENCY;
      end
      if (s < stage) begin
        offset += (inverse ? 2 ** (s - 1) : 2 ** (FFT_LOG2 - s)) + 1;
        if (!inverse && s % 2 == 0) begin
          offset += MULTIPLIER_LATENCY;
        end
      end
    end
    return offset;
  endfunction

  function automatic logic [FFT_LOG2-1:0] bit_reverse(logic [FFT_LOG2-1:0] value);
    logic [FFT_LOG2-1:0] reversed;
    for (int b = 0; b < FFT_LOG2; b++) begin
      reversed[b] = value[FFT_LOG2-1-b];
    end
    return reversed;
  endfunction

endpackage
