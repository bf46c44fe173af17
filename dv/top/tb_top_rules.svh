  // RING, INTERRUPT AND TIMEBASE RULES
  // Cycle-level checks of the rules the host sees beside the records: ring wraps, interrupt
  // coalescing, PPS and time marks, sample overflow and ring credits. Expected values follow the
  // interface specification.

  // o_irq rises exactly two cycles after the write response that meets a coalescing rule, or
  // after the cycle in which the timer runs out (interface specification, "Interrupt coalescing").
  localparam int unsigned IRQ_DELAY = 2;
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
  int unsigned train_pulse;  // PPS pulse that starts a train of marks with the writer held
  int unsigned train_edges;
  record_t train_marks[$];
  int unsigned credits[NUM_CLASSES];
  int unsigned reject_first;  // ring index of the first watched command
  int unsigned reject_count;
  int unsigned reject_event;  // class 4 records written before the first watched reject
  longint unsigned reject_seen[$];  // cycle by which each watched command had been executed
  int aw_classes[$];  // class and cycle of every record burst
  longint unsigned aw_cycles[$];
  int unsigned burst_window[$];  // L5 overflow bursts: windows played before each, beats, held slots
  int unsigned burst_beats[$];
  int unsigned burst_drain[$];
  int unsigned burst_first[$];
  int unsigned burst_last[$];
  int unsigned burst_total;
  int unsigned burst_skip;
  record_t optional_errors[$];
  int unsigned host_addr[$];  // words the host writes into its memory before the commands
  int unsigned host_data[$];

  function automatic void rules_defaults();
    ring_log = 16;
    coal_mask = 0;
    pps_on = 0;
    marks_on = 0;
    mark_edges = 0;
    optional_marks.delete();
    train_pulse = '1;
    train_edges = 0;
    train_marks.delete();
    host_addr.delete();
    host_data.delete();
    burst_window.delete();
    burst_beats.delete();
    burst_drain.delete();
    burst_first.delete();
    burst_last.delete();
    burst_total = 0;
    burst_skip = 0;
    reject_count = 0;
    reject_seen.delete();
    aw_classes.delete();
    aw_cycles.delete();
    foreach (credits[k]) credits[k] = 0;
    optional_errors.delete();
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
      "mark_train": begin
        void'($fscanf(fd, "%d", a));
        train_pulse = value;
        train_edges = a;
      end
      "burst": begin
        void'($fscanf(fd, "%d %d", a, b));
        burst_window.push_back(value);
        burst_beats.push_back(a);
        burst_drain.push_back(b);
      end
      "credit": begin
        void'($fscanf(fd, "%d", a));
        credits[value] = a;
      end
      "watch_rejects": begin
        void'($fscanf(fd, "%d %d", a, b));
        reject_first = value;
        reject_count = a;
        reject_event = b;
      end
      "host_word": begin
        void'($fscanf(fd, "%h", a));
        host_addr.push_back(value);
        host_data.push_back(a);
      end
      default: return 0;
    endcase
    return 1;
  endfunction

  task automatic rules_setup();
    foreach (host_addr[i]) memory.write_word(64'(host_addr[i]), host_data[i]);
    for (int k = 0; k < NUM_CLASSES; k++) begin
      if (!coal_mask[k]) continue;
      host.write_reg(ring_reg(k, RING_COAL_COUNT), coal_count[k]);
      host.write_reg(ring_reg(k, RING_COAL_COUNT) + 16'h4, coal_timer[k]);
    end
    if (coal_mask != 0) host.write_reg(REG_IRQ_ENABLE, coal_mask);
    if (burst_beats.size() != 0) host.write_reg(REG_IRQ_ENABLE, 32'h0004_0000);
    for (int k = 0; k < NUM_CLASSES; k++) begin
      if (credits[k] != 0) host.write_reg(ring_reg(k, RING_CREDIT), credits[k]);
    end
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
      if (coal_sets[k][i] > clear_end[k] && coal_sets[k][i] + IRQ_DELAY <= now) return 1;
    end
    return 0;
  endfunction

  // A set that may have landed after the clear, or any set while the clear is still in flight.
  function automatic bit maybe_set(int k, longint unsigned now);
    for (int i = 0; i < coal_sets[k].size(); i++) begin
      if (coal_sets[k][i] + IRQ_DELAY <= now
          && (coal_sets[k][i] + IRQ_DELAY > clear_start[k] || clearing[k]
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

  // A train of edges one window apart, with every write channel of the memory stalled, so the
  // event staging fills and the timebase holds its event. The first edge is always reported, and
  // each later one may be missed.
  task automatic drive_train(longint unsigned window);
    record_t record;
    int unsigned saved[3];
    int unsigned delay;
    saved = '{memory.aw_stall.percent, memory.w_stall.percent, memory.b_stall.percent};
    memory.aw_stall.percent = 100;
    memory.w_stall.percent = 100;
    memory.b_stall.percent = 100;
    delay = 4;
    repeat (delay) @(posedge clk);
    for (int i = 0; i < train_edges; i++) begin
      time_mark <= 1'b1;
      record = mark_record(window + (2 + delay) / 8, (2 + delay) % 8);
      expect_mark(record);
      if (i != 0) begin
        optional_marks.push_back(record);
        train_marks.push_back(record);
      end
      mark_edges++;
      repeat (2) @(posedge clk);
      time_mark <= 1'b0;
      repeat (6) @(posedge clk);
      delay += 8;
    end
    memory.aw_stall.percent = saved[0];
    memory.w_stall.percent = saved[1];
    memory.b_stall.percent = saved[2];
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
          if (index == train_pulse) drive_train(pps_compare + index * pps_period);
          else drive_mark(pps_compare + index * pps_period, (9 * index) % MAX_MARK_DELAY, index % 2);
        join_none
      end
      pulse++;
    end
  endtask

  // SAMPLE OVERFLOW
  // The L5 player is held, a burst of beats goes out one per cycle, and the player stays held
  // for some more windows so that its FIFO drains below full. It then skips as many samples as
  // it was held for, less two, so that the band ends a few samples ahead of L1 and the FIFO
  // never fills again. No channel uses L5, so its samples reach no record. The handler clears
  // IRQ_STATUS[18] after each burst but the last, which closes the episode.
  task automatic l5_burst(int unsigned index);
    record_t record;
    longint unsigned start;
    int unsigned skip;
    wait_windows(burst_window[index]);
    l5_player.hold = 1;
    start = cycle;
    repeat (16) @(posedge clk);
    burst_first.push_back(l1_player.sent);

    // an event is expected for every beat until the end of the run, when their count is known
    for (int i = 0; i < burst_beats[index]; i++) begin
      record = new(8);
      foreach (record.words[j]) begin
        record.words[j] = '0;
        record.mask[j] = '1;
      end
      record.words[0] = 32'h000A_0004;  // ERROR, channel 0
      record.words[1] = 2;  // L5 sample overflow
      record.mask[0] = 32'hFFFF_7FFF;
      record.mask[2] = '0;  // time checked after the run
      record.mask[3] = '0;
      expect_mark(record);
      optional_errors.push_back(record);
    end
    for (int i = 0; i < burst_beats[index]; i++) begin
      l5_if.tvalid <= 1'b1;
      l5_if.tdata <= 8'(i * 37);
      @(posedge clk);
    end
    l5_if.tvalid <= 1'b0;
    burst_last.push_back(l1_player.sent);
    burst_total += burst_beats[index];
    repeat (8 * burst_drain[index]) @(posedge clk);
    skip = (cycle - start) / 8 - 2;
    burst_skip += skip;
    l5_player.sent += skip;
    l5_player.hold = 0;
  endtask

  task automatic l5_bursts();
    logic [31:0] status;
    foreach (burst_beats[i]) begin
      l5_burst(i);
      if (i + 1 == burst_beats.size()) break;
      host.read_reg(REG_IRQ_STATUS, status);
      `YF_CHECK_EQ(status[18:17], 2'b10, $sformatf("IRQ_STATUS[18:17] after L5 burst %0d", i));
      `YF_CHECK_EQ(irq, 1'b1, "o_irq with IRQ_ENABLE[18] after a burst");
      host.write_reg(REG_IRQ_STATUS, 32'h0004_0000);
    end
  endtask

  // RING CREDITS
  // CMD_HEAD is polled, so the cycle at which it is seen past a reject bounds that command's
  // execution from above. The decoder waits while the event staging is full, so from then on,
  // with a margin for forming the record, the reject's event is staged or held by its producer
  // until its burst goes out.
  localparam int unsigned EVENT_MARGIN = 64;

  task automatic reject_watch(ref bit done);
    logic [31:0] head;
    while (!done && reject_seen.size() < reject_count) begin
      repeat (8) @(posedge clk);
      host.read_reg(REG_CMD_HEAD, head);
      while (reject_seen.size() < reject_count
             && head[15:0] > reject_first + reject_seen.size()) begin
        reject_seen.push_back(cycle);
      end
    end
  endtask

  // Between two event bursts, and from the staging of an event to its own burst, every other
  // class may send at most one turn of records.
  task automatic credit_checks();
    int unsigned event_index;
    int unsigned first_aw;
    int unsigned runs;
    int unsigned since[NUM_CLASSES];
    int unsigned limit;
    longint unsigned staged;
    runs = 0;
    `YF_CHECK_EQ(reject_seen.size(), reject_count, "watched rejects executed");
    for (int i = 0; i < reject_seen.size(); i++) begin
      staged = reject_seen[i] + EVENT_MARGIN;
      event_index = 0;
      first_aw = aw_classes.size();
      for (int j = 0; j < aw_classes.size(); j++) begin
        if (aw_classes[j] != 4) continue;
        if (event_index == reject_event + i) begin
          first_aw = j;
          break;
        end
        event_index++;
      end
      `YF_CHECK(first_aw < aw_classes.size(), $sformatf("burst of watched reject %0d", i));
      foreach (since[k]) since[k] = 0;
      for (int j = 0; j < first_aw; j++) begin
        if (aw_cycles[j] < staged) continue;
        if (aw_classes[j] == 4) begin
          foreach (since[k]) since[k] = 0;
          continue;
        end
        since[aw_classes[j]]++;
        runs++;
        limit = credits[aw_classes[j]] == 0 ? 1 : credits[aw_classes[j]];
        if (since[aw_classes[j]] > limit) begin
          `YF_CHECK(0, $sformatf(
                    "class %0d sent %0d records in one turn, credit %0d, while reject %0d waited",
                    aw_classes[j], since[aw_classes[j]], limit, i));
        end
      end
    end
    `YF_CHECK(runs > 0, "records of other classes while a reject waited");
    $display("credits: %0d records of other classes checked while rejects waited", runs);
  endtask

  task automatic rules_traffic(ref bit done);
    fork
      if (reject_count != 0) reject_watch(done);
      if (coal_mask != 0) irq_service(done);
      if (pps_on) mark_driver(done);
      if (burst_beats.size() != 0) l5_bursts();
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
          aw_classes.push_back(k);
          aw_cycles.push_back(cycle);
        end
        if (k >= 0) begin
          offset = m_if.awaddr - host.ring_base[k];
          if (offset < last_offset[k]) wraps[k]++;
          last_offset[k] = offset;
        end
      end
      // a record answered in the cycle the timer runs out counts for the next interrupt
      if (coal_mask != 0) coal_timers();
      if (m_if.bvalid && m_if.bready && burst_class.size() != 0) begin
        k = burst_class.pop_front();
        if (k >= 0 && m_if.bresp == 2'b00) record_done(k);
      end
      if (coal_mask != 0) irq_check();
      if (pps_on && pps === 1'b1 && pps_last !== 1'b1) pps_rises.push_back(cycle);
      if (pps_on && pps === 1'b0 && pps_last === 1'b1) pps_falls.push_back(cycle);
    end
  end

  function automatic longint unsigned time_of(record_t record);
    return {record.words[3], record.words[2]};
  endfunction

  task automatic read_window(output longint unsigned window);
    logic [31:0] low;
    logic [31:0] high;
    host.read_reg(16'h1000, low);
    host.read_reg(16'h1004, high);
    window = {high, low};
  endtask

  // The overflow count must close the ledger of L5 beats. Extra L1 beats after the run start
  // one window each while L5 samples are left in its FIFO or conditioning, so the windows then
  // count every L5 beat that was not dropped.
  task automatic overflow_checks();
    logic [31:0] data;
    logic [31:0] count;
    longint unsigned windows_seen;
    longint unsigned windows_after;
    longint unsigned offered;
    int unsigned errors_seen;
    int unsigned index;
    longint unsigned when;
    record_queue_t queue;
    record_queue_t got;

    read_window(windows_seen);
    `YF_CHECK_EQ(windows_seen, longint'(windows), "windows started, every L1 sample taken");
    windows_after = windows_seen;
    for (int i = 0; i < 32; i++) begin
      l1_if.tvalid <= 1'b1;
      l1_if.tdata <= '0;
      @(posedge clk);
      l1_if.tvalid <= 1'b0;
      repeat (63) @(posedge clk);
      read_window(windows_after);
      if (windows_after != windows_seen + i + 1) break;
    end
    offered = longint'(windows) + burst_total - burst_skip;
    host.read_reg(16'h3014, count);
    $display("L5 overflow: %0d beats offered, %0d taken by windows, %0d of them after the run, %0d dropped",
             offered, windows_after, windows_after - windows_seen, count);
    `YF_CHECK(count >= burst_beats.size() && windows_after - windows_seen < 31,
              "L5 beats dropped in every burst, and a few left");
    `YF_CHECK_EQ(longint'(count), offered - windows_after, "OVERFLOW_COUNT of L5");
    host.write_reg(16'h3014, 0);
    host.read_reg(16'h3014, data);
    `YF_CHECK_EQ(data, 0, "OVERFLOW_COUNT cleared by a write");
    host.read_reg(16'h2014, data);
    `YF_CHECK_EQ(data, 0, "L1 OVERFLOW_COUNT");

    host.read_reg(16'h3010, data);
    `YF_CHECK_EQ(data[0], 1'b1, "L5 sticky overflow status");
    host.read_reg(16'h2010, data);
    `YF_CHECK_EQ(data[0], 1'b0, "L1 sticky overflow status");
    host.read_reg(REG_IRQ_STATUS, data);
    `YF_CHECK_EQ(data[18:17], 2'b10, "IRQ_STATUS[18:17] after an L5 overflow");
    `YF_CHECK_EQ(irq, 1'b1, "o_irq with IRQ_ENABLE[18]");
    host.write_reg(16'h3010, 1);
    host.read_reg(16'h3010, data);
    `YF_CHECK_EQ(data[0], 1'b0, "L5 sticky overflow status after its clear");
    host.write_reg(REG_IRQ_STATUS, 32'h0004_0000);
    host.read_reg(REG_IRQ_STATUS, data);
    `YF_CHECK_EQ(data[18], 1'b0, "IRQ_STATUS[18] after its clear");
    repeat (2) @(posedge clk);
    `YF_CHECK_EQ(irq, 1'b0, "o_irq after the clear");

    // ERROR events: count against the rule, time within the burst
    queue = host.records.expected[4][0];
    errors_seen = 0;
    foreach (optional_errors[i]) begin
      errors_seen++;
      for (int j = 0; j < queue.size(); j++) begin
        if (queue[j] == optional_errors[i]) begin
          queue.delete(j);
          host.records.expected_count[4]--;
          errors_seen--;
          break;
        end
      end
    end
    host.records.expected[4][0] = queue;
    `YF_CHECK_EQ(errors_seen, burst_beats.size(), "ERROR events, one per overflow episode");

    // The window of the first drop lags the L1 beats played by the conditioning latency, so an
    // event may name a window up to eight before the burst's first.
    got = host.records.received[4][0];
    index = 0;
    foreach (got[i]) begin
      if (got[i].words[0][23:16] != 8'h0A) continue;
      when = time_of(got[i]);
      if (index < burst_first.size()) begin
        `YF_CHECK(when + 8 >= burst_first[index] && when <= burst_last[index], $sformatf(
                  "ERROR event at window %0d, burst %0d from %0d to %0d L1 beats played", when,
                  index, burst_first[index], burst_last[index]));
      end
      index++;
    end
  endtask

  // END OF RUN
  task automatic rules_checks();
    logic [31:0] data;
    int unsigned missed;
    int unsigned train_missed;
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

    if (burst_beats.size() != 0) overflow_checks();
    if (reject_count != 0) credit_checks();

    if (marks_on) begin
      missed = 0;
      train_missed = 0;
      queue = host.records.expected[4][0];
      foreach (optional_marks[i]) begin
        for (int j = 0; j < queue.size(); j++) begin
          if (queue[j] == optional_marks[i]) begin
            queue.delete(j);
            host.records.expected_count[4]--;
            missed++;
            foreach (train_marks[t]) if (train_marks[t] == optional_marks[i]) train_missed++;
            break;
          end
        end
      end
      if (train_edges != 0) begin
        `YF_CHECK(train_missed > 0, "a mark of the train missed while the writer was held");
        $display("time mark train: %0d edges, %0d missed", train_edges, train_missed);
      end
      host.records.expected[4][0] = queue;
      host.read_reg(16'h1038, data);
      `YF_CHECK_EQ(data, missed, "MARK_MISSED against the second edges with no event");
      host.read_reg(16'h1034, data);
      `YF_CHECK_EQ(data, mark_edges, "MARK_COUNT against the edges driven");
      $display("time marks: %0d edges, %0d missed", mark_edges, missed);
    end
  endtask
