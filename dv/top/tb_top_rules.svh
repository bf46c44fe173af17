  // RING, INTERRUPT AND TIMEBASE RULES
  // Cycle-level checks of the rules the host sees beside the records: ring wraps, interrupt
  // coalescing, PPS and time marks. Expected values follow the interface specification.

  // The status bit may follow the write response that completes its record by up to this many
  // cycles, because the specification gives no latency from the response to the RING_WR advance.
  localparam int unsigned COAL_SLACK = 16;
  localparam int unsigned MAX_MARK_DELAY = 24;

  longint unsigned cycle;
  int unsigned ring_log;
  int unsigned min_wraps[NUM_CLASSES];
  int unsigned wraps[NUM_CLASSES];
  longint unsigned last_offset[NUM_CLASSES];
  int burst_class[$];

  int unsigned coal_mask;
  int unsigned coal_count[NUM_CLASSES];
  int unsigned coal_timer[NUM_CLASSES];
  int unsigned counted[NUM_CLASSES];
  longint unsigned first_counted[NUM_CLASSES];
  longint unsigned coal_sets[NUM_CLASSES][$];
  longint unsigned clear_start[NUM_CLASSES];
  longint unsigned clear_end[NUM_CLASSES];
  bit clearing[NUM_CLASSES];
  int unsigned irq_seen[NUM_CLASSES];
  int unsigned irq_errors;

  bit pps_on;
  longint unsigned pps_compare;
  int unsigned pps_width;
  int unsigned pps_period;
  bit marks_on;
  bit pps_last;
  longint unsigned pps_rises[$];
  longint unsigned pps_falls[$];
  int unsigned mark_edges;
  record_t optional_marks[$];

  function automatic void rules_defaults();
    ring_log = 16;
    coal_mask = 0;
    pps_on = 0;
    marks_on = 0;
    mark_edges = 0;
    optional_marks.delete();
    pps_rises.delete();
    pps_falls.delete();
    for (int k = 0; k < NUM_CLASSES; k++) begin
      min_wraps[k] = 0;
      wraps[k] = 0;
      last_offset[k] = 0;
      coal_count[k] = 1;
      coal_timer[k] = 0;
      counted[k] = 0;
      coal_sets[k].delete();
      clear_start[k] = 0;
      clear_end[k] = 0;
      clearing[k] = 0;
      irq_seen[k] = 0;
    end
    irq_errors = 0;
    host.ring_size_log = ring_log;
  endfunction

  function automatic bit rules_config(string key, int unsigned value, int fd);
    int unsigned a;
    int unsigned b;
    int unsigned c;
    case (key)
      "ring_size_log": begin
        ring_log = value;
        host.ring_size_log = value;
      end
      "min_wraps": begin
        void'($fscanf(fd, "%d", a));
        min_wraps[value] = a;
      end
      "coalesce": begin
        void'($fscanf(fd, "%d %d", a, b));
        coal_mask[value] = 1'b1;
        coal_count[value] = a;
        coal_timer[value] = b;
      end
      "pps": begin
        void'($fscanf(fd, "%d %d", a, b));
        pps_on = 1;
        pps_compare = value;
        pps_width = a;
        pps_period = b;
      end
      "marks": marks_on = value != 0;
      default: return 0;
    endcase
    return 1;
  endfunction

  task automatic rules_setup();
    for (int k = 0; k < NUM_CLASSES; k++) begin
      if (!coal_mask[k]) continue;
      host.write_reg(ring_reg(k, RING_COAL_COUNT), coal_count[k]);
      host.write_reg(ring_reg(k, RING_COAL_COUNT) + 16'h4, coal_timer[k]);
    end
    if (coal_mask != 0) host.write_reg(REG_IRQ_ENABLE, coal_mask);
    if (pps_on) begin
      host.write_reg(16'h1010, 1);
      host.write_reg(16'h101C, pps_width);
      host.write_reg(16'h1020, pps_period);
      host.write_reg(16'h1014, pps_compare[31:0]);
      host.write_reg(16'h1018, pps_compare[63:32]);
    end
    if (marks_on) host.write_reg(16'h1030, 1);
  endtask

  // RING MONITOR
  // Write responses return in the order of their bursts, so a queue of burst classes tells
  // which ring each response completes.
  function automatic int ring_of(logic [63:0] addr);
    for (int k = 0; k < NUM_CLASSES; k++) begin
      if (addr >= host.ring_base[k] && addr < host.ring_base[k] + (64'd1 << ring_log)) return k;
    end
    return -1;
  endfunction

  function automatic void record_done(int k);
    if (!coal_mask[k]) return;
    counted[k]++;
    if (counted[k] == 1) first_counted[k] = cycle;
    if (coal_count[k] != 0 && counted[k] == coal_count[k]) begin
      coal_sets[k].push_back(cycle);
      counted[k] = 0;
    end
  endfunction

  function automatic void coal_timers();
    for (int k = 0; k < NUM_CLASSES; k++) begin
      if (coal_mask[k] && coal_timer[k] != 0 && counted[k] != 0
          && cycle - first_counted[k] >= coal_timer[k]) begin
        coal_sets[k].push_back(first_counted[k] + coal_timer[k]);
        counted[k] = 0;
      end
    end
  endfunction

  // A set after the last clear took effect, and old enough, leaves the bit high for sure.
  function automatic bit surely_set(int k, longint unsigned now);
    if (clearing[k]) return 0;
    for (int i = 0; i < coal_sets[k].size(); i++) begin
      if (coal_sets[k][i] > clear_end[k] && coal_sets[k][i] + COAL_SLACK <= now) return 1;
    end
    return 0;
  endfunction

  // A set that may have landed after the clear, or any set while the clear is still in flight.
  function automatic bit maybe_set(int k, longint unsigned now);
    for (int i = 0; i < coal_sets[k].size(); i++) begin
      if (coal_sets[k][i] <= now
          && (coal_sets[k][i] + COAL_SLACK > clear_start[k] || clearing[k]
              || now <= clear_end[k] + 2)) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic void irq_check();
    bit sure;
    bit maybe;
    sure = 0;
    maybe = 0;
    for (int k = 0; k < NUM_CLASSES; k++) begin
      if (!coal_mask[k]) continue;
      sure |= surely_set(k, cycle);
      maybe |= maybe_set(k, cycle);
    end
    if ((sure && irq !== 1'b1) || (!maybe && irq !== 1'b0)) begin
      irq_errors++;
      if (irq_errors <= 3) begin
        `YF_CHECK(0, $sformatf("o_irq is %b at cycle %0d against the coalescing rule", irq,
                               cycle));
        for (int k = 0; k < NUM_CLASSES; k++) begin
          if (coal_mask[k] && coal_sets[k].size() != 0) begin
            $display("  ring %0d: last event due at %0d, clear from %0d to %0d, count %0d", k,
                     coal_sets[k][$], clear_start[k], clear_end[k], counted[k]);
          end
        end
      end
    end
  endfunction

  // The interrupt handler reads IRQ_STATUS, checks each coalescing bit and clears the bits set.
  task automatic irq_service(ref bit done);
    logic [31:0] status;
    longint unsigned read_start;
    while (!done) begin
      @(posedge clk);
      if (irq !== 1'b1) continue;
      read_start = cycle;
      host.read_reg(REG_IRQ_STATUS, status);
      for (int k = 0; k < NUM_CLASSES; k++) begin
        if (!coal_mask[k]) continue;
        if (status[k]) begin
          irq_seen[k]++;
          `YF_CHECK(maybe_set(k, cycle), $sformatf(
                    "IRQ_STATUS[%0d] set at cycle %0d with no coalescing event due", k, cycle));
        end else begin
          `YF_CHECK(!surely_set(k, read_start), $sformatf(
                    "IRQ_STATUS[%0d] clear at cycle %0d after a coalescing event", k, cycle));
        end
      end
      status &= coal_mask;
      for (int k = 0; k < NUM_CLASSES; k++) begin
        if (!status[k]) continue;
        clear_start[k] = cycle;
        clearing[k] = 1;
      end
      host.write_reg(REG_IRQ_STATUS, status);
      for (int k = 0; k < NUM_CLASSES; k++) begin
        if (!status[k]) continue;
        clear_end[k] = cycle;
        clearing[k] = 0;
      end
      repeat (2) @(posedge clk);
    end
  endtask

  // TIME MARKS
  // A mark is driven a set delay after the edge that first sees o_pps high. The rise is the
  // first cycle of window C + iP, phase 0, and windows are eight cycles long while the streams
  // have no gaps, so the mark's window and phase follow from the delay.
  function automatic record_t mark_record(longint unsigned window, int unsigned phase);
    record_t record;
    record = new(8);
    foreach (record.words[i]) begin
      record.words[i] = '0;
      record.mask[i] = '1;
    end
    record.words[0] = 32'h0007_0004;  // TIME_MARK, channel 0
    record.words[1] = phase;
    record.words[2] = window[31:0];
    record.words[3] = window[63:32];
    record.mask[0] = 32'hFFFF_7FFF;
    return record;
  endfunction

  // The queue is copied out and back, because one of the simulators reads an associative
  // element through a const reference.
  function automatic void expect_mark(record_t record);
    record_queue_t queue;
    if (host.records.expected[4].exists(0)) queue = host.records.expected[4][0];
    queue.push_back(record);
    host.records.expected[4][0] = queue;
    host.records.expected_count[4]++;
  endfunction

  task automatic drive_mark(longint unsigned window, int unsigned delay, bit pair);
    record_t record;
    repeat (delay) @(posedge clk);
    time_mark <= 1'b1;
    record = mark_record(window + (2 + delay) / 8, (2 + delay) % 8);
    expect_mark(record);
    mark_edges++;
    repeat (2) @(posedge clk);
    time_mark <= 1'b0;
    if (!pair) return;

    // the second edge may come while the first event waits, and is then counted as missed
    repeat (2) @(posedge clk);
    time_mark <= 1'b1;
    record = mark_record(window + (6 + delay) / 8, (6 + delay) % 8);
    expect_mark(record);
    optional_marks.push_back(record);
    mark_edges++;
    repeat (2) @(posedge clk);
    time_mark <= 1'b0;
  endtask

  task automatic mark_driver(ref bit done);
    int unsigned pulse;
    pulse = 0;
    while (!done) begin
      @(posedge clk);
      if (!(pps === 1'b1 && !pps_last)) continue;
      if (marks_on) begin
        fork
          automatic int unsigned index = pulse;
          drive_mark(pps_compare + index * pps_period, (9 * index) % MAX_MARK_DELAY, index % 2);
        join_none
      end
      pulse++;
    end
  endtask

  task automatic rules_traffic(ref bit done);
    fork
      if (coal_mask != 0) irq_service(done);
      if (pps_on) mark_driver(done);
    join
  endtask

  always @(posedge clk) begin
    int k;
    longint unsigned offset;
    cycle++;
    pps_last <= pps;
    if (rst_n !== 1'b1) begin
      burst_class.delete();
    end else begin
      if (m_if.awvalid && m_if.awready) begin
        k = ring_of(m_if.awaddr);
        burst_class.push_back(k);
        if (k >= 0) begin
          offset = m_if.awaddr - host.ring_base[k];
          if (offset < last_offset[k]) wraps[k]++;
          last_offset[k] = offset;
        end
      end
      if (m_if.bvalid && m_if.bready && burst_class.size() != 0) begin
        k = burst_class.pop_front();
        if (k >= 0 && m_if.bresp == 2'b00) record_done(k);
      end
      if (coal_mask != 0) begin
        coal_timers();
        irq_check();
      end
      if (pps_on && pps === 1'b1 && pps_last !== 1'b1) pps_rises.push_back(cycle);
      if (pps_on && pps === 1'b0 && pps_last === 1'b1) pps_falls.push_back(cycle);
    end
  end

  // END OF RUN
  task automatic rules_checks();
    logic [31:0] data;
    int unsigned missed;
    int unsigned sets;
    record_queue_t queue;
    for (int k = 0; k < NUM_CLASSES; k++) begin
      if (min_wraps[k] == 0) continue;
      `YF_CHECK(wraps[k] >= min_wraps[k], $sformatf("ring %0d wrapped %0d times, expected %0d",
                                                     k, wraps[k], min_wraps[k]));
      $display("ring %0d wrapped %0d times", k, wraps[k]);
    end

    if (coal_mask != 0) begin
      `YF_CHECK_EQ(irq_errors, 0, "cycles with o_irq against the coalescing rule");
      for (int k = 0; k < NUM_CLASSES; k++) begin
        if (!coal_mask[k]) continue;
        sets = coal_sets[k].size();
        $display("ring %0d coalescing: %0d events due, status seen set %0d times", k, sets,
                 irq_seen[k]);
        `YF_CHECK(sets >= 2 && irq_seen[k] >= 1, $sformatf(
                  "ring %0d: too few coalescing events to check", k));
      end
    end

    if (pps_on) begin
      `YF_CHECK(pps_rises.size() >= 2, "o_pps rose at least twice");
      foreach (pps_rises[i]) begin
        if (i < pps_falls.size()) begin
          `YF_CHECK_EQ(pps_falls[i] - pps_rises[i], 64'(8 * pps_width), $sformatf(
                       "o_pps pulse %0d width in cycles", i));
        end
        if (i > 0) begin
          `YF_CHECK_EQ(pps_rises[i] - pps_rises[i-1], 64'(8 * pps_period), $sformatf(
                       "o_pps period in cycles before pulse %0d", i));
        end
      end
      $display("o_pps: %0d rises, %0d falls", pps_rises.size(), pps_falls.size());
    end

    if (marks_on) begin
      missed = 0;
      queue = host.records.expected[4][0];
      foreach (optional_marks[i]) begin
        for (int j = 0; j < queue.size(); j++) begin
          if (queue[j] == optional_marks[i]) begin
            queue.delete(j);
            missed++;
            break;
          end
        end
      end
      host.records.expected[4][0] = queue;
      host.read_reg(16'h1038, data);
      `YF_CHECK_EQ(data, missed, "MARK_MISSED against the second edges with no event");
      host.read_reg(16'h1034, data);
      `YF_CHECK_EQ(data, mark_edges, "MARK_COUNT against the edges driven");
      $display("time marks: %0d edges, %0d missed", mark_edges, missed);
    end
  endtask
