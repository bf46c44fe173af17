// Sample conditioning of one band: input FIFO, blanking, DC removal, notch filters, requantization and statistics.
module yf_sample_cond
  import yf_pkg::*;
(
    input  logic            i_clk,
    input  logic            i_rst_n,
    // sample stream
    input  logic            i_tvalid,
    output logic            o_tready,
    input  logic     [ 7:0] i_tdata,
    // conditioned samples, held until taken
    output logic            o_valid,
    output sample_t         o_sample,
    input  logic            i_ready,
    // registers and status
    input  reg_req_t        i_reg,
    output logic     [31:0] o_reg_rdata,
    output logic            o_overflow_irq
);

  localparam int unsigned FRAC_W = 12;  // fraction bits of the DC path
  localparam int unsigned DC_W = 17;  // average, signed, 2^-12 input LSB
  localparam int unsigned Y_W = 18;  // DC-removed value
  localparam int unsigned ROUND_W = 19;  // value with the rounding constant
  localparam int unsigned STAT_LOG2_MAX = 24;
  localparam int unsigned DC_SHIFT_MAX = 12;
  localparam int unsigned NUM_NOTCH = 2;
  localparam int unsigned NOTCH_POWER_W = 16;  // removed power of one sample

  // REGISTER OFFSETS
  localparam logic [REG_ADDR_W-1:0] REG_BLANK_CTRL = 12'h000;
  localparam logic [REG_ADDR_W-1:0] REG_DC_CTRL = 12'h004;
  localparam logic [REG_ADDR_W-1:0] REG_REQ_CTRL = 12'h008;
  localparam logic [REG_ADDR_W-1:0] REG_STAT_CTRL = 12'h00C;
  localparam logic [REG_ADDR_W-1:0] REG_STATUS = 12'h010;
  localparam logic [REG_ADDR_W-1:0] REG_OVERFLOW_COUNT = 12'h014;
  localparam logic [REG_ADDR_W-1:0] REG_BLANK_COUNT = 12'h018;
  localparam logic [REG_ADDR_W-1:0] REG_STAT_POWER = 12'h020;
  localparam logic [REG_ADDR_W-1:0] REG_STAT_FULL_SCALE = 12'h024;
  localparam logic [REG_ADDR_W-1:0] REG_STAT_WINDOWS = 12'h028;
  localparam logic [REG_ADDR_W-1:0] REG_DC_I = 12'h030;
  localparam logic [REG_ADDR_W-1:0] REG_DC_Q = 12'h034;
  localparam logic [REG_ADDR_W-1:0] REG_FIFO_LEVEL = 12'h038;
  localparam logic [REG_ADDR_W-1:0] REG_NOTCH_CTRL = 12'h040;  // notch n at + 0x10 (n - 1)
  localparam logic [REG_ADDR_W-1:0] REG_NOTCH_FREQ = 12'h044;
  localparam logic [REG_ADDR_W-1:0] REG_NOTCH_THRESHOLD = 12'h048;
  localparam logic [REG_ADDR_W-1:0] REG_NOTCH_POWER = 12'h04C;
  localparam logic [REG_ADDR_W-1:0] REG_NOTCH_STATUS = 12'h060;
  localparam logic [REG_ADDR_W-1:0] NOTCH_STRIDE = 12'h010;

  // CONFIGURATION REGISTERS
  logic [          3:0]       blank_threshold_r;
  logic [         15:0]       blank_hold_r;
  logic [          3:0]       dc_shift_r;
  logic [          3:0]       req_shift_r;
  logic [          4:0]       stat_log2_r;
  logic                       reg_write;
  logic                       stat_restart;
  logic [NUM_NOTCH-1:0]       notch_enable_r;
  logic [NUM_NOTCH-1:0][ 3:0] notch_radius_r;
  logic [NUM_NOTCH-1:0][ 4:0] notch_step_r;
  logic [NUM_NOTCH-1:0][31:0] notch_threshold_r;
  logic [NUM_NOTCH-1:0]       notch_freq_write;

  assign reg_write    = i_reg.req && i_reg.wr;
  assign stat_restart = reg_write && i_reg.addr == REG_STAT_CTRL;

  // NOTCH REGISTERS
  for (genvar n = 0; n < NUM_NOTCH; n++) begin : g_notch_regs
    localparam logic [REG_ADDR_W-1:0] OFFSET = REG_ADDR_W'(n) * NOTCH_STRIDE;

    assign notch_freq_write[n] = reg_write && i_reg.addr == REG_NOTCH_FREQ + OFFSET;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        notch_enable_r[n]    <= 1'b0;
        notch_radius_r[n]    <= '0;
        notch_step_r[n]      <= '0;
        notch_threshold_r[n] <= '0;
      end else if (reg_write && i_reg.addr == REG_NOTCH_CTRL + OFFSET) begin
        notch_enable_r[n] <= i_reg.wdata[0];
        notch_radius_r[n] <= i_reg.wdata[11:8];
        notch_step_r[n]   <= i_reg.wdata[20:16];
      end else if (reg_write && i_reg.addr == REG_NOTCH_THRESHOLD + OFFSET) begin
        notch_threshold_r[n] <= i_reg.wdata;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blank_threshold_r <= '0;
      blank_hold_r      <= '0;
      dc_shift_r        <= '0;
      req_shift_r       <= 4'd12;
      stat_log2_r       <= 5'd16;
    end else if (reg_write) begin
      case (i_reg.addr)
        REG_BLANK_CTRL: begin
          blank_threshold_r <= i_reg.wdata[3:0];
          blank_hold_r      <= i_reg.wdata[31:16];
        end
        REG_DC_CTRL:   dc_shift_r <= i_reg.wdata[3:0];
        REG_REQ_CTRL:  req_shift_r <= i_reg.wdata[3:0];
        REG_STAT_CTRL: stat_log2_r <= i_reg.wdata[4:0];
        default:       ;
      endcase
    end
  end

  // INPUT FIFO
  // The stream is never stalled. A beat that finds the FIFO full is dropped.
  logic       fifo_ready;
  logic       fifo_valid;
  logic [7:0] fifo_data;
  logic [3:0] fifo_count;
  logic       pop;
  logic       overflow;
  logic       move;
  logic       advance;

  assign o_tready = i_rst_n;
  assign overflow = i_rst_n && i_tvalid && !fifo_ready;

  yf_fifo #(
      .DEPTH(8),
      .WIDTH(8)
  ) u_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_tvalid),
      .o_in_ready (fifo_ready),
      .i_in_data  (i_tdata),
      .o_out_valid(fifo_valid),
      .i_out_ready(advance),
      .o_out_data (fifo_data),
      .o_count    (fifo_count)
  );

  // The stages after the notches advance together when the output is free or
  // being taken. Those before them do the same while the notches are bypassed,
  // and otherwise whenever the DC stage is empty or hands its sample over.
  assign move = !o_valid || i_ready;
  assign pop  = advance && fifo_valid;

  // BLANKING
  logic signed [ 3:0] raw_i;
  logic signed [ 3:0] raw_q;
  logic        [ 3:0] mag_i;
  logic        [ 3:0] mag_q;
  logic               trigger;
  logic               blank;
  logic        [15:0] hold_left_r;
  logic               blank_valid_r;
  logic               blank_flag_r;
  logic signed [ 3:0] blank_i_r;
  logic signed [ 3:0] blank_q_r;

  assign raw_i = fifo_data[3:0];
  assign raw_q = fifo_data[7:4];
  assign mag_i = raw_i[3] ? $unsigned(-raw_i) : $unsigned(raw_i);
  assign mag_q = raw_q[3] ? $unsigned(-raw_q) : $unsigned(raw_q);
  assign trigger = blank_threshold_r != '0 && (mag_i >= blank_threshold_r || mag_q >= blank_threshold_r);
  assign blank = trigger || hold_left_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_left_r   <= '0;
      blank_valid_r <= 1'b0;
    end else if (advance) begin
      blank_valid_r <= fifo_valid;
      if (fifo_valid) begin
        if (trigger) begin
          hold_left_r <= blank_hold_r;
        end else if (hold_left_r != '0) begin
          hold_left_r <= hold_left_r - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      blank_flag_r <= blank;
      blank_i_r    <= blank ? 4'sd0 : raw_i;
      blank_q_r    <= blank ? 4'sd0 : raw_q;
    end
  end

  // DC REMOVAL
  // The output uses the average before the sample's own update. The update
  // is m + x * 2^(12-s) - (m >>> s), one carry-save sum and one add.
  logic signed [DC_W-1:0] dc_i_r;
  logic signed [DC_W-1:0] dc_q_r;
  logic signed [DC_W-1:0] dc_i_nxt;
  logic signed [DC_W-1:0] dc_q_nxt;
  logic                   dc_on;
  logic        [     3:0] dc_shift;
  logic                   dc_valid_r;
  logic signed [ Y_W-1:0] dc_y_i_r;
  logic signed [ Y_W-1:0] dc_y_q_r;
  logic                   dc_blank_r;

  // The sum needs two guard bits on the way, and the result always fits.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic signed [DC_W-1:0] dc_update(logic signed [DC_W-1:0] average,
                                                       logic signed [3:0] x, logic [3:0] shift);
    logic signed [DC_W+1:0] step_in;
    logic signed [DC_W+1:0] step_out;
    logic signed [DC_W+1:0] sum;
    step_in  = (DC_W + 2)'(x) <<< (FRAC_W - 32'(shift));
    step_out = (DC_W + 2)'(average) >>> shift;
    sum      = (DC_W + 2)'(average) + step_in - step_out;
    return sum[DC_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign dc_on    = dc_shift_r != '0;
  assign dc_shift = (32'(dc_shift_r) > DC_SHIFT_MAX) ? 4'(DC_SHIFT_MAX) : dc_shift_r;
  assign dc_i_nxt = dc_update(dc_i_r, blank_i_r, dc_shift);
  assign dc_q_nxt = dc_update(dc_q_r, blank_q_r, dc_shift);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dc_i_r     <= '0;
      dc_q_r     <= '0;
      dc_valid_r <= 1'b0;
    end else if (!dc_on) begin
      dc_i_r <= '0;
      dc_q_r <= '0;
      if (advance) begin
        dc_valid_r <= blank_valid_r;
      end
    end else if (advance) begin
      dc_valid_r <= blank_valid_r;
      if (blank_valid_r && !blank_flag_r) begin
        dc_i_r <= dc_i_nxt;
        dc_q_r <= dc_q_nxt;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      dc_y_i_r   <= blank_flag_r ? '0 : ((Y_W)'(blank_i_r) <<< FRAC_W) - (Y_W)'(dc_i_r);
      dc_y_q_r   <= blank_flag_r ? '0 : ((Y_W)'(blank_q_r) <<< FRAC_W) - (Y_W)'(dc_q_r);
      dc_blank_r <= blank_flag_r;
    end
  end

  // NOTCH FILTERS
  // With both notches off and the filter empty, the DC stage feeds
  // requantization directly, with the timing of a unit without notches. A
  // sample never overtakes one still in the filter.
  logic                                           notch_on;
  logic                                           bypass;
  logic                                           notch_ready;
  logic                                           notch_accept;
  logic                                           notch_valid;
  logic                                           notch_busy;
  logic                                           notch_take;
  logic signed [      Y_W-1:0]                    notch_y_i;
  logic signed [      Y_W-1:0]                    notch_y_q;
  logic        [NUM_NOTCH-1:0][NOTCH_POWER_W-1:0] notch_power;
  logic        [NUM_NOTCH-1:0][             31:0] notch_freq;
  logic                                           round_in_valid;
  logic signed [      Y_W-1:0]                    notch_i;
  logic signed [      Y_W-1:0]                    notch_q;
  logic        [NUM_NOTCH-1:0][NOTCH_POWER_W-1:0] removed;

  assign notch_on     = |notch_enable_r;
  assign bypass       = !notch_on && !notch_busy;
  assign notch_accept = dc_valid_r && notch_on && notch_ready;
  assign notch_take   = move && notch_valid;
  assign advance      = bypass ? move : (!dc_valid_r || notch_accept);

  yf_cond_notch #(
      .Y_W      (Y_W),
      .NUM_NOTCH(NUM_NOTCH),
      .POWER_W  (NOTCH_POWER_W)
  ) u_notch (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_enable      (notch_enable_r),
      .i_radius_shift(notch_radius_r),
      .i_step_shift  (notch_step_r),
      .i_freq_write  (notch_freq_write),
      .i_freq_wdata  (i_reg.wdata),
      .o_freq        (notch_freq),
      .i_valid       (dc_valid_r && notch_on),
      .o_ready       (notch_ready),
      .i_blank       (dc_blank_r),
      .i_y_i         (dc_y_i_r),
      .i_y_q         (dc_y_q_r),
      .o_valid       (notch_valid),
      .o_y_i         (notch_y_i),
      .o_y_q         (notch_y_q),
      .o_power       (notch_power),
      .i_take        (notch_take),
      .o_busy        (notch_busy)
  );

  assign round_in_valid = notch_valid || (bypass && dc_valid_r);
  assign notch_i        = notch_valid ? notch_y_i : dc_y_i_r;
  assign notch_q        = notch_valid ? notch_y_q : dc_y_q_r;
  assign removed        = notch_valid ? notch_power : '0;

  // REQUANTIZATION
  // Round half up at the shift, then saturate to four bits.
  logic signed [  ROUND_W-1:0]                    round_const;
  logic signed [  ROUND_W-1:0]                    round_i_r;
  logic signed [  ROUND_W-1:0]                    round_q_r;
  logic                                           round_valid_r;
  logic        [NUM_NOTCH-1:0][NOTCH_POWER_W-1:0] round_removed_r;
  logic signed [          3:0]                    sat_i;
  logic signed [          3:0]                    sat_q;

  assign round_const = (req_shift_r == '0) ? '0 : ROUND_W'(1) <<< (req_shift_r - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      round_valid_r <= 1'b0;
    end else if (move) begin
      round_valid_r <= round_in_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (move) begin
      round_i_r <= ((ROUND_W)'(notch_i) + round_const) >>> req_shift_r;
      round_q_r <= ((ROUND_W)'(notch_q) + round_const) >>> req_shift_r;
      round_removed_r <= removed;
    end
  end

  function automatic logic signed [3:0] saturate(logic signed [ROUND_W-1:0] value);
    if (value > ROUND_W'(7)) begin
      return 4'sd7;
    end else if (value < -ROUND_W'(8)) begin
      return -4'sd8;
    end
    return value[3:0];
  endfunction

  assign sat_i = saturate(round_i_r);
  assign sat_q = saturate(round_q_r);

  // OUTPUT
  logic load_out;

  assign load_out = move && round_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else if (move) begin
      o_valid <= round_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_out) begin
      o_sample.i <= sat_i;
      o_sample.q <= sat_q;
    end
  end

  // POWER STATISTICS
  logic                                        stat_valid_r;
  logic [              7:0]                    stat_power_r;  // I^2 + Q^2 of one sample
  logic                                        stat_full_r;
  logic [STAT_LOG2_MAX-1:0]                    stat_count_r;
  logic [STAT_LOG2_MAX-1:0]                    stat_last;
  logic [             31:0]                    power_sum_r;
  logic [             31:0]                    full_sum_r;
  logic [             31:0]                    power_sum_nxt;
  logic [             31:0]                    full_sum_nxt;
  logic [             31:0]                    stat_power_latched_r;
  logic [             31:0]                    stat_full_latched_r;
  logic [             31:0]                    stat_windows_r;
  logic [              4:0]                    stat_log2;
  logic [    NUM_NOTCH-1:0][NOTCH_POWER_W-1:0] stat_removed_r;
  logic [    NUM_NOTCH-1:0][             31:0] notch_sum_r;
  logic [    NUM_NOTCH-1:0][             31:0] notch_sum_nxt;
  logic [    NUM_NOTCH-1:0][             31:0] notch_power_latched_r;
  logic [    NUM_NOTCH-1:0]                    notch_detect_r;

  function automatic logic [7:0] square(logic signed [3:0] value);
    logic signed [7:0] wide;
    wide = 8'(value);
    return wide * wide;
  endfunction

  assign stat_log2 = (32'(stat_log2_r) > STAT_LOG2_MAX) ? 5'(STAT_LOG2_MAX) : stat_log2_r;
  assign stat_last = STAT_LOG2_MAX'((33'(1) << stat_log2) - 1);
  assign power_sum_nxt = power_sum_r + 32'(stat_power_r);
  assign full_sum_nxt = full_sum_r + 32'(stat_full_r);

  // The removed-power sums saturate, because a strong tone over 2^24 samples can pass 2^32.
  for (genvar n = 0; n < NUM_NOTCH; n++) begin : g_notch_sum
    logic [32:0] wide;
    assign wide             = 33'(notch_sum_r[n]) + 33'(stat_removed_r[n]);
    assign notch_sum_nxt[n] = wide[32] ? '1 : wide[31:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_valid_r <= 1'b0;
    end else begin
      stat_valid_r <= load_out;
    end
    stat_power_r <= square(sat_i) + square(sat_q);
    stat_full_r <= sat_i == 4'sd7 || sat_i == -4'sd8 || sat_q == 4'sd7 || sat_q == -4'sd8;
    stat_removed_r <= round_removed_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_count_r          <= '0;
      power_sum_r           <= '0;
      full_sum_r            <= '0;
      stat_power_latched_r  <= '0;
      stat_full_latched_r   <= '0;
      stat_windows_r        <= '0;
      notch_sum_r           <= '0;
      notch_power_latched_r <= '0;
      notch_detect_r        <= '0;
    end else if (stat_restart) begin
      stat_count_r <= '0;
      power_sum_r  <= '0;
      full_sum_r   <= '0;
      notch_sum_r  <= '0;
    end else if (stat_valid_r) begin
      if (stat_count_r == stat_last) begin
        stat_count_r          <= '0;
        power_sum_r           <= '0;
        full_sum_r            <= '0;
        stat_power_latched_r  <= power_sum_nxt;
        stat_full_latched_r   <= full_sum_nxt;
        stat_windows_r        <= stat_windows_r + 1'b1;
        notch_sum_r           <= '0;
        notch_power_latched_r <= notch_sum_nxt;
        for (int n = 0; n < NUM_NOTCH; n++) begin
          notch_detect_r[n] <= notch_sum_nxt[n] > notch_threshold_r[n];
        end
      end else begin
        stat_count_r <= stat_count_r + 1'b1;
        power_sum_r  <= power_sum_nxt;
        full_sum_r   <= full_sum_nxt;
        notch_sum_r  <= notch_sum_nxt;
      end
    end
  end

  // ERROR COUNTERS
  logic [31:0] overflow_count_r;
  logic [31:0] blank_count_r;
  logic        overflow_status_r;
  logic        count_blank;

  assign count_blank = pop && blank;

  // A count in the cycle of a clearing write is kept.
  function automatic logic [31:0] count_step(logic [31:0] count, logic clear, logic step);
    if (clear) return {31'b0, step};
    return (step && count != '1) ? count + 1'b1 : count;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overflow_count_r  <= '0;
      blank_count_r     <= '0;
      overflow_status_r <= 1'b0;
      o_overflow_irq    <= 1'b0;
    end else begin
      o_overflow_irq <= overflow;

      overflow_count_r <= count_step(
          overflow_count_r, reg_write && i_reg.addr == REG_OVERFLOW_COUNT, overflow
      );
      blank_count_r <= count_step(
          blank_count_r, reg_write && i_reg.addr == REG_BLANK_COUNT, count_blank
      );

      if (overflow) begin
        overflow_status_r <= 1'b1;
      end else if (reg_write && i_reg.addr == REG_STATUS && i_reg.wdata[0]) begin
        overflow_status_r <= 1'b0;
      end
    end
  end

  // REGISTER READ
  logic [31:0] read_value;

  always_comb begin
    case (i_reg.addr)
      REG_BLANK_CTRL:      read_value = {blank_hold_r, 12'h0, blank_threshold_r};
      REG_DC_CTRL:         read_value = 32'(dc_shift_r);
      REG_REQ_CTRL:        read_value = 32'(req_shift_r);
      REG_STAT_CTRL:       read_value = 32'(stat_log2_r);
      REG_STATUS:          read_value = 32'(overflow_status_r);
      REG_OVERFLOW_COUNT:  read_value = overflow_count_r;
      REG_BLANK_COUNT:     read_value = blank_count_r;
      REG_STAT_POWER:      read_value = stat_power_latched_r;
      REG_STAT_FULL_SCALE: read_value = stat_full_latched_r;
      REG_STAT_WINDOWS:    read_value = stat_windows_r;
      REG_DC_I:            read_value = 32'(dc_i_r);
      REG_DC_Q:            read_value = 32'(dc_q_r);
      REG_FIFO_LEVEL:      read_value = 32'(fifo_count);
      REG_NOTCH_STATUS:    read_value = 32'(notch_detect_r);
      default:             read_value = '0;
    endcase
    for (int n = 0; n < NUM_NOTCH; n++) begin
      if (i_reg.addr == REG_NOTCH_CTRL + REG_ADDR_W'(n) * NOTCH_STRIDE) begin
        read_value = {11'h0, notch_step_r[n], 4'h0, notch_radius_r[n], 7'h0, notch_enable_r[n]};
      end else if (i_reg.addr == REG_NOTCH_FREQ + REG_ADDR_W'(n) * NOTCH_STRIDE) begin
        read_value = notch_freq[n];
      end else if (i_reg.addr == REG_NOTCH_THRESHOLD + REG_ADDR_W'(n) * NOTCH_STRIDE) begin
        read_value = notch_threshold_r[n];
      end else if (i_reg.addr == REG_NOTCH_POWER + REG_ADDR_W'(n) * NOTCH_STRIDE) begin
        read_value = notch_power_latched_r[n];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_reg_rdata <= '0;
    end else begin
      o_reg_rdata <= i_reg.req ? read_value : '0;
    end
  end

  // ASSERTIONS
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_tready);

  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(
      o_sample
  ));

  a_overflow_only_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) overflow |-> i_tvalid && !fifo_ready);

  a_dc_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dc_i_r >= -(DC_W)'(32768) && dc_i_r <= (DC_W)'(32768) &&
    dc_q_r >= -(DC_W)'(32768) && dc_q_r <= (DC_W)'(32768));

  a_irq_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_overflow_irq |-> $past(overflow));

endmodule
