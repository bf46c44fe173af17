// Kalman engine testbench fed with items and expected results from the float64 filter model.
`include "yf_tb_pkg.svh"

module tb_kf_filter;
  import yf_pkg::*;

  parameter int unsigned NUM_LANES = 2;
  parameter int unsigned MAX_ITEMS = 4096;

  localparam int unsigned NUM_CHANNELS = SLOTS_PER_LANE * NUM_LANES;
  localparam int unsigned FIELDS = 5;
  localparam int unsigned TOLERANCES = 7;  // five states, then phase and frequency steps

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  reg_req_t               reg_req;
  logic           [ 31:0] reg_rdata;
  logic                   prm_valid;
  prm_write_t             prm;
  logic [2*NUM_CHANNELS-1:0] reload_filter;  // bit 2c+g: channel c, generation g
  logic                   restart_valid;
  ch_t                    restart_channel;
  logic                   item_valid;
  item_t                  item;
  logic                   item_ready;
  logic                   res_valid;
  ch_t                    res_channel;
  filter_result_t         res;
  logic                   res_ready;
  logic                   ev_valid;
  event_t                 ev;
  logic                   ev_ready;

  always #1 clk = ~clk;

  `YF_WATCHDOG(clk, 40000000)

  yf_kf_engine #(
      .NUM_LANES(NUM_LANES)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_reg(reg_req),
      .o_reg_rdata(reg_rdata),
      .i_prm_valid(prm_valid),
      .i_prm(prm),
      .i_reload_filter(reload_filter),
      .i_restart_valid(restart_valid),
      .i_restart_channel(restart_channel),
      .i_scalar_valid(1'b0),
      .i_scalar_channel('0),
      .i_item_valid(item_valid),
      .i_item(item),
      .o_item_ready(item_ready),
      .o_res_valid(res_valid),
      .o_res_channel(res_channel),
      .o_res(res),
      .i_res_ready(res_ready),
      .o_ev_valid(ev_valid),
      .o_ev(ev),
      .i_ev_ready(ev_ready)
  );

  // EXPECTED RESULTS
  bit             expected_valid      [MAX_ITEMS];
  ch_t            expected_channel    [MAX_ITEMS];
  filter_result_t expected            [MAX_ITEMS];
  real            expected_state      [MAX_ITEMS][FIELDS];
  real            tolerance           [MAX_ITEMS][TOLERANCES];
  real            load_time           [MAX_ITEMS];  // t1 of the update, s
  real            sample_period       [MAX_ITEMS];
  int unsigned    carry_from          [MAX_ITEMS];  // previous item whose frequency step is carried
  real            carried             [MAX_ITEMS];  // frequency steps carried into this item
  int unsigned    same_first          [$];
  int unsigned    same_second         [$];
  bit             same_full           [$];
  int unsigned    word_item           [$];  // state words that must hold exact bits
  int unsigned    word_field          [$];
  logic [31:0]    word_bits           [$];
  event_t         expected_event      [$];
  int unsigned    expected_count = 0;

  // SEEN RESULTS
  filter_result_t actual              [MAX_ITEMS];
  ch_t            actual_channel      [MAX_ITEMS];
  bit             actual_valid        [MAX_ITEMS];
  longint         offer_cycle         [MAX_ITEMS];
  longint         latency             [MAX_ITEMS];
  int unsigned    accepted            [$];
  bit             outstanding         [MAX_CHANNELS];
  event_t         seen_event          [$];
  int unsigned    offered = 0;
  int unsigned    results = 0;
  longint         cycle = 0;
  longint         latency_limit = 0;
  longint         arrival = -1;  // cycle at which a whole batch was offered, -1 outside one
  int unsigned    stall_percent = 0;
  string          test_dir = ".";

  always @(posedge clk) cycle <= cycle + 1;

  // Widen binary32 to binary64 by fields, because Verilator has no shortreal.
  function automatic real float32_value(logic [31:0] bits);
    logic [10:0] exponent;
    real mantissa;
    if (bits[30:23] == 8'hFF) begin
      return $bitstoreal({bits[31], 11'h7FF, bits[22:0], 29'd0});
    end
    if (bits[30:23] == 8'h00) begin
      mantissa = real'(bits[22:0]) * 2.0 ** -149;
      return bits[31] ? -mantissa : mantissa;
    end
    exponent = 11'(bits[30:23]) + 11'd896;
    return $bitstoreal({bits[31], exponent, bits[22:0], 29'd0});
  endfunction

  // By the bits, because a compiler may fold value != value to false.
  function automatic bit is_nan(real value);
    logic [63:0] bits;
    bits = $realtobits(value);
    return bits[62:52] == '1 && bits[51:0] != '0;
  endfunction

  function automatic real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  task automatic load_expected();
    int fd;
    string tag;
    int unsigned index, channel, phase_step, freq_step, fail, fail_run, isolated, new_iso, from;
    int unsigned first, second, arg;
    longint unsigned t1_bits, ts_bits, epoch;
    longint unsigned state_bits[FIELDS];
    longint unsigned diag_bits[FIELDS];
    longint unsigned tol_bits[TOLERANCES];
    fd = $fopen({test_dir, "/expect.txt"}, "r");
    if (fd == 0) $fatal(1, "no expect.txt in %s", test_dir);
    forever begin
      void'($fscanf(fd, "%s", tag));
      if (tag == "E") break;
      if (tag == "X") begin
        void'($fscanf(
            fd,
            "%h %h %h %h %h %h %h %h %h %h %h",
            index,
            channel,
            phase_step,
            freq_step,
            fail,
            fail_run,
            isolated,
            new_iso,
            t1_bits,
            ts_bits,
            from
        ));
        for (int k = 0; k < FIELDS; k++) void'($fscanf(fd, "%h", state_bits[k]));
        for (int k = 0; k < FIELDS; k++) void'($fscanf(fd, "%h", diag_bits[k]));
        for (int k = 0; k < TOLERANCES; k++) void'($fscanf(fd, "%h", tol_bits[k]));
        if (index >= MAX_ITEMS) $fatal(1, "item %0d beyond MAX_ITEMS", index);
        if (channel >= NUM_CHANNELS) $fatal(1, "channel %0d beyond this build", channel);
        expected_valid[index]                 = 1'b1;
        expected_channel[index]               = ch_t'(channel);
        expected[index]                       = '0;
        expected[index].kalman                = 1'b1;
        expected[index].isolated              = isolated[0];
        expected[index].new_isolation         = new_iso[0];
        expected[index].fail                  = 6'(fail);
        expected[index].fail_run              = 8'(fail_run);
        expected[index].phase_step            = 32'(phase_step);
        expected[index].freq_step             = 32'(freq_step);
        load_time[index]                      = $bitstoreal(t1_bits);
        sample_period[index]                  = $bitstoreal(ts_bits);
        carry_from[index]                     = from;
        for (int k = 0; k < FIELDS; k++) expected_state[index][k] = $bitstoreal(state_bits[k]);
        for (int k = 0; k < TOLERANCES; k++) tolerance[index][k] = $bitstoreal(tol_bits[k]);
        expected_count++;
      end else if (tag == "M" || tag == "K") begin
        void'($fscanf(fd, "%h %h", first, second));
        same_first.push_back(first);
        same_second.push_back(second);
        same_full.push_back(tag == "M");
      end else if (tag == "W") begin
        void'($fscanf(fd, "%h %h %h", first, second, arg));
        word_item.push_back(first);
        word_field.push_back(second);
        word_bits.push_back(32'(arg));
      end else if (tag == "V") begin
        event_t event_value;
        void'($fscanf(fd, "%h %h %h", channel, arg, epoch));
        event_value            = '0;
        event_value.code       = EV_ISOLATED;
        event_value.channel    = ch_t'(channel);
        event_value.arg        = 16'(arg);
        event_value.time_stamp = epoch;
        expected_event.push_back(event_value);
      end else begin
        $fatal(1, "unknown line %s in expect.txt", tag);
      end
    end
    $fclose(fd);
  endtask

  // REGISTERS
  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    @(negedge clk);
    reg_req.req  = 1'b1;
    reg_req.wr   = 1'b0;
    reg_req.addr = addr;
    @(negedge clk);
    reg_req.req = 1'b0;
    data = reg_rdata;
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    @(negedge clk);
    reg_req.req   = 1'b1;
    reg_req.wr    = 1'b1;
    reg_req.addr  = addr;
    reg_req.wdata = data;
    @(negedge clk);
    reg_req = '0;
  endtask

  task automatic wait_results();
    @(negedge clk);
    item_valid = 1'b0;
    prm_valid  = 1'b0;
    while (results < offered) @(negedge clk);
  endtask

  // STIMULUS
  task automatic run_stimulus();
    int fd;
    string tag;
    int unsigned index, channel, bank, word, gen, start, reload, samples, periods;
    int unsigned step_loaded, set_loaded, load_age;
    longint unsigned data, epoch, expected_bits, tolerance_bits;
    logic [BSUM_W-1:0] sums[6];
    logic [31:0] value;
    fd = $fopen({test_dir, "/stim.txt"}, "r");
    if (fd == 0) $fatal(1, "no stim.txt in %s", test_dir);
    forever begin
      void'($fscanf(fd, "%s", tag));
      if (tag == "E") break;
      if (tag == "P") begin
        void'($fscanf(fd, "%h %h %h %h", channel, bank, word, data));
        @(negedge clk);
        item_valid  = 1'b0;
        prm_valid   = 1'b1;
        prm.channel = ch_t'(channel);
        prm.bank    = bank[0];
        prm.addr    = {PRM_UNIT_FILTER, 8'(word)};
        prm.data    = 32'(data);
      end else if (tag == "I") begin
        void'($fscanf(
            fd, "%h %h %h %h %h %h %h %h", index, channel, gen, start, reload, samples, periods, epoch
        ));
        for (int k = 0; k < 6; k++) void'($fscanf(fd, "%h", sums[k]));
        void'($fscanf(fd, "%h %h %h", step_loaded, set_loaded, load_age));
        @(negedge clk);
        prm_valid  = 1'b0;
        item_valid = 1'b0;

        // A load age that the item cannot hold fails here and is sent cut to the field.
        `YF_CHECK(load_age >> $bits(item.load_age) == 0, $sformatf(
                  "item %0d load age %0d is wider than the item's field", index, load_age));

        // one item of a channel in flight
        while (outstanding[ch_t'(channel)]) @(negedge clk);
        item                     = '0;
        item.channel             = ch_t'(channel);
        item.gen                 = gen[0];
        item.kind                = ITEM_UPDATE;
        item.dflags.start        = start[0];
        item.dflags.interval_end = 1'b1;
        item.iflags.step_loaded  = step_loaded[0];
        item.iflags.set_loaded   = set_loaded[0];
        item.load_age            = load_age[$bits(item.load_age)-1:0];
        item.seq                 = seq_t'(index);
        item.epoch_time          = epoch;
        item.car_freq            = $urandom;
        item.samples             = ISAMP_W'(samples);
        item.periods             = 7'(periods);
        item.sums[CORR_E].i      = sums[0];
        item.sums[CORR_E].q      = sums[1];
        item.sums[CORR_P].i      = sums[2];
        item.sums[CORR_P].q      = sums[3];
        item.sums[CORR_L].i      = sums[4];
        item.sums[CORR_L].q      = sums[5];
        item.sums[CORR_VE].i     = BSUM_W'($urandom);
        item.sums[CORR_N].q      = BSUM_W'($urandom);
        // The other generation holds the flags of another commit, here the opposite ones, so
        // that a read of the wrong bit shows.
        reload_filter[2*channel+gen[0]] = reload[0];
        reload_filter[2*channel+!gen[0]] = !reload[0];
        item_valid               = 1'b1;
        offer_cycle[index]       = arrival >= 0 ? arrival : cycle;
        do @(posedge clk); while (!item_ready);
        accepted.push_back(index);
        outstanding[ch_t'(channel)] = 1'b1;
        offered++;
      end else if (tag == "A") begin
        @(negedge clk);
        prm_valid = 1'b0;
        arrival   = cycle;
      end else if (tag == "B") begin
        wait_results();
        arrival = -1;
      end else if (tag == "S") begin
        void'($fscanf(fd, "%h", channel));
        @(negedge clk);
        item_valid      = 1'b0;
        prm_valid       = 1'b0;
        restart_valid   = 1'b1;
        restart_channel = ch_t'(channel);
        @(negedge clk);
        restart_valid = 1'b0;
      end else if (tag == "Z") begin
        wait_results();
        repeat (4) @(negedge clk);
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
      end else if (tag == "W") begin
        void'($fscanf(fd, "%h %h", word, data));
        wait_results();
        reg_write(12'(word), 32'(data));
      end else if (tag == "R") begin
        void'($fscanf(fd, "%h %h", word, data));
        wait_results();
        repeat (4) @(negedge clk);
        reg_read(12'(word), value);
        `YF_CHECK_EQ(value, 32'(data), $sformatf("register 'h%03h", word));
      end else if (tag == "D") begin
        real reference, limit, seen;
        void'($fscanf(fd, "%h %h %h", word, expected_bits, tolerance_bits));
        wait_results();
        repeat (4) @(negedge clk);
        reg_read(12'(word), value);
        reference = $bitstoreal(expected_bits);
        limit     = $bitstoreal(tolerance_bits);
        seen      = float32_value(value);
        `YF_CHECK(seen > 0.0, $sformatf("DIAG 'h%03h is %g, not positive", word, seen));
        `YF_CHECK(magnitude(seen - reference) <= limit, $sformatf(
                  "DIAG 'h%03h is %g, model %g within %g", word, seen, reference, limit));
      end else if (tag == "L") begin
        void'($fscanf(fd, "%h", latency_limit));
      end else begin
        $fatal(1, "unknown line %s in stim.txt", tag);
      end
    end
    $fclose(fd);
    wait_results();
  endtask

  // RESULTS AND EVENTS
  always @(posedge clk) begin
    if (rst_n && res_valid && res_ready) begin
      if (accepted.size() == 0) begin
        `YF_CHECK(0, "result without an item");
      end else begin
        automatic int unsigned index = accepted.pop_front();
        actual[index]         = res;
        actual_channel[index] = res_channel;
        actual_valid[index]   = 1'b1;
        latency[index]        = cycle - offer_cycle[index];
        outstanding[res_channel] = 1'b0;
        if (expected_valid[index]) outstanding[expected_channel[index]] = 1'b0;
      end
      results++;
    end
    if (rst_n && ev_valid && ev_ready) seen_event.push_back(ev);
  end

  always @(negedge clk) begin
    res_ready = ($urandom_range(99) >= stall_percent);
    ev_ready  = 1'b1;
  end

  // COMPARISON WITH THE MODEL
  real worst_diff [TOLERANCES];
  real worst_ratio[TOLERANCES];
  real worst_rule [2];
  real worst_channel[MAX_CHANNELS][2];  // phase and frequency, for the accuracy grid
  bit  seen_channel [MAX_CHANNELS];

  function automatic real ulp32(real value);
    real unit = 2.0 ** -149;
    while (unit * 2.0 ** 24 <= value) unit = unit * 2.0;
    return unit;
  endfunction

  task automatic check_steps(int unsigned index);
    real state[FIELDS];
    real t1, ts, terms[3], largest, rule, limit;
    real seen[2];
    t1 = load_time[index];
    ts = sample_period[index];
    for (int k = 0; k < FIELDS; k++) state[k] = float32_value(actual[index].state[k]);
    seen[0] = real'(actual[index].phase_step);
    seen[1] = real'(actual[index].freq_step);
    carried[index] = 0.0;
    if (carry_from[index] < MAX_ITEMS && !actual[carry_from[index]].isolated) begin
      carried[index] = real'(actual[carry_from[index]].freq_step) + carried[carry_from[index]];
    end

    // against the model
    for (int k = 0; k < 2; k++) begin
      string name = k == 0 ? "phase" : "frequency";
      real model_step, diff;
      model_step = k == 0 ? real'(expected[index].phase_step) : real'(expected[index].freq_step);
      diff = magnitude(seen[k] - model_step);
      if (diff > worst_diff[FIELDS+k]) worst_diff[FIELDS+k] = diff;
      if (diff / tolerance[index][FIELDS+k] > worst_ratio[FIELDS+k]) begin
        worst_ratio[FIELDS+k] = diff / tolerance[index][FIELDS+k];
      end
      `YF_CHECK(diff <= tolerance[index][FIELDS+k], $sformatf(
                "item %0d %s step %0d, model %0d", index, name, longint'(seen[k]),
                longint'(model_step)));
    end
    if (actual[index].isolated) begin
      `YF_CHECK_EQ(actual[index].phase_step, 32'sd0, $sformatf("item %0d isolated phase step", index));
      `YF_CHECK_EQ(actual[index].freq_step, 32'sd0, $sformatf("item %0d isolated freq step", index));
      return;
    end

    // the step rule applied to the engine's own state, within four units of the largest term
    terms[0] = state[2] * 2.0 ** 32;
    terms[1] = state[3] * t1 * 2.0 ** 32;
    terms[2] = state[4] * t1 * t1 / 2.0 * 2.0 ** 32;
    largest  = 0.0;
    for (int k = 0; k < 3; k++) if (magnitude(terms[k]) > largest) largest = magnitude(terms[k]);
    rule  = terms[0] + terms[1] + terms[2];
    limit = 4.0 * ulp32(largest) + 1.0;
    if (magnitude(rule) < 2.0 ** 31) begin
      if (magnitude(seen[0] - rule) / limit > worst_rule[0]) worst_rule[0] = magnitude(seen[0] - rule) / limit;
      `YF_CHECK(magnitude(seen[0] - rule) <= limit, $sformatf(
                "item %0d phase step %0d, from its own state %f", index, longint'(seen[0]), rule));
    end
    terms[0] = state[3] * ts * 2.0 ** 48;
    terms[1] = state[4] * t1 * ts * 2.0 ** 48;
    terms[2] = -carried[index];
    largest  = 0.0;
    for (int k = 0; k < 3; k++) if (magnitude(terms[k]) > largest) largest = magnitude(terms[k]);
    rule     = terms[0] + terms[1] + terms[2];
    limit    = 4.0 * ulp32(largest) + 1.0;
    if (magnitude(rule) < 2.0 ** 31) begin
      if (magnitude(seen[1] - rule) / limit > worst_rule[1]) worst_rule[1] = magnitude(seen[1] - rule) / limit;
      `YF_CHECK(magnitude(seen[1] - rule) <= limit, $sformatf(
                "item %0d frequency step %0d, from its own state %f", index, longint'(seen[1]), rule));
    end
  endtask

  task automatic compare();
    string names[TOLERANCES] = '{"amplitude", "code", "phase", "frequency", "rate", "phase step",
                                 "frequency step"};
    for (int k = 0; k < TOLERANCES; k++) begin
      worst_diff[k]  = 0.0;
      worst_ratio[k] = 0.0;
    end
    worst_rule = '{0.0, 0.0};
    for (int c = 0; c < MAX_CHANNELS; c++) begin
      worst_channel[c] = '{0.0, 0.0};
      seen_channel[c]  = 1'b0;
    end
    for (int unsigned index = 0; index < MAX_ITEMS; index++) begin
      if (!expected_valid[index]) continue;
      if (!actual_valid[index]) begin
        `YF_CHECK(0, $sformatf("item %0d has no result", index));
        continue;
      end
      `YF_CHECK_EQ(actual_channel[index], expected_channel[index], $sformatf("item %0d channel", index));
      `YF_CHECK_EQ(actual[index].kalman, 1'b1, $sformatf("item %0d kalman", index));
      `YF_CHECK_EQ(actual[index].fail, expected[index].fail, $sformatf("item %0d failure mask", index));
      `YF_CHECK_EQ(actual[index].fail_run, expected[index].fail_run, $sformatf(
                   "item %0d failure count", index));
      `YF_CHECK_EQ(actual[index].isolated, expected[index].isolated, $sformatf(
                   "item %0d isolated", index));
      `YF_CHECK_EQ(actual[index].new_isolation, expected[index].new_isolation, $sformatf(
                   "item %0d new isolation", index));
      for (int k = 0; k < FIELDS; k++) begin
        real seen, diff, reference;
        seen      = float32_value(actual[index].state[k]);
        reference = expected_state[index][k];

        // a NaN or an infinity of the model must be matched exactly
        if (is_nan(reference)) begin
          `YF_CHECK(is_nan(seen), $sformatf("item %0d %s %g, model NaN", index, names[k], seen));
          continue;
        end
        if (magnitude(reference) > 1.0e308) begin
          `YF_CHECK(seen == reference, $sformatf(
                    "item %0d %s %g, model %g", index, names[k], seen, reference));
          continue;
        end
        diff = magnitude(seen - reference);
        `YF_CHECK(diff <= tolerance[index][k], $sformatf(
                  "item %0d %s %g, model %g within %g", index, names[k], seen,
                  reference, tolerance[index][k]));
        if (diff > worst_diff[k]) worst_diff[k] = diff;
        if (diff / tolerance[index][k] > worst_ratio[k]) worst_ratio[k] = diff / tolerance[index][k];
        if (k == 2 || k == 3) begin
          automatic ch_t channel = expected_channel[index];
          seen_channel[channel] = 1'b1;
          if (diff > worst_channel[channel][k-2]) worst_channel[channel][k-2] = diff;
        end
      end
      check_steps(index);
    end

    // bit-identical pairs
    for (int j = 0; j < same_first.size(); j++) begin
      if (same_full[j]) begin
        `YF_CHECK(actual[same_first[j]] === actual[same_second[j]], $sformatf(
                  "items %0d and %0d differ", same_first[j], same_second[j]));
      end else begin
        `YF_CHECK(actual[same_first[j]].state === actual[same_second[j]].state, $sformatf(
                  "frozen state of items %0d and %0d differs", same_first[j], same_second[j]));
      end
    end

    // exact state words
    for (int j = 0; j < word_item.size(); j++) begin
      `YF_CHECK_EQ(actual[word_item[j]].state[word_field[j]], word_bits[j], $sformatf(
                   "item %0d state word %0d", word_item[j], word_field[j]));
    end

    // events
    `YF_CHECK_EQ(seen_event.size(), expected_event.size(), "ISOLATED events");
    for (int j = 0; j < seen_event.size() && j < expected_event.size(); j++) begin
      `YF_CHECK_EQ(seen_event[j], expected_event[j], $sformatf("event %0d", j));
    end

    for (int k = 0; k < TOLERANCES; k++) begin
      $display("worst %s difference %g (%0.3f of its bound)", names[k], worst_diff[k], worst_ratio[k]);
    end
    $display("worst step rule difference %0.3f and %0.3f of four units", worst_rule[0],
             worst_rule[1]);
    for (int c = 0; c < MAX_CHANNELS; c++) begin
      if (seen_channel[c]) begin
        $display("channel %0d worst phase difference %g cycle, frequency difference %g Hz", c,
                 worst_channel[c][0], worst_channel[c][1]);
      end
    end
  endtask

  task automatic check_latency();
    longint worst = 0;
    for (int unsigned index = 0; index < MAX_ITEMS; index++) begin
      if (!actual_valid[index]) continue;
      if (latency[index] > worst) worst = latency[index];
      if (latency_limit != 0) begin
        `YF_CHECK(latency[index] < latency_limit, $sformatf(
                  "item %0d latency %0d cycles", index, latency[index]));
      end
    end
    $display("worst latency from offer to result %0d cycles", worst);
  endtask

  // MAIN
  initial begin
    void'(yf_tb_pkg::seed_from_plusargs());
    void'($value$plusargs("test_dir=%s", test_dir));
    void'($value$plusargs("stall=%d", stall_percent));
    reg_req         = '0;
    prm_valid       = 1'b0;
    prm             = '0;
    item_valid      = 1'b0;
    item            = '0;
    reload_filter   = '0;
    restart_valid   = 1'b0;
    restart_channel = '0;
    for (int c = 0; c < MAX_CHANNELS; c++) outstanding[c] = 1'b0;
    load_expected();
    repeat (5) @(posedge clk);
    @(negedge clk);
    `YF_CHECK_EQ(item_ready, 1'b0, "item ready in reset");
    rst_n = 1'b1;
    run_stimulus();
    repeat (100) @(posedge clk);
    `YF_CHECK_EQ(results, expected_count, "result count");
    compare();
    check_latency();
    $display("channel filter: %0d items, %0d results, %0d events", offered, results,
             seen_event.size());
    `YF_FINISH
  end

endmodule
