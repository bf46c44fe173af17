// Correlator array tests with lane models: refill, host load, dump queue, registers and reset.
`include "yf_tb_pkg.svh"

module tb_corr_array
  import yf_pkg::*;
#(
    parameter int unsigned NUM_LANES = 16
);

  localparam int unsigned CHANNELS = NUM_LANES * 8;
  localparam int unsigned CM_WORDS = 20480;
  localparam int unsigned DEADLINE = 256;

  logic          clk = 1'b0;
  logic          rst_n = 1'b0;
  logic          latch_busy;
  logic          meas_valid;
  rec_beat_t     meas_rec;
  logic          window_start = 1'b0;
  band_samples_t samples = '0;
  rx_time_t      window_time = '0;
  logic          prm_valid = 1'b0;
  prm_write_t    prm = '0;
  logic          commit_valid = 1'b0;
  commit_req_t   commit = '0;
  logic          pend_valid = 1'b0;
  pending_t      pend = '0;
  logic          dump_valid;
  dump_t         dump;
  logic          dump_ready = 1'b1;
  logic          load_valid = 1'b0;
  logic          load_ready;
  logic [14:0]   load_addr = '0;
  logic [31:0]   load_data = '0;
  logic          acq_valid = 1'b0;
  logic          acq_ready;
  logic [14:0]   acq_addr = '0;
  logic          acq_rvalid;
  logic [31:0]   acq_rdata;
  reg_req_t      reg_req = '0;
  logic [31:0]   reg_rdata;

  string         test_name = "dump_aligned";
  logic [31:0]   shadow[CM_WORDS];
  bit            windows_on = 1'b0;
  int unsigned   window_gap = 0;  // extra idle cycles between windows
  bit            samples_fixed = 1'b0;  // every window carries I 1, Q 0 on both bands
  int unsigned   ready_percent = 100;
  longint        cycle = 0;

  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  yf_corr_array #(
      .NUM_LANES(NUM_LANES),
      .ACC_WIDTH(24)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_window_start(window_start),
      .i_samples     (samples),
      .i_window_time (window_time),
      .i_prm_valid   (prm_valid),
      .i_prm         (prm),
      .i_commit_valid(commit_valid),
      .i_commit      (commit),
      .i_pend_valid  (pend_valid),
      .i_pend        (pend),
      .o_dump_valid  (dump_valid),
      .o_dump        (dump),
      .i_dump_ready  (dump_ready),
      .i_load_valid  (load_valid),
      .o_load_ready  (load_ready),
      .i_load_addr   (load_addr),
      .i_load_data   (load_data),
      .i_acq_valid   (acq_valid),
      .o_acq_ready   (acq_ready),
      .i_acq_addr    (acq_addr),
      .o_acq_rvalid  (acq_rvalid),
      .o_acq_rdata   (acq_rdata),
      .i_latch       (1'b0),
      .i_latch_trigger(4'd0),
      .o_latch_busy  (latch_busy),
      .o_rec_valid   (meas_valid),
      .o_rec         (meas_rec),
      .i_rec_ready   (1'b1),
      .i_reg         (reg_req),
      .o_reg_rdata   (reg_rdata),
      .i_unit_valid           (1'b0),
      .i_unit_words           ('0),
      .o_unit_rsp_valid       (),
      .o_unit_rsp_ok          (),
      .o_unit_rsp_reason      (),
      .o_ho_reserve_valid     (),
      .o_ho_reserve_source    (),
      .o_ho_reserve_target    (),
      .i_ho_reserve_rsp_valid (1'b0),
      .i_ho_reserve_rsp_ok    (1'b0),
      .i_ho_reserve_rsp_reason('0),
      .o_ho_release_valid     (),
      .o_ho_release_channel   (),
      .o_ev_valid             (),
      .o_ev                   (),
      .i_ev_ready             (1'b1),
      .o_running              (),
      .o_gen                  ()
  );

  // Nothing latches here, so no measurement record may appear.
  always @(posedge clk) begin
    if (rst_n) `YF_CHECK(!latch_busy && !meas_valid, "measurement activity without a latch");
  end

  `YF_WATCHDOG(clk, 400000)

  // WINDOWS
  // A strobe every eight cycles plus the gap, with the window count as time.
  initial begin
    forever begin
      @(negedge clk);
      if (windows_on && rst_n) begin
        window_start = 1'b1;
        window_time  = window_time + 1;
        samples      = samples_fixed ? band_samples_t'(16'h1010) : band_samples_t'($urandom);
        @(negedge clk);
        window_start = 1'b0;
        repeat (6 + window_gap) @(negedge clk);
      end
    end
  end

  // DUMP SCOREBOARD
  // Every dump out of the queue must be the oldest one its lane handed over
  // for that channel and not yet seen.
  int unsigned dumps_out = 0;
  int unsigned dropped_flags = 0;
  seq_t        last_seq[CHANNELS];
  bit          seen[CHANNELS];
  bit          checking = 1'b1;

  always @(posedge clk) begin
    if (rst_n && checking && dump_valid && dump_ready) begin
      automatic int unsigned channel = dump.channel;
      `YF_CHECK(channel < CHANNELS, "dump channel in range");
      if (channel < CHANNELS) begin
        if (tb_array_pkg::handed[channel].size() == 0) begin
          `YF_CHECK(0, $sformatf("dump of channel %0d seq %0d never handed over", channel, dump.seq));
        end else begin
          automatic dump_t expected = tb_array_pkg::handed[channel].pop_front();
          `YF_CHECK(dump == expected, $sformatf("dump of channel %0d seq %0d matches, expected seq %0d",
                                               channel, dump.seq, expected.seq));
        end
        if (seen[channel]) begin
          if (dump.flags.dropped) begin
            `YF_CHECK(dump.seq - last_seq[channel] > 1, "seq jumps after a drop");
            dropped_flags++;
          end else begin
            `YF_CHECK_EQ(dump.seq, last_seq[channel] + 16'd1, $sformatf("seq of channel %0d", channel));
          end
        end
        seen[channel] = 1'b1;
        last_seq[channel] = dump.seq;
      end
      dumps_out++;
    end
  end

  always @(negedge clk) begin
    dump_ready = ($urandom_range(99) < ready_percent);
  end

`ifdef REAL_LANES
  // The real lanes hand their dumps to the collector at the array's lane
  // boundary, where the scoreboard takes them.
  dump_t out_dumps[CHANNELS][$];
  rx_time_t commit_window[CHANNELS];  // receiver time when the lanes took each commit

  always @(posedge clk) begin
    if (commit_valid) commit_window[commit.channel] <= window_time;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (u_dut.lane_dump_valid[lane] && u_dut.lane_dump_ready[lane]) begin
          tb_array_pkg::handed[u_dut.lane_dump[lane].channel].push_back(u_dut.lane_dump[lane]);
        end
      end
      if (dump_valid && dump_ready && dump.channel < CHANNELS) out_dumps[dump.channel].push_back(dump);
    end
  end
`endif

  // ROUND-ROBIN MONITOR
  // Watches the lane side of the dump collector. After lane i is served, the
  // next lane served must be the first offering lane after i in circular
  // order, and a waiting lane must never see the same lane served twice.
  bit                   rr_checking = 1'b0;
  int                   rr_last = -1;  // no grant seen since reset
  int unsigned          rr_grants = 0;
  int unsigned          rr_contended = 0;
  logic [NUM_LANES-1:0] rr_passed[NUM_LANES];

  function automatic int next_offering(logic [NUM_LANES-1:0] offering, int last);
    for (int step = 1; step <= NUM_LANES; step++) begin
      automatic int lane = (last + step) % NUM_LANES;
      if (offering[lane]) return lane;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || !rr_checking) begin
      rr_last = -1;
      for (int lane = 0; lane < NUM_LANES; lane++) rr_passed[lane] = '0;
    end else begin
      automatic logic [NUM_LANES-1:0] offering = u_dut.lane_dump_valid;
      automatic logic [NUM_LANES-1:0] taken = u_dut.lane_dump_ready;
      if (taken != '0) begin
        automatic int served = -1;
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (taken[lane] && served < 0) served = lane;
        end
        `YF_CHECK($onehot(taken), $sformatf("one lane served, ready %b", taken));
        `YF_CHECK((taken & ~offering) == '0, $sformatf("served lane %0d was offering", served));
        if (rr_last >= 0) begin
          `YF_CHECK_EQ(served, next_offering(offering, rr_last),
                       $sformatf("lane served after lane %0d with lanes %b offering", rr_last, offering));
        end
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (offering[lane] && lane != served) begin
            `YF_CHECK(!rr_passed[lane][served], $sformatf("lane %0d waits behind lane %0d twice", lane, served));
            rr_passed[lane][served] = 1'b1;
          end
        end
        rr_passed[served] = '0;
        if ($countones(offering) > 1) rr_contended++;
        rr_last = served;
        rr_grants++;
      end
    end
  end

  // HELPERS
  task automatic reset_block(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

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

  // One word per call, held until the port takes it.
  task automatic load_word(logic [14:0] addr, logic [31:0] data);
    @(negedge clk);
    load_valid = 1'b1;
    load_addr  = addr;
    load_data  = data;
    @(posedge clk);
    while (!load_ready) @(posedge clk);
    @(negedge clk);
    load_valid = 1'b0;
    shadow[addr] = data;
  endtask

  // Back-to-back loads of a list of addresses, returns the cycles taken.
  task automatic load_stream(logic [14:0] addrs[$], output longint cycles);
    longint first;
    @(negedge clk);
    first = cycle;
    foreach (addrs[index]) begin
      load_valid = 1'b1;
      load_addr  = addrs[index];
      load_data  = $urandom;
      @(posedge clk);
      while (!load_ready) @(posedge clk);
      shadow[addrs[index]] = load_data;
      @(negedge clk);
    end
    load_valid = 1'b0;
    cycles = cycle - first;
  endtask

  task automatic preload_all();
    logic [14:0] addrs[$];
    longint cycles;
    for (int word = 0; word < CM_WORDS; word++) begin
      addrs.push_back(15'(word));
    end
    load_stream(addrs, cycles);
    `YF_CHECK_EQ(cycles, longint'(CM_WORDS), "idle load takes one cycle per word");
  endtask

  task automatic acq_read_check(logic [14:0] addr);
    @(negedge clk);
    acq_valid = 1'b1;
    acq_addr  = addr;
    @(posedge clk);
    while (!acq_ready) @(posedge clk);
    @(negedge clk);
    acq_valid = 1'b0;
    `YF_CHECK(acq_rvalid, "acquisition read answered in the next cycle");
    `YF_CHECK_EQ(acq_rdata, shadow[addr], $sformatf("acquisition word %0d", addr));
  endtask

  // REFILL CHECKS
  task automatic check_refill(int unsigned expected, int unsigned burst_bound);
    int unsigned worst = 0;
    `YF_CHECK_EQ(tb_array_pkg::cm_done.size(), expected, "refill reads served");
    `YF_CHECK_EQ(tb_array_pkg::cm_stray_responses, 0, "no stray grant or response");
    foreach (tb_array_pkg::cm_done[index]) begin
      automatic tb_array_pkg::cm_record_t record = tb_array_pkg::cm_done[index];
      automatic longint waited = record.gnt_cycle - record.req_cycle;
      if (waited > worst) worst = waited;
      `YF_CHECK(waited >= 0 && waited < DEADLINE, $sformatf("lane %0d slot %0d waited %0d", record.lane,
                                                             record.slot, waited));
      `YF_CHECK(burst_bound == 0 || waited <= burst_bound, $sformatf("burst wait %0d", waited));
      `YF_CHECK_EQ(record.rsp_cycle - record.gnt_cycle, 64'sd2, "data two cycles after the grant");
      `YF_CHECK_EQ(record.data, shadow[record.addr], $sformatf("refill word %0d", record.addr));
    end
    $display("refill: %0d reads, worst wait %0d cycles", tb_array_pkg::cm_done.size(), worst);
  endtask

  // TESTS
  task automatic test_cm_worst();
    int unsigned rounds = 6;
    preload_all();
    for (int round = 0; round < rounds; round++) begin
      automatic longint start = cycle + 20;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        tb_array_pkg::cm_script[channel].push_back('{addr: 15'($urandom_range(CM_WORDS - 1)),
                                                     not_before: start});
      end
      repeat (300) @(negedge clk);
    end
    check_refill(rounds * CHANNELS, 8 * NUM_LANES);
  endtask

  task automatic test_cm_load_mix();
    logic [14:0] addrs[$];
    longint load_cycles;
    longint start;
    int unsigned asks = 12;
    // region A has address bit 10 clear and is read by the lanes, region B is loaded meanwhile
    preload_all();
    start = cycle + 10;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      automatic longint when = start + $urandom_range(200);
      for (int ask = 0; ask < asks; ask++) begin
        automatic logic [14:0] addr = 15'($urandom_range(CM_WORDS - 1)) & ~15'h400;
        tb_array_pkg::cm_script[channel].push_back('{addr: addr, not_before: when});
        when += 180 + $urandom_range(40);
      end
    end
    for (int word = 0; word < CM_WORDS; word++) begin
      if (word[10]) addrs.push_back(15'(word));
    end
    fork
      load_stream(addrs, load_cycles);
      begin
        repeat (400) begin
          acq_read_check(15'($urandom_range(CM_WORDS - 1)) & ~15'h400);
        end
      end
    join
    $display("load of %0d words beside refill took %0d cycles", addrs.size(), load_cycles);
    repeat (3000) @(negedge clk);
    check_refill(asks * CHANNELS, 0);
    for (int index = 0; index < 2000; index++) begin
      acq_read_check(addrs[$urandom_range(addrs.size() - 1)]);
    end
  endtask

  task automatic run_epochs(int unsigned period, int unsigned epochs);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      tb_array_pkg::epoch_period[channel] = period;
      tb_array_pkg::epoch_phase[channel] = 0;
    end
    windows_on = 1'b1;
    repeat (period * epochs * (8 + window_gap)) @(negedge clk);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      tb_array_pkg::epoch_period[channel] = 0;
    end
    ready_percent = 100;
    repeat (400) @(negedge clk);
    windows_on = 1'b0;
  endtask

  task automatic check_drained();
    int unsigned handed_left = 0;
    int unsigned drops = 0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      handed_left += tb_array_pkg::handed[channel].size();
      drops += tb_array_pkg::drops[channel];
    end
    `YF_CHECK_EQ(handed_left, 0, "every handed dump left the queue");
    `YF_CHECK(!dump_valid, "queue empty at the end");
    $display("dumps out %0d, drops in lanes %0d, dropped flags %0d", dumps_out, drops, dropped_flags);
  endtask

  task automatic test_dump_aligned();
    int unsigned drops = 0;
    int unsigned dumps_before = dumps_out;
    run_epochs(20, 12);
    check_drained();
    for (int channel = 0; channel < CHANNELS; channel++) drops += tb_array_pkg::drops[channel];
    `YF_CHECK_EQ(drops, 0, "no drops with the queue always ready");
    `YF_CHECK_EQ(dumps_out - dumps_before, CHANNELS * 12, "one dump per slot and epoch");
  endtask

  task automatic test_dump_backpressure();
    logic [31:0] value;
    ready_percent = 30;
    run_epochs(2, 40);
    check_drained();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      reg_write(12'h000, 32'(channel));
      reg_read(12'h008, value);
      `YF_CHECK_EQ(value, 32'(tb_array_pkg::drops[channel]), $sformatf("drop count of channel %0d", channel));
    end
    `YF_CHECK(dropped_flags > 0, "backpressure caused drops");
    reg_read(12'h010, value);
    `YF_CHECK_EQ(value, 32'd16, "high-water mark");
    reg_read(12'h00C, value);
    `YF_CHECK_EQ(value, 32'd0, "queue level after drain");
    reg_write(12'h010, 32'd0);
    reg_read(12'h010, value);
    `YF_CHECK_EQ(value, 32'd0, "high-water mark cleared to the level");
  endtask

  // All slots of all lanes first fill at the same window, then uneven epochs
  // meet a slow queue output, so the set of offering lanes keeps changing.
  task automatic test_round_robin();
    int unsigned grants_aligned;
    rr_checking = 1'b1;
    run_epochs(20, 4);
    check_drained();
    grants_aligned = rr_grants;
    `YF_CHECK_EQ(grants_aligned, CHANNELS * 4, "grants with aligned epochs");

    for (int channel = 0; channel < CHANNELS; channel++) begin
      tb_array_pkg::epoch_period[channel] = $urandom_range(2, 9);
      tb_array_pkg::epoch_phase[channel] = $urandom_range(tb_array_pkg::epoch_period[channel] - 1);
    end
    ready_percent = 60;
    windows_on = 1'b1;
    repeat (8 * 200) @(negedge clk);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      tb_array_pkg::epoch_period[channel] = 0;
    end
    ready_percent = 100;
    repeat (400) @(negedge clk);
    windows_on = 1'b0;
    check_drained();
    rr_checking = 1'b0;
    $display("round robin: %0d grants, %0d with more than one lane offering", rr_grants, rr_contended);
    `YF_CHECK(rr_grants > grants_aligned + 200, "grants with uneven epochs");
    `YF_CHECK(rr_contended > rr_grants / 2, "lanes competed for most grants");
  endtask

  task automatic test_regs();
    logic [31:0] value;
    int unsigned prm_expected[$];
    prm_write_t prms[$];
    commit_req_t commits[$];
    pending_t pends[$];

    // routing
    for (int index = 0; index < 200; index++) begin
      automatic prm_write_t write = prm_write_t'({$urandom, $urandom, $urandom});
      write.channel = ch_t'($urandom);
      if (index % 3 == 0) write.addr[15:8] = PRM_UNIT_LANE;
      @(negedge clk);
      prm_valid = 1'b1;
      prm = write;
      if (write.addr[15:8] == PRM_UNIT_LANE && write.channel < CHANNELS) prms.push_back(write);
      if (index % 2 == 0) begin
        automatic commit_req_t request = commit_req_t'({$urandom, $urandom, $urandom});
        request.channel = ch_t'($urandom);
        commit_valid = 1'b1;
        commit = request;
        if (request.channel < CHANNELS) commits.push_back(request);
      end
      if (index % 5 != 0) begin
        automatic pending_t update = pending_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                                                 $urandom, $urandom, $urandom, $urandom, $urandom});
        update.channel = ch_t'($urandom);
        pend_valid = 1'b1;
        pend = update;
        if (update.channel < CHANNELS) pends.push_back(update);
      end
      @(negedge clk);
      prm_valid = 1'b0;
      commit_valid = 1'b0;
      pend_valid = 1'b0;
    end
    @(negedge clk);
    `YF_CHECK_EQ(tb_array_pkg::prm_seen.size(), prms.size(), "unit 0 parameter writes routed");
    foreach (prms[index]) begin
      if (index < tb_array_pkg::prm_seen.size()) begin
        `YF_CHECK(tb_array_pkg::prm_seen[index].prm == prms[index], "parameter write content");
        `YF_CHECK_EQ(tb_array_pkg::prm_seen[index].lane, 32'(prms[index].channel) / 8, "parameter lane");
      end
    end
    `YF_CHECK_EQ(tb_array_pkg::commit_seen.size(), commits.size(), "commits routed");
    foreach (commits[index]) begin
      if (index < tb_array_pkg::commit_seen.size()) begin
        `YF_CHECK(tb_array_pkg::commit_seen[index].commit == commits[index], "commit content");
        `YF_CHECK_EQ(tb_array_pkg::commit_seen[index].lane, 32'(commits[index].channel) / 8, "commit lane");
      end
    end
    `YF_CHECK_EQ(tb_array_pkg::pend_seen.size(), pends.size(), "pending updates routed");
    foreach (pends[index]) begin
      if (index < tb_array_pkg::pend_seen.size()) begin
        `YF_CHECK(tb_array_pkg::pend_seen[index].pend == pends[index], "pending content");
        `YF_CHECK_EQ(tb_array_pkg::pend_seen[index].lane, 32'(pends[index].channel) / 8, "pending lane");
      end
    end

    // counters and lane status
    for (int channel = 0; channel < 128; channel++) begin
      tb_array_pkg::late_value[channel] = 16'($urandom);
    end
    for (int lane = 0; lane < 16; lane++) begin
      tb_array_pkg::running_value[lane] = 8'($urandom);
      tb_array_pkg::gen_value[lane] = 8'($urandom);
    end
    for (int channel = 0; channel < 128; channel++) begin
      reg_write(12'h000, 32'(channel) | 32'hffff_ff00);
      reg_read(12'h000, value);
      `YF_CHECK_EQ(value, 32'(channel), "channel select keeps seven bits");
      reg_read(12'h004, value);
      `YF_CHECK_EQ(value, channel < CHANNELS ? 32'(tb_array_pkg::late_value[channel]) : 32'd0,
                   $sformatf("late count of channel %0d", channel));
      reg_read(12'h008, value);
      `YF_CHECK_EQ(value, 32'd0, "drop count idle");
    end
    for (int lane = 0; lane < 16; lane++) begin
      reg_read(12'h100 + 12'(4 * lane), value);
      `YF_CHECK_EQ(value, lane < NUM_LANES ?
                   {16'h0, tb_array_pkg::gen_value[lane], tb_array_pkg::running_value[lane]} : 32'd0,
                   $sformatf("lane status %0d", lane));
    end

    // reserved offsets and idle cycles
    begin
      automatic logic [11:0] reserved[5] = '{12'h014, 12'h0fc, 12'h140, 12'h101, 12'hffc};
      foreach (reserved[index]) begin
        reg_write(reserved[index], 32'hffff_ffff);
        reg_read(reserved[index], value);
        `YF_CHECK_EQ(value, 32'd0, $sformatf("reserved offset %0h", reserved[index]));
      end
    end
    reg_write(12'h000, 32'd5);
    @(negedge clk);
    `YF_CHECK_EQ(reg_rdata, 32'd0, "read data zero without a request");
  endtask

  task automatic test_reset_mid();
    logic [31:0] value;
    int unsigned dumps_before;
    preload_all();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      for (int ask = 0; ask < 4; ask++) begin
        tb_array_pkg::cm_script[channel].push_back('{addr: 15'($urandom_range(CM_WORDS - 1)),
                                                     not_before: cycle + ask * 200});
      end
      tb_array_pkg::epoch_period[channel] = 3;
    end
    windows_on = 1'b1;
    ready_percent = 40;
    repeat (700) @(negedge clk);

    // reset with dumps queued and refills in flight
    checking = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    `YF_CHECK(!load_ready && !acq_ready, "load and acquisition ports not ready in reset");
    tb_array_pkg::clear_all();
    for (int channel = 0; channel < CHANNELS; channel++) seen[channel] = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // first cycle after reset: register write and a load word
    reg_req = '{req: 1'b1, wr: 1'b1, addr: 12'h000, wdata: 32'd77};
    load_valid = 1'b1;
    load_addr = 15'd1234;
    load_data = 32'hcafe_f00d;
    @(posedge clk);
    `YF_CHECK(load_ready, "load taken in the first cycle after reset");
    shadow[1234] = 32'hcafe_f00d;
    @(negedge clk);
    reg_req = '0;
    load_valid = 1'b0;
    reg_read(12'h000, value);
    `YF_CHECK_EQ(value, 32'd77, "register written in the first cycle after reset");
    reg_read(12'h010, value);
    `YF_CHECK_EQ(value, 32'd0, "high-water mark reset");
    acq_read_check(15'd1234);

    // traffic again, checked from scratch
    checking = 1'b1;
    dumps_before = dumps_out;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      tb_array_pkg::cm_script[channel].push_back('{addr: 15'($urandom_range(CM_WORDS - 1)),
                                                   not_before: cycle + 5});
    end
    ready_percent = 100;
    run_epochs(20, 4);
    check_drained();
    `YF_CHECK_EQ(dumps_out - dumps_before, CHANNELS * 4, "dumps after reset");
    check_refill(CHANNELS, 8 * NUM_LANES);
  endtask

`ifdef REAL_LANES
  // Every channel runs a 96-chip memory code at 0.75 chip per sample from the
  // same timed start. Even channels use code 0 and odd channels code 40, so
  // channels of one group must dump exactly the same values.
  task automatic test_real_lanes();
    localparam int unsigned CODE_CHIPS = 96;
    logic [31:0] words[13];
    int unsigned epochs;
    rx_time_t start;
    preload_all();
    windows_on = 1'b1;
    repeat (40) @(negedge clk);
    start = window_time + 120;  // past the last commit by more than 64 windows
    for (int channel = 0; channel < CHANNELS; channel++) begin
      automatic int unsigned code_number = (channel % 2 == 0) ? 0 : 40;
      words = '{default: '0};
      words[0] = CODE_CHIPS | (code_number << 14) | (1 << 20);
      words[5] = {2'b00, 10'd0, 10'h3c0, 10'h380};  // VE -128, E -64, P 0
      words[6] = {12'd0, 10'd128, 10'd64};  // L +64, VL +128
      words[7] = 1 | (1 << 5) | (1 << 8);
      words[8] = 32'h0310_0000;
      words[10] = 32'hc000_0000;
      for (int word = 0; word < 13; word++) begin
        @(negedge clk);
        prm_valid = 1'b1;
        prm = '{channel: ch_t'(channel), bank: 1'b1, addr: 16'(word), data: words[word]};
      end
      @(negedge clk);
      prm_valid = 1'b0;
      commit_valid = 1'b1;
      commit = '{channel: ch_t'(channel), flags: '{enable: 1'b1, reload_nco: 1'b0, reload_loop: 1'b0,
                                                   reload_filter: 1'b0, timed: 1'b1},
                 not_before: start};
      @(negedge clk);
      commit_valid = 1'b0;
    end
    // 128 samples per epoch
    repeat (8 * 128 * 8 + 8 * 100) @(negedge clk);
    windows_on = 1'b0;
    repeat (300) @(negedge clk);
    check_drained();
    epochs = out_dumps[0].size();
    `YF_CHECK(epochs >= 6, $sformatf("%0d epochs", epochs));
    for (int channel = 0; channel < CHANNELS; channel++) begin
      `YF_CHECK_EQ(out_dumps[channel].size(), epochs, $sformatf("dumps of channel %0d", channel));
      for (int index = 0; index < out_dumps[channel].size() && index < epochs; index++) begin
        automatic dump_t got = out_dumps[channel][index];
        automatic dump_t reference = out_dumps[channel % 2][index];
        got.channel = '0;
        reference.channel = '0;
        `YF_CHECK(got == reference, $sformatf("channel %0d dump %0d equals channel %0d: diff %h", channel,
                                               index, channel % 2, got ^ reference));
        `YF_CHECK_EQ(out_dumps[channel][index].seq, 16'(index + 1), "epoch number");
      end
    end
    `YF_CHECK(epochs == 0 || out_dumps[0][epochs-1].sums != out_dumps[1][epochs-1].sums,
              "the two codes give different sums");
    `YF_CHECK(epochs == 0 || out_dumps[0][epochs-1].epoch_time - out_dumps[0][epochs-2].epoch_time == 128,
              "one epoch every 128 windows");
  endtask

  // Every slot of every lane starts on a memory code in the same sixteen windows, one untimed
  // commit per cycle, so all prefills meet in the code memory's arbiter. Each channel runs its own
  // 70-chip code at 0.5 chip per sample on a constant sample with no carrier, and its sums are
  // computed here from the code memory's contents.
  localparam int unsigned ALL_CHIPS = 70;
  localparam int unsigned ALL_SAMPLES = 2 * ALL_CHIPS;

  function automatic int code_chip(int unsigned code_number, int position);
    int unsigned chip;
    logic [31:0] word;
    if (position < 0) return 0;
    chip = position % ALL_CHIPS;
    word = shadow[320*code_number+chip/32];
    return word[chip%32] ? -1 : 1;
  endfunction

  function automatic dump_t expected_dump(int unsigned channel, rx_time_t start, int unsigned period);
    automatic int unsigned code_number = channel % 64;
    automatic int tap_sum[NUM_CORR] = '{default: 0};
    automatic logic [14:0] noise = '1;
    automatic int offsets[5] = '{256, 128, 0, -128, -256};
    dump_t dump;
    for (int sample = 0; sample < int'(ALL_SAMPLES * (period + 1)); sample++) begin
      automatic int chip = sample / 2;
      automatic int tap_value[NUM_CORR];
      for (int tap = 0; tap < 5; tap++) begin
        automatic int offset = ((sample % 2) ? 128 : 0) + offsets[tap];
        tap_value[tap] = code_chip(code_number, chip + (offset >>> 8));
      end
      tap_value[CORR_N] = noise[14] ? -tap_value[CORR_P] : tap_value[CORR_P];
      if (sample >= int'(ALL_SAMPLES * period)) begin
        for (int tap = 0; tap < NUM_CORR; tap++) tap_sum[tap] += tap_value[tap];
      end
      if (sample % 2 == 1) noise = {noise[13:0], noise[14] ^ noise[13]};
    end
    dump = '0;
    dump.channel = ch_t'(channel);
    dump.gen = 1'b1;
    dump.flags.start = (period == 0);
    dump.flags.late = (period >= 2);  // no pending updates, and the first epoch expects none
    dump.flags.block_end = 1'b1;
    dump.flags.interval_end = 1'b1;
    dump.seq = seq_t'(period + 1);
    dump.epoch_time = start + rx_time_t'(ALL_SAMPLES * (period + 1));
    dump.samples = $bits(dump.samples)'(ALL_SAMPLES);
    dump.code_rate = 32'h8000_0000;
    for (int tap = 0; tap < NUM_CORR; tap++) begin
      dump.sums[tap].i = $bits(dump.sums[tap].i)'(3 * tap_sum[tap]);
      dump.sums[tap].q = $bits(dump.sums[tap].q)'(-tap_sum[tap]);
    end
    return dump;
  endfunction

  task automatic test_start_all_mem();
    localparam int unsigned EPOCHS = 3;
    logic [31:0] words[13];
    rx_time_t start[CHANNELS];
    preload_all();
    samples_fixed = 1'b1;
    windows_on = 1'b1;
    repeat (40) @(negedge clk);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      words = '{default: '0};
      words[0] = ALL_CHIPS | ((channel % 64) << 14) | (1 << 20);
      words[5] = {2'b00, 10'd0, 10'h080, 10'h100};  // VE +256, E +128, P 0
      words[6] = {12'd0, 10'h300, 10'h380};  // L -128, VL -256
      words[7] = 1 | (1 << 5) | (1 << 8);
      words[10] = 32'h8000_0000;
      for (int word = 0; word < 13; word++) begin
        @(negedge clk);
        prm_valid = 1'b1;
        prm = '{channel: ch_t'(channel), bank: 1'b1, addr: 16'(word), data: words[word]};
      end
    end
    @(negedge clk);
    prm_valid = 1'b0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      commit_valid = 1'b1;
      commit = '{channel: ch_t'(channel), flags: '{enable: 1'b1, reload_nco: 1'b0, reload_loop: 1'b0,
                                                   reload_filter: 1'b0, timed: 1'b0},
                 not_before: '0};
      @(negedge clk);
    end
    commit_valid = 1'b0;
    for (int channel = 0; channel < CHANNELS; channel++) start[channel] = commit_window[channel] + 64;
    `YF_CHECK(start[CHANNELS-1] - start[0] <= 17, "all commits within seventeen windows");
    repeat (8 * (64 + 17 + ALL_SAMPLES * EPOCHS) + 200) @(negedge clk);
    windows_on = 1'b0;
    repeat (300) @(negedge clk);
    check_drained();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      `YF_CHECK(out_dumps[channel].size() >= EPOCHS,
                $sformatf("channel %0d gave %0d dumps", channel, out_dumps[channel].size()));
      for (int period = 0; period < EPOCHS && period < out_dumps[channel].size(); period++) begin
        automatic dump_t expected = expected_dump(channel, start[channel], period);
        `YF_CHECK(out_dumps[channel][period] == expected,
                  $sformatf("channel %0d dump %0d: got %p, expected %p", channel, period,
                            out_dumps[channel][period], expected));
      end
    end
  endtask
`endif

  initial begin
    void'(yf_tb_pkg::seed_from_plusargs());
    void'($value$plusargs("test=%s", test_name));
    tb_array_pkg::clear_all();
    reset_block(4);
    repeat (2) @(negedge clk);
    // a comma-separated list runs its tests in order in one simulation
    while (test_name.len() != 0) begin
      automatic string name = test_name;
      automatic int cut = -1;
      for (int index = 0; index < test_name.len(); index++) begin
        if (cut < 0 && test_name[index] == ",") cut = index;
      end
      if (cut >= 0) begin
        name = test_name.substr(0, cut - 1);
        test_name = test_name.substr(cut + 1, test_name.len() - 1);
      end else begin
        test_name = "";
      end
      $display("test %s", name);
      tb_array_pkg::clear_all();
      case (name)
        "cm_worst":          test_cm_worst();
        "cm_load_mix":       test_cm_load_mix();
        "dump_aligned":      test_dump_aligned();
        "dump_backpressure": test_dump_backpressure();
        "regs":              test_regs();
        "reset_mid":         test_reset_mid();
        "round_robin":       test_round_robin();
`ifdef REAL_LANES
        "real_lanes":        test_real_lanes();
        "start_all_mem":     test_start_all_mem();
`endif
        default:             `YF_CHECK(0, $sformatf("unknown test %s", name));
      endcase
    end
    `YF_FINISH
  end

endmodule
