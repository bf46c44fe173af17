// Measurement collector tests: record order and format, drain timing, busy and backpressure.
`include "yf_tb_pkg.svh"

module tb_corr_latch #(
    parameter int unsigned NUM_LANES = 4
);

  import yf_pkg::*;
  import yf_corr_pkg::*;

  logic                            clk = 1'b0;
  logic                            rst_n = 1'b0;
  logic                            latch = 1'b0;
  logic      [                3:0] latch_trigger = '0;
  rx_time_t                        window_time = '0;
  logic                            busy;
  logic      [      NUM_LANES-1:0] snap_valid;
  snapshot_t [      NUM_LANES-1:0] snap;
  logic      [      NUM_LANES-1:0] snap_ready;
  logic      [      NUM_LANES-1:0] snap_done = '0;
  logic                            rec_valid;
  rec_beat_t                       rec;
  logic                            rec_ready = 1'b1;

  always #1 clk = !clk;

  yf_corr_latch #(
      .NUM_LANES(NUM_LANES)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_latch        (latch),
      .i_latch_trigger(latch_trigger),
      .i_window_time  (window_time),
      .o_busy         (busy),
      .i_snap_valid   (snap_valid),
      .i_snap         (snap),
      .o_snap_ready   (snap_ready),
      .i_snap_done    (snap_done),
      .o_rec_valid    (rec_valid),
      .o_rec          (rec),
      .i_rec_ready    (rec_ready)
  );

  `YF_WATCHDOG(clk, 2000000)

  // LANE SNAPSHOT BUFFERS
  // Each lane copies slot s in cycle s + 1 after the strobe and reports done in cycle 9, as the
  // lane does. The buffer offers its lowest slot.
  snapshot_t lane_entry[NUM_LANES][8];
  bit        lane_full[NUM_LANES][8];
  bit        capture_mask[NUM_LANES][8];
  snapshot_t capture_value[NUM_LANES][8];
  int        cycle = 0;
  int        strobe_cycle = -100;
  bit        capturing = 1'b0;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      snap_valid[lane] = 1'b0;
      snap[lane] = '0;
      for (int s = 7; s >= 0; s--) begin
        if (lane_full[lane][s]) begin
          snap_valid[lane] = 1'b1;
          snap[lane] = lane_entry[lane][s];
        end
      end
    end
  end

  // Posedge blocks see the count of the edge before, so cycle + 1 is the current edge.
  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    automatic int since;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (snap_ready[lane]) begin
        `YF_CHECK(snap_valid[lane], "ready to a lane with no snapshot");
        for (int s = 0; s < 8; s++) begin
          if (lane_full[lane][s]) begin
            lane_full[lane][s] = 1'b0;
            break;
          end
        end
      end
    end
    since = cycle + 1 - strobe_cycle;
    if (capturing && since >= 1 && since <= 8) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (capture_mask[lane][since-1]) begin
          `YF_CHECK(!lane_full[lane][since-1], "snapshot overwritten");
          lane_full[lane][since-1] = 1'b1;
          lane_entry[lane][since-1] = capture_value[lane][since-1];
        end
      end
    end
    snap_done <= (capturing && since == 8) ? '1 : '0;
    if (since == 8) capturing = 1'b0;
  end

  // RECORD CHECKER
  typedef logic [15:0][31:0] record_t;
  record_t expected[$];
  record_t got;
  int      beat = 0;
  int      records_checked = 0;
  int      stall_cycles = 0;
  int      first_record_cycle = -1;
  bit      stall_forced = 1'b0;

  always @(posedge clk) begin
    if (rst_n && rec_valid && !rec_ready) stall_cycles++;
    if (rst_n && rec_valid && rec_ready) begin
      if (first_record_cycle < 0) first_record_cycle = cycle + 1;
      for (int w = 0; w < 4; w++) got[4*beat+w] = rec.data[32*w+:32];
      `YF_CHECK_EQ(rec.last, beat == 3, $sformatf("last flag on beat %0d", beat));
      beat = (beat + 1) % 4;
      if (beat == 0) begin
        if (expected.size() == 0) begin
          `YF_CHECK(0, "extra record");
        end else begin
          automatic record_t exp = expected.pop_front();
          for (int w = 0; w < 16; w++) begin
            `YF_CHECK_EQ(got[w], exp[w], $sformatf("record %0d word %0d", records_checked, w));
          end
        end
        records_checked++;
      end
    end
  end

  // Record words from the measurement record table.
  function automatic record_t make_record(int lane, snapshot_t value, rx_time_t when,
                                          logic [3:0] trigger);
    record_t words;
    words = '0;
    words[0][2:0] = 3'd2;
    words[0][14:8] = 7'(8 * lane + int'(value.slot));
    words[0][15] = value.gen;
    words[0][19:16] = trigger;
    words[1][13:0] = value.chip;
    words[2] = when[31:0];
    words[3] = when[63:32];
    words[4] = value.code_frac;
    words[5] = value.phase[31:0];
    words[6] = value.phase[63:32];
    words[7] = value.freq;
    words[8][15:0] = value.cn0;
    return words;
  endfunction

  // One latch at the next negedge, with each slot running with the given percentage. Returns the
  // number of records.
  task automatic one_latch(int running_percent, output int records);
    logic [3:0] trigger;
    rx_time_t when;
    records = 0;
    trigger = 4'($urandom_range(1, 15));
    when = {$urandom, $urandom};
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int s = 0; s < 8; s++) begin
        capture_mask[lane][s] = $urandom_range(99) < running_percent;
        capture_value[lane][s] = '{slot: 3'(s), gen: 1'($urandom), chip: 14'($urandom),
                                   code_frac: $urandom, phase: {$urandom, $urandom},
                                   freq: $urandom, cn0: 16'($urandom)};
        if (capture_mask[lane][s]) begin
          expected.push_back(make_record(lane, capture_value[lane][s], when, trigger));
          records++;
        end
      end
    end
    @(negedge clk);
    latch = 1'b1;
    latch_trigger = trigger;
    window_time = when;
    strobe_cycle = cycle + 1;
    capturing = 1'b1;
    @(negedge clk);
    latch = 1'b0;
    latch_trigger = 4'($urandom);
    window_time = {$urandom, $urandom};
  endtask

  // Busy covers the strobe's next cycle up to the last beat, and at least ten cycles. Each
  // negedge sets ready for the cycle and looks at the cycle's valid, last and busy.
  task automatic latch_and_drain(int running_percent, int ready_percent, string what);
    int records;
    int busy_cycles = 0;
    int last_busy_cycle = -1;
    int last_beat_cycle = -1;
    int start;
    records_checked = 0;
    first_record_cycle = -1;
    one_latch(running_percent, records);
    start = strobe_cycle;
    forever begin
      rec_ready = $urandom_range(99) < ready_percent;
      if (busy) begin
        busy_cycles++;
        last_busy_cycle = cycle;
      end
      if (rec_valid && rec_ready && rec.last) last_beat_cycle = cycle;
      if (!busy && cycle - start > 2) break;
      @(negedge clk);
    end
    rec_ready = 1'b1;
    `YF_CHECK(!rec_valid, {what, ": nothing offered after the drain"});
    `YF_CHECK_EQ(records_checked, records, {what, ": records"});
    `YF_CHECK_EQ(expected.size(), 0, {what, ": records missing"});
    if (records == 0) begin
      `YF_CHECK_EQ(busy_cycles, 10, {what, ": busy cycles with no record"});
    end else begin
      `YF_CHECK_EQ(last_busy_cycle, last_beat_cycle, {what, ": busy ends with the last beat"});
      if (ready_percent == 100 && !stall_forced) begin
        `YF_CHECK_EQ(first_record_cycle - start, 11, {what, ": first record"});
        `YF_CHECK_EQ(busy_cycles, 10 + 4 * records, {what, ": drain at a beat per cycle"});
      end
    end
  endtask

  initial begin
    automatic string test_name = "order";
    void'(yf_tb_pkg::seed_from_plusargs());
    void'($value$plusargs("test=%s", test_name));
    foreach (lane_full[lane, s]) lane_full[lane][s] = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    `YF_CHECK(!busy && !rec_valid, "idle after reset");
    case (test_name)
      "order": begin
        latch_and_drain(0, 100, "no channel");
        latch_and_drain(100, 100, "every channel");
        for (int index = 0; index < 40; index++) begin
          latch_and_drain($urandom_range(100), 100, $sformatf("latch %0d", index));
          repeat ($urandom_range(5)) @(negedge clk);
        end
      end
      "backpressure": begin
        latch_and_drain(100, 30, "every channel, ready 30%");
        for (int index = 0; index < 30; index++) begin
          latch_and_drain($urandom_range(100), $urandom_range(5, 95), $sformatf("latch %0d", index));
        end
        // a long stall with the staging full
        fork
          latch_and_drain(100, 100, "long stall");
          begin
            @(negedge clk);
            repeat (14) @(negedge clk);
            stall_forced = 1'b1;
            force rec_ready = 1'b0;
            repeat (300) @(negedge clk);
            release rec_ready;
          end
        join
        `YF_CHECK(stall_cycles > 300, "stalls seen");
      end
      default: `YF_CHECK(0, {"unknown test ", test_name});
    endcase
    `YF_FINISH
  end

endmodule
