// Timebase tests: window start rule, PPS timing, time-mark capture, latch windows, registers and reset.
`include "yf_tb_pkg.svh"

module tb_timebase;

  import yf_pkg::*;

  logic          clk = 1'b0;
  logic          rst_n = 1'b0;
  logic [   1:0] band_enable = 2'b11;
  logic          l1_valid = 1'b0;
  logic          l1_ready;
  sample_t       l1_sample = '0;
  logic          l5_valid = 1'b0;
  logic          l5_ready;
  sample_t       l5_sample = '0;
  logic          window_start;
  band_samples_t samples;
  rx_time_t      window_time;
  logic [   2:0] cycle_phase;
  logic          pps;
  logic          time_mark = 1'b0;
  logic          event_valid;
  event_t        event_data;
  logic          event_ready = 1'b1;
  reg_req_t      reg_req = '0;
  logic [  31:0] reg_rdata;
  logic          latch;
  logic [   3:0] latch_trigger;
  logic          latch_busy = 1'b0;
  logic          unit_valid = 1'b0;
  cmd_words_t    unit_words = '0;
  logic          unit_rsp_valid;
  logic          unit_rsp_ok;
  logic [   7:0] unit_rsp_reason;

  string         test_name = "tb_window";

  always #10 clk = !clk;  // the time mark moves in steps of a tenth of a cycle

  yf_timebase u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_band_enable (band_enable),
      .i_l1_valid    (l1_valid),
      .o_l1_ready    (l1_ready),
      .i_l1_sample   (l1_sample),
      .i_l5_valid    (l5_valid),
      .o_l5_ready    (l5_ready),
      .i_l5_sample   (l5_sample),
      .o_window_start(window_start),
      .o_samples     (samples),
      .o_window_time (window_time),
      .o_cycle_phase (cycle_phase),
      .o_pps         (pps),
      .i_time_mark   (time_mark),
      .o_event_valid (event_valid),
      .o_event       (event_data),
      .i_event_ready (event_ready),
      .o_latch          (latch),
      .o_latch_trigger  (latch_trigger),
      .i_latch_busy     (latch_busy),
      .i_unit_valid     (unit_valid),
      .i_unit_words     (unit_words),
      .o_unit_rsp_valid (unit_rsp_valid),
      .o_unit_rsp_ok    (unit_rsp_ok),
      .o_unit_rsp_reason(unit_rsp_reason),
      .i_reg         (reg_req),
      .o_reg_rdata   (reg_rdata)
  );

  `YF_WATCHDOG(clk, 200000)

  // SAMPLE SOURCES
  // Each band offers its next sample with a probability per cycle and holds
  // it until taken.
  int unsigned offer_percent[2] = '{100, 100};
  sample_t     taken[2][$];
  bit          taken_now[2] = '{0, 0};

  always @(posedge clk) begin
    if (rst_n && l1_valid && l1_ready) begin
      taken[0].push_back(l1_sample);
      taken_now[0] = 1'b1;
    end
    if (rst_n && l5_valid && l5_ready) begin
      taken[1].push_back(l5_sample);
      taken_now[1] = 1'b1;
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      l1_valid = 1'b0;
      l5_valid = 1'b0;
    end else begin
      if (!l1_valid || taken_now[0]) begin
        l1_valid  = $urandom_range(99) < offer_percent[0];
        l1_sample = sample_t'($urandom);
      end
      if (!l5_valid || taken_now[1]) begin
        l5_valid  = $urandom_range(99) < offer_percent[1];
        l5_sample = sample_t'($urandom);
      end
    end
    taken_now = '{0, 0};
  end

  // WINDOW MODEL
  // Receiver time after each edge: windows started since reset and the cycle
  // phase, which counts 0 to 7 and waits at 7.
  longint      model_time = 0;
  int unsigned model_phase = 7;
  bit          model_start = 1'b0;
  int unsigned windows_seen = 0;
  bit          check_window = 1'b1;

  // pps model
  bit          pps_enabled = 1'b0;
  longint      pps_compare = 0;
  longint      pps_width = 0;
  longint      pps_period = 0;
  bit          model_pps = 1'b0;
  int unsigned pps_errors_reported = 0;

  // time-mark model
  bit          mark_wait = 1'b0;
  bit          mark_seen = 1'b0;
  longint      mark_time;
  int unsigned mark_phase;

  // latch model, from the latch rules: trigger bits command, LATCH_NOW, PPS, time mark
  longint      edge_count = 0;
  bit          latch_pps_enabled = 1'b0;
  bit          latch_mark_enabled = 1'b0;
  bit          mark_capture_enabled = 1'b0;
  bit          now_pending = 1'b0;
  bit          cmd_armed = 1'b0;
  longint      cmd_next;
  longint      cmd_period;
  longint      cmd_first_edge;  // the command counts for windows that start after this edge
  bit          cmd_taking = 1'b0;  // an accepted command is at the unit port in this cycle
  longint      mark_target = -1;
  bit          model_latch = 1'b0;
  logic [3:0]  model_trigger;
  longint      model_latch_time = 0;
  int unsigned model_latches = 0;
  int unsigned model_overruns = 0;
  int unsigned latch_seen[4] = '{0, 0, 0, 0};  // taken latches by trigger
  int unsigned multi_trigger_latches = 0;
  int unsigned marks_dropped = 0;  // marks before the waiting mark latch window

  function automatic bit pps_rise(longint time_now);
    if (!pps_enabled || pps_width == 0 || time_now < pps_compare) return 1'b0;
    if (pps_period == 0) return time_now == pps_compare;
    return ((time_now - pps_compare) % pps_period) == 0;
  endfunction

  function automatic bit pps_high(longint time_now);
    longint since;
    if (!pps_enabled || time_now < pps_compare) return 1'b0;
    since = time_now - pps_compare;
    if (pps_period == 0) return since < pps_width;
    return (since % pps_period) < pps_width || (pps_width >= pps_period);
  endfunction

  longint      read_time;
  logic [1:0]  model_enable;  // band enables of the last window start
  int unsigned read_phase;

  always @(posedge clk) begin
    automatic bit start;
    if (reg_req.req && !reg_req.wr && reg_req.addr == 12'h000) begin
      read_time  = model_time;
      read_phase = model_phase;
    end
    if (!rst_n) begin
      model_time  = 0;
      model_phase = 7;
      model_start = 1'b0;
      model_pps   = 1'b0;
      model_latch = 1'b0;
    end else begin
      edge_count++;
      start = model_phase == 7 && band_enable != 2'b00 && (!band_enable[0] || l1_valid) &&
          (!band_enable[1] || l5_valid);
      model_start = start;
      if (start) model_enable = band_enable;
      if (start) begin
        model_phase = 0;
        model_time++;
      end else if (model_phase != 7) begin
        model_phase++;
      end
      model_pps = pps_high(model_time);

      // latch of the window that starts now, whose count is model_time
      model_latch = 1'b0;
      if (start) begin
        logic [3:0] trigger;
        trigger = '0;
        trigger[0] = cmd_armed && !cmd_taking && edge_count >= cmd_first_edge &&
            model_time >= cmd_next;
        trigger[1] = now_pending;
        trigger[2] = latch_pps_enabled && pps_rise(model_time);
        trigger[3] = model_time == mark_target;
        now_pending = 1'b0;
        if (trigger[3]) mark_target = -1;
        if (trigger[0]) begin
          cmd_next = model_time + cmd_period;
          cmd_armed = cmd_period != 0;
        end
        if (trigger != '0) begin
          if (latch_busy) begin
            model_overruns++;
          end else begin
            model_latch = 1'b1;
            model_trigger = trigger;
            model_latch_time = model_time;
            model_latches++;
            for (int bit_index = 0; bit_index < 4; bit_index++) begin
              latch_seen[bit_index] += trigger[bit_index];
            end
            if (!$onehot(trigger)) multi_trigger_latches++;
          end
        end
      end
    end
    if (mark_wait && time_mark && !mark_seen) begin
      mark_seen  = 1'b1;
      mark_time  = model_time;
      mark_phase = model_phase;
      if (latch_mark_enabled && mark_capture_enabled) begin
        if (mark_target < 0) mark_target = model_time + 2;
        else marks_dropped++;
      end
    end
  end

  // compare just before each edge with the model state of the cycle
  always @(negedge clk) begin
    if (rst_n && check_window) begin
      `YF_CHECK_EQ(window_start, model_start, "window start");
      `YF_CHECK_EQ(window_time, rx_time_t'(model_time), "window count");
      `YF_CHECK_EQ(cycle_phase, 3'(model_phase), "cycle phase");
      if (window_start) begin
        windows_seen++;
        for (int band = 0; band < 2; band++) begin
          automatic sample_t value = (band == 1) ? samples.l5 : samples.l1;
          if (model_enable[band]) begin
            `YF_CHECK(taken[band].size() == 1, $sformatf("band %0d gave one sample to the window", band));
            if (taken[band].size() != 0) begin
              `YF_CHECK_EQ(value, taken[band][taken[band].size()-1], $sformatf("band %0d sample", band));
            end
          end else begin
            `YF_CHECK_EQ(value, sample_t'(0), $sformatf("disabled band %0d gives zero", band));
          end
        end
      end
      taken[0].delete();
      taken[1].delete();
      if (pps != model_pps && pps_errors_reported < 5) begin
        pps_errors_reported++;
      end
      `YF_CHECK_EQ(pps, model_pps, $sformatf("pps at window %0d phase %0d", model_time, model_phase));
      `YF_CHECK_EQ(latch, model_latch, $sformatf("latch at window %0d", model_time));
      if (latch && model_latch) begin
        `YF_CHECK_EQ(latch_trigger, model_trigger, $sformatf("latch triggers at window %0d", model_time));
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

  // TESTS
  task automatic test_window();
    int unsigned windows_before;
    // both bands, always offering, then with gaps
    repeat (400) @(negedge clk);
    offer_percent = '{30, 60};
    repeat (800) @(negedge clk);
    // L5 disabled: not waited for, drained, zero in the window
    band_enable = 2'b01;
    offer_percent = '{40, 0};
    repeat (600) @(negedge clk);
    offer_percent = '{40, 100};
    repeat (300) @(negedge clk);
    `YF_CHECK(l5_ready, "disabled band drained");
    // L1 disabled
    band_enable = 2'b10;
    offer_percent = '{100, 50};
    repeat (600) @(negedge clk);
    // no band enabled: no window
    band_enable = 2'b00;
    repeat (20) @(negedge clk);
    windows_before = windows_seen;
    repeat (300) @(negedge clk);
    `YF_CHECK_EQ(windows_seen, windows_before, "no window with no band enabled");
    `YF_CHECK(windows_seen > 300, "windows were seen");
    $display("windows %0d", windows_seen);
  endtask

  // The model takes a write at the negedge after the write's edge, so it acts
  // from the next edge on, as the block does.
  task automatic pps_program(bit enable, longint compare, longint width, longint period);
    reg_write(12'h01C, 32'(width));
    reg_write(12'h020, 32'(period));
    reg_write(12'h014, compare[31:0]);
    reg_write(12'h018, compare[63:32]);
    pps_compare = compare;
    pps_width = width;
    pps_period = period;
    if (enable) begin
      reg_write(12'h010, 32'd1);
      pps_enabled = 1'b1;
    end
  endtask

  task automatic pps_disable();
    reg_write(12'h010, 32'd0);
    pps_enabled = 1'b0;
  endtask

  task automatic test_pps();
    int unsigned rises = 0;
    offer_percent = '{70, 70};
    repeat (50) @(negedge clk);
    `YF_CHECK(!pps, "pps low after reset");
    // periodic pulse, width 3 windows, period 10
    pps_program(1'b1, model_time + 20, 3, 10);
    repeat (8 * 150) @(negedge clk);
    // one-shot of one window
    pps_disable();
    pps_program(1'b1, model_time + 7, 1, 0);
    repeat (8 * 40) @(negedge clk);
    // width at least the period: high from the first rise on
    pps_disable();
    pps_program(1'b1, model_time + 9, 5, 5);
    repeat (8 * 60) @(negedge clk);
    // disabled in the middle of a pulse
    pps_disable();
    pps_program(1'b1, model_time + 6, 40, 100);
    repeat (8 * 20) @(negedge clk);
    `YF_CHECK(pps, "pps high inside the pulse");
    pps_disable();
    repeat (3) @(negedge clk);
    `YF_CHECK(!pps, "pps low after disable");
    // a compare rewritten before it is reached moves the rise
    pps_program(1'b1, model_time + 50, 2, 0);
    repeat (8 * 10) @(negedge clk);
    pps_program(1'b1, model_time + 12, 2, 0);
    repeat (8 * 80) @(negedge clk);
    reg_expect(12'h018, 32'(pps_compare >> 32), "PPS_CMP_HI");
    reg_expect(12'h014, pps_compare[31:0], "PPS_CMP_LO");
  endtask

  task automatic one_mark(int unsigned offset, int unsigned high_cycles, bit expect_event);
    @(posedge clk);
    repeat (offset) #1;
    mark_seen = 1'b0;
    mark_wait = 1'b1;
    time_mark = 1'b1;
    repeat (high_cycles) @(posedge clk);
    repeat (offset) #1;
    time_mark = 1'b0;
    mark_wait = 1'b0;
    repeat (6) @(negedge clk);
    if (expect_event) begin
      `YF_CHECK(event_valid, "time-mark event");
      `YF_CHECK_EQ(event_data.code, EV_TIME_MARK, "event code");
      `YF_CHECK_EQ(event_data.time_stamp, rx_time_t'(mark_time), "event window");
      `YF_CHECK_EQ(event_data.arg, 16'(mark_phase), "event cycle phase");
      `YF_CHECK_EQ(event_data.channel, ch_t'(0), "event channel");
      `YF_CHECK_EQ({event_data.data0, event_data.data1}, 64'd0, "event data");
    end
  endtask

  task automatic test_time_mark();
    logic [31:0] value;
    bit phases_hit[8];
    int unsigned hit = 0;
    offer_percent = '{60, 100};
    event_ready = 1'b0;
    repeat (20) @(negedge clk);
    one_mark(8, 3, 1'b0);
    `YF_CHECK(!event_valid, "no event while capture is disabled");
    reg_write(12'h030, 32'd1);
    for (int index = 0; index < 48; index++) begin
      repeat ($urandom_range(11)) @(negedge clk);
      one_mark(1 + 3 * (index % 7), 1 + index % 3, 1'b1);
      phases_hit[mark_phase] = 1'b1;
      @(negedge clk);
      event_ready = 1'b1;
      @(negedge clk);
      event_ready = 1'b0;
      `YF_CHECK(!event_valid, "event taken");
    end
    foreach (phases_hit[phase]) hit += phases_hit[phase];
    `YF_CHECK_EQ(hit, 8, "marks at every cycle phase");
    reg_expect(12'h034, 32'd48, "MARK_COUNT");
    reg_expect(12'h038, 32'd0, "MARK_MISSED");

    // marks while one waits are counted, the first one stays
    one_mark(14, 2, 1'b1);
    begin
      automatic longint first_time = mark_time;
      automatic int unsigned first_phase = mark_phase;
      one_mark(4, 2, 1'b0);
      one_mark(10, 2, 1'b0);
      `YF_CHECK_EQ(event_data.time_stamp, rx_time_t'(first_time), "waiting event kept");
      `YF_CHECK_EQ(event_data.arg, 16'(first_phase), "waiting event phase kept");
    end
    reg_expect(12'h034, 32'd51, "MARK_COUNT with waiting event");
    reg_expect(12'h038, 32'd2, "MARK_MISSED");
    reg_write(12'h038, 32'd5);
    reg_expect(12'h038, 32'd0, "MARK_MISSED cleared");
    event_ready = 1'b1;
  endtask

  // LATCH TESTS
  task automatic latch_ctrl(bit pps_enable, bit mark_enable);
    reg_write(12'h040, {30'd0, mark_enable, pps_enable});
    latch_pps_enabled = pps_enable;
    latch_mark_enabled = mark_enable;
    if (!mark_enable) mark_target = -1;
  endtask

  task automatic latch_now();
    reg_write(12'h044, $urandom);
    now_pending = 1'b1;
  endtask

  // One LATCH command through the unit port. The answer comes one cycle later.
  task automatic latch_command(bit enable, longint first, int unsigned period,
                               logic [7:0] channel = 0, logic [14:0] high_args = 0);
    bit ok;
    @(negedge clk);
    unit_words = '0;
    unit_words[0] = {high_args, enable, channel, OP_LATCH};
    unit_words[1] = $urandom;
    unit_words[2] = first[31:0];
    unit_words[3] = first[63:32];
    unit_words[4] = period;
    unit_words[5] = $urandom;
    unit_valid = 1'b1;
    ok = channel == 0 && high_args == 0;
    cmd_taking = ok;
    @(negedge clk);
    unit_valid = 1'b0;
    cmd_taking = 1'b0;
    `YF_CHECK(unit_rsp_valid, "LATCH answered one cycle later");
    `YF_CHECK_EQ(unit_rsp_ok, ok, "LATCH ok");
    `YF_CHECK_EQ(unit_rsp_reason, ok ? 8'd0 : REJ_PARAM, "LATCH reason");
    if (ok) begin
      cmd_armed = enable;
      cmd_next = first;
      cmd_period = longint'(period);
      cmd_first_edge = edge_count + 2;
    end
    @(negedge clk);
    `YF_CHECK(!unit_rsp_valid, "one answer per command");
  endtask

  task automatic latch_counts(string what);
    logic [31:0] count;
    logic [31:0] overruns;
    reg_read(12'h048, count);
    reg_read(12'h04C, overruns);
    `YF_CHECK_EQ(count, 32'(model_latches), {what, ": LATCH_COUNT"});
    `YF_CHECK_EQ(overruns, 32'(model_overruns), {what, ": LATCH_OVERRUN"});
    reg_expect(12'h050, model_latch_time[31:0], {what, ": LATCH_TIME_LO"});
    reg_expect(12'h054, model_latch_time[63:32], {what, ": LATCH_TIME_HI"});
  endtask

  task automatic test_latch_cmd();
    logic [31:0] value;
    offer_percent = '{70, 80};
    repeat (40) @(negedge clk);
    reg_expect(12'h040, 32'h0, "LATCH_CTRL reset");
    // periodic from a time ahead
    latch_command(1'b1, model_time + 15, 7);
    reg_expect(12'h040, 32'h100, "LATCH_CTRL armed");
    repeat (8 * 80) @(negedge clk);
    // a new command replaces the schedule, with a first time in the past
    latch_command(1'b1, model_time - 30, 5);
    repeat (8 * 40) @(negedge clk);
    // single latch, then nothing
    latch_command(1'b1, model_time + 9, 0);
    repeat (8 * 30) @(negedge clk);
    reg_expect(12'h040, 32'h0, "single latch disarms");
    // first time far ahead in the high word
    latch_command(1'b1, 64'h1_0000_0003, 3);
    repeat (8 * 10) @(negedge clk);
    // disable, then malformed commands change nothing
    latch_command(1'b1, model_time + 4, 2);
    repeat (8 * 12) @(negedge clk);
    latch_command(1'b0, model_time + 2, 2);
    repeat (8 * 12) @(negedge clk);
    latch_command(1'b1, model_time + 2, 2, 8'd3);
    latch_command(1'b1, model_time + 2, 2, 8'd0, 15'h0001);
    latch_command(1'b1, model_time + 2, 2, 8'h80);
    repeat (8 * 12) @(negedge clk);
    // commands just before a start, and the first time equal to the next window
    for (int index = 0; index < 40; index++) begin
      while (!(model_phase == 7 || model_phase == 6 || model_phase == 5)) @(negedge clk);
      latch_command(1'b1, model_time + 1, (index % 3 == 0) ? 0 : 1 + index % 4);
      repeat ($urandom_range(60)) @(negedge clk);
    end
    latch_command(1'b0, 0, 0);
    repeat (40) @(negedge clk);
    `YF_CHECK(latch_seen[0] > 60, $sformatf("command latches seen: %0d", latch_seen[0]));
    latch_counts("command");
    reg_write(12'h048, 32'd1);
    reg_expect(12'h048, 32'd0, "LATCH_COUNT cleared");
    model_latches = 0;
  endtask

  task automatic test_latch_now_pps();
    offer_percent = '{60, 90};
    repeat (30) @(negedge clk);
    // LATCH_NOW at every offset from a window start
    for (int index = 0; index < 60; index++) begin
      repeat ($urandom_range(9)) @(negedge clk);
      latch_now();
      repeat (8 * 3) @(negedge clk);
    end
    // PPS latches only when enabled, and a pulse with width 0 gives none
    pps_program(1'b1, model_time + 20, 2, 9);
    repeat (8 * 60) @(negedge clk);
    latch_ctrl(1'b1, 1'b0);
    repeat (8 * 120) @(negedge clk);
    pps_disable();
    pps_program(1'b1, model_time + 10, 0, 5);
    repeat (8 * 40) @(negedge clk);
    pps_disable();
    // width at least the period: every pulse start latches although o_pps stays high
    pps_program(1'b1, model_time + 10, 6, 6);
    repeat (8 * 50) @(negedge clk);
    // LATCH_NOW and the command on PPS windows give one latch with both flags
    pps_disable();
    pps_program(1'b1, model_time + 30, 1, 4);
    latch_command(1'b1, model_time + 14, 4);
    repeat (8 * 40) @(negedge clk);
    for (int index = 0; index < 20; index++) begin
      latch_now();
      repeat (8 * 2 + $urandom_range(7)) @(negedge clk);
    end
    latch_command(1'b0, 0, 0);
    pps_disable();
    latch_ctrl(1'b0, 1'b0);
    repeat (40) @(negedge clk);
    `YF_CHECK(latch_seen[1] >= 70 && latch_seen[2] >= 20, "LATCH_NOW and PPS latches seen");
    `YF_CHECK(multi_trigger_latches >= 5, "latches with several triggers seen");
    latch_counts("LATCH_NOW and PPS");
  endtask

  task automatic test_latch_mark();
    offer_percent = '{60, 100};
    reg_write(12'h030, 32'd1);
    mark_capture_enabled = 1'b1;
    repeat (20) @(negedge clk);
    // capture on, latch off. The host side takes every event at once here.
    one_mark(5, 2, 1'b0);
    repeat (8 * 4) @(negedge clk);
    latch_ctrl(1'b0, 1'b1);
    for (int index = 0; index < 80; index++) begin
      repeat ($urandom_range(13)) @(negedge clk);
      one_mark(1 + 3 * (index % 7), 1 + index % 3, 1'b0);
      // Every second mark has another edge behind it, around the first one's latch window. It
      // adds a latch only when its time is at or after that window.
      if (index % 2 == 1) begin
        repeat ($urandom_range(10)) @(negedge clk);
        one_mark(1 + index % 19, 1, 1'b0);
      end
      repeat (8 * 3) @(negedge clk);
    end
    // latch on, capture off
    reg_write(12'h030, 32'd0);
    mark_capture_enabled = 1'b0;
    one_mark(3, 2, 1'b0);
    repeat (8 * 4) @(negedge clk);
    latch_ctrl(1'b0, 1'b0);
    `YF_CHECK(latch_seen[3] >= 85 && marks_dropped >= 5,
              $sformatf("time-mark latches %0d, marks dropped %0d", latch_seen[3], marks_dropped));
    $display("time-mark latches %0d, marks dropped %0d", latch_seen[3], marks_dropped);
    latch_counts("time mark");
  endtask

  // The array is busy for random spans, and the triggers keep coming.
  task automatic test_latch_overrun();
    offer_percent = '{80, 80};
    repeat (30) @(negedge clk);
    latch_ctrl(1'b1, 1'b0);
    pps_program(1'b1, model_time + 5, 1, 3);
    latch_command(1'b1, model_time + 3, 2);
    fork
      begin
        repeat (8 * 400) @(negedge clk);
      end
      begin
        repeat (8 * 400) begin
          @(negedge clk);
          if ($urandom_range(9) == 0) latch_busy = !latch_busy;
        end
      end
      begin
        repeat (60) begin
          repeat ($urandom_range(8, 40)) @(negedge clk);
          latch_now();
        end
      end
    join
    latch_busy = 1'b1;
    reg_expect(12'h040, 32'h301, "LATCH_CTRL busy and armed");
    latch_busy = 1'b0;
    latch_command(1'b0, 0, 0);
    pps_disable();
    repeat (40) @(negedge clk);
    `YF_CHECK(model_overruns >= 20 && model_latches >= 20, "latches taken and skipped");
    latch_counts("overrun");
    reg_write(12'h04C, 32'd0);
    reg_expect(12'h04C, 32'd0, "LATCH_OVERRUN cleared");
  endtask

  // CLEARING WRITES AGAINST SAME-CYCLE COUNTS
  // The unit's own count strobes only place the write in the counting cycle. The expected values
  // come from "Register access".
  task automatic clear_now(logic [11:0] addr);
    reg_req = '{req: 1'b1, wr: 1'b1, addr: addr, wdata: $urandom};
    @(negedge clk);
    reg_req = '0;
  endtask

  task automatic mark_pulse();
    time_mark = 1'b1;
    repeat (6) @(negedge clk);
    time_mark = 1'b0;
    repeat (6) @(negedge clk);
  endtask

  task automatic test_clear_same_cycle();
    offer_percent = '{60, 100};
    event_ready = 1'b1;
    repeat (20) @(negedge clk);
    reg_write(12'h030, 32'd1);

    // MARK_COUNT
    mark_pulse();
    time_mark = 1'b1;
    while (!u_dut.mark_rise) @(negedge clk);
    clear_now(12'h034);
    time_mark = 1'b0;
    repeat (6) @(negedge clk);
    reg_expect(12'h034, 32'd1, "MARK_COUNT keeps the mark of the clearing cycle");

    // MARK_MISSED, with the event of the first mark still waiting
    event_ready = 1'b0;
    mark_pulse();
    `YF_CHECK(event_valid, "first mark's event waits");
    time_mark = 1'b1;
    while (!u_dut.mark_rise) @(negedge clk);
    clear_now(12'h038);
    time_mark = 1'b0;
    repeat (6) @(negedge clk);
    reg_expect(12'h038, 32'd1, "MARK_MISSED keeps the miss of the clearing cycle");
    reg_expect(12'h034, 32'd3, "MARK_COUNT after two more marks");
    event_ready = 1'b1;
    repeat (4) @(negedge clk);

    // LATCH_COUNT
    latch_now();
    while (!u_dut.latch_taken) @(negedge clk);
    clear_now(12'h048);
    repeat (20) @(negedge clk);
    reg_expect(12'h048, 32'd1, "LATCH_COUNT keeps the latch of the clearing cycle");

    // LATCH_OVERRUN
    latch_busy = 1'b1;
    latch_now();
    while (!u_dut.latch_any) @(negedge clk);
    clear_now(12'h04C);
    latch_busy = 1'b0;
    repeat (20) @(negedge clk);
    reg_expect(12'h04C, 32'd1, "LATCH_OVERRUN keeps the overrun of the clearing cycle");
    reg_expect(12'h048, 32'd1, "LATCH_COUNT unchanged by the overrun");

    // clearing writes without a count
    clear_now(12'h034);
    clear_now(12'h038);
    clear_now(12'h048);
    clear_now(12'h04C);
    reg_expect(12'h034, 32'd0, "MARK_COUNT cleared");
    reg_expect(12'h038, 32'd0, "MARK_MISSED cleared");
    reg_expect(12'h048, 32'd0, "LATCH_COUNT cleared");
    reg_expect(12'h04C, 32'd0, "LATCH_OVERRUN cleared");
  endtask

  task automatic test_regs_reset();
    logic [31:0] low;
    logic [31:0] value;
    longint expected;
    offer_percent = '{100, 100};
    repeat (100) @(negedge clk);
    // TIME_LO returns the count of its request cycle and latches the rest
    repeat (5) begin
      repeat ($urandom_range(9)) @(negedge clk);
      reg_read(12'h000, low);
      expected = read_time;
      `YF_CHECK_EQ(low, expected[31:0], "TIME_LO");
      reg_expect(12'h004, expected[63:32], "TIME_HI latched");
      reg_expect(12'h008, 32'(read_phase), "TIME_PHASE latched");
    end
    reg_expect(12'h01C, 32'd7_500_000, "PPS_WIDTH reset");
    reg_expect(12'h020, 32'd75_000_000, "PPS_PERIOD reset");
    reg_expect(12'h0FC, 32'd0, "reserved offset");
    reg_expect(12'h044, 32'd0, "LATCH_NOW reads zero");
    reg_write(12'h020, 32'd1234);
    reg_expect(12'h020, 32'd1234, "PPS_PERIOD written");

    // reset in mid-traffic with PPS running
    pps_program(1'b1, model_time + 3, 2, 4);
    repeat (77) @(negedge clk);
    check_window = 1'b0;
    rst_n = 1'b0;
    pps_enabled = 1'b0;
    @(negedge clk);
    `YF_CHECK(!pps, "pps low in reset");
    `YF_CHECK(!l1_ready && !l5_ready, "ready low in reset");
    repeat (3) @(negedge clk);
    // first cycle after reset: a register write, and a window may start at once
    rst_n = 1'b1;
    check_window = 1'b1;
    reg_req = '{req: 1'b1, wr: 1'b1, addr: 12'h01C, wdata: 32'd99};
    @(negedge clk);
    reg_req = '0;
    reg_expect(12'h01C, 32'd99, "register written in the first cycle after reset");
    reg_expect(12'h010, 32'd0, "PPS disabled by reset");
    repeat (200) @(negedge clk);
    `YF_CHECK(model_time > 20, "windows after reset");
  endtask

  initial begin
    void'(yf_tb_pkg::seed_from_plusargs());
    void'($value$plusargs("test=%s", test_name));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    case (test_name)
      "tb_window":      test_window();
      "tb_pps":         test_pps();
      "tb_time_mark":   test_time_mark();
      "tb_regs_reset":  test_regs_reset();
      "tb_latch_cmd":   test_latch_cmd();
      "tb_latch_now_pps": test_latch_now_pps();
      "tb_latch_mark":  test_latch_mark();
      "tb_latch_overrun": test_latch_overrun();
      "tb_clear_same_cycle": test_clear_same_cycle();
      default:          `YF_CHECK(0, $sformatf("unknown test %s", test_name));
    endcase
    `YF_FINISH
  end

endmodule
