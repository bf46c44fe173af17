// Event merge testbench: the nine-record bound with every input full, then random arrivals.
`include "yf_tb_pkg.svh"

module tb_host_ev_merge #(
    parameter int unsigned NUM_SOURCES = 7
);

  import yf_pkg::*;

  localparam int unsigned NUM_INPUTS = NUM_SOURCES + 2;
  localparam int unsigned BOUND = NUM_INPUTS;  // records, the waiting input's own included
  localparam int unsigned FULL_EVENTS = 40;  // per source in the full phase

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  `YF_WATCHDOG(clk, 200000)

  rx_time_t                   now = '0;
  logic     [NUM_SOURCES-1:0] ev_valid = '0;
  logic     [NUM_SOURCES-1:0] ev_ready;
  event_t                     ev         [NUM_SOURCES];
  logic     [            1:0] sample_overflow = '0;
  logic                       rec_valid;
  logic                       rec_ready = 1'b0;
  rec_beat_t                  rec;

  yf_host_ev_merge #(
      .NUM_SOURCES(NUM_SOURCES)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_time(now),
      .i_ev_valid(ev_valid),
      .o_ev_ready(ev_ready),
      .i_ev(ev),
      .i_sample_overflow(sample_overflow),
      .o_rec_valid(rec_valid),
      .i_rec_ready(rec_ready),
      .o_rec(rec)
  );

  // SOURCES
  event_t          queue        [NUM_SOURCES][$];
  event_t          expected     [NUM_SOURCES][$];
  int unsigned     next_index   [NUM_SOURCES];
  longint unsigned cycle = 0;
  int unsigned     ready_percent = 100;

  // Model of the overflow inputs, as it stands after the last rising edge: an episode opens a
  // waiting event unless one already waits that the edge did not take.
  bit              overflow_waiting [2];
  rx_time_t        overflow_time    [2];

  // BOUND BOOKKEEPING
  // A take shows one cycle later, as the first beat of a new record. Every input counts the takes
  // of other inputs at edges where it had an event waiting.
  bit              waiting_before [NUM_INPUTS];  // at the last edge
  rx_time_t        time_before [2];
  logic [1:0]      overflow_before;
  rx_time_t        now_before;
  int unsigned     passed_over    [NUM_INPUTS];
  int unsigned     worst          [NUM_INPUTS];
  int unsigned     records = 0;
  int unsigned     recent         [$];  // inputs of the latest records, newest last
  bit              record_open = 0;
  event_t          record_event;
  logic   [127:0]  first_data;

  function automatic event_t make_event(int unsigned source, int unsigned index);
    event_t item;
    item.code = 8'(8'h01 + source);
    item.channel = CH_W'($urandom_range(127));
    item.arg = 16'(index);
    item.time_stamp = {$urandom, $urandom};
    item.data0 = {8'(source), 24'(index)};
    item.data1 = $urandom;
    return item;
  endfunction

  task automatic load_source(int unsigned source, int unsigned count);
    repeat (count) begin
      queue[source].push_back(make_event(source, next_index[source]));
      next_index[source]++;
    end
  endtask

  // Record content from the event record table of the specification.
  function automatic logic [255:0] expected_record(event_t item);
    logic [31:0] words[8];
    logic [255:0] packed_words;
    words[0] = {8'd0, item.code, 1'b0, item.channel, 5'd0, 3'd4};
    words[1] = {16'd0, item.arg};
    words[2] = item.time_stamp[31:0];
    words[3] = item.time_stamp[63:32];
    words[4] = item.data0;
    words[5] = item.data1;
    words[6] = '0;
    words[7] = '0;
    for (int word = 0; word < 8; word++) packed_words[32*word+:32] = words[word];
    return packed_words;
  endfunction

  // The input of a new record, from its first beat, and the event it must carry.
  function automatic int unsigned identify(logic [127:0] data, output event_t item);
    int unsigned code = 32'(data[23:16]);
    item = '0;
    if (code == 32'(EV_ERROR) && data[47:32] inside {16'd1, 16'd2}) begin
      int unsigned band = 32'(data[32+:16]) - 1;
      `YF_CHECK(waiting_before[NUM_SOURCES+band], $sformatf("error record of band %0d waited", band));
      item.code = EV_ERROR;
      item.arg = 16'(band + 1);
      item.time_stamp = time_before[band];
      return NUM_SOURCES + band;
    end
    if (code < 1 || code > NUM_SOURCES || expected[code-1].size() == 0) begin
      `YF_CHECK(0, $sformatf("record with code %0d from no input", code));
      return NUM_INPUTS;
    end
    item = expected[code-1].pop_front();
    return code - 1;
  endfunction

  function automatic void count_take(int unsigned taken);
    for (int input_index = 0; input_index < NUM_INPUTS; input_index++) begin
      if (input_index == taken) begin
        if (passed_over[input_index] + 1 > worst[input_index]) begin
          worst[input_index] = passed_over[input_index] + 1;
        end
        `YF_CHECK(passed_over[input_index] + 1 <= BOUND, $sformatf(
                  "input %0d taken as record %0d of its wait", input_index,
                  passed_over[input_index] + 1));
        passed_over[input_index] = 0;
      end else if (waiting_before[input_index]) begin
        passed_over[input_index]++;
      end
    end
    records++;
    recent.push_back(taken);
    if (recent.size() > BOUND) void'(recent.pop_front());
  endfunction

  // MONITOR
  // Runs at the rising edge on the values the edge takes.
  always @(posedge clk) begin
    if (rst_n) begin
      int unsigned taken;
      taken = NUM_INPUTS;

      // a new record shows the take of the last edge
      if (rec_valid && !record_open) begin
        `YF_CHECK_EQ(rec.last, 1'b0, "first beat is not last");
        taken = identify(rec.data, record_event);
        if (taken < NUM_INPUTS) count_take(taken);
        record_open = 1;
      end

      // the overflow model across the last edge
      for (int band = 0; band < 2; band++) begin
        if (overflow_before[band] && (!overflow_waiting[band] || taken == NUM_SOURCES + band)) begin
          overflow_waiting[band] = 1;
          overflow_time[band] = now_before;
        end else if (taken == NUM_SOURCES + band) begin
          overflow_waiting[band] = 0;
        end
      end

      // beats taken at this edge
      if (rec_valid && rec_ready) begin
        if (!rec.last) begin
          first_data = rec.data;
        end else begin
          `YF_CHECK_EQ({rec.data, first_data}, expected_record(record_event), $sformatf(
                       "record of code %0h argument %0h", record_event.code, record_event.arg));
          record_open = 0;
        end
      end

      // sources taken at this edge
      for (int source = 0; source < NUM_SOURCES; source++) begin
        if (ev_valid[source] && ev_ready[source]) begin
          expected[source].push_back(queue[source].pop_front());
        end
      end

      for (int source = 0; source < NUM_SOURCES; source++) begin
        waiting_before[source] = ev_valid[source];
      end
      for (int band = 0; band < 2; band++) begin
        waiting_before[NUM_SOURCES+band] = overflow_waiting[band];
        time_before[band] = overflow_time[band];
      end
      overflow_before = sample_overflow;
      now_before = now;
    end
  end

  // DRIVE
  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
      now = rx_time_t'(cycle);
    end
    for (int source = 0; source < NUM_SOURCES; source++) begin
      ev_valid[source] = rst_n && queue[source].size() != 0;
      if (queue[source].size() != 0) ev[source] = queue[source][0];
    end
    rec_ready = ($urandom_range(99) < ready_percent);
  end

  task automatic wait_drained(int unsigned limit);
    int unsigned left = limit;
    bit busy = 1;
    while (busy && left != 0) begin
      busy = rec_valid || overflow_waiting[0] || overflow_waiting[1] || overflow_before != '0;
      for (int source = 0; source < NUM_SOURCES; source++) begin
        busy |= queue[source].size() != 0 || expected[source].size() != 0;
      end
      @(negedge clk);
      left--;
    end
    `YF_CHECK(left != 0, "every event written");
  endtask

  // SCENARIOS
  // Every input full at once: the overflow inputs reopen an episode in every cycle, so they stay
  // full, and every window of nine records holds every input once.
  task automatic full_inputs();
    int unsigned first_records;
    for (int source = 0; source < NUM_SOURCES; source++) load_source(source, FULL_EVENTS);
    @(negedge clk);
    sample_overflow = 2'b11;
    @(negedge clk);
    first_records = records;
    while (queue[0].size() > 2) begin
      if (recent.size() == BOUND && records >= first_records + BOUND) begin
        bit seen[NUM_INPUTS];
        foreach (seen[index]) seen[index] = 0;
        foreach (recent[index]) seen[recent[index]] = 1;
        foreach (seen[index]) begin
          `YF_CHECK(seen[index], $sformatf("input %0d in the last nine records", index));
        end
      end
      @(negedge clk);
    end
    sample_overflow = 2'b00;
    wait_drained(5000);
    foreach (worst[index]) begin
      `YF_CHECK_EQ(worst[index], BOUND, $sformatf("input %0d waits exactly nine records", index));
    end
  endtask

  // Random arrivals on every input, with stalls on the record side.
  task automatic random_inputs(int unsigned cycles);
    repeat (cycles) begin
      for (int source = 0; source < NUM_SOURCES; source++) begin
        if ($urandom_range(99) < 12) load_source(source, $urandom_range(1, 3));
      end
      sample_overflow = {$urandom_range(99) < 5, $urandom_range(99) < 5};
      @(negedge clk);
    end
    sample_overflow = 2'b00;
    wait_drained(20000);
  endtask

  initial begin
    void'(yf_tb_pkg::seed_from_plusargs());
    foreach (next_index[source]) next_index[source] = 0;
    foreach (waiting_before[index]) begin
      waiting_before[index] = 0;
      passed_over[index] = 0;
      worst[index] = 0;
    end
    overflow_waiting = '{0, 0};
    overflow_before = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    ready_percent = 70;
    full_inputs();
    `YF_CHECK(records >= NUM_SOURCES * FULL_EVENTS, "full phase wrote its records");

    ready_percent = 60;
    random_inputs(4000);
    `YF_CHECK(records > NUM_SOURCES * FULL_EVENTS + 500, "random phase wrote records");

    `YF_FINISH
  end

endmodule
