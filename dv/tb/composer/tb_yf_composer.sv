// Composer against a reference of the composer arithmetic, completions and tracking records.
`include "yf_tb_pkg.svh"

module tb_yf_composer #(
    parameter int unsigned NUM_LANES = 16
);

  import yf_pkg::*;

  localparam int unsigned N = SLOTS_PER_LANE * NUM_LANES;
  localparam int unsigned PRM_WORDS = 9;

  localparam logic [11:0] REG_ITEMS = 12'h000;
  localparam logic [11:0] REG_RECORDS = 12'h004;
  localparam logic [11:0] REG_SATURATED = 12'h008;
  localparam logic [11:0] REG_REC_WAIT = 12'h00C;

  typedef logic signed [127:0] wide_t;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  reg_req_t     reg_req = '0;
  logic [31:0]  reg_rdata;
  logic         prm_valid = 1'b0;
  prm_write_t   prm = '0;
  logic         upd_valid = 1'b0;
  item_t        upd_item = '0;
  loop_result_t upd_res = '0;
  filter_result_t upd_filter = '0;
  logic         upd_ready;
  logic         epoch_valid = 1'b0;
  item_t        epoch_item = '0;
  logic         epoch_ready;
  logic         pend_valid;
  pending_t     pend;
  logic         done_valid;
  ch_t          done_channel;
  logic         commit_done_valid;
  commit_done_t commit_done;
  logic         rec_valid;
  rec_beat_t    rec;
  logic         rec_ready = 1'b1;

  always #1 clk = !clk;

  yf_composer #(
      .NUM_LANES(NUM_LANES)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_reg(reg_req),
      .o_reg_rdata(reg_rdata),
      .i_prm_valid(prm_valid),
      .i_prm(prm),
      .i_upd_valid(upd_valid),
      .i_upd_item(upd_item),
      .i_upd_res(upd_res),
      .i_upd_filter(upd_filter),
      .o_upd_ready(upd_ready),
      .i_epoch_valid(epoch_valid),
      .i_epoch_item(epoch_item),
      .o_epoch_ready(epoch_ready),
      .o_pend_valid(pend_valid),
      .o_pend(pend),
      .o_done_valid(done_valid),
      .o_done_channel(done_channel),
      .o_commit_done_valid(commit_done_valid),
      .o_commit_done(commit_done),
      .o_rec_valid(rec_valid),
      .o_rec(rec),
      .i_rec_ready(rec_ready)
  );

  `YF_WATCHDOG(clk, 2000000)

  // REFERENCE STATE
  typedef struct {
    logic [31:0] ctrl;
    logic [31:0] car_if;
    logic [31:0] code_nom;
    logic [31:0] ratio;
    logic [31:0] car_min;
    logic [31:0] car_max;
    logic [31:0] code_min;
    logic [31:0] code_max;
    logic [31:0] car_rate;
  } params_t;

  typedef struct {
    wide_t       car_base;
    wide_t       code_base;
    wide_t       car_loop;
    wide_t       code_loop;
    wide_t       car_residue;
    wide_t       code_residue;
    wide_t       filter_freq;  // Fk
    bit          kalman;
    bit          gen;
    bit          active;
  } chan_t;

  typedef struct {
    int unsigned  channel;
    bit           pend_valid;
    pending_t     pend;
    bit           commit_valid;
    commit_done_t commit;
    bit           record;
    logic [1023:0] words;
    wide_t        car_value;  // 48-bit values before the residue
    wide_t        code_value;
    wide_t        car_total;  // with the residue, as compared with the limits
    wide_t        code_total;
  } expect_t;

  params_t params[N][2];
  chan_t   chans[N];
  expect_t expected[$];
  expect_t expected_rec[$];
  expect_t expected_pend[$];
  expect_t expected_commit[$];
  expect_t last_accepted;
  bit      busy[N];
  int unsigned items_in = 0;
  int unsigned items_out = 0;
  int unsigned records_out = 0;
  int unsigned sat_items = 0;
  int unsigned rec_wait = 0;
  int unsigned beat = 0;

  // pending words seen, for the residue test
  wide_t   sum_car_words = 0;
  wide_t   sum_code_words = 0;
  wide_t   sum_car_values = 0;
  wide_t   sum_code_values = 0;
  wide_t   sum_code_truncated = 0;

  // ARITHMETIC
  function automatic wide_t sx32(logic [31:0] value);
    return wide_t'(signed'(value));
  endfunction

  function automatic wide_t clamp32(wide_t value);
    if (value > 2147483647) return 2147483647;
    if (value < -wide_t'(64'sd2147483648)) return -wide_t'(64'sd2147483648);
    return value;
  endfunction

  function automatic void saturate(wide_t total, logic [31:0] min_word, logic [31:0] max_word,
                                   output logic [31:0] word, output wide_t residue, output bit sat);
    wide_t lo = sx32(min_word) * 65536;
    wide_t hi = (sx32(max_word) + 1) * 65536;
    if (total < lo) begin
      word = min_word;
      residue = 0;
      sat = 1'b1;
    end else if (total >= hi) begin
      word = max_word;
      residue = 0;
      sat = 1'b1;
    end else begin
      word = 32'(total >>> 16);
      residue = total & 65535;
      sat = 1'b0;
    end
  endfunction

  function automatic logic [31:0] sat_sum(logic signed [BSUM_W-1:0] value);
    wide_t v = wide_t'(value);
    return 32'(clamp32(v));
  endfunction

  function automatic logic [1023:0] record_words(item_t it, loop_result_t res, filter_result_t filt, pending_t p);
    logic [31:0] w[32];
    logic [1023:0] flat;
    foreach (w[i]) w[i] = '0;
    w[0] = {4'd0, p.sat, it.iflags.sched_late, it.iflags.sum_sat,
            it.dflags.interval_end, it.dflags.block_end, it.dflags.set_b, it.dflags.sat,
            it.dflags.dropped, it.dflags.late, it.dflags.final_dump, it.dflags.flip, it.dflags.start,
            it.gen, it.channel, 5'd0, 3'd0};
    w[1] = {1'b0, it.frame.sec, it.frame.block, it.frame.period, it.seq};
    w[2] = it.epoch_time[31:0];
    w[3] = it.epoch_time[63:32];
    w[4] = it.car_freq;
    w[5] = it.code_rate;
    w[6] = it.car_phase[31:0];
    w[7] = it.car_phase[63:32];
    w[8] = it.code_frac;
    w[9] = {it.iflags.negated, it.periods, it.samples};
    w[10] = sat_sum(it.sums[1].i);
    w[11] = sat_sum(it.sums[1].q);
    w[12] = sat_sum(it.sums[2].i);
    w[13] = sat_sum(it.sums[2].q);
    w[14] = sat_sum(it.sums[3].i);
    w[15] = sat_sum(it.sums[3].q);
    w[16] = {{16{res.phase_err[15]}}, res.phase_err};
    w[17] = res.freq_err;
    w[18] = {{16{res.code_err[15]}}, res.code_err};
    w[19] = {res.false_atten, res.false_k, it.iflags.hypothesis, res.fll_lock, res.pll_lock, res.closure};
    w[20] = {res.lock_metric, res.cn0};
    w[21] = filt.kalman ? filt.freq_step : res.car_corr;
    w[22] = res.code_corr;
    w[23] = p.set_a.car_freq;
    w[24] = p.set_a.code_rate;
    w[25] = p.set_a.phase_step;
    if (filt.kalman) begin
      for (int i = 0; i < 5; i++) w[26+i] = filt.state[i];
      w[31] = {16'd0, filt.fail_run, 1'b1, filt.isolated, filt.fail};
    end
    for (int i = 0; i < 32; i++) flat[i*32+:32] = w[i];
    return flat;
  endfunction

  // The reference for one item. It reads and updates the channel state.
  function automatic expect_t compose(item_t it, loop_result_t res, filter_result_t filt, bit update);
    expect_t e;
    int unsigned c = int'(it.channel);
    params_t p = params[c][it.gen];
    chan_t s = chans[c];
    bit starts = it.dflags.start || !s.active;
    bit reconfigures = s.active && !starts && it.gen != s.gen;
    bit capture = starts || (reconfigures && p.ctrl[1]);
    bit kalman = update && filt.kalman;
    wide_t doppler = 0;  // no aiding store
    wide_t scaled;
    wide_t code_doppler;
    wide_t car_total;
    wide_t code_total;
    bit car_sat;
    bit code_sat;
    logic [31:0] car_word;
    logic [31:0] code_word;

    if (capture) begin
      s.car_loop = 0;
      s.code_loop = 0;
      s.filter_freq = 0;
      s.kalman = 0;
      s.car_residue = 0;
      s.code_residue = 0;
    end
    if (kalman) begin
      s.filter_freq += sx32(filt.freq_step);
    end else if (update) begin
      if (s.kalman) s.filter_freq += (s.car_loop - sx32(res.car_corr)) * 65536;
      s.car_loop = sx32(res.car_corr);
      s.code_loop = sx32(res.code_corr);
    end
    if (update) s.kalman = kalman;
    `YF_CHECK(s.filter_freq < (wide_t'(1) <<< 49) && s.filter_freq >= -(wide_t'(1) <<< 49),
              "stimulus keeps Fk inside 50 bits");

    scaled = doppler + (p.ctrl[0] ? s.car_loop * 65536 + s.filter_freq : 0);
    code_doppler = (clamp32(scaled >>> 8) * wide_t'(p.ratio)) >>> 24;

    if (capture) begin
      s.car_base = (sx32(it.car_freq) - sx32(p.car_if)) * 65536 - doppler;
      s.code_base = (sx32(it.code_rate) - sx32(p.code_nom)) * 65536 - code_doppler;
    end

    e.car_value = sx32(p.car_if) * 65536 + doppler + s.car_base + s.car_loop * 65536 + s.filter_freq;
    e.code_value = sx32(p.code_nom) * 65536 + code_doppler + s.code_base + s.code_loop * 65536;
    car_total = e.car_value + s.car_residue;
    code_total = e.code_value + s.code_residue;
    e.car_total = car_total;
    e.code_total = code_total;
    saturate(car_total, p.car_min, p.car_max, car_word, s.car_residue, car_sat);
    saturate(code_total, p.code_min, p.code_max, code_word, s.code_residue, code_sat);

    e.channel = c;
    e.pend_valid = !it.dflags.final_dump;
    e.pend = '0;
    e.pend.channel = it.channel;
    e.pend.gen = it.gen;
    e.pend.target = it.seq + 1'b1;
    e.pend.set_a.car_freq = car_word;
    e.pend.set_a.car_rate = p.car_rate;
    e.pend.set_a.code_rate = code_word;
    e.pend.set_a.phase_step = kalman ? filt.phase_step : '0;
    e.pend.sat = car_sat || code_sat;
    e.commit_valid = it.dflags.final_dump || starts || reconfigures;
    e.commit.channel = it.channel;
    e.commit.epoch_time = it.epoch_time;
    e.commit.kind = it.dflags.final_dump ? DONE_STOP : starts ? DONE_START : DONE_COMMIT;
    e.record = update;
    e.words = record_words(it, res, kalman ? filt : '0, e.pend);

    s.gen = it.gen;
    s.active = !it.dflags.final_dump;
    chans[c] = s;
    return e;
  endfunction

  // SCOREBOARD
  always @(posedge clk) begin
    if (rst_n) begin
      if (upd_valid && upd_ready) accept(upd_item, upd_res, upd_filter, 1'b1);
      if (epoch_valid && epoch_ready) accept(epoch_item, '0, '0, 1'b0);
      `YF_CHECK(!(upd_valid && upd_ready && epoch_valid && epoch_ready), "one item per cycle");

      if (done_valid) begin
        if (expected.size() == 0) begin
          `YF_CHECK(0, "done with no item");
        end else begin
          automatic expect_t e = expected.pop_front();
          `YF_CHECK_EQ(int'(done_channel), e.channel, "done channel in item order");
          busy[e.channel] = 1'b0;
          items_out++;
          if (e.pend.sat) sat_items++;
        end
      end
      if (pend_valid) begin
        if (expected_pend.size() == 0) begin
          `YF_CHECK(0, "pending update with no item");
        end else begin
          automatic expect_t e = expected_pend.pop_front();
          `YF_CHECK_EQ(pend, e.pend, $sformatf("pending update of channel %0d", e.channel));
          sum_car_words += sx32(pend.set_a.car_freq) * 65536;
          sum_code_words += sx32(pend.set_a.code_rate) * 65536;
          sum_car_values += e.car_value;
          sum_code_values += e.code_value;
          sum_code_truncated += (e.code_value >>> 16) * 65536;
        end
      end
      if (commit_done_valid) begin
        if (expected_commit.size() == 0) begin
          `YF_CHECK(0, "commit completion with no item");
        end else begin
          automatic expect_t e = expected_commit.pop_front();
          `YF_CHECK_EQ(commit_done, e.commit, $sformatf("completion of channel %0d", e.channel));
        end
      end
      if (rec_valid && !rec_ready) rec_wait++;
      if (rec_valid && rec_ready) begin
        if (expected_rec.size() == 0) begin
          `YF_CHECK(0, "record beat with no item");
        end else begin
          `YF_CHECK_EQ(rec.data, expected_rec[0].words[beat*128+:128],
                       $sformatf("record beat %0d of channel %0d", beat, expected_rec[0].channel));
          `YF_CHECK_EQ(rec.last, beat == 7, "last beat");
          if (beat == 7) begin
            void'(expected_rec.pop_front());
            records_out++;
            beat = 0;
          end else begin
            beat++;
          end
        end
      end
    end
  end

  function automatic void accept(item_t it, loop_result_t res, filter_result_t filt, bit update);
    expect_t e;
    `YF_CHECK(!busy[int'(it.channel)], "one item per channel in the composer");
    busy[int'(it.channel)] = 1'b1;
    e = compose(it, res, filt, update);
    expected.push_back(e);
    if (e.pend_valid) expected_pend.push_back(e);
    if (e.commit_valid) expected_commit.push_back(e);
    if (e.record) expected_rec.push_back(e);
    last_accepted = e;
    items_in++;
  endfunction

  // LAST OUTPUTS AND CYCLES
  pending_t        last_pend;
  commit_done_t    last_commit;
  int unsigned     commit_count = 0;
  longint unsigned cycle = 0;
  logic [31:0]     last_rec_word0;
  logic [1023:0]   last_rec_words;
  int unsigned     rec_beats = 0;

  always @(posedge clk) begin
    cycle++;
    if (pend_valid) last_pend = pend;
    if (rst_n && rec_valid && rec_ready) begin
      if (rec_beats % 8 == 0) last_rec_word0 = rec.data[31:0];
      last_rec_words[(rec_beats%8)*128+:128] = rec.data;
      rec_beats++;
    end
    if (commit_done_valid) begin
      last_commit = commit_done;
      commit_count++;
    end
  end

  // STIMULUS
  task automatic write_param(int unsigned channel, bit bank, int unsigned word, logic [31:0] value);
    @(negedge clk);
    prm_valid = 1'b1;
    prm = '{channel: ch_t'(channel), bank: bank, addr: {8'h03, 8'(word)}, data: value};
    @(negedge clk);
    prm_valid = 1'b0;
  endtask

  task automatic set_params(int unsigned channel, bit bank, params_t p);
    params[channel][bank] = p;
    write_param(channel, bank, 0, p.ctrl);
    write_param(channel, bank, 1, p.car_if);
    write_param(channel, bank, 2, p.code_nom);
    write_param(channel, bank, 3, p.ratio);
    write_param(channel, bank, 4, p.car_min);
    write_param(channel, bank, 5, p.car_max);
    write_param(channel, bank, 6, p.code_min);
    write_param(channel, bank, 7, p.code_max);
    write_param(channel, bank, 8, p.car_rate);
  endtask

  function automatic params_t gps_params(bit aided, bit recapture);
    params_t p;
    p.ctrl = {30'd0, recapture, aided};
    p.car_if = 32'h0FF0_0000;
    p.code_nom = 32'h037E_0000;
    p.ratio = 32'd2788953;
    p.car_min = 32'h8000_0000;
    p.car_max = 32'h7FFF_FFFF;
    p.code_min = 32'h0000_0000;
    p.code_max = 32'h7FFF_FFFF;
    p.car_rate = 32'h0000_1234;
    return p;
  endfunction

  function automatic params_t random_params();
    params_t p;
    p.ctrl = {30'd0, 2'($urandom)};
    p.car_if = $urandom;
    p.code_nom = $urandom_range(32'h7000_0000);
    p.ratio = $urandom;
    if ($urandom_range(1) == 1) begin
      p.car_min = 32'h8000_0000;
      p.car_max = 32'h7FFF_FFFF;
      p.code_min = 32'h8000_0000;
      p.code_max = 32'h7FFF_FFFF;
    end else begin
      p.car_min = p.car_if - $urandom_range(32'h0100_0000);
      p.car_max = p.car_if + $urandom_range(32'h0100_0000);
      p.code_min = p.code_nom - $urandom_range(32'h0010_0000);
      p.code_max = p.code_nom + $urandom_range(32'h0010_0000);
    end
    p.car_rate = $urandom;
    return p;
  endfunction

  function automatic item_t random_item(int unsigned channel, bit update);
    item_t it;
    it = '0;
    it.channel = ch_t'(channel);
    it.kind = update ? ITEM_UPDATE : ITEM_EPOCH;
    it.dflags = 9'($urandom);
    it.dflags.start = 1'b0;
    it.dflags.final_dump = 1'b0;
    it.iflags = item_flags_t'($urandom);
    it.seq = 16'($urandom);
    it.epoch_time = {$urandom, $urandom};
    it.frame = 15'($urandom);
    it.car_freq = $urandom;
    it.code_rate = $urandom;
    it.car_phase = {$urandom, $urandom};
    it.code_frac = $urandom;
    it.samples = 24'($urandom);
    it.periods = 7'($urandom);
    if (update) begin
      foreach (it.sums[k]) begin
        it.sums[k].i = BSUM_W'({$urandom, $urandom}) >>> $urandom_range(10);
        it.sums[k].q = BSUM_W'({$urandom, $urandom}) >>> $urandom_range(10);
      end
    end
    return it;
  endfunction

  function automatic loop_result_t random_result(int unsigned spread);
    loop_result_t r;
    r = loop_result_t'($bits(loop_result_t)'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom}));
    r.car_corr = 32'(signed'($urandom_range(2 * spread)) - signed'(spread));
    r.code_corr = 32'(signed'($urandom_range(2 * spread)) - signed'(spread));
    return r;
  endfunction

  // Offers one item and waits for its acceptance. The composer never holds two
  // items of one channel, as the scheduler guarantees.
  task automatic offer(item_t it, loop_result_t res, bit update, filter_result_t filt = '0);
    while (busy[int'(it.channel)]) @(negedge clk);
    @(negedge clk);
    if (update) begin
      upd_item = it;
      upd_res = res;
      upd_filter = filt;
      upd_valid = 1'b1;
      do @(posedge clk); while (!upd_ready);
      @(negedge clk);
      upd_valid = 1'b0;
    end else begin
      epoch_item = it;
      epoch_valid = 1'b1;
      do @(posedge clk); while (!epoch_ready);
      @(negedge clk);
      epoch_valid = 1'b0;
    end
  endtask

  task automatic drain();
    while (expected.size() != 0 || expected_rec.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  task automatic read_reg(logic [11:0] addr, output logic [31:0] value);
    @(negedge clk);
    reg_req = '{req: 1'b1, wr: 1'b0, addr: addr, wdata: '0};
    @(negedge clk);
    reg_req = '0;
    value = reg_rdata;
  endtask

  task automatic check_registers();
    logic [31:0] value;
    read_reg(REG_ITEMS, value);
    `YF_CHECK_EQ(value, items_out, "ITEMS");
    read_reg(REG_RECORDS, value);
    `YF_CHECK_EQ(value, records_out, "RECORDS");
    read_reg(REG_SATURATED, value);
    `YF_CHECK_EQ(value, sat_items, "SATURATED");
    read_reg(REG_REC_WAIT, value);
    `YF_CHECK_EQ(value, rec_wait, "REC_WAIT");
  endtask

  // SCENARIOS
  // Random words, limits and items over a few channels, with starts,
  // reconfigurations with and without recapture, and stops.
  task automatic formula_test();
    for (int c = 0; c < 8; c++) begin
      set_params(c, 0, random_params());
      set_params(c, 1, random_params());
    end
    for (int i = 0; i < 3000; i++) begin
      automatic int unsigned c = $urandom_range(7);
      automatic bit update = $urandom_range(2) == 0;
      automatic item_t it = random_item(c, update);
      automatic int unsigned pick = $urandom_range(99);
      it.gen = chans[c].gen;
      if (pick < 3) begin
        it.dflags.start = 1'b1;
        it.gen = !chans[c].gen;
      end else if (pick < 6) begin
        it.gen = !chans[c].gen;
      end else if (pick < 8) begin
        it.dflags.final_dump = 1'b1;
      end
      offer(it, random_result($urandom_range(1) == 1 ? 32'h0100_0000 : 32'h7FFF_FFFF), update);
    end
    drain();
  endtask

  // A start on an epoch item and on an update item keeps the word in use.
  task automatic start_test();
    params_t p = gps_params(1'b1, 1'b0);
    item_t it;
    loop_result_t res;
    set_params(1, 1, p);
    set_params(2, 1, p);

    it = random_item(1, 1'b0);
    it.gen = 1'b1;
    it.dflags.start = 1'b1;
    it.car_freq = 32'h1012_3456;
    it.code_rate = 32'h037E_1234;
    offer(it, '0, 1'b0);
    drain();
    `YF_CHECK_EQ(last_pend.set_a.car_freq, 32'h1012_3456, "epoch start keeps the carrier word");
    `YF_CHECK_EQ(last_pend.set_a.code_rate, 32'h037E_1234, "epoch start keeps the code word");

    it = random_item(2, 1'b1);
    it.gen = 1'b1;
    it.dflags.start = 1'b1;
    it.car_freq = 32'h0FE0_0000;
    it.code_rate = 32'h037D_FF00;
    res = random_result(0);
    res.car_corr = 32'sd5000;
    res.code_corr = -32'sd700;
    offer(it, res, 1'b1);
    drain();
    `YF_CHECK_EQ(last_pend.set_a.car_freq, 32'h0FE0_0000 + 32'd5000, "update start adds the carrier loop output");
    `YF_CHECK_EQ(last_pend.set_a.code_rate, 32'h037D_FF00 - 32'd700, "update start adds the code loop output");

    // the next update moves the words by the change of the loop outputs
    it = random_item(2, 1'b1);
    it.gen = 1'b1;
    res.car_corr = 32'sd6000;
    res.code_corr = -32'sd600;
    offer(it, res, 1'b1);
    drain();
    `YF_CHECK_EQ(last_pend.set_a.car_freq, 32'h0FE0_0000 + 32'd6000, "carrier follows the loop output");
  endtask

  // Completion events for a start, a reconfiguration and a stop, and a
  // restart after the stop.
  task automatic commit_test();
    item_t it;
    int unsigned commits_before;
    set_params(3, 0, gps_params(1'b0, 1'b1));
    set_params(3, 1, gps_params(1'b0, 1'b0));
    for (int round = 0; round < 3; round++) begin
      commits_before = commit_count;
      it = random_item(3, 1'b0);
      it.gen = 1'b1;
      it.dflags.start = 1'b1;
      offer(it, '0, 1'b0);
      for (int i = 0; i < 4; i++) begin
        it = random_item(3, i % 2 == 1);
        it.gen = 1'b1;
        offer(it, random_result(1000), i % 2 == 1);
      end
      // reconfiguration: the first item of generation 0
      it = random_item(3, 1'b1);
      it.gen = 1'b0;
      offer(it, random_result(1000), 1'b1);
      it = random_item(3, 1'b0);
      it.gen = 1'b0;
      offer(it, '0, 1'b0);
      // stop on the final item
      it = random_item(3, 1'b1);
      it.gen = 1'b0;
      it.dflags.final_dump = 1'b1;
      offer(it, random_result(1000), 1'b1);
      drain();
      `YF_CHECK_EQ(commit_count - commits_before, 3, "three completions per round");
      `YF_CHECK_EQ(last_commit.kind, DONE_STOP, "the round ends with a stop");
    end
  endtask

  // The 32-bit words over 1,000 intervals sum to the 48-bit values.
  task automatic residue_test();
    item_t it;
    loop_result_t res = '0;
    wide_t error;
    wide_t drift;
    set_params(4, 1, gps_params(1'b1, 1'b0));
    it = random_item(4, 1'b0);
    it.gen = 1'b1;
    it.dflags.start = 1'b1;
    it.car_freq = 32'h1000_0000;
    it.code_rate = 32'h037E_0000;
    offer(it, '0, 1'b0);
    drain();
    sum_car_words = 0;
    sum_code_words = 0;
    sum_car_values = 0;
    sum_code_values = 0;
    sum_code_truncated = 0;
    res.car_corr = 32'sd123457;
    for (int i = 0; i < 1000; i++) begin
      automatic bit update = i % 4 == 3;
      it = random_item(4, update);
      it.gen = 1'b1;
      if (update) begin
        res.car_corr += 32'(signed'($urandom_range(2000)) - 1000);
        res.code_corr = 32'(signed'($urandom_range(200)) - 100);
      end
      offer(it, res, update);
    end
    drain();
    error = sum_code_words - sum_code_values;
    drift = sum_code_truncated - sum_code_values;
    $display("code: words minus values %0d, truncation alone %0d (2^-48 chip per sample)", error, drift);
    `YF_CHECK(error < 65536 && error > -65536, "summed code words within one LSB of the 48-bit values");
    `YF_CHECK(drift <= -65536 * 100, "the stimulus has a fraction that truncation would lose");
    error = sum_car_words - sum_car_values;
    `YF_CHECK(error < 65536 && error > -65536, "summed carrier words within one LSB of the 48-bit values");
  endtask

  // Record beats are held back at random and for long stretches.
  task automatic record_test();
    for (int c = 8; c < 16; c++) set_params(c, 0, random_params());
    fork
      begin
        for (int i = 0; i < 400; i++) begin
          automatic int unsigned c = 8 + $urandom_range(7);
          automatic bit update = 1'($urandom_range(1));
          automatic item_t it = random_item(c, update);
          it.gen = 1'b0;
          offer(it, random_result(32'h0010_0000), update);
        end
      end
      begin
        for (int i = 0; i < 6000; i++) begin
          @(negedge clk);
          rec_ready = (i / 500) % 3 == 1 ? 1'b0 : 1'($urandom_range(1));
        end
        rec_ready = 1'b1;
      end
    join
    rec_ready = 1'b1;
    drain();
    `YF_CHECK(rec_wait > 0, "records were held back");
  endtask

  // Epoch and update items of every channel, back to back.
  task automatic rate_test();
    longint unsigned start_cycle;
    longint unsigned cycles;
    int unsigned count = 0;
    for (int c = 0; c < N; c++) begin
      set_params(c, 0, gps_params(1'b1, 1'b0));
    end
    start_cycle = cycle;
    fork
      begin
        for (int round = 0; round < 4; round++) begin
          for (int c = 0; c < N; c += 2) begin
            automatic item_t it = random_item(c, 1'b1);
            offer(it, random_result(1000), 1'b1);
            count++;
          end
        end
      end
      begin
        for (int round = 0; round < 4; round++) begin
          for (int c = 1; c < N; c += 2) begin
            automatic item_t it = random_item(c, 1'b0);
            offer_epoch_fast(it);
            count++;
          end
        end
      end
    join
    drain();
    cycles = cycle - start_cycle;
    $display("%0d items in %0d cycles, %0.2f cycles per item", count, cycles, real'(cycles) / count);
    `YF_CHECK(cycles <= 64'(8 * count + 100), "one item per 8 cycles sustained");
  endtask

  task automatic offer_epoch_fast(item_t it);
    while (busy[int'(it.channel)]) @(negedge clk);
    epoch_item = it;
    epoch_valid = 1'b1;
    do @(posedge clk); while (!epoch_ready);
    @(negedge clk);
    epoch_valid = 1'b0;
  endtask

  // SATURATION BOUNDARIES
  // One update item at a time, with loop outputs chosen so that the total
  // lands on a given value. The words and the flag follow from the limits by
  // hand, and the reference must agree that the total is the intended one.
  task automatic boundary_item(int unsigned channel, int car_corr, int code_corr, wide_t car_total,
                               wide_t code_total, logic [31:0] car_word, logic [31:0] code_word, bit sat,
                               string what);
    item_t it = random_item(channel, 1'b1);
    loop_result_t res = random_result(0);
    it.gen = 1'b0;
    res.car_corr = car_corr;
    res.code_corr = code_corr;
    offer(it, res, 1'b1);
    drain();
    `YF_CHECK_EQ(last_accepted.car_total, car_total, {what, ": carrier total of the stimulus"});
    `YF_CHECK_EQ(last_accepted.code_total, code_total, {what, ": code total of the stimulus"});
    `YF_CHECK_EQ(last_pend.set_a.car_freq, car_word, {what, ": carrier word"});
    `YF_CHECK_EQ(last_pend.set_a.code_rate, code_word, {what, ": code word"});
    `YF_CHECK_EQ(last_pend.sat, sat, {what, ": pending sat"});
    `YF_CHECK_EQ(last_rec_word0[27], sat, {what, ": record word 0 bit 27"});
  endtask

  task automatic start_channel(int unsigned channel, logic [31:0] car_freq, logic [31:0] code_rate);
    item_t it = random_item(channel, 1'b0);
    it.gen = 1'b0;
    it.dflags.start = 1'b1;
    it.car_freq = car_freq;
    it.code_rate = code_rate;
    offer(it, '0, 1'b0);
    drain();
    `YF_CHECK_EQ(last_pend.set_a.car_freq, car_freq, "start keeps the carrier word");
    `YF_CHECK_EQ(last_pend.set_a.code_rate, code_rate, "start keeps the code word");
    `YF_CHECK_EQ(last_pend.sat, 1'b0, "start inside the limits");
  endtask

  // A 48-bit total from a word and the fraction below it
  function automatic wide_t total(logic [31:0] word, int fraction);
    return sx32(word) * 65536 + wide_t'(fraction);
  endfunction

  task automatic boundary_test();
    localparam logic [31:0] CODE_MIN = 32'h0370_0000;
    localparam logic [31:0] CODE_MAX = 32'h0390_0000;
    localparam logic [31:0] CODE_START = 32'h0380_0000;
    localparam logic [31:0] CAR_START = 32'h1000_0000;
    localparam logic [31:0] CAR_MIN = 32'hF000_0000;
    localparam logic [31:0] CAR_MAX = 32'hF0FF_FFFF;
    localparam logic [31:0] CAR_MID = 32'hF080_0000;
    params_t p = gps_params(1'b1, 1'b0);
    int below;  // loop outputs that reach the limits from the start words
    int above;

    // Code with fractions. RATIO is 2^16 with CTRL[0] set, so the code
    // Doppler K equals car_corr in units of 2^-48 and sets the fraction.
    p.ratio = 32'h0001_0000;
    p.code_min = CODE_MIN;
    p.code_max = CODE_MAX;
    set_params(5, 0, p);
    start_channel(5, CAR_START, CODE_START);
    below = int'(CODE_MIN - CODE_START);
    above = int'(CODE_MAX - CODE_START);
    boundary_item(5, 'h3000, 'h100, total(CAR_START + 'h3000, 0), total(CODE_START + 'h100, 'h3000),
                  CAR_START + 'h3000, CODE_START + 'h100, 1'b0, "code residue 0x3000");
    boundary_item(5, 'hD000, below - 1, total(CAR_START + 'hD000, 0), total(CODE_MIN, 0),
                  CAR_START + 'hD000, CODE_MIN, 1'b0, "code total MIN*2^16 through the residue");
    boundary_item(5, 1, below + 5, total(CAR_START + 1, 0), total(CODE_MIN + 5, 1),
                  CAR_START + 1, CODE_MIN + 5, 1'b0, "code residue 1 after MIN");
    boundary_item(5, 'hFFFE, above, total(CAR_START + 'hFFFE, 0), total(CODE_MAX, 'hFFFF),
                  CAR_START + 'hFFFE, CODE_MAX, 1'b0, "code total (MAX+1)*2^16-1");
    boundary_item(5, 1, above - 1, total(CAR_START + 1, 0), total(CODE_MAX, 0),
                  CAR_START + 1, CODE_MAX, 1'b0, "code residue 0xFFFF carried");
    boundary_item(5, 0, above + 1, total(CAR_START, 0), total(CODE_MAX + 1, 0),
                  CAR_START, CODE_MAX, 1'b1, "code total (MAX+1)*2^16");
    boundary_item(5, 5, above + 1, total(CAR_START + 5, 0), total(CODE_MAX + 1, 5),
                  CAR_START + 5, CODE_MAX, 1'b1, "code total (MAX+1)*2^16+5");
    boundary_item(5, 'hFFFF, below - 1, total(CAR_START + 'hFFFF, 0), total(CODE_MIN - 1, 'hFFFF),
                  CAR_START + 'hFFFF, CODE_MIN, 1'b1, "code total MIN*2^16-1");
    boundary_item(5, 1, below + 2, total(CAR_START + 1, 0), total(CODE_MIN + 2, 1),
                  CAR_START + 1, CODE_MIN + 2, 1'b0, "code residue cleared by saturation");
    boundary_item(5, 'hFFFF, below - 1, total(CAR_START + 'hFFFF, 0), total(CODE_MIN, 0),
                  CAR_START + 'hFFFF, CODE_MIN, 1'b0, "code total MIN*2^16 again through the residue");
    boundary_item(5, 1, below, total(CAR_START + 1, 0), total(CODE_MIN, 1),
                  CAR_START + 1, CODE_MIN, 1'b0, "code residue 0 after MIN");

    // Carrier with negative limits. Without aiding every carrier total is a
    // multiple of 2^16, so MAX*2^16 is the highest total below (MAX+1)*2^16.
    p = gps_params(1'b0, 1'b0);
    p.car_if = CAR_MID;
    p.car_min = CAR_MIN;
    p.car_max = CAR_MAX;
    p.code_min = CODE_MIN;
    p.code_max = CODE_MAX;
    set_params(6, 0, p);
    start_channel(6, CAR_MID, CODE_START);
    below = int'(CAR_MIN - CAR_MID);
    above = int'(CAR_MAX - CAR_MID);
    boundary_item(6, below, 0, total(CAR_MIN, 0), total(CODE_START, 0),
                  CAR_MIN, CODE_START, 1'b0, "carrier total MIN*2^16");
    boundary_item(6, below - 1, 0, total(CAR_MIN - 1, 0), total(CODE_START, 0),
                  CAR_MIN, CODE_START, 1'b1, "carrier total (MIN-1)*2^16");
    boundary_item(6, above, 0, total(CAR_MAX, 0), total(CODE_START, 0),
                  CAR_MAX, CODE_START, 1'b0, "carrier total MAX*2^16");
    boundary_item(6, above + 1, 0, total(CAR_MAX + 1, 0), total(CODE_START, 0),
                  CAR_MAX, CODE_START, 1'b1, "carrier total (MAX+1)*2^16");
    boundary_item(6, below, int'(CODE_MIN - CODE_START), total(CAR_MIN, 0), total(CODE_MIN, 0),
                  CAR_MIN, CODE_MIN, 1'b0, "both totals MIN*2^16");
    boundary_item(6, above + 1, int'(CODE_MAX + 1 - CODE_START), total(CAR_MAX + 1, 0), total(CODE_MAX + 1, 0),
                  CAR_MAX, CODE_MAX, 1'b1, "both totals (MAX+1)*2^16");
    boundary_item(6, 0, int'(CODE_MAX + 1 - CODE_START), total(CAR_MID, 0), total(CODE_MAX + 1, 0),
                  CAR_MID, CODE_MAX, 1'b1, "code alone saturated");
    boundary_item(6, above + 1, 0, total(CAR_MAX + 1, 0), total(CODE_START, 0),
                  CAR_MAX, CODE_START, 1'b1, "carrier alone saturated");
  endtask

  // KALMAN MODE
  function automatic logic [31:0] rec_word(int index);
    return last_rec_words[index*32+:32];
  endfunction

  function automatic filter_result_t random_filter(int unsigned spread);
    filter_result_t f;
    f = filter_result_t'($bits(filter_result_t)'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                                                  $urandom, $urandom}));
    f.kalman = 1'b1;
    f.new_isolation = 1'b0;
    f.freq_step = 32'(signed'($urandom_range(2 * spread)) - signed'(spread));
    if (f.isolated) begin
      f.phase_step = '0;
      f.freq_step = '0;
    end
    return f;
  endfunction

  function automatic filter_result_t step_filter(int freq_step, int phase_step);
    filter_result_t f = random_filter(0);
    f.isolated = 1'b0;
    f.freq_step = freq_step;
    f.phase_step = phase_step;
    return f;
  endfunction

  task automatic kalman_item(int unsigned channel, bit gen, filter_result_t f);
    item_t it = random_item(channel, 1'b1);
    it.gen = gen;
    offer(it, random_result(32'h7FFF_FFFF), 1'b1, f);
    drain();
  endtask

  task automatic scalar_item(int unsigned channel, bit gen, int car_corr, int code_corr);
    item_t it = random_item(channel, 1'b1);
    loop_result_t res = random_result(0);
    it.gen = gen;
    res.car_corr = car_corr;
    res.code_corr = code_corr;
    offer(it, res, 1'b1);
    drain();
  endtask

  task automatic check_words(logic [31:0] car_word, logic [31:0] code_word, logic [31:0] phase_step, string what);
    `YF_CHECK_EQ(last_pend.set_a.car_freq, car_word, {what, ": carrier word"});
    `YF_CHECK_EQ(last_pend.set_a.code_rate, code_word, {what, ": code word"});
    `YF_CHECK_EQ(last_pend.set_a.phase_step, phase_step, {what, ": phase step"});
    `YF_CHECK_EQ(rec_word(25), phase_step, {what, ": record word 25"});
  endtask

  // Random items with channels that move in and out of Kalman mode.
  task automatic kalman_formula_test();
    bit mode[8];
    for (int c = 0; c < 8; c++) begin
      set_params(c, 0, random_params());
      set_params(c, 1, random_params());
      mode[c] = 1'($urandom_range(1));
    end
    for (int i = 0; i < 3000; i++) begin
      automatic int unsigned c = $urandom_range(7);
      automatic bit update = $urandom_range(2) != 0;
      automatic item_t it = random_item(c, update);
      automatic int unsigned pick = $urandom_range(99);
      automatic filter_result_t f = '0;
      if ($urandom_range(9) == 0) mode[c] = !mode[c];
      it.gen = chans[c].gen;
      if (pick < 3) begin
        it.dflags.start = 1'b1;
        it.gen = !chans[c].gen;
      end else if (pick < 6) begin
        it.gen = !chans[c].gen;
      end else if (pick < 8) begin
        it.dflags.final_dump = 1'b1;
      end
      if (update && mode[c]) f = random_filter($urandom_range(3) == 0 ? 32'h7FFF_FFFF : 32'h0004_0000);
      offer(it, random_result(32'h0100_0000), update, f);
    end
    drain();
  endtask

  // A channel that starts on a Kalman item takes the filter's step on top of the
  // captured word, and fractions of a step carry over in the residue.
  task automatic kalman_start_test();
    params_t p = gps_params(1'b0, 1'b0);
    item_t it;
    filter_result_t f;
    set_params(20, 1, p);
    it = random_item(20, 1'b1);
    it.gen = 1'b1;
    it.dflags.start = 1'b1;
    it.car_freq = 32'h1012_3456;
    it.code_rate = 32'h037E_1234;
    f = step_filter(32'h0003_8000, 32'h1234_5678);
    offer(it, random_result(32'h7FFF_FFFF), 1'b1, f);
    drain();
    check_words(32'h1012_3459, 32'h037E_1234, 32'h1234_5678, "Kalman start");
    `YF_CHECK_EQ(rec_word(21), 32'h0003_8000, "record word 21 is the frequency step");
    for (int i = 0; i < 5; i++) begin
      `YF_CHECK_EQ(rec_word(26 + i), f.state[i], $sformatf("record word %0d is filter state %0d", 26 + i, i));
    end
    `YF_CHECK_EQ(rec_word(31), {16'd0, f.fail_run, 1'b1, 1'b0, f.fail}, "record word 31");

    kalman_item(20, 1'b1, step_filter(32'h0000_8000, -32'sd77));
    check_words(32'h1012_345A, 32'h037E_1234, -32'sd77, "half steps add up");
    kalman_item(20, 1'b1, step_filter(32'h0000_8000, 0));
    check_words(32'h1012_345B, 32'h037E_1234, 32'd0, "residue carried");
    kalman_item(20, 1'b1, step_filter(-32'sh0000_8000, 0));
    check_words(32'h1012_345A, 32'h037E_1234, 32'd0, "negative half step");
  endtask

  // Scalar, then Kalman, then scalar again. The carrier word moves only by the
  // filter's steps inside Kalman mode and by loop output changes outside it.
  task automatic kalman_switch_test();
    params_t p = gps_params(1'b0, 1'b0);
    item_t it;
    set_params(21, 0, p);
    start_channel(21, 32'h1000_0000, 32'h0380_0000);

    scalar_item(21, 1'b0, 5000, -40);
    check_words(32'h1000_0000 + 32'd5000, 32'h0380_0000 - 32'd40, 32'd0, "scalar");
    `YF_CHECK_EQ(rec_word(31), 32'd0, "scalar record word 31");
    `YF_CHECK_EQ(rec_word(26), 32'd0, "scalar record word 26");
    `YF_CHECK_EQ(rec_word(21), 32'd5000, "scalar record word 21");

    kalman_item(21, 1'b0, step_filter(0, 32'h0100_0000));
    check_words(32'h1000_0000 + 32'd5000, 32'h0380_0000 - 32'd40, 32'h0100_0000, "into Kalman mode, no step");
    kalman_item(21, 1'b0, step_filter(-3 * 65536, -32'sh0010_0000));
    check_words(32'h1000_0000 + 32'd4997, 32'h0380_0000 - 32'd40, -32'sh0010_0000, "filter step");
    `YF_CHECK_EQ(rec_word(21), -32'sd196608, "Kalman record word 21");

    scalar_item(21, 1'b0, -20000, 9);
    check_words(32'h1000_0000 + 32'd4997, 32'h0380_0000 + 32'd9, 32'd0, "out of Kalman mode, no step");
    scalar_item(21, 1'b0, -19990, 9);
    check_words(32'h1000_0000 + 32'd5007, 32'h0380_0000 + 32'd9, 32'd0, "loop output change after the switch");

    kalman_item(21, 1'b0, step_filter(2 * 65536, 0));
    check_words(32'h1000_0000 + 32'd5009, 32'h0380_0000 + 32'd9, 32'd0, "Kalman mode again");
    scalar_item(21, 1'b0, 123, 0);
    check_words(32'h1000_0000 + 32'd5009, 32'h0380_0000, 32'd0, "scalar mode again");

    // epoch items keep the words in both modes
    it = random_item(21, 1'b0);
    it.gen = 1'b0;
    offer(it, '0, 1'b0);
    drain();
    check_words(32'h1000_0000 + 32'd5009, 32'h0380_0000, 32'd0, "epoch item");
  endtask

  // Carrier-aided code with RATIO 1/2: the code Doppler follows Lc and Fk.
  task automatic kalman_code_test();
    params_t p = gps_params(1'b1, 1'b0);
    p.ratio = 32'h8000_0000;
    set_params(22, 0, p);
    start_channel(22, 32'h1000_0000, 32'h0380_0000);

    kalman_item(22, 1'b0, step_filter(32'h0004_0000, 0));
    check_words(32'h1000_0004, 32'h0380_0002, 32'd0, "code follows the filter step");
    scalar_item(22, 1'b0, 100, 7);
    check_words(32'h1000_0004, 32'h0380_0002 + 32'd7, 32'd0, "code Doppler kept at the switch");
    scalar_item(22, 1'b0, 104, 7);
    check_words(32'h1000_0008, 32'h0380_0004 + 32'd7, 32'd0, "code Doppler after the switch");
    kalman_item(22, 1'b0, step_filter(-32'sh0008_0000, 0));
    check_words(32'h1000_0000, 32'h0380_0000 + 32'd7, 32'd0, "code Doppler back to zero");
  endtask

  // An isolated channel gets zero steps, and its words stay where they are.
  task automatic kalman_isolated_test();
    params_t p = gps_params(1'b1, 1'b0);
    filter_result_t f;
    set_params(23, 1, p);
    start_channel_gen(23, 1'b1, 32'h1000_0000, 32'h0380_0000);
    // K is 212 in units of 2^-48, below one code word LSB
    kalman_item(23, 1'b1, step_filter(5 * 65536, 32'h0200_0000));
    check_words(32'h1000_0005, 32'h0380_0000, 32'h0200_0000, "before isolation");
    for (int i = 0; i < 3; i++) begin
      f = step_filter(0, 0);
      f.isolated = 1'b1;
      f.new_isolation = i == 0;
      f.fail = 6'h3F;
      f.fail_run = 8'(10 + i);
      kalman_item(23, 1'b1, f);
      check_words(32'h1000_0005, 32'h0380_0000, 32'd0, "isolated");
      `YF_CHECK_EQ(rec_word(21), 32'd0, "isolated record word 21");
      `YF_CHECK_EQ(rec_word(31), {16'd0, 8'(10 + i), 1'b1, 1'b1, 6'h3F}, "isolated record word 31");
    end
  endtask

  task automatic start_channel_gen(int unsigned channel, bit gen, logic [31:0] car_freq, logic [31:0] code_rate);
    item_t it = random_item(channel, 1'b0);
    it.gen = gen;
    it.dflags.start = 1'b1;
    it.car_freq = car_freq;
    it.code_rate = code_rate;
    offer(it, '0, 1'b0);
    drain();
    `YF_CHECK_EQ(last_pend.set_a.car_freq, car_freq, "start keeps the carrier word");
    `YF_CHECK_EQ(last_pend.set_a.code_rate, code_rate, "start keeps the code word");
  endtask

  initial begin
    automatic string test = "formula";
    automatic int unsigned seed;
    seed = yf_tb_pkg::seed_from_plusargs();
    void'($value$plusargs("test=%s", test));
    $display("test %s, %0d channels", test, N);
    foreach (chans[c]) chans[c] = '{default: 0};
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    case (test)
      "formula": formula_test();
      "start":   start_test();
      "commit":  commit_test();
      "residue": residue_test();
      "record":  record_test();
      "rate":    rate_test();
      "boundary": boundary_test();
      "kalman_formula": kalman_formula_test();
      "kalman_start": kalman_start_test();
      "kalman_switch": kalman_switch_test();
      "kalman_code": kalman_code_test();
      "kalman_isolated": kalman_isolated_test();
      default:   `YF_CHECK(0, {"unknown test ", test});
    endcase

    drain();
    check_registers();
    `YF_CHECK(items_out == items_in && items_in > 0, "every item reported");
    $display("%0d items, %0d records, %0d saturated", items_out, records_out, sat_items);
    `YF_FINISH
  end

endmodule
