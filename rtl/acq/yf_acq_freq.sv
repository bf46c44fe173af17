// Carrier word of a Doppler bin, floor(f * 68719477 / 2^16), by a shift-and-add multiply.
module yf_acq_freq
  import yf_acq_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_start,
    input  logic signed [31:0] i_hz,     // -2,048,000 to +2,047,999
    output logic               o_done,   // o_word holds the result from this cycle on
    output logic        [31:0] o_word
);

  localparam int unsigned HZ_W = 24;
  localparam int unsigned STEP_W = 5;
  localparam int unsigned KEEP_W = FREQ_K_W - 16;  // product bits below the word's high part
  localparam logic [2**STEP_W-1:0] K = (2 ** STEP_W)'(FREQ_K);  // padded for the step index

  // One multiplier bit per cycle, least significant first. The high part adds
  // the multiplicand and the pair shifts right by one, so no add is wider than
  // the multiplicand.
  logic                     running_r;
  logic        [STEP_W-1:0] step_r;
  logic signed [  HZ_W-1:0] hz_r;
  logic signed [    HZ_W:0] high_r;
  logic        [KEEP_W-1:0] low_r;
  logic signed [    HZ_W:0] high_sum;

  assign high_sum = K[step_r] ? high_r + (HZ_W + 1)'(hz_r) : high_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      o_done    <= 1'b0;
    end else if (i_start) begin
      running_r <= 1'b1;
      o_done    <= 1'b0;
    end else if (running_r && step_r == STEP_W'(FREQ_K_W - 1)) begin
      running_r <= 1'b0;
      o_done    <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      step_r <= '0;
      hz_r   <= HZ_W'(i_hz);
      high_r <= '0;
      low_r  <= '0;
    end else if (running_r) begin
      step_r <= step_r + 1'b1;
      high_r <= high_sum >>> 1;
      low_r  <= {high_sum[0], low_r[KEEP_W-1:1]};
    end
  end

  // The word is the product without its 16 lowest bits. Bins in range keep the
  // product within 48 bits, so the high part's top bits are sign copies.
  assign o_word = {high_r[31-KEEP_W:0], low_r};

  logic unused_high;
  assign unused_high = ^high_r[HZ_W:32-KEEP_W];

  // ASSERTIONS
  a_hz_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> i_hz >= BIN_MIN_HZ && i_hz <= BIN_MAX_HZ);

endmodule
