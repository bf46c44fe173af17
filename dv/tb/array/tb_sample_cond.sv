// Sample conditioning tests against a model written from the register section's arithmetic.
`include "yf_tb_pkg.svh"

module tb_sample_cond;

  import yf_pkg::*;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        tvalid = 1'b0;
  logic        tready;
  logic [ 7:0] tdata = '0;
  logic        out_valid;
  sample_t     out_sample;
  logic        out_ready = 1'b0;
  reg_req_t    reg_req = '0;
  logic [31:0] reg_rdata;
  logic        overflow_irq;

  string       test_name = "cond_arith";
  longint      cycle = 0;

  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  yf_sample_cond u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_tvalid      (tvalid),
      .o_tready      (tready),
      .i_tdata       (tdata),
      .o_valid       (out_valid),
      .o_sample      (out_sample),
      .i_ready       (out_ready),
      .i_reg         (reg_req),
      .o_reg_rdata   (reg_rdata),
      .o_overflow_irq(overflow_irq)
  );

  `YF_WATCHDOG(clk, 300000)

  // MODEL
  // Written from the arithmetic of the register section, in integers.
  int unsigned cfg_threshold = 0;
  int unsigned cfg_hold = 0;
  int unsigned cfg_dc_shift = 0;
  int unsigned cfg_req_shift = 12;
  int unsigned cfg_stat_log2 = 16;

  int          model_hold = 0;
  int          model_m[2] = '{0, 0};
  int unsigned model_blanked = 0;
  int unsigned stat_count = 0;
  longint      stat_power = 0;
  longint      stat_full = 0;
  longint      stat_power_last = 0;
  longint      stat_full_last = 0;
  int unsigned stat_windows = 0;

  function automatic int floor_pow2(int value, int shift);
    int divisor = 1 << shift;
    if (value >= 0) return value / divisor;
    return -((-value + divisor - 1) / divisor);
  endfunction

  function automatic int to_int4(logic [3:0] bits);
    return bits[3] ? int'(bits) - 16 : int'(bits);
  endfunction

  function automatic int abs_int(int value);
    return value < 0 ? -value : value;
  endfunction

  // returns the output sample and updates the model state
  function automatic sample_t model_step(logic [7:0] beat);
    int x[2];
    int y[2];
    int z[2];
    bit blanked;
    bit trigger;
    sample_t result;
    int shift;
    x[0] = to_int4(beat[3:0]);
    x[1] = to_int4(beat[7:4]);

    trigger = cfg_threshold != 0 && (abs_int(x[0]) >= cfg_threshold || abs_int(x[1]) >= cfg_threshold);
    blanked = trigger || model_hold != 0;
    if (trigger) model_hold = cfg_hold;
    else if (model_hold != 0) model_hold--;
    if (blanked) model_blanked++;

    shift = cfg_dc_shift > 12 ? 12 : cfg_dc_shift;
    for (int rail = 0; rail < 2; rail++) begin
      if (blanked) begin
        y[rail] = 0;
      end else if (shift == 0) begin
        y[rail] = x[rail] * 4096;
        model_m[rail] = 0;
      end else begin
        y[rail] = x[rail] * 4096 - model_m[rail];
        model_m[rail] = model_m[rail] + x[rail] * (1 << (12 - shift)) - floor_pow2(model_m[rail], shift);
      end
      if (shift == 0) model_m[rail] = 0;
      z[rail] = floor_pow2(y[rail] + (cfg_req_shift == 0 ? 0 : (1 << (cfg_req_shift - 1))), cfg_req_shift);
      if (z[rail] > 7) z[rail] = 7;
      if (z[rail] < -8) z[rail] = -8;
    end
    result.i = 4'(z[0]);
    result.q = 4'(z[1]);

    stat_power += z[0] * z[0] + z[1] * z[1];
    stat_full += (z[0] == 7 || z[0] == -8 || z[1] == 7 || z[1] == -8) ? 1 : 0;
    stat_count++;
    if (stat_count == (1 << (cfg_stat_log2 > 24 ? 24 : cfg_stat_log2))) begin
      stat_power_last = stat_power;
      stat_full_last = stat_full;
      stat_windows++;
      stat_power = 0;
      stat_full = 0;
      stat_count = 0;
    end
    return result;
  endfunction

  // SCOREBOARD
  logic [7:0]  sent[$];
  int unsigned outputs = 0;
  int unsigned irq_pulses = 0;
  bit          compare_on = 1'b1;
  sample_t     received[$];

  always @(posedge clk) begin
    if (rst_n && tvalid && tready) sent.push_back(tdata);
    if (rst_n && overflow_irq) irq_pulses++;
    if (rst_n && out_valid && out_ready) begin
      received.push_back(out_sample);
      outputs++;
      if (compare_on) begin
        if (sent.size() == 0) begin
          `YF_CHECK(0, "output without input");
        end else begin
          automatic sample_t expected = model_step(sent.pop_front());
          `YF_CHECK_EQ(out_sample, expected, $sformatf("sample %0d", outputs - 1));
        end
      end
    end
  end

  // HELPERS
  task automatic reg_access(bit write, logic [11:0] addr, logic [31:0] wdata, output logic [31:0] rdata);
    @(negedge clk);
    reg_req = '{req: 1'b1, wr: write, addr: addr, wdata: wdata};
    @(negedge clk);
    reg_req = '0;
    rdata = reg_rdata;
  endtask

  task automatic reg_write(logic [11:0] addr, logic [31:0] wdata);
    logic [31:0] unused;
    reg_access(1'b1, addr, wdata, unused);
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] rdata);
    reg_access(1'b0, addr, '0, rdata);
  endtask

  task automatic reg_expect(logic [11:0] addr, logic [31:0] expected, string what);
    logic [31:0] value;
    reg_read(addr, value);
    `YF_CHECK_EQ(value, expected, what);
  endtask

  task automatic configure(int unsigned threshold, int unsigned hold, int unsigned dc_shift,
                           int unsigned req_shift);
    reg_write(12'h000, (hold << 16) | threshold);
    reg_write(12'h004, dc_shift);
    reg_write(12'h008, req_shift);
    cfg_threshold = threshold > 15 ? 15 : threshold;
    cfg_hold = hold;
    cfg_dc_shift = dc_shift;
    cfg_req_shift = req_shift;
  endtask

  task automatic set_stat_window(int unsigned log2);
    reg_write(12'h00C, log2);
    cfg_stat_log2 = log2;
    stat_power = 0;
    stat_full = 0;
    stat_count = 0;
  endtask

  // a beat every 2 to 9 cycles, the consumer taking one sample every cycle
  task automatic send_beats(int unsigned count, int dc_i, int dc_q, int unsigned pulse_percent);
    for (int index = 0; index < count; index++) begin
      automatic int i = $urandom_range(6) - 3 + dc_i;
      automatic int q = $urandom_range(6) - 3 + dc_q;
      if ($urandom_range(99) < pulse_percent) begin
        i = ($urandom_range(1) == 1) ? 7 : -8;
      end
      if (i > 7) i = 7;
      if (i < -8) i = -8;
      if (q > 7) q = 7;
      if (q < -8) q = -8;
      @(negedge clk);
      tvalid = 1'b1;
      tdata = {4'(q), 4'(i)};
      @(negedge clk);
      tvalid = 1'b0;
      repeat ($urandom_range(7)) @(negedge clk);
    end
  endtask

  task automatic drain();
    repeat (40) @(negedge clk);
    `YF_CHECK_EQ(sent.size(), 0, "every beat left the datapath");
  endtask

  // TESTS
  task automatic test_arith();
    out_ready = 1'b1;
    send_beats(200, 0, 0, 0);  // reset values pass samples unchanged
    drain();
    for (int round = 0; round < 12; round++) begin
      automatic int unsigned threshold = $urandom_range(4, 9);
      automatic int unsigned hold = $urandom_range(3);
      automatic int unsigned dc_shift = $urandom_range(15);
      automatic int unsigned req_shift = $urandom_range(15);
      if (round % 3 == 0) req_shift = 12 - $urandom_range(2);
      configure(round == 0 ? 0 : threshold, hold, dc_shift, req_shift);
      send_beats(400, $urandom_range(4) - 2, $urandom_range(4) - 2, 3);
      drain();
      reg_expect(12'h030, 32'(model_m[0]), "DC_I");
      reg_expect(12'h034, 32'(model_m[1]), "DC_Q");
    end
    reg_expect(12'h018, model_blanked, "BLANK_COUNT");
    reg_write(12'h018, 32'd0);
    reg_expect(12'h018, 32'd0, "BLANK_COUNT cleared by a write");
    `YF_CHECK(model_blanked > 0, "blanking happened");
    reg_expect(12'h014, 32'd0, "no overflow at this rate");
  endtask

  task automatic test_stats();
    out_ready = 1'b1;
    configure(0, 0, 6, 11);
    set_stat_window(4);
    send_beats(16 * 5 + 7, 3, -2, 10);
    drain();
    reg_expect(12'h020, 32'(stat_power_last), "STAT_POWER k=4");
    reg_expect(12'h024, 32'(stat_full_last), "STAT_FULL_SCALE k=4");
    reg_expect(12'h028, stat_windows, "STAT_WINDOWS k=4");
    `YF_CHECK(stat_full_last > 0, "full-scale samples present");

    // a new size discards the open window and keeps the last complete one
    set_stat_window(6);
    send_beats(64 * 2 + 30, -1, 2, 5);
    drain();
    reg_expect(12'h020, 32'(stat_power_last), "STAT_POWER k=6");
    reg_expect(12'h024, 32'(stat_full_last), "STAT_FULL_SCALE k=6");
    reg_expect(12'h028, stat_windows, "STAT_WINDOWS k=6");

    set_stat_window(0);
    send_beats(5, 0, 0, 0);
    drain();
    reg_expect(12'h020, 32'(stat_power_last), "STAT_POWER k=0");
    reg_expect(12'h028, stat_windows, "STAT_WINDOWS k=0");
    reg_expect(12'h00C, 32'd0, "STAT_CTRL");
  endtask

  task automatic test_overflow();
    int unsigned accepted;
    logic [7:0] beats[$];
    logic [31:0] value;
    // nothing drains, so the FIFO and the datapath fill and then every beat is dropped
    compare_on = 1'b0;
    out_ready = 1'b0;
    for (int index = 0; index < 40; index++) begin
      @(negedge clk);
      tvalid = 1'b1;
      tdata = 8'(index * 37 + 5);
      beats.push_back(tdata);
      `YF_CHECK(tready, "tready high out of reset");
    end
    @(negedge clk);
    tvalid = 1'b0;
    repeat (3) @(negedge clk);
    reg_read(12'h014, value);
    accepted = 40 - value;
    `YF_CHECK(accepted >= 8 && accepted <= 16, $sformatf("%0d beats kept while blocked", accepted));
    `YF_CHECK_EQ(irq_pulses, value, "one interrupt pulse per dropped beat");
    reg_expect(12'h010, 32'd1, "overflow status set");
    reg_expect(12'h038, 32'd8, "FIFO holds eight samples");
    out_ready = 1'b1;
    repeat (60) @(negedge clk);
    `YF_CHECK_EQ(received.size(), accepted, "kept beats leave");
    foreach (received[index]) begin
      `YF_CHECK_EQ(received[index], sample_t'({beats[index][3:0], beats[index][7:4]}) ,
                   $sformatf("kept beat %0d in order", index));
    end
    reg_write(12'h010, 32'd0);
    reg_expect(12'h010, 32'd1, "write of 0 keeps the status");
    reg_write(12'h010, 32'd1);
    reg_expect(12'h010, 32'd0, "write of 1 clears the status");
    reg_write(12'h014, 32'd0);
    reg_expect(12'h014, 32'd0, "overflow count cleared");

    // bursts of eight beats at one per cycle while draining one sample per window
    received.delete();
    sent.delete();
    irq_pulses = 0;
    fork
      begin
        repeat (20) begin
          for (int index = 0; index < 8; index++) begin
            @(negedge clk);
            tvalid = 1'b1;
            tdata = 8'($urandom);
          end
          @(negedge clk);
          tvalid = 1'b0;
          repeat (56) @(negedge clk);
        end
      end
      begin
        repeat (20 * 65 / 8 + 20) begin
          @(negedge clk);
          out_ready = 1'b1;
          @(negedge clk);
          out_ready = 1'b0;
          repeat (6) @(negedge clk);
        end
      end
    join
    out_ready = 1'b1;
    repeat (40) @(negedge clk);
    reg_expect(12'h014, 32'd0, "eight-beat bursts fit the FIFO");
    `YF_CHECK_EQ(received.size(), 160, "every burst beat delivered");
    `YF_CHECK_EQ(irq_pulses, 0, "no interrupt");
  endtask

  task automatic test_reset();
    logic [31:0] value;
    out_ready = 1'b1;
    configure(6, 2, 5, 12);
    fork
      send_beats(30, 1, 1, 5);
      begin
        repeat (97) @(negedge clk);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    tvalid = 1'b0;
    compare_on = 1'b0;
    @(negedge clk);
    `YF_CHECK(!tready, "tready low in reset");
    @(negedge clk);
    `YF_CHECK(!tready && !out_valid, "no ready or valid in reset");

    // first cycle after reset: a beat and a register write
    rst_n = 1'b1;
    tvalid = 1'b1;
    tdata = 8'h3d;
    reg_req = '{req: 1'b1, wr: 1'b1, addr: 12'h008, wdata: 32'd11};
    @(posedge clk);
    `YF_CHECK(tready, "tready in the first cycle after reset");
    @(negedge clk);
    tvalid = 1'b0;
    reg_req = '0;
    reg_expect(12'h008, 32'd11, "register written in the first cycle after reset");
    reg_expect(12'h000, 32'd0, "blanking back to reset value");
    reg_expect(12'h004, 32'd0, "DC shift back to reset value");
    reg_expect(12'h014, 32'd0, "overflow count reset");
    reg_expect(12'h018, 32'd0, "blank count reset");
    reg_expect(12'h030, 32'd0, "DC average reset");
    repeat (10) @(negedge clk);
    // 0x3d is I -3, Q 3, and shift 11 doubles it to I -6, Q 6
    `YF_CHECK_EQ(received[received.size() - 1], sample_t'({-4'sd6, 4'sd6}), "first beat after reset");

    // and normal operation from a fresh model
    cfg_threshold = 0;
    cfg_hold = 0;
    cfg_dc_shift = 0;
    cfg_req_shift = 11;
    model_hold = 0;
    model_m = '{0, 0};
    sent.delete();
    compare_on = 1'b1;
    send_beats(100, 0, 0, 0);
    drain();
  endtask

  initial begin
    void'(yf_tb_pkg::seed_from_plusargs());
    void'($value$plusargs("test=%s", test_name));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    case (test_name)
      "cond_arith":    test_arith();
      "cond_stats":    test_stats();
      "cond_overflow": test_overflow();
      "cond_reset":    test_reset();
      default:         `YF_CHECK(0, $sformatf("unknown test %s", test_name));
    endcase
    `YF_FINISH
  end

endmodule
