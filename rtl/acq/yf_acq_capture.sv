// Decimation of the L1/E1 window samples to 4.096 MS/s and the capture RAM.
module yf_acq_capture
  import yf_pkg::*;
  import yf_acq_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // capture control
    input  logic                      i_start,         // capture from the next window start on
    input  logic                      i_abort,         // stop at once
    input  logic     [   BLOCK_W-1:0] i_blocks,        // milliseconds to capture, 1 to 10
    input  logic     [           2:0] i_shift,         // capture shift c
    output logic                      o_busy,
    output logic                      o_done,          // one cycle, after the last word is written
    output rx_time_t                  o_first_time,    // window of the first captured input sample
    output logic                      o_sat,           // a captured sample saturated
    // window samples
    input  logic                      i_window_start,
    input  sample_t                   i_sample,
    input  rx_time_t                  i_window_time,
    // reads, never while busy
    input  logic                      i_rd_valid,
    input  logic     [CAP_ADDR_W-1:0] i_rd_addr,
    output logic     [          31:0] o_rd_data        // one cycle after the read
);

  localparam int unsigned COUNT_W = 16;
  localparam logic [DEC_PHASE_W-1:0] DUMP_FROM = DEC_PHASE_W'(DEC_MODULUS - DEC_STEP);

  typedef logic signed [DEC_SUM_W-1:0] dec_sum_t;

  // CONTROL
  logic               armed_r;  // waiting for the first window
  logic               active_r;
  logic [COUNT_W-1:0] target_r;  // samples to capture
  logic [COUNT_W-1:0] count_r;  // samples captured
  logic [        2:0] shift_r;
  logic               take;

  assign take = i_window_start && (armed_r || active_r);

  // DECIMATOR
  logic     [DEC_PHASE_W-1:0] theta_r;
  dec_sum_t                   sum_i_r;
  dec_sum_t                   sum_q_r;
  dec_sum_t                   total_i;
  dec_sum_t                   total_q;
  logic                       dump;

  assign total_i = sum_i_r + DEC_SUM_W'(i_sample.i);
  assign total_q = sum_q_r + DEC_SUM_W'(i_sample.q);
  assign dump    = theta_r >= DUMP_FROM;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r  <= 1'b0;
      active_r <= 1'b0;
      theta_r  <= '0;
      sum_i_r  <= '0;
      sum_q_r  <= '0;
    end else if (i_start) begin
      armed_r  <= 1'b1;
      active_r <= 1'b0;
      theta_r  <= '0;
      sum_i_r  <= '0;
      sum_q_r  <= '0;
    end else if (i_abort) begin
      armed_r  <= 1'b0;
      active_r <= 1'b0;
    end else if (take) begin
      armed_r <= 1'b0;
      active_r <= 1'b1;
      theta_r <= dump ? theta_r + DEC_PHASE_W'(DEC_STEP) - DEC_PHASE_W'(DEC_MODULUS) :
                        theta_r + DEC_PHASE_W'(DEC_STEP);
      sum_i_r <= dump ? '0 : total_i;
      sum_q_r <= dump ? '0 : total_q;
    end else if (active_r && count_r == target_r) begin
      active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      target_r <= COUNT_W'(i_blocks) << ACQ_LOG_N;
      shift_r  <= i_shift;
    end
    if (take && armed_r) begin
      o_first_time <= i_window_time;
    end
  end

  // REQUANTIZATION
  // The dump is requantized in the cycle after it, well before the next window.
  logic     dumped_r;
  dec_sum_t dump_i_r;
  dec_sum_t dump_q_r;

  function automatic logic [3:0] requant(dec_sum_t value, logic [2:0] shift, output logic sat);
    logic signed [DEC_SUM_W:0] rounded;
    logic signed [DEC_SUM_W:0] shifted;
    rounded = (DEC_SUM_W + 1)'(value);
    if (shift != '0) begin
      rounded = rounded + ((DEC_SUM_W + 1)'(1) << (shift - 3'd1));
    end
    shifted = rounded >>> shift;
    sat = 1'b1;
    if (shifted > 7) return 4'sd7;
    if (shifted < -7) return -4'sd7;
    sat = 1'b0;
    return shifted[3:0];
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dumped_r <= 1'b0;
    end else begin
      dumped_r <= take && dump && !i_start;
    end
    dump_i_r <= total_i;
    dump_q_r <= total_q;
  end

  // PACKING AND WRITE
  logic [ 3:0] quant_i;
  logic [ 3:0] quant_q;
  logic        sat_i;
  logic        sat_q;
  logic [23:0] word_r;  // first three samples of the word
  logic        write;
  logic [31:0] write_data;

  always_comb begin
    quant_i = requant(dump_i_r, shift_r, sat_i);
    quant_q = requant(dump_q_r, shift_r, sat_q);
  end

  assign write      = dumped_r && count_r[1:0] == 2'd3;
  assign write_data = {quant_q, quant_i, word_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      o_sat   <= 1'b0;
    end else if (i_start) begin
      count_r <= '0;
      o_sat   <= 1'b0;
    end else if (dumped_r) begin
      count_r <= count_r + 1'b1;
      o_sat   <= o_sat || sat_i || sat_q;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dumped_r) begin
      case (count_r[1:0])
        2'd0: word_r[7:0] <= {quant_q, quant_i};
        2'd1: word_r[15:8] <= {quant_q, quant_i};
        2'd2: word_r[23:16] <= {quant_q, quant_i};
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done <= 1'b0;
    end else begin
      o_done <= write && count_r + 1'b1 == target_r;
    end
  end

  assign o_busy = armed_r || active_r || dumped_r || o_done;

  // RAM
  yf_ram_sp #(
      .DEPTH(CAP_WORDS),
      .WIDTH(32)
  ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (write || i_rd_valid),
      .i_write(write),
      .i_addr (write ? CAP_ADDR_W'(count_r >> 2) : i_rd_addr),
      .i_wdata(write_data),
      .o_rdata(o_rd_data)
  );

  // ASSERTIONS
  a_no_read_while_writing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(write && i_rd_valid));

  a_blocks_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> i_blocks != '0 && 32'(i_blocks) <= MAX_BLOCKS);

  a_no_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dumped_r |-> count_r < target_r);

  a_dump_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dumped_r |=> !dumped_r);

endmodule
