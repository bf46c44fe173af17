// One search of yf_acq_engine on a planted signal against a bit-exact model of the chain.
`include "yf_tb_pkg.svh"

module tb_acq_engine;

  import yf_pkg::*;
  import yf_acq_pkg::*;

  localparam int unsigned MAX_WINDOWS = 800_000;

  logic        clk = 1'b0;
  logic        rst_n;
  logic        window_start;
  sample_t     sample;
  rx_time_t    window_time;
  logic        cmd_valid;
  cmd_words_t  cmd_words;
  logic        rsp_valid;
  logic        rsp_ok;
  logic [7:0]  rsp_reason;
  logic        code_valid;
  logic        code_ready;
  logic [14:0] code_addr;
  logic        code_rvalid;
  logic [31:0] code_rdata;
  logic        rec_valid;
  rec_beat_t   rec;
  logic        rec_ready;
  reg_req_t    reg_req;
  logic [31:0] reg_rdata;
  logic        l1_enable;
  logic        ev_valid;
  event_t      ev;
  logic        ev_ready;

  always #1 clk = !clk;

  yf_acq_engine u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_window_start  (window_start),
      .i_sample        (sample),
      .i_window_time   (window_time),
      .i_l1_enable     (l1_enable),
      .i_cmd_valid     (cmd_valid),
      .i_cmd_words     (cmd_words),
      .o_cmd_rsp_valid (rsp_valid),
      .o_cmd_rsp_ok    (rsp_ok),
      .o_cmd_rsp_reason(rsp_reason),
      .o_code_valid    (code_valid),
      .i_code_ready    (code_ready),
      .o_code_addr     (code_addr),
      .i_code_rvalid   (code_rvalid),
      .i_code_rdata    (code_rdata),
      .o_rec_valid     (rec_valid),
      .o_rec           (rec),
      .i_rec_ready     (rec_ready),
      .o_ev_valid      (ev_valid),
      .o_ev            (ev),
      .i_ev_ready      (ev_ready),
      .i_reg           (reg_req),
      .o_reg_rdata     (reg_rdata)
  );

  `YF_WATCHDOG(clk, 8_000_000)

  // CASE
  logic [7:0]  windows[MAX_WINDOWS];
  logic [31:0] captured[CAP_WORDS];
  int          window_count;
  int          lead;
  int          first_hz;
  int          step_hz;
  int          bin_count;
  int          block_count;
  int          g1_mask, g1_length, g1_init;
  int          g2_mask, g2_length, g2_init;
  int          model_bin;
  int          model_phase;
  longint      model_peak;
  longint      model_second;
  longint      model_noise;
  int          planted_phase;
  int          planted_bin;
  int          mem_src;
  int          four_ms;
  int          quarter;
  int          code_num;
  longint      model_sums[SUMS];
  int          model_flags[3];  // capture, requantization and sum saturation
  int          scale;
  int          second_lead;  // window of a second search, 0 for none
  longint      second_model[5];  // bin, phase, peak, second peak, noise
  int          second_flags[3];
  logic [31:0] code_mem[20480];

  task automatic read_case();
    string dir;
    int fd;
    int count;
    if (!$value$plusargs("test_dir=%s", dir)) $fatal(1, "no +test_dir");
    $readmemh({dir, "/windows.hex"}, windows);
    $readmemh({dir, "/captured.hex"}, captured);
    $readmemh({dir, "/code_mem.hex"}, code_mem);
    fd = $fopen({dir, "/case.txt"}, "r");
    if (fd == 0) $fatal(1, "no case.txt");
    count = $fscanf(fd, "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d", window_count,
                    lead, first_hz, step_hz, bin_count, block_count, g1_mask, g1_length,
                    g1_init, g2_mask, g2_length, g2_init, model_bin, model_phase, model_peak,
                    model_second, model_noise, planted_phase, planted_bin);
    count += $fscanf(fd, "%d %d %d %d %d %d %d %d", mem_src, four_ms, quarter, code_num,
                     model_sums[0], model_sums[1], model_sums[2], model_sums[3]);
    count += $fscanf(fd, "%d %d %d %d %d", model_flags[0], model_flags[1], model_flags[2], scale,
                     second_lead);
    count += $fscanf(fd, "%d %d %d %d %d %d %d %d", second_model[0], second_model[1],
                     second_model[2], second_model[3], second_model[4], second_flags[0],
                     second_flags[1], second_flags[2]);
    if (count != 40) $fatal(1, "case.txt has %0d fields", count);
    $fclose(fd);
  endtask

  // WINDOWS
  // One window every eight cycles, times from 1.
  int window_index = -1;
  int cycle = 0;
  bit windows_on = 1'b0;
  bit windows_wrap = 1'b0;  // repeat the case's windows for more searches

  always @(posedge clk) begin
    cycle <= cycle + 1;
    window_start <= 1'b0;
    if (windows_on && (windows_wrap || window_index + 1 < window_count) && cycle % 8 == 0) begin
      window_index <= window_index + 1;
      window_start <= 1'b1;
      window_time  <= window_time + 1;
      sample       <= windows[(window_index+1)%window_count];
    end
  end

  // SEARCH TIMING
  // Ports are sampled at the rising edge, so each cycle number below is that of the cycle the
  // edge ends. A stimulus that is driven at a falling edge belongs to the cycle of that edge.
  int request_cycle = -1;
  int accept_cycle = -1;
  int accept_request = -1;  // request cycle of the accepted command
  int beat_cycle = -1;  // first record beat after the acceptance
  int event_cycle = -1;  // first cycle with the abort event offered
  int rec_cycles = 0;
  int ev_cycles = 0;
  int accept_count = 0;  // searches accepted since reset

  always @(posedge clk) begin
    if (cmd_valid) request_cycle <= cycle;
    if (rsp_valid && rsp_ok) begin
      accept_count   <= accept_count + 1;
      accept_cycle   <= cycle;
      accept_request <= request_cycle;
      beat_cycle     <= -1;
      event_cycle    <= -1;
    end else begin
      if (rec_valid && beat_cycle < 0) beat_cycle <= cycle;
      if (ev_valid && event_cycle < 0) event_cycle <= cycle;
    end
    if (rec_valid) rec_cycles <= rec_cycles + 1;
    if (ev_valid) ev_cycles <= ev_cycles + 1;
  end

  // CODE MEMORY
  // Ready is random, and data follows one cycle after a taken read. A Gold
  // replica reads nothing.
  int   code_reads = 0;
  logic ready_random;
  logic ready_worst = 1'b1;
  bit   code_worst;

  assign code_ready = code_worst ? ready_worst : ready_random;

  always @(posedge clk) begin
    ready_random <= ($urandom_range(0, 2) != 0);
    code_rvalid  <= code_valid && code_ready;
    code_rdata   <= code_mem[code_addr];
    if (code_valid && code_ready) code_reads++;
  end

  // WORST-CASE LANE READS
  // The testbench has no code memory, so +code_worst models the lanes at the acquisition port.
  // A lane read in the bank of the acquisition read blocks it for a cycle. Every slot of the 16
  // lanes asks at most once every 256 cycles and is granted within 128, so a run of L cycles
  // holds at most 128 * ceil((L + 128) / 256) lane reads. The model blocks every acquisition
  // request that this rule still allows over every run ending in the cycle, counted from the
  // first cycle after the acceptance.
  localparam int LANE_SLOTS = 128;
  localparam int REQUEST_SPACING = 256;
  localparam int GRANT_WAIT = 128;
  localparam int HISTORY = 8192;

  int origin = -1;
  int blocked_before[HISTORY+1];  // blocked cycles from the origin up to a cycle

  function automatic int lane_reads(int length);
    return LANE_SLOTS * ((length + GRANT_WAIT + REQUEST_SPACING - 1) / REQUEST_SPACING);
  endfunction

  function automatic bit may_block(int now);
    for (int start = 0; start <= now; start++) begin
      if (blocked_before[now] - blocked_before[start] + 1 > lane_reads(now - start + 1)) return 0;
    end
    return 1;
  endfunction

  always @(negedge clk) begin
    int now;
    if (rsp_valid && rsp_ok) origin = cycle + 1;
    now = cycle - origin;
    ready_worst = 1'b1;
    if (origin >= 0 && now >= 0 && now < HISTORY) begin
      if (now == 0) blocked_before[0] = 0;
      if (code_valid && may_block(now)) ready_worst = 1'b0;
      blocked_before[now+1] = blocked_before[now] + int'(!ready_worst);
    end
  end

  // REGISTER ACCESS
  task automatic reg_write(logic [11:0] addr, logic [31:0] data);
    reg_req <= '{req: 1'b1, wr: 1'b1, addr: addr, wdata: data};
    @(posedge clk);
    reg_req <= '0;
    @(posedge clk);
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] data);
    reg_req <= '{req: 1'b1, wr: 1'b0, addr: addr, wdata: '0};
    @(posedge clk);
    reg_req <= '0;
    @(negedge clk);
    data = reg_rdata;
    @(posedge clk);
  endtask

  // CAPTURE READS PAST THE RAM
  // A non-zero word is read first, so that the held word would show if an index past the RAM
  // read it.
  logic [31:0] edges[2] = '{32'(CAP_WORDS), 32'h3FFF};

  task automatic capture_index_edges();
    logic [31:0] value;
    int          word = 0;
    while (captured[word] == 0 && word < 1024 * block_count - 1) word++;
    `YF_CHECK(captured[word] != 0, "a non-zero capture word");
    foreach (edges[index]) begin
      reg_write(REG_CAPTURE_INDEX, 32'(word));
      reg_read(REG_CAPTURE_DATA, value);
      `YF_CHECK_EQ(value, captured[word], $sformatf("capture word %0d", word));
      reg_write(REG_CAPTURE_INDEX, edges[index]);
      reg_read(REG_CAPTURE_INDEX, value);
      `YF_CHECK_EQ(value, edges[index], "capture index read back");
      reg_read(REG_CAPTURE_DATA, value);
      `YF_CHECK_EQ(value, 32'd0, $sformatf("capture data at index %0d", edges[index]));
      reg_read(REG_CAPTURE_DATA, value);
      `YF_CHECK_EQ(value, 32'd0, $sformatf("capture data at index %0d, read again", edges[index]));
    end
  endtask

  // COMMANDS
  task automatic command(int bin_number, int blocks, output logic ok, output logic [7:0] reason);
    cmd_words <= '0;
    cmd_words[0] <= 32'(OP_ACQ_START);
    cmd_words[1] <= 32'(code_num) | (32'(mem_src) << 6) | (32'(four_ms) << 7) |
                    (32'(quarter) << 8);
    cmd_words[2] <= 32'(first_hz);
    cmd_words[3] <= 32'(step_hz);
    cmd_words[4] <= 32'(bin_number);
    cmd_words[5] <= 32'(blocks);
    cmd_valid <= 1'b1;
    @(posedge clk);
    cmd_valid <= 1'b0;
    @(negedge clk);
    while (!rsp_valid) @(negedge clk);
    ok = rsp_ok;
    reason = rsp_reason;
    repeat (2) @(posedge clk);
  endtask

  // RECORD
  logic [15:0][31:0] words;
  int beats = 0;

  always @(posedge clk) begin
    rec_ready <= ($urandom_range(0, 2) != 0);
    if (rec_valid && rec_ready) begin
      for (int word = 0; word < 4; word++) words[4*beats+word] = rec.data[32*word+:32];
      `YF_CHECK_EQ(rec.last, beats == 3, "last beat");
      beats++;
    end
  end

  // ABORT
  // The event is taken with a random delay, and no record may leave the engine meanwhile.
  task automatic abort_and_check(int search, int phase, int max_cycles);
    rx_time_t at;
    int cycles;
    int beats_before;
    logic [31:0] value;
    beats_before = beats;
    @(negedge clk);
    at = window_time;
    reg_req <= '{req: 1'b1, wr: 1'b1, addr: REG_CTRL, wdata: 32'h1};
    @(posedge clk);
    reg_req <= '0;
    cycles = 0;
    while (!ev_valid && cycles < 20000) begin
      @(posedge clk);
      cycles++;
    end
    $display("abort in phase %0d: event after %0d cycles", phase, cycles);
    `YF_CHECK(ev_valid, "abort event offered");
    `YF_CHECK(cycles <= max_cycles, $sformatf("drained within %0d cycles", max_cycles));
    `YF_CHECK_EQ(ev.code, EV_ACQ_ABORTED, "abort event code");
    `YF_CHECK_EQ(ev.channel, 7'd0, "abort event channel");
    `YF_CHECK_EQ(ev.arg, 16'(search), "abort event search number");
    `YF_CHECK_EQ(ev.time_stamp, at, "abort event time");
    `YF_CHECK_EQ(ev.data0, 32'(phase), "abort event phase");
    `YF_CHECK_EQ(ev.data1, 32'd0, "abort event data 1");
    reg_read(REG_STATUS, value);
    `YF_CHECK_EQ(value, 32'h1, "busy until the event is taken");
    repeat ($urandom_range(0, 20)) @(posedge clk);
    `YF_CHECK(ev_valid, "event held");
    ev_ready <= 1'b1;
    @(posedge clk);
    ev_ready <= 1'b0;
    @(negedge clk);
    `YF_CHECK(!ev_valid, "one event");
    reg_read(REG_STATUS, value);
    `YF_CHECK_EQ(value, 32'h0, "idle after the abort");
    `YF_CHECK_EQ(beats, beats_before, "no record after an abort");
  endtask

  task automatic abort_scenario();
    logic ok;
    logic [7:0] reason;
    logic [31:0] value;
    int cycles;

    // the L1/E1 band disabled
    l1_enable = 1'b0;
    command(bin_count, block_count, ok, reason);
    `YF_CHECK(!ok && reason == REJ_NOT_RUNNING, "search with the band disabled rejected");
    l1_enable = 1'b1;

    // an abort while the capture waits for windows that do not come
    windows_on = 1'b0;
    command(bin_count, block_count, ok, reason);
    `YF_CHECK(ok, "second search accepted");
    repeat (200) @(posedge clk);
    reg_read(REG_STATUS, value);
    `YF_CHECK_EQ(value, 32'h3, "capture waits");
    reg_write(REG_CTRL, 32'h0);
    reg_read(REG_STATUS, value);
    `YF_CHECK_EQ(value, 32'h3, "a write of 0 does not abort");
    abort_and_check(2, 1, 5000);
    windows_on = 1'b1;

    // an abort in the middle of the capture
    command(bin_count, block_count, ok, reason);
    `YF_CHECK(ok, "third search accepted");
    repeat (8 * 30000) @(posedge clk);
    abort_and_check(3, 1, 5000);

    // an abort in the middle of the search, then one in the idle engine
    command(bin_count, block_count, ok, reason);
    `YF_CHECK(ok, "fourth search accepted");
    do reg_read(REG_STATUS, value); while (value == 32'h3);
    `YF_CHECK_EQ(value, 32'h5, "fourth search in its search phase");
    repeat (4096 + 1500) @(posedge clk);
    abort_and_check(4, 2, 4 * 4096 + 16);
    reg_write(REG_CTRL, 32'h1);
    repeat (10) @(posedge clk);
    `YF_CHECK(!ev_valid, "no event for an abort of the idle engine");
  endtask

  int request_first;
  int accept_first;
  int beat_cycle_first;

  // A request driven at the falling edge of a chosen cycle. The task returns at the falling edge
  // of the cycle of the answer.
  task automatic request_search(int request, output logic ok);
    while (cycle < request) @(negedge clk);
    cmd_words = '0;
    cmd_words[0] = 32'(OP_ACQ_START);
    cmd_words[1] = 32'(code_num) | (32'(mem_src) << 6) | (32'(four_ms) << 7) | (32'(quarter) << 8);
    cmd_words[2] = 32'(first_hz);
    cmd_words[3] = 32'(step_hz);
    cmd_words[4] = 32'(bin_count);
    cmd_words[5] = 32'(block_count);
    cmd_valid = 1'b1;
    @(negedge clk);
    cmd_valid = 1'b0;
    while (!rsp_valid) @(negedge clk);
    ok = rsp_ok;
  endtask

  // ABORT AT THE RECORD
  // The first search gives the cycles from the acceptance to the record's first beat. Every later
  // search requested in the same phase of the window cadence takes exactly as long, so its abort
  // is placed in that beat's cycle, one cycle before it and one after it. An abort before the
  // first beat ends the search, and from the first beat on it does nothing.
  task automatic abort_at_record(int search, int offset);
    int latency;
    int request;
    int target;
    int rec_before;
    int ev_before;
    int cycles;
    logic ok;
    logic [31:0] value;
    rx_time_t at;

    latency = beat_cycle_first - accept_first;
    rec_before = rec_cycles;
    ev_before = ev_cycles;
    beats = 0;

    @(negedge clk);
    request = cycle + 16;
    request += ((request_first - request) % 8 + 8) % 8;
    request_search(request, ok);
    `YF_CHECK(ok, $sformatf("search %0d accepted", search));
    @(negedge clk);
    `YF_CHECK_EQ(accept_request, request, "request cycle seen");
    `YF_CHECK_EQ(accept_cycle - accept_request, accept_first - request_first,
                 "acceptance latency");

    target = accept_cycle + latency + offset;
    while (cycle < target) @(negedge clk);
    `YF_CHECK_EQ(cycle, target, "abort cycle reached");
    at = window_time;
    reg_req = '{req: 1'b1, wr: 1'b1, addr: REG_CTRL, wdata: 32'h1};
    @(negedge clk);
    reg_req = '0;

    if (offset < 0) begin
      cycles = 0;
      while (!ev_valid && cycles < 4 * 4096 + 16) begin
        @(negedge clk);
        cycles++;
      end
      $display("abort %0d cycle(s) before the first beat: event after %0d cycles", -offset, cycles);
      `YF_CHECK(ev_valid, "abort before the first beat writes the event");
      `YF_CHECK_EQ(ev.code, EV_ACQ_ABORTED, "abort event code");
      `YF_CHECK_EQ(ev.arg, 16'(search), "abort event search number");
      `YF_CHECK_EQ(ev.time_stamp, at, "abort event time");
      `YF_CHECK_EQ(ev.data0, 32'd2, "abort event phase");
      repeat ($urandom_range(0, 20)) @(negedge clk);
      ev_ready = 1'b1;
      @(negedge clk);
      ev_ready = 1'b0;
      repeat (4096) @(negedge clk);
      `YF_CHECK_EQ(beat_cycle, -1, "abort before the first beat suppresses the record");
      `YF_CHECK_EQ(rec_cycles, rec_before, "no record beat offered");
    end else begin
      cycles = 0;
      while (beats < 4 && cycles < 20000) begin
        @(negedge clk);
        cycles++;
      end
      $display("abort %0d cycle(s) after the first beat: record %0d beats, first beat %0d cycles after the acceptance",
               offset, beats, beat_cycle - accept_cycle);
      `YF_CHECK_EQ(beat_cycle, accept_cycle + latency, "first beat in the predicted cycle");
      `YF_CHECK_EQ(beats, 4, "record written");
      `YF_CHECK_EQ(words[0][15:0], 16'h0003, "record header");
      `YF_CHECK_EQ(words[1], 32'(search), "record search number");
    end
    do reg_read(REG_STATUS, value); while (value[0]);
    repeat (100) @(negedge clk);
    if (offset >= 0) `YF_CHECK_EQ(ev_cycles, ev_before, "no event for an abort from the first beat on");
  endtask

  task automatic abort_record_scenario();
    logic [31:0] value;
    int records;
    windows_wrap = 1'b1;
    records = 1;
    abort_at_record(2, 0);
    records++;
    abort_at_record(3, -1);
    abort_at_record(4, 1);
    records++;
    reg_read(REG_SEARCHES, value);
    `YF_CHECK_EQ(value, 32'(records), "ACQ_SEARCHES counts the records written");
  endtask

  // ABORT IN THE REPLICA LOAD
  // With no windows the capture waits, and an abort in the first cycle of the capture phase waits
  // for the whole replica load. A Gold load takes a fixed time. A memory load of the given words
  // must stay within its bound, and under +code_worst every cycle of it that was not blocked must
  // have made progress.
  task automatic abort_in_load(int search, int words);
    logic ok;
    int cycles;
    int accepted;
    int bound;
    int load_cycles;
    bound = words == 0 ? CHIPS * (four_ms ? quarter + 1 : 1) + 2 : memory_load_bound(words);
    @(negedge clk);
    request_search(cycle + 1, ok);
    `YF_CHECK(ok, $sformatf("search %0d accepted", search));
    accepted = cycle;
    @(negedge clk);
    `YF_CHECK_EQ(accept_cycle, accepted, "acceptance cycle seen");
    reg_req = '{req: 1'b1, wr: 1'b1, addr: REG_CTRL, wdata: 32'h1};
    @(negedge clk);
    reg_req = '0;
    cycles = 0;
    while (!ev_valid && cycles < 20000) begin
      @(negedge clk);
      cycles++;
    end
    @(negedge clk);
    $display("abort in the replica load (source %0d, 4 ms %0d, quarter %0d): event %0d cycles after the acceptance, bound %0d",
             mem_src, four_ms, quarter, event_cycle - accept_cycle, bound);
    `YF_CHECK(ev_valid, "abort event offered");
    `YF_CHECK_EQ(ev.arg, 16'(search), "abort event search number");
    `YF_CHECK_EQ(ev.data0, 32'd1, "abort event phase");
    if (words == 0) begin
      `YF_CHECK_EQ(event_cycle - accept_cycle, bound, "event after the Gold load");
    end else begin
      `YF_CHECK(event_cycle - accept_cycle <= bound, "event within the bound of the memory load");
      load_cycles = event_cycle - accept_cycle - 2;
      if (code_worst && load_cycles < HISTORY) begin
        `YF_CHECK_EQ(load_cycles - blocked_before[load_cycles], 2 * words + CHIPS,
                     "unblocked cycles of the memory load");
      end
    end
    ev_ready = 1'b1;
    @(negedge clk);
    ev_ready = 1'b0;
    @(negedge clk);
  endtask

  // The load reads its words one after another, a request cycle and a data cycle each, and takes one
  // cycle per chip. The first t cycles of the load hold at most lane_reads(t) blocked cycles, so
  // the load has ended by the first t at which the other cycles cover its unblocked length. The
  // event follows two cycles after its last cycle.
  function automatic int memory_load_bound(int words);
    int unblocked;
    unblocked = 2 * words + CHIPS;
    for (int length = unblocked; length < HISTORY; length++) begin
      if (length - lane_reads(length) >= unblocked) return length + 2;
    end
    $fatal(1, "no memory load bound below %0d cycles", HISTORY);
    return 0;
  endfunction

  task automatic abort_load_scenario();
    int reads_before;
    windows_on = 1'b0;

    // the case's memory code
    reads_before = code_reads;
    abort_in_load(2, four_ms && quarter != 0 ? 33 : 32);
    `YF_CHECK_EQ(code_reads - reads_before, four_ms && quarter != 0 ? 33 : 32,
                 "the aborted load reads the whole replica");

    // a 1 ms memory code
    four_ms = 0;
    quarter = 0;
    reads_before = code_reads;
    abort_in_load(3, 32);
    `YF_CHECK_EQ(code_reads - reads_before, 32, "the aborted 1 ms load reads 32 words");

    // Gold codes step the generator from chip 0 through the replica's last chip
    mem_src = 0;
    abort_in_load(4, 0);
    four_ms = 1;
    quarter = 3;
    abort_in_load(5, 0);
    windows_on = 1'b1;
  endtask

  // ABORT AT THE EDGES OF THE CAPTURE PHASE
  // The answer comes three cycles after the request, and the capture phase runs from the cycle
  // after it to the cycle in which the feed starts. The search phase begins in the next cycle,
  // 4096 (N B + 3) + 78 cycles before the record's first beat. Every search requested in the same
  // phase of the window cadence as the first one starts its feed equally long after the
  // acceptance. An abort up to the acceptance does nothing, one up to the feed start writes a
  // capture-phase event as soon as the capture and the load are done, and one after it writes a
  // search-phase event.
  localparam int ANSWER_LATENCY = 3;
  localparam int FIRST_BEAT_LEAD = 78;  // into the third flush frame

  int feed_latency;  // from the acceptance to the feed start

  task automatic abort_near_capture(bit at_feed, int offset, output bit recorded);
    int request;
    int abort_cycle;
    int search;
    int rec_before;
    int ev_before;
    int phase;
    logic ok;
    logic [31:0] value;
    logic [31:0] status_accept;
    logic [31:0] status_next;
    rx_time_t at;

    rec_before = rec_cycles;
    ev_before = ev_cycles;
    beats = 0;
    recorded = !at_feed && offset <= 0;
    phase = at_feed && offset > 0 ? 2 : 1;

    @(negedge clk);
    request = cycle + 16;
    request += ((request_first - request) % 8 + 8) % 8;
    abort_cycle = request + ANSWER_LATENCY + (at_feed ? feed_latency : 0) + offset;
    fork
      request_search(request, ok);
      begin
        while (cycle < abort_cycle) @(negedge clk);
        at = window_time;
        reg_req = '{req: 1'b1, wr: 1'b1, addr: REG_CTRL, wdata: 32'h1};
        @(negedge clk);
        reg_req = '0;

        // ACQ_STATUS in the cycle of the acceptance and in the next one
        if (!at_feed && offset < 0) begin
          reg_req = '{req: 1'b1, wr: 1'b0, addr: REG_STATUS, wdata: '0};
          @(negedge clk);
          status_accept = reg_rdata;
          @(negedge clk);
          status_next = reg_rdata;
          reg_req = '0;
          `YF_CHECK_EQ(status_accept, 32'h0, "idle in the cycle of the acceptance");
          `YF_CHECK_EQ(status_next, 32'h3, "capture phase from the cycle after the acceptance");
        end
      end
    join
    @(negedge clk);
    search = accept_count;
    `YF_CHECK(ok, $sformatf("search %0d accepted", search));
    `YF_CHECK_EQ(accept_cycle, request + ANSWER_LATENCY, "answer three cycles after the request");

    if (recorded) begin
      while (beats < 4) @(negedge clk);
      $display("abort %0d cycle(s) from the acceptance: record", offset);
      `YF_CHECK_EQ(words[1], 32'(search), "record of a search not aborted");
    end else begin
      while (!ev_valid && cycle < abort_cycle + 4 * ACQ_N + 16) @(negedge clk);
      @(negedge clk);
      $display("abort %0d cycle(s) from the %s: event %0d cycles after it", offset,
               at_feed ? "feed start" : "acceptance", event_cycle - abort_cycle);
      `YF_CHECK(ev_valid, "abort event offered");
      `YF_CHECK_EQ(ev.code, EV_ACQ_ABORTED, "abort event code");
      `YF_CHECK_EQ(ev.arg, 16'(search), "abort event search number");
      `YF_CHECK_EQ(ev.time_stamp, at, "abort event time");
      `YF_CHECK_EQ(ev.data0, 32'(phase), "abort event phase");
      if (!at_feed && !mem_src) begin
        `YF_CHECK_EQ(event_cycle - accept_cycle, CHIPS * (four_ms ? quarter + 1 : 1) + 2,
                     "event after the Gold load");
      end else if (at_feed && offset <= 0) begin
        `YF_CHECK_EQ(event_cycle, abort_cycle + 2, "event two cycles after the abort");
      end else if (at_feed) begin
        `YF_CHECK(event_cycle - abort_cycle <= 4 * ACQ_N + 16, "event within the search drain");
      end
      repeat ($urandom_range(0, 20)) @(negedge clk);
      ev_ready = 1'b1;
      @(negedge clk);
      ev_ready = 1'b0;
    end
    do reg_read(REG_STATUS, value); while (value[0]);
    if (recorded) begin
      reg_read(REG_TOTAL_CYCLES, value);
      `YF_CHECK_EQ(value, 32'(beat_cycle - accept_cycle - 1),
                   "ACQ_TOTAL_CYCLES from the first cycle of the capture phase");
      reg_read(REG_SEARCH_CYCLES, value);
      `YF_CHECK_EQ(value, 32'(ACQ_N * (bin_count * block_count + 3) + FIRST_BEAT_LEAD),
                   "ACQ_SEARCH_CYCLES");
    end
    repeat (100) @(negedge clk);
    `YF_CHECK_EQ(ev_cycles == ev_before, recorded, "an event exactly when there is no record");
    `YF_CHECK_EQ(rec_cycles == rec_before, !recorded, "a record exactly when there is no event");
  endtask

  task automatic abort_capture_scenario();
    logic [31:0] searches_before;
    logic [31:0] value;
    int records;
    bit recorded;
    windows_wrap = 1'b1;
    feed_latency = beat_cycle_first - ACQ_N * (bin_count * block_count + 3) - FIRST_BEAT_LEAD - 1 -
                   accept_first;
    reg_read(REG_SEARCHES, searches_before);
    records = 0;
    for (int edge_index = 0; edge_index < 2; edge_index++) begin
      for (int offset = -1; offset <= 1; offset++) begin
        abort_near_capture(edge_index == 1, offset, recorded);
        records += int'(recorded);
      end
    end
    reg_read(REG_SEARCHES, value);
    `YF_CHECK_EQ(value, searches_before + 32'(records), "ACQ_SEARCHES counts the records written");
  endtask

  initial begin
    int unsigned seed;
    logic ok;
    logic [7:0] reason;
    logic [31:0] value;
    int search_cycles;
    seed = yf_tb_pkg::seed_from_plusargs();
    code_worst = $test$plusargs("code_worst");
    read_case();
    rst_n = 1'b0;
    reg_req = '0;
    l1_enable = 1'b1;
    ev_ready = 1'b0;
    cmd_valid = 1'b0;
    cmd_words = '0;
    window_time = '0;
    sample = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    reg_read(REG_SCALE, value);
    `YF_CHECK_EQ(value, SCALE_RESET, "ACQ_SCALE reset");
    reg_write(REG_SCALE, 32'(scale));
    reg_write(REG_G1_CTRL, 32'(g1_mask) | (32'(g1_length) << 14));
    reg_write(REG_G1_STATE, 32'(g1_init));
    reg_write(REG_G2_CTRL, 32'(g2_mask) | (32'(g2_length) << 14));
    reg_write(REG_G2_STATE, 32'(g2_init));
    reg_read(REG_G2_CTRL, value);
    `YF_CHECK_EQ(value, 32'(g2_mask) | (32'(g2_length) << 14), "ACQ_G2_CTRL");

    // start so that the capture begins at window lead, whose time is lead + 1
    windows_on = 1'b1;
    while (window_index != lead - 10) @(posedge clk);
    command(0, block_count, ok, reason);
    `YF_CHECK_EQ(reason, REJ_RANGE, "zero bins");
    while (window_index != lead - 1 || !window_start) @(posedge clk);
    command(bin_count, block_count, ok, reason);
    `YF_CHECK(ok, "search accepted");
    command(bin_count, block_count, ok, reason);
    `YF_CHECK_EQ(reason, REJ_ACQ_BUSY, "second search while busy");
    if ($test$plusargs("capture_regs")) begin
      command(bin_count, block_count == 1 ? 2 : 1, ok, reason);
      `YF_CHECK_EQ(reason, REJ_ACQ_BUSY, "other block count while busy");
      reg_write(REG_SCALE, 32'(scale) ^ 32'h1);
    end
    reg_read(REG_STATUS, value);
    `YF_CHECK_EQ(value, 32'h3, "busy in the capture phase");
    reg_write(REG_CAPTURE_INDEX, 32'd0);
    reg_read(REG_CAPTURE_DATA, value);
    `YF_CHECK_EQ(value, 32'd0, "capture data reads zero while busy");
    do reg_read(REG_STATUS, value); while (value == 32'h3);
    `YF_CHECK_EQ(value, 32'h5, "busy in the search phase");

    while (beats < 4) @(posedge clk);
    request_first = accept_request;
    accept_first = accept_cycle;
    beat_cycle_first = beat_cycle;
    $display("record: peak %0d bin %0d Hz phase %0d second %0d noise %0d", words[4], $signed(
             words[6]), words[5], words[7], words[8]);
    $display("model:  peak %0d bin %0d Hz phase %0d second %0d noise %0d", model_peak,
             first_hz + model_bin * step_hz, model_phase, model_second, model_noise);
    `YF_CHECK_EQ(words[0][15:0], 16'h0003, "header class and channel");
    `YF_CHECK_EQ(words[0][16], 1'(four_ms), "4 ms code flag");
    `YF_CHECK_EQ(words[0][17], 1'(model_flags[0]), "capture saturation flag");
    `YF_CHECK_EQ(words[0][18], 1'(model_flags[1]), "requantization saturation flag");
    `YF_CHECK_EQ(words[0][19], 1'(model_flags[2]), "sum saturation flag");
    `YF_CHECK_EQ(words[0][31:20], 12'd0, "unused flags");
    `YF_CHECK_EQ(code_reads, mem_src ? (four_ms && quarter != 0 ? 33 : 32) : 0,
                 "code memory reads");
    `YF_CHECK_EQ(words[1], 32'd1, "search number");
    `YF_CHECK_EQ({words[3], words[2]}, 64'(lead + 1), "time of the first captured sample");
    `YF_CHECK_EQ(words[5], 32'(model_phase), "code phase");
    `YF_CHECK_EQ($signed(words[6]), first_hz + model_bin * step_hz, "Doppler bin");
    `YF_CHECK_EQ(longint'(words[4]), model_peak, "peak value");
    `YF_CHECK_EQ(longint'(words[7]), model_second, "second peak");
    `YF_CHECK_EQ(longint'(words[8]), model_noise, "noise mean");
    `YF_CHECK(model_bin == planted_bin, "model finds the planted bin");
    `YF_CHECK(model_phase >= planted_phase - 1 && model_phase <= planted_phase + 1,
              "model finds the planted code phase");
    for (int index = 0; index < SUMS; index++) begin
      if (four_ms) begin
        `YF_CHECK_EQ(longint'(words[9+index]), model_sums[index],
                     $sformatf("sum %0d at the peak", index));
        $display("sum %0d: record %0d model %0d", index, words[9+index], model_sums[index]);
      end else begin
        `YF_CHECK_EQ(words[9+index], 32'd0, "sums of a 1 ms code");
      end
    end
    for (int word = 13; word < 16; word++) `YF_CHECK_EQ(words[word], 32'd0, "zero words");

    // idle once the flush frames are through
    do reg_read(REG_STATUS, value); while (value[0]);
    reg_read(REG_SEARCHES, value);
    `YF_CHECK_EQ(value, 32'd1, "ACQ_SEARCHES");
    reg_read(REG_SEARCH_CYCLES, value);
    search_cycles = value;
    $display("search cycles %0d for %0d bins of %0d blocks", search_cycles, bin_count,
             block_count);
    `YF_CHECK(value > 32'(4096 * (1 + bin_count * block_count)), "search cycles");
    reg_read(REG_TOTAL_CYCLES, value);
    `YF_CHECK(value > 32'(search_cycles + 8 * 18 * 4096 * block_count), "total cycles");

    // capture readback
    for (int word = 0; word < 1024 * block_count; word += 7) begin
      reg_write(REG_CAPTURE_INDEX, 32'(word));
      reg_read(REG_CAPTURE_DATA, value);
      `YF_CHECK_EQ(value, captured[word], $sformatf("capture word %0d", word));
    end

    if ($test$plusargs("capture_regs")) capture_index_edges();

    if ($test$plusargs("abort")) abort_scenario();
    if ($test$plusargs("first_beat_abort")) abort_record_scenario();
    if ($test$plusargs("replica_abort")) abort_load_scenario();
    if ($test$plusargs("capture_abort")) abort_capture_scenario();

    // A second search finds the flush frames of the first still in the pipelines.
    if (second_lead != 0) begin
      `YF_CHECK(window_index < second_lead - 1, "second search window not yet passed");
      while (window_index != second_lead - 1 || !window_start) @(posedge clk);
      beats = 0;
      command(bin_count, block_count, ok, reason);
      `YF_CHECK(ok, "second search accepted");
      while (beats < 4) @(posedge clk);
      $display("second record: peak %0d bin %0d Hz phase %0d second %0d noise %0d", words[4],
               $signed(words[6]), words[5], words[7], words[8]);
      `YF_CHECK_EQ(words[1], $test$plusargs("abort") ? 32'd5 : 32'd2, "second search number");
      `YF_CHECK_EQ({words[3], words[2]}, 64'(second_lead + 1), "second capture time");
      `YF_CHECK_EQ(words[0][19:17], {1'(second_flags[2]), 1'(second_flags[1]),
                                     1'(second_flags[0])}, "second search flags");
      `YF_CHECK_EQ($signed(words[6]), first_hz + int'(second_model[0]) * step_hz,
                   "second Doppler bin");
      `YF_CHECK_EQ(longint'(words[5]), second_model[1], "second code phase");
      `YF_CHECK_EQ(longint'(words[4]), second_model[2], "second peak value");
      `YF_CHECK_EQ(longint'(words[7]), second_model[3], "second search's second peak");
      `YF_CHECK_EQ(longint'(words[8]), second_model[4], "second noise mean");
      do reg_read(REG_STATUS, value); while (value[0]);
      reg_read(REG_SEARCHES, value);
      `YF_CHECK_EQ(value, 32'd2, "ACQ_SEARCHES after two");
      reg_read(REG_SEARCH_CYCLES, value);
      `YF_CHECK_EQ(int'(value), search_cycles, "search cycles of the same search again");
    end
    `YF_FINISH
  end

endmodule
