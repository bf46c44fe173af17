// Composer against a reference of the composer arithmetic, completions and tracking records.
`include "yf_tb_pkg.svh"

module tb_yf_composer #(
    parameter int unsigned NUM_LANES = 16
);

  import yf_pkg::*;

  localparam int unsigned N = SLOTS_PER_LANE * NUM_LANES;
  localparam int unsigned PRM_WORDS = 12;
  localparam int unsigned LEAD = 64;  // windows between the cut-off and the predicted epoch
  localparam int unsigned QUEUE = 4;
  localparam int unsigned AGE = 128;  // a command drops entries older than this behind a newer one
  localparam int unsigned ANSWER_CYCLES = 128;  // from a command's presentation to its answer
  localparam int unsigned BURST_TAKE = 5;  // a burst's take in whose cycle a command comes

  localparam logic [11:0] REG_ITEMS = 12'h000;
  localparam logic [11:0] REG_RECORDS = 12'h004;
  localparam logic [11:0] REG_SATURATED = 12'h008;
  localparam logic [11:0] REG_REC_WAIT = 12'h00C;
  localparam logic [11:0] REG_AID_TAKEN = 12'h010;
  localparam logic [11:0] REG_AID_LATE = 12'h014;
  localparam logic [11:0] REG_AID_RECOMPOSED = 12'h018;
  localparam logic [11:0] REG_AID_ORDER = 12'h01C;
  localparam logic [11:0] REG_AID_FULL = 12'h020;
  localparam logic [11:0] REG_AID_NOT_RUNNING = 12'h024;

  typedef logic signed [127:0] wide_t;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  reg_req_t     reg_req = '0;
  logic [31:0]  reg_rdata;
  logic         prm_valid = 1'b0;
  prm_write_t   prm = '0;
  logic [2*8*NUM_LANES-1:0] recapture = '0;  // bit 2c+g: the commit that made generation g reloads
  logic [N-1:0] lane_running = '0;  // the lanes' flags of each channel
  logic [N-1:0] lane_gen = '0;
  bit           lane_auto = 1'b1;  // the flags follow the items offered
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
  rx_time_t     window_time = '0;
  logic         unit_valid = 1'b0;
  cmd_words_t   unit_words = '0;
  logic         unit_rsp_valid;
  logic         unit_rsp_ok;
  logic [7:0]   unit_rsp_reason;

  always #1 clk = !clk;

  yf_composer #(
      .NUM_LANES(NUM_LANES)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_reg(reg_req),
      .o_reg_rdata(reg_rdata),
      .i_window_time(window_time),
      .i_prm_valid(prm_valid),
      .i_prm(prm),
      .i_recapture(recapture),
      .i_running(lane_running),
      .i_lane_gen(lane_gen),
      .i_unit_valid(unit_valid),
      .i_unit_words(unit_words),
      .o_unit_rsp_valid(unit_rsp_valid),
      .o_unit_rsp_ok(unit_rsp_ok),
      .o_unit_rsp_reason(unit_rsp_reason),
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
    logic [31:0] aid_scale;
    logic [31:0] aid_acc_scale;
    logic [31:0] period;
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
    logic [15:0] cn0;
    wide_t       aid_ref;  // Dr
    bit          aided;
    wide_t       predicted;  // P and E of the latest composition
    wide_t       epoch;
  } chan_t;

  // AIDING QUEUE OF THE REFERENCE
  typedef struct {
    logic [63:0] stamp;
    logic [63:0] arrival;
    logic [31:0] range_rate;
    logic [31:0] range_acc;
    bit          seen;  // by a composition
  } entry_t;

  // The latest item of a channel and what it found, kept to repeat it.
  typedef struct {
    chan_t          state;
    item_t          it;
    loop_result_t   res;
    filter_result_t filt;
    bit             update;
  } latest_t;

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
    bit           a_aided;  // set A has an aiding entry
    bit           from_command;  // the recomposition of a command
  } expect_t;

  params_t params[N][2];
  bit      kalman_bank[N][2];  // filter CTRL[0] of each bank
  chan_t   chans[N];
  entry_t  queue[N][QUEUE];
  int      queue_count[N];
  latest_t latest[N];
  int unsigned aid_taken = 0;
  int unsigned aid_late = 0;
  int unsigned aid_recomposed = 0;
  int unsigned aid_order = 0;
  int unsigned aid_full = 0;
  int unsigned aid_not_running = 0;
  int unsigned b_sets = 0;  // pending updates with a valid set B
  int unsigned a_sets = 0;  // pending updates with an aided set A
  bit          rsp_expected = 1'b0;
  int          repeat_channel;  // channel whose latest item is composed again
  bit          late_repeat;  // the latest composition left a visible entry that arrived after its epoch
  int unsigned late_repeats_made = 0;  // recompositions for entries that arrived after the epoch
  logic [1023:0] rec_seen[int];  // record words by channel * 65536 + target
  logic [1023:0] rec_flat;
  pending_t    pend_log[int][$];  // every pending update, by channel
  longint unsigned sb_cycle = 0;
  longint unsigned presented_at = 0;  // scoreboard cycle of the latest command
  int unsigned answers_timed = 0;
  bit          burst_on = 1'b0;  // update items of a burst are counted
  int unsigned burst_taken = 0;
  int unsigned aligned_commands = 0;  // commands presented in the cycle of a burst's fifth take
  bit          command_work = 1'b0;  // the latest command's recomposition is not yet written
  longint unsigned work_cycles_max = 0;  // from a command to its recomposition's pending update
  bit          last_rsp_ok;
  logic [7:0]  last_rsp_reason;
  bit          rsp_ok;
  logic [7:0]  rsp_reason;
  expect_t expected[$];
  expect_t expected_rec[$];
  expect_t expected_pend[int][$];  // by channel, whose pending updates keep their order
  int unsigned pends_waiting = 0;
  expect_t expected_commit[$];
  expect_t last_accepted;
  pending_t final_pend[int];  // last pending update by channel * 65536 + target
  bit      busy[N];
  int unsigned items_in = 0;
  int unsigned items_out = 0;
  int unsigned records_out = 0;
  int unsigned sat_items = 0;
  int unsigned fk_clamps = 0;  // compositions that clamped Fk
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
    w[0] = {3'd0, it.iflags.sched_dropped, p.sat, it.iflags.sched_late, it.iflags.sum_sat,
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

  // AIDING ARITHMETIC
  function automatic wide_t time_of(logic [63:0] value);
    return wide_t'({64'd0, value});
  endfunction

  // Doppler of an entry at P, 2^-48, and its rate word.
  function automatic void entry_doppler(entry_t en, params_t p, wide_t predicted, output wide_t doppler,
                                        output logic [31:0] rate);
    wide_t d0 = (-sx32(en.range_rate) * wide_t'(p.aid_scale)) >>> 17;
    wide_t r = clamp32((-sx32(en.range_acc) * wide_t'(p.aid_acc_scale)) >>> 26);
    wide_t dt = clamp32(predicted - time_of(en.stamp));
    rate = 32'(r);
    doppler = d0 + ((r * dt) >>> 16);
  endfunction

  function automatic void code_words(params_t p, chan_t s, wide_t term, output wide_t code_doppler,
                                     output wide_t car_value, output wide_t code_value);
    wide_t scaled = term + (p.ctrl[0] ? s.car_loop * 65536 + s.filter_freq : 0);
    code_doppler = (clamp32(scaled >>> 8) * wide_t'(p.ratio)) >>> 24;
    car_value = sx32(p.car_if) * 65536 + term + s.car_base + s.car_loop * 65536 + s.filter_freq;
    code_value = sx32(p.code_nom) * 65536 + code_doppler + s.code_base + s.code_loop * 65536;
  endfunction

  // The reference for one item. It reads and updates the channel state. A
  // repeat composes the channel's latest item again from what that item found,
  // with the entries that arrived since.
  function automatic expect_t compose(item_t it, loop_result_t res, filter_result_t filt, bit update,
                                      bit repeat_latest = 1'b0);
    expect_t e;
    int unsigned c = int'(it.channel);
    params_t p;
    chan_t s;
    bit starts;
    bit reconfigures;
    bit capture;
    bit kalman;
    wide_t predicted;
    int a_index = -1;
    bit b_valid = 1'b0;
    bit first;
    wide_t term_a = 0;
    wide_t term_b = 0;
    wide_t doppler_a;
    wide_t doppler_b;
    logic [31:0] rate_a;
    logic [31:0] rate_b;
    wide_t code_doppler;
    wide_t code_doppler_b;
    wide_t car_value_b;
    wide_t code_value_b;
    wide_t car_residue_b;
    wide_t code_residue_b;
    wide_t car_total;
    wide_t code_total;
    bit car_sat;
    bit code_sat;
    bit car_sat_b = 1'b0;
    bit code_sat_b = 1'b0;
    bit filter_sat;
    logic [31:0] car_word;
    logic [31:0] code_word;
    logic [31:0] car_word_b = '0;
    logic [31:0] code_word_b = '0;
    entry_t work[QUEUE];
    int count;
    bit seen[QUEUE];

    late_repeat = 1'b0;
    if (repeat_latest) begin
      it = latest[c].it;
      res = latest[c].res;
      filt = latest[c].filt;
      update = latest[c].update;
      chans[c] = latest[c].state;
    end else begin
      latest[c].state = chans[c];
      latest[c].it = it;
      latest[c].res = res;
      latest[c].filt = filt;
      latest[c].update = update;
    end

    p = params[c][it.gen];
    s = chans[c];
    starts = it.dflags.start || !s.active;
    reconfigures = s.active && !starts && it.gen != s.gen;
    capture = starts || (reconfigures && recapture[2*c+it.gen]);
    kalman = update && filt.kalman;
    // A start keeps the queue, and a repeat composes with the queue as the command left it.
    work = queue[c];
    count = queue_count[c];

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
      s.code_loop = 0;
    end else if (update) begin
      if (s.kalman) s.filter_freq += (s.car_loop - sx32(res.car_corr)) * 65536;
      s.car_loop = sx32(res.car_corr);
      s.code_loop = sx32(res.code_corr);
    end
    if (kalman_bank[c][it.gen]) s.code_loop = 0;
    if (update) begin
      s.kalman = kalman;
      s.cn0 = res.cn0;
    end else if (starts) begin
      s.cn0 = '0;
    end
    // Fk saturates at 50 bits and marks the pending update.
    filter_sat = 1'b0;
    if (s.filter_freq >= (wide_t'(1) <<< 49)) begin
      s.filter_freq = (wide_t'(1) <<< 49) - 1;
      filter_sat = 1'b1;
    end else if (s.filter_freq < -(wide_t'(1) <<< 49)) begin
      s.filter_freq = -(wide_t'(1) <<< 49);
      filter_sat = 1'b1;
    end
    if (filter_sat) fk_clamps++;

    // aiding sets, and the late count of the entries seen for the first time
    // The first composition sees only the entries that arrived by the epoch, so its record does not
    // depend on when the composer reached the item.
    predicted = time_of(it.epoch_time) + wide_t'(p.period);
    for (int i = 0; i < count; i++) begin
      seen[i] = predicted - time_of(work[i].arrival) > wide_t'(LEAD) &&
                (repeat_latest || time_of(work[i].arrival) <= time_of(it.epoch_time));
      if (!seen[i] && predicted - time_of(work[i].arrival) > wide_t'(LEAD) && !it.dflags.final_dump) begin
        late_repeat = 1'b1;
      end
    end
    for (int i = 0; i < count; i++) begin
      if (seen[i]) begin
        if (!work[i].seen && time_of(work[i].stamp) <= time_of(it.epoch_time)) aid_late++;
        queue[c][i].seen = 1'b1;
        if (predicted - time_of(work[i].stamp) > wide_t'(LEAD)) a_index = i;
      end
    end
    first = capture || !s.aided;
    if (a_index >= 0) begin
      entry_doppler(work[a_index], p, predicted, doppler_a, rate_a);
      if (first) s.aid_ref = doppler_a;
      term_a = doppler_a - s.aid_ref;
      if (a_index + 1 < count && seen[a_index+1]) begin
        b_valid = 1'b1;
        entry_doppler(work[a_index+1], p, predicted, doppler_b, rate_b);
        term_b = doppler_b - s.aid_ref;
      end
      s.aided = 1'b1;
    end else begin
      s.aided = 1'b0;
    end

    code_words(p, s, term_a, code_doppler, e.car_value, e.code_value);
    if (capture) begin
      `YF_CHECK(term_a == 0, "set A term is 0 at a capture");
      s.car_base = (sx32(it.car_freq) - sx32(p.car_if)) * 65536 - term_a;
      s.code_base = (sx32(it.code_rate) - sx32(p.code_nom)) * 65536;
      code_words(p, s, term_a, code_doppler, e.car_value, e.code_value);
    end
    if (b_valid) begin
      code_words(p, s, term_b, code_doppler_b, car_value_b, code_value_b);
      saturate(car_value_b + s.car_residue, p.car_min, p.car_max, car_word_b, car_residue_b, car_sat_b);
      saturate(code_value_b + s.code_residue, p.code_min, p.code_max, code_word_b, code_residue_b, code_sat_b);
    end

    car_total = e.car_value + s.car_residue;
    code_total = e.code_value + s.code_residue;
    e.car_total = car_total;
    e.code_total = code_total;
    saturate(car_total, p.car_min, p.car_max, car_word, s.car_residue, car_sat);
    saturate(code_total, p.code_min, p.code_max, code_word, s.code_residue, code_sat);

    e.channel = c;
    e.a_aided = a_index >= 0;
    e.pend_valid = !it.dflags.final_dump;
    e.pend = '0;
    e.pend.channel = it.channel;
    e.pend.gen = it.gen;
    e.pend.target = it.seq + 1'b1;
    e.pend.set_a.car_freq = car_word;
    e.pend.set_a.car_rate = a_index >= 0 ? rate_a : p.car_rate;
    e.pend.set_a.code_rate = code_word;
    e.pend.set_a.phase_step = kalman ? filt.phase_step : '0;
    e.pend.sat = car_sat || code_sat || car_sat_b || code_sat_b || filter_sat;
    e.pend.cn0 = s.cn0;
    if (b_valid) begin
      e.pend.b_valid = 1'b1;
      e.pend.b_stamp = work[a_index+1].stamp;
      e.pend.set_b.car_freq = car_word_b;
      e.pend.set_b.car_rate = rate_b;
      e.pend.set_b.code_rate = code_word_b;
      e.pend.set_b.phase_step = e.pend.set_a.phase_step;
    end
    e.commit_valid = !repeat_latest && (it.dflags.final_dump || starts || reconfigures);
    e.commit.channel = it.channel;
    e.commit.epoch_time = it.epoch_time;
    e.commit.kind = it.dflags.final_dump ? DONE_STOP : starts ? DONE_START : DONE_COMMIT;
    e.record = update && !repeat_latest;
    e.words = record_words(it, res, kalman ? filt : '0, e.pend);

    s.gen = it.gen;
    s.active = !it.dflags.final_dump;
    s.predicted = predicted;
    s.epoch = time_of(it.epoch_time);
    if (it.dflags.final_dump) queue_count[c] = 0;
    chans[c] = s;
    return e;
  endfunction

  // The reference for one AIDING command, taken after any item accepted in the
  // same cycle. The lanes' flags are those of the command's cycle.
  function automatic void command(cmd_words_t w, logic [63:0] now);
    int unsigned c = int'(w[0][14:8]);
    entry_t en;
    bit visible;
    int drop = 0;
    bit running = lane_running[c];
    wide_t period = wide_t'(params[c][lane_gen[c]].period);
    en.stamp = {w[5], w[4]};
    en.arrival = now;
    en.range_rate = w[1];
    en.range_acc = w[2];
    en.seen = 1'b0;
    rsp_expected = 1'b1;
    rsp_ok = 1'b0;
    // drop what is older than the newest entry stamped more than AGE and taken more than
    // PERIOD + AGE windows ago, for a running channel only
    for (int i = 0; running && i < queue_count[c]; i++) begin
      if (time_of(now) - time_of(queue[c][i].stamp) > wide_t'(AGE) &&
          time_of(now) - time_of(queue[c][i].arrival) > period + wide_t'(AGE)) begin
        drop = i;
      end
    end
    for (int i = 0; i + drop < queue_count[c]; i++) queue[c][i] = queue[c][i+drop];
    queue_count[c] -= drop;
    if (!running) begin
      rsp_reason = REJ_NOT_RUNNING;
      aid_not_running++;
    end else if (queue_count[c] > 0 && time_of(en.stamp) <= time_of(queue[c][queue_count[c]-1].stamp) + wide_t'(LEAD)) begin
      rsp_reason = REJ_AID_ORDER;
      aid_order++;
    end else if (queue_count[c] == QUEUE) begin
      rsp_reason = REJ_AID_FULL;
      aid_full++;
    end else begin
      rsp_ok = 1'b1;
      rsp_reason = '0;
      aid_taken++;
      queue[c][queue_count[c]] = en;
      queue_count[c]++;
      // Only an item of the present run is recomposed.
      visible = chans[c].active && chans[c].predicted - time_of(now) > wide_t'(LEAD);
      if (visible) begin
        aid_recomposed++;
        repeat_channel = int'(c);
        command_work = 1'b1;
      end
    end
  endfunction

  // SCOREBOARD
  always @(posedge clk) begin
    if (rst_n) begin
      // An item taken in the cycle of a command is composed before it, and
      // the command's recomposition after both. One call of the reference
      // keeps the simulation build small.
      sb_cycle++;
      if (unit_valid && burst_on && upd_valid && upd_ready && burst_taken == BURST_TAKE - 1) begin
        aligned_commands++;
      end
      if (burst_on && upd_valid && upd_ready) burst_taken++;
      repeat_channel = -1;
      for (int job = 0; job < 2; job++) begin
        automatic bit upd_take = upd_valid && upd_ready;
        automatic bit take = job == 0 ? upd_take || (epoch_valid && epoch_ready) : repeat_channel >= 0;
        if (take) begin
          automatic item_t it = '0;
          if (job == 1) it.channel = ch_t'(repeat_channel);
          else it = upd_take ? upd_item : epoch_item;
          accept(it, (job == 0 && upd_take) ? upd_res : '0, (job == 0 && upd_take) ? upd_filter : '0,
                 job == 0 && upd_take, job == 1);
        end
        if (job == 0 && unit_valid) begin
          command(unit_words, window_time);
          presented_at = sb_cycle;
        end
      end
      if (unit_rsp_valid) begin
        `YF_CHECK(rsp_expected, "answer with no command");
        `YF_CHECK_EQ(unit_rsp_ok, rsp_ok, "command answer");
        `YF_CHECK_EQ(unit_rsp_reason, rsp_reason, "reject reason");
        `YF_CHECK_EQ(sb_cycle - presented_at, 64'(ANSWER_CYCLES), "cycles from the command to its answer");
        `YF_CHECK(!command_work, "the command's recomposition is written before its answer");
        answers_timed++;
        rsp_expected = 1'b0;
        last_rsp_ok = unit_rsp_ok;
        last_rsp_reason = unit_rsp_reason;
      end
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
        if (!expected_pend.exists(int'(pend.channel)) || expected_pend[int'(pend.channel)].size() == 0) begin
          `YF_CHECK(0, $sformatf("pending update of channel %0d with no job", pend.channel));
        end else begin
          automatic expect_t e = expected_pend[int'(pend.channel)].pop_front();
          pends_waiting--;
          if (e.from_command) begin
            command_work = 1'b0;
            if (sb_cycle - presented_at > work_cycles_max) work_cycles_max = sb_cycle - presented_at;
          end
          `YF_CHECK_EQ(pend, e.pend, $sformatf("pending update of channel %0d", e.channel));
          final_pend[int'(pend.channel) * 65536 + int'(pend.target)] = pend;
          pend_log[int'(pend.channel)].push_back(pend);
          if (pend.b_valid) b_sets++;
          if (e.a_aided) a_sets++;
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
          rec_flat[beat*128+:128] = rec.data;
          if (beat == 7) begin
            rec_seen[expected_rec[0].channel * 65536 + int'(expected_rec[0].pend.target)] = rec_flat;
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

  function automatic void accept(item_t it, loop_result_t res, filter_result_t filt, bit update,
                                 bit repeat_latest);
    expect_t e;
    e = compose(it, res, filt, update, repeat_latest);
    if (repeat_latest) begin
      e.from_command = 1'b1;
      expect_pend(e);
      return;
    end
    `YF_CHECK(!busy[int'(it.channel)], "one item per channel in the composer");
    busy[int'(it.channel)] = 1'b1;
    expected.push_back(e);
    if (e.pend_valid) expect_pend(e);
    if (e.commit_valid) expected_commit.push_back(e);
    if (e.record) expected_rec.push_back(e);
    last_accepted = e;
    items_in++;
    // The recomposition for the entries that arrived after the epoch is the channel's next job.
    if (late_repeat) begin
      expect_pend(compose(it, res, filt, update, 1'b1));
      late_repeats_made++;
    end
  endfunction

  // A channel's pending updates come in the order of its jobs. Those of different channels
  // follow the composer's pipeline, which the reference does not model.
  function automatic void expect_pend(expect_t e);
    expected_pend[e.channel].push_back(e);
    pends_waiting++;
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

  // A write of the lane's CAR_RATE sets the composer's too.
  task automatic write_lane_rate(int unsigned channel, bit bank, logic [31:0] value);
    @(negedge clk);
    prm_valid = 1'b1;
    prm = '{channel: ch_t'(channel), bank: bank, addr: {8'h00, 8'h09}, data: value};
    params[channel][bank].car_rate = value;
    @(negedge clk);
    prm_valid = 1'b0;
  endtask

  task automatic write_kalman_mode(int unsigned channel, bit bank, bit mode);
    @(negedge clk);
    prm_valid = 1'b1;
    prm = '{channel: ch_t'(channel), bank: bank, addr: {8'h04, 8'h00}, data: {31'd0, mode}};
    kalman_bank[channel][bank] = mode;
    @(negedge clk);
    prm_valid = 1'b0;
  endtask

  task automatic set_params(int unsigned channel, bit bank, params_t p);
    logic [31:0] words[PRM_WORDS] = '{p.ctrl, p.car_if, p.code_nom, p.ratio, p.car_min, p.car_max, p.code_min,
                                      p.code_max, p.car_rate, p.aid_scale, p.aid_acc_scale, p.period};
    params[channel][bank] = p;
    // The next commit flips to the bank that is not active and makes the generation of that
    // bank, so its flags are this bank's.
    if (!chans[channel].active || bank != chans[channel].gen) recapture[2*channel+bank] = p.ctrl[1];
    for (int word = 0; word < PRM_WORDS; word++) write_param(channel, bank, word, words[word]);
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
    p.aid_scale = 32'd2524430000;
    p.aid_acc_scale = 32'd17647000;
    p.period = 32'd75000;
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
    p.aid_scale = $urandom;
    p.aid_acc_scale = $urandom;
    p.period = $urandom_range(1000, 200);
    return p;
  endfunction

  function automatic item_t random_item(int unsigned channel, bit update);
    item_t it;
    it = '0;
    it.channel = ch_t'(channel);
    it.kind = update ? ITEM_UPDATE : ITEM_EPOCH;
    it.dflags = dump_flags_t'($urandom);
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

  // A lane sets the running flag at a start and clears it at the final epoch, before either item
  // reaches the composer, and its generation bit is that of its items.
  function automatic void lane_sees(item_t it);
    if (!lane_auto) return;
    if (it.dflags.final_dump) lane_running[int'(it.channel)] = 1'b0;
    else if (it.dflags.start) lane_running[int'(it.channel)] = 1'b1;
    lane_gen[int'(it.channel)] = it.gen;
  endfunction

  // Offers one item and waits for its acceptance. The composer never holds two
  // items of one channel, as the scheduler guarantees.
  task automatic offer(item_t it, loop_result_t res, bit update, filter_result_t filt = '0);
    while (busy[int'(it.channel)]) @(negedge clk);
    @(negedge clk);
    lane_sees(it);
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
    while (expected.size() != 0 || expected_rec.size() != 0 || pends_waiting != 0 || rsp_expected) begin
      @(posedge clk);
    end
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
    read_reg(REG_AID_TAKEN, value);
    `YF_CHECK_EQ(value, aid_taken, "AID_TAKEN");
    read_reg(REG_AID_LATE, value);
    `YF_CHECK_EQ(value, aid_late, "AID_LATE");
    read_reg(REG_AID_RECOMPOSED, value);
    `YF_CHECK_EQ(value, aid_recomposed, "AID_RECOMPOSED");
    read_reg(REG_AID_ORDER, value);
    `YF_CHECK_EQ(value, aid_order, "AID_ORDER");
    read_reg(REG_AID_FULL, value);
    `YF_CHECK_EQ(value, aid_full, "AID_FULL");
    read_reg(REG_AID_NOT_RUNNING, value);
    `YF_CHECK_EQ(value, aid_not_running, "AID_NOT_RUNNING");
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
    // K = floor(5000 * 2^8 * RATIO / 2^24) = 212,781, 3 words and a fraction
    `YF_CHECK_EQ(last_pend.set_a.code_rate, 32'h037D_FF00 - 32'd700 + 32'd3,
                 "update start adds the code loop output and the code share of the carrier one");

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
      write_lane_rate(c, 0, 32'h0001_0000 + 32'(c));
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
    lane_sees(it);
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
    check_words(32'h1000_0000 + 32'd5000, 32'h0380_0000, 32'h0100_0000, "into Kalman mode, code loop term cleared");
    kalman_item(21, 1'b0, step_filter(-3 * 65536, -32'sh0010_0000));
    check_words(32'h1000_0000 + 32'd4997, 32'h0380_0000, -32'sh0010_0000, "filter step");
    `YF_CHECK_EQ(rec_word(21), -32'sd196608, "Kalman record word 21");

    scalar_item(21, 1'b0, -20000, 9);
    check_words(32'h1000_0000 + 32'd4997, 32'h0380_0000 + 32'd9, 32'd0, "out of Kalman mode, no step");
    scalar_item(21, 1'b0, -19990, 9);
    check_words(32'h1000_0000 + 32'd5007, 32'h0380_0000 + 32'd9, 32'd0, "loop output change after the switch");

    kalman_item(21, 1'b0, step_filter(2 * 65536, 0));
    check_words(32'h1000_0000 + 32'd5009, 32'h0380_0000, 32'd0, "Kalman mode again");
    scalar_item(21, 1'b0, 123, 0);
    check_words(32'h1000_0000 + 32'd5009, 32'h0380_0000, 32'd0, "scalar mode again");

    // epoch items keep the words in both modes
    it = random_item(21, 1'b0);
    it.gen = 1'b0;
    offer(it, '0, 1'b0);
    drain();
    check_words(32'h1000_0000 + 32'd5009, 32'h0380_0000, 32'd0, "epoch item");
  endtask

  task automatic epoch_of(int unsigned channel, bit gen);
    item_t it = random_item(channel, 1'b0);
    it.gen = gen;
    offer(it, '0, 1'b0);
    drain();
  endtask

  // A flip from a scalar bank into a Kalman bank without a capture. The first item of the new
  // generation already composes without Lk, and a flip between scalar banks keeps it.
  task automatic kalman_entry_test();
    localparam logic [31:0] CAR = 32'h1000_0000;
    localparam logic [31:0] CODE = 32'h0380_0000;
    params_t p = gps_params(1'b1, 1'b0);
    p.ratio = 32'h8000_0000;
    set_params(24, 0, p);
    write_kalman_mode(24, 0, 1'b0);
    start_channel(24, CAR, CODE);

    // Lc of 100 gives 50 units of code Doppler
    scalar_item(24, 1'b0, 100, 5);
    check_words(CAR + 32'd100, CODE + 32'd55, 32'd0, "scalar");
    epoch_of(24, 1'b0);
    check_words(CAR + 32'd100, CODE + 32'd55, 32'd0, "scalar epoch item");

    // into Kalman mode, reload filter alone
    set_params(24, 1, p);
    write_kalman_mode(24, 1, 1'b1);
    epoch_of(24, 1'b1);
    `YF_CHECK_EQ(last_commit.kind, DONE_COMMIT, "flip completes");
    check_words(CAR + 32'd100, CODE + 32'd50, 32'd0, "first item of the Kalman bank");
    epoch_of(24, 1'b1);
    check_words(CAR + 32'd100, CODE + 32'd50, 32'd0, "second epoch item");
    kalman_item(24, 1'b1, step_filter(4 * 65536, 0));
    check_words(CAR + 32'd104, CODE + 32'd52, 32'd0, "first Kalman update");
    epoch_of(24, 1'b1);
    check_words(CAR + 32'd104, CODE + 32'd52, 32'd0, "Kalman epoch item");

    // out of Kalman mode, then a flip between scalar banks
    set_params(24, 0, p);
    epoch_of(24, 1'b0);
    check_words(CAR + 32'd104, CODE + 32'd52, 32'd0, "first item of the scalar bank");
    scalar_item(24, 1'b0, 100, 3);
    check_words(CAR + 32'd104, CODE + 32'd55, 32'd0, "first scalar update");
    set_params(24, 1, p);
    write_kalman_mode(24, 1, 1'b0);
    epoch_of(24, 1'b1);
    check_words(CAR + 32'd104, CODE + 32'd55, 32'd0, "scalar flip keeps Lk");

    // random items, each update in the mode of its bank
    for (int c = 0; c < 4; c++) begin
      set_params(c, 0, random_params());
      write_kalman_mode(c, 0, 1'b0);
    end
    for (int i = 0; i < 2000; i++) begin
      automatic int unsigned c = $urandom_range(3);
      automatic bit update = $urandom_range(2) != 0;
      automatic item_t it = random_item(c, update);
      automatic filter_result_t f = '0;
      it.gen = chans[c].gen;
      if ($urandom_range(19) == 0) begin
        set_params(c, !chans[c].gen, random_params());
        write_kalman_mode(c, !chans[c].gen, 1'($urandom_range(1)));
        it.gen = !chans[c].gen;
      end
      if (update && kalman_bank[c][it.gen]) f = random_filter(32'h0004_0000);
      offer(it, random_result(32'h0100_0000), update, f);
    end
  endtask

  // Fk driven past 2^49 and back. Each scalar item after a Kalman item moves almost 2^48 into
  // Fk, and a scalar item after a scalar one moves Lc back without touching Fk.
  task automatic kalman_limit_test();
    params_t p = gps_params(1'b0, 1'b0);
    set_params(23, 0, p);
    start_channel(23, 32'h1000_0000, 32'h0380_0000);
    for (int round = 0; round < 2; round++) begin
      scalar_item(23, 1'b0, 32'h7FFF_FFFF, 0);
      kalman_item(23, 1'b0, step_filter(0, 0));
      scalar_item(23, 1'b0, -32'sh8000_0000, 0);
    end
    kalman_item(23, 1'b0, step_filter(32'h7FFF_FFFF, 0));
    `YF_CHECK(last_pend.sat, "clamped Fk marks the pending update");
    `YF_CHECK(rec_word(0)[27], "clamped Fk marks the record");
    kalman_item(23, 1'b0, step_filter(32'h7FFF_FFFF, 0));
    `YF_CHECK(last_pend.sat, "Fk stays clamped");
    // back down by almost 2^48 twice, so the word leaves its limit again
    for (int round = 0; round < 2; round++) begin
      kalman_item(23, 1'b0, step_filter(0, 0));
      scalar_item(23, 1'b0, 32'h7FFF_FFFF, 0);
      scalar_item(23, 1'b0, -32'sh8000_0000, 0);
    end
    `YF_CHECK(!last_pend.sat, "Fk back inside the word's range");
    `YF_CHECK(fk_clamps == 2, $sformatf("%0d clamps of Fk", fk_clamps));

    // the negative limit
    start_channel(23, 32'h1000_0000, 32'h0380_0000);
    for (int round = 0; round < 2; round++) begin
      scalar_item(23, 1'b0, -32'sh8000_0000, 0);
      kalman_item(23, 1'b0, step_filter(0, 0));
      scalar_item(23, 1'b0, 32'h7FFF_FFFF, 0);
    end
    kalman_item(23, 1'b0, step_filter(-32'sh8000_0000, 0));
    `YF_CHECK(last_pend.sat, "clamped negative Fk marks the pending update");
    `YF_CHECK(fk_clamps == 3, $sformatf("%0d clamps of Fk", fk_clamps));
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
    check_words(32'h1000_0000, 32'h0380_0000, 32'd0, "code Doppler back to zero, code loop term cleared");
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

  // AIDING
  // Scales that make the hand checks simple: D0 = -rr * 2^14 and R = -acc.
  localparam logic [31:0] UNIT_SCALE = 32'h8000_0000;
  localparam logic [31:0] UNIT_ACC_SCALE = 32'h0400_0000;
  localparam logic [31:0] CAR_START = 32'h1000_0000;
  localparam logic [31:0] CODE_START = 32'h0380_0000;

  function automatic params_t aid_params(logic [31:0] period);
    params_t p = gps_params(1'b1, 1'b0);
    p.aid_scale = UNIT_SCALE;
    p.aid_acc_scale = UNIT_ACC_SCALE;
    p.period = period;
    return p;
  endfunction

  // The directed aiding tests are lists of steps, each an item or a command
  // with the checks that follow it, run by one loop after the test has built
  // them. One loop keeps the simulation build small.
  localparam int CHECK_ANSWER = 1;
  localparam int CHECK_A = 2;  // set A carrier and rate words
  localparam int CHECK_CODE = 4;  // set A code word
  localparam int CHECK_B = 8;  // b_valid, and the stamp when valid
  localparam int CHECK_B_WORDS = 16;  // set B carrier and code words
  localparam int CHECK_B_RATE = 32;
  localparam int CHECK_TARGET = 64;
  localparam int CHECK_COUNTS = 128;  // recompositions and late entries so far

  typedef struct {
    bit          command;
    bit          lane;  // the lane's flags change
    bit          running;
    bit          held;  // an item offered after the commands that followed its epoch
    int unsigned channel;
    logic [63:0] time_stamp;  // epoch time of an item, receiver time of a command
    int          seq;
    bit          update;
    bit          start;
    bit          final_dump;
    int          car_corr;
    int          code_corr;
    bit          gen;
    bit          kalman;
    int          freq_step;  // filter step in carrier words
    int          range_rate;
    int          range_acc;
    logic [63:0] stamp;
    int          check;
    bit          ok;
    logic [7:0]  reason;
    logic [31:0] car;
    logic [31:0] code;
    logic [31:0] rate;
    bit          b_valid;
    logic [63:0] b_stamp;
    logic [31:0] b_car;
    logic [31:0] b_code;
    logic [31:0] b_rate;
    logic [15:0] target;
    int          recomposed;
    int          late;
    string       what;
  } step_t;

  step_t steps[$];
  step_t step;
  bit    step_open = 1'b0;
  bit    steady = 1'b0;  // items without random fields, so that the records of two runs compare
  logic [8:0] answers[$];  // ok and reason of each command step

  function automatic void close_step();
    if (step_open) steps.push_back(step);
    step_open = 1'b0;
  endfunction

  function automatic void item(int unsigned channel, logic [63:0] epoch_time, int seq, bit update = 1'b0,
                               bit start = 1'b0, bit final_dump = 1'b0, int car_corr = 0);
    close_step();
    step = '{default: 0, what: ""};
    step.channel = channel;
    step.time_stamp = epoch_time;
    step.seq = seq;
    step.update = update;
    step.start = start;
    step.final_dump = final_dump;
    step.car_corr = car_corr;
    step_open = 1'b1;
  endfunction

  function automatic void loop_step(int unsigned channel, logic [63:0] epoch_time, int seq, int car_corr,
                                    int code_corr, bit start = 1'b0, bit gen = 1'b0);
    item(channel, epoch_time, seq, 1'b1, start, 1'b0, car_corr);
    step.code_corr = code_corr;
    step.gen = gen;
  endfunction

  function automatic void filter_step(int unsigned channel, logic [63:0] epoch_time, int seq, int freq_step,
                                      bit start = 1'b0, bit gen = 1'b0);
    item(channel, epoch_time, seq, 1'b1, start);
    step.kalman = 1'b1;
    step.freq_step = freq_step;
    step.gen = gen;
  endfunction

  function automatic void command_step(int unsigned channel, int range_rate, int range_acc, logic [63:0] stamp,
                                       logic [63:0] now);
    close_step();
    step = '{default: 0, what: ""};
    step.command = 1'b1;
    step.channel = channel;
    step.time_stamp = now;
    step.range_rate = range_rate;
    step.range_acc = range_acc;
    step.stamp = stamp;
    step_open = 1'b1;
  endfunction

  // The lane's start pass sets the running flag, and its final pass clears it.
  function automatic void lane_step(int unsigned channel, bit running, bit gen, logic [63:0] now);
    close_step();
    step = '{default: 0, what: ""};
    step.lane = 1'b1;
    step.channel = channel;
    step.running = running;
    step.gen = gen;
    step.time_stamp = now;
    step_open = 1'b1;
  endfunction

  function automatic void hold_item();
    step.held = 1'b1;
  endfunction

  function automatic void want_answer(bit ok, logic [7:0] reason, string what);
    step.check |= CHECK_ANSWER;
    step.ok = ok;
    step.reason = reason;
    step.what = what;
  endfunction

  function automatic void want_a(logic [31:0] car, logic [31:0] rate, string what);
    step.check |= CHECK_A;
    step.car = car;
    step.rate = rate;
    step.what = what;
  endfunction

  function automatic void want_code(logic [31:0] code);
    step.check |= CHECK_CODE;
    step.code = code;
  endfunction

  function automatic void want_b(bit b_valid, logic [63:0] b_stamp = '0);
    step.check |= CHECK_B;
    step.b_valid = b_valid;
    step.b_stamp = b_stamp;
  endfunction

  function automatic void want_b_words(logic [31:0] car, logic [31:0] code);
    step.check |= CHECK_B_WORDS;
    step.b_car = car;
    step.b_code = code;
  endfunction

  function automatic void want_b_rate(logic [31:0] rate);
    step.check |= CHECK_B_RATE;
    step.b_rate = rate;
  endfunction

  function automatic void want_target(logic [15:0] target);
    step.check |= CHECK_TARGET;
    step.target = target;
  endfunction

  function automatic void want_counts(int recomposed, int late, string what);
    step.check |= CHECK_COUNTS;
    step.recomposed = recomposed;
    step.late = late;
    step.what = what;
  endfunction

  function automatic void check_step(step_t st);
    string what = st.what;
    if ((st.check & CHECK_ANSWER) != 0) begin
      `YF_CHECK_EQ(last_rsp_ok, st.ok, {what, ": accepted"});
      if (!st.ok) `YF_CHECK_EQ(last_rsp_reason, st.reason, {what, ": reason"});
    end
    if ((st.check & CHECK_A) != 0) begin
      `YF_CHECK_EQ(last_pend.set_a.car_freq, st.car, {what, ": set A carrier word"});
      `YF_CHECK_EQ(last_pend.set_a.car_rate, st.rate, {what, ": set A rate word"});
    end
    if ((st.check & CHECK_CODE) != 0) `YF_CHECK_EQ(last_pend.set_a.code_rate, st.code, {what, ": set A code word"});
    if ((st.check & CHECK_B) != 0) begin
      `YF_CHECK_EQ(last_pend.b_valid, st.b_valid, {what, ": b_valid"});
      if (st.b_valid) `YF_CHECK_EQ(last_pend.b_stamp, st.b_stamp, {what, ": b_stamp"});
    end
    if ((st.check & CHECK_B_WORDS) != 0) begin
      `YF_CHECK_EQ(last_pend.set_b.car_freq, st.b_car, {what, ": set B carrier word"});
      `YF_CHECK_EQ(last_pend.set_b.code_rate, st.b_code, {what, ": set B code word"});
    end
    if ((st.check & CHECK_B_RATE) != 0) `YF_CHECK_EQ(last_pend.set_b.car_rate, st.b_rate, {what, ": set B rate word"});
    if ((st.check & CHECK_TARGET) != 0) `YF_CHECK_EQ(last_pend.target, st.target, {what, ": target"});
    if ((st.check & CHECK_COUNTS) != 0) begin
      `YF_CHECK_EQ(aid_recomposed, st.recomposed, {what, ": recompositions"});
      `YF_CHECK_EQ(aid_late, st.late, {what, ": late entries"});
    end
  endfunction

  task automatic run_steps();
    close_step();
    foreach (steps[index]) begin
      automatic step_t st = steps[index];
      if (st.lane) begin
        @(negedge clk);
        window_time = st.time_stamp;
        lane_running[st.channel] = st.running;
        lane_gen[st.channel] = st.gen;
      end else if (st.command) begin
        @(negedge clk);
        window_time = st.time_stamp;
        unit_words = '0;
        unit_words[0] = {16'd0, 8'(st.channel), OP_AIDING};
        unit_words[1] = st.range_rate;
        unit_words[2] = st.range_acc;
        unit_words[4] = st.stamp[31:0];
        unit_words[5] = st.stamp[63:32];
        unit_valid = 1'b1;
        @(negedge clk);
        unit_valid = 1'b0;
        while (rsp_expected) @(negedge clk);
        answers.push_back({last_rsp_ok, last_rsp_reason});
      end else begin
        automatic item_t it = steady ? '0 : random_item(st.channel, st.update);
        automatic loop_result_t res = steady ? '0 : random_result(0);
        automatic filter_result_t filt = st.kalman ? step_filter(st.freq_step * 65536, 0) : '0;
        it.channel = ch_t'(st.channel);
        it.kind = st.update ? ITEM_UPDATE : ITEM_EPOCH;
        it.gen = st.gen;
        it.epoch_time = st.time_stamp;
        it.seq = 16'(st.seq);
        it.dflags.start = st.start;
        it.dflags.final_dump = st.final_dump;
        it.car_freq = CAR_START;
        it.code_rate = CODE_START;
        res.car_corr = st.car_corr;
        res.code_corr = st.code_corr;
        if (!st.held) window_time = st.time_stamp;
        offer(it, res, st.update, filt);
      end
      drain();
      check_step(st);
    end
    steps.delete();
  endtask

  // With RATIO 2,788,953 and CTRL[0] set, a carrier step of -100 words is a
  // code Doppler of floor(-100 * 2^8 * RATIO / 2^24) = -4,256 (2^-48 chip
  // per sample), -200 words give -8,512, -300 give -12,767 and -400 give
  // -17,023.
  task automatic exact_test();
    set_params(30, 0, aid_params(1000));
    item(30, 10_000, 0, 1'b0, 1'b1);
    want_a(CAR_START, 32'h1234, "unaided start");
    want_code(CODE_START);
    // the first entry, recomposed, keeps the words and brings its rate word
    command_step(30, 400, 0, 10_500, 10_100);
    want_answer(1'b1, 0, "first entry");
    want_a(CAR_START, 32'd0, "first activation keeps the words");
    want_code(CODE_START);
    want_b(1'b0);
    // stamped exactly at the predicted epoch: set B with that stamp
    command_step(30, 800, 0, 11_000, 10_200);
    want_answer(1'b1, 0, "entry at the epoch");
    want_a(CAR_START, 32'd0, "set A keeps the first entry");
    want_b(1'b1, 11_000);
    want_b_words(CAR_START - 32'd100, CODE_START - 32'd1);
    want_target(16'd1);
    // the next epoch takes it as set A and retires the first entry
    item(30, 11_000, 1);
    want_a(CAR_START - 32'd100, 32'd0, "entry at the epoch as set A");
    want_code(CODE_START - 32'd1);
    want_b(1'b0);
    item(30, 12_000, 2);
    want_a(CAR_START - 32'd100, 32'd0, "code residue carried");
    want_code(CODE_START);
  endtask

  // CODE RATE IN KALMAN MODE
  // RATIO 1/2 makes every code share half the carrier words, and with the unit
  // scales an entry of range rate -4n adds n carrier words. The code words are
  // the captured rate, plus half the carrier words moved since the capture,
  // plus the code loop output in scalar mode only.
  function automatic params_t half_params(logic [31:0] code_nom);
    params_t p = aid_params(1000);
    p.ratio = 32'h8000_0000;
    p.code_nom = code_nom;
    return p;
  endfunction

  task automatic kalman_code_rate_test();
    params_t p = half_params(32'h037E_0000);
    set_params(40, 0, p);

    // scalar start, whose first carrier correction reaches the code too
    loop_step(40, 10_000, 0, 200, -30, 1'b1);
    want_a(CAR_START + 32'd200, 32'h1234, "scalar start");
    want_code(CODE_START + 32'd100 - 32'd30);
    command_step(40, 0, 0, 10_500, 10_100);
    want_answer(1'b1, 0, "first entry");
    want_a(CAR_START + 32'd200, 32'd0, "first activation keeps the words");
    want_code(CODE_START + 32'd100 - 32'd30);
    loop_step(40, 11_000, 1, 240, -26);
    want_a(CAR_START + 32'd240, 32'd0, "scalar item");
    want_code(CODE_START + 32'd120 - 32'd26);

    // into Kalman mode, where the DLL output leaves the code word
    filter_step(40, 12_000, 2, 16);
    want_a(CAR_START + 32'd256, 32'd0, "into Kalman mode");
    want_code(CODE_START + 32'd128);
    command_step(40, -800, 0, 12_500, 12_100);
    want_answer(1'b1, 0, "entry in Kalman mode");
    want_a(CAR_START + 32'd456, 32'd0, "aiding in Kalman mode");
    want_code(CODE_START + 32'd228);
    for (int k = 0; k < 6; k++) begin
      filter_step(40, 13_000 + 1_000 * k, 3 + k, 0);
      want_a(CAR_START + 32'd456, 32'd0, "Kalman mode without steps");
      want_code(CODE_START + 32'd228);
    end
    command_step(40, -1600, 0, 18_500, 18_100);
    want_answer(1'b1, 0, "second entry in Kalman mode");
    want_a(CAR_START + 32'd656, 32'd0, "aiding change in Kalman mode");
    want_code(CODE_START + 32'd328);

    // out of Kalman mode, the DLL's first output on top of the Kalman rate
    loop_step(40, 19_000, 9, 250, 3);
    want_a(CAR_START + 32'd656, 32'd0, "out of Kalman mode");
    want_code(CODE_START + 32'd331);
    loop_step(40, 20_000, 10, 260, 5);
    want_a(CAR_START + 32'd666, 32'd0, "scalar after Kalman mode");
    want_code(CODE_START + 32'd338);
    run_steps();

    // start in Kalman mode, and a flip to a Kalman bank with another nominal
    // rate and RATIO 1/4 that keeps the filter
    set_params(41, 0, p);
    filter_step(41, 30_000, 0, 40, 1'b1);
    want_a(CAR_START + 32'd40, 32'h1234, "Kalman start");
    want_code(CODE_START + 32'd20);
    filter_step(41, 31_000, 1, 8);
    want_a(CAR_START + 32'd48, 32'h1234, "Kalman item");
    want_code(CODE_START + 32'd24);
    run_steps();
    p = half_params(32'h037E_0100);
    p.ratio = 32'h4000_0000;
    set_params(41, 1, p);
    filter_step(41, 32_000, 2, 0, 1'b0, 1'b1);
    want_a(CAR_START + 32'd48, 32'h1234, "flip that keeps the filter");
    want_code(CODE_START + 32'h100 + 32'd12);
    filter_step(41, 33_000, 3, 4, 1'b0, 1'b1);
    want_a(CAR_START + 32'd52, 32'h1234, "Kalman item after the flip");
    want_code(CODE_START + 32'h100 + 32'd13);
  endtask

  task automatic ahead_test();
    set_params(31, 0, aid_params(1000));
    item(31, 5_000, 0, 1'b0, 1'b1);
    command_step(31, 400, 0, 5_100, 5_200);
    command_step(31, 1200, 0, 9_500, 5_300);
    want_a(CAR_START, 32'd0, "first entry");
    want_b(1'b1, 9_500);
    want_b_words(CAR_START - 32'd200, CODE_START - 32'd1);
    for (int k = 1; k < 4; k++) begin
      item(31, 64'(5_000 + 1_000 * k), k);
      want_a(CAR_START, 32'd0, "before the far stamp");
      want_code(CODE_START);
      want_b(1'b1, 9_500);
    end
    item(31, 9_000, 4);
    want_a(CAR_START - 32'd200, 32'd0, "far entry as set A");
    want_code(CODE_START - 32'd1);
    want_b(1'b0);
  endtask

  // Entries every half period. Two entries stamped before the same predicted
  // epoch leave the newer as set A.
  task automatic two_test();
    set_params(32, 0, aid_params(1000));
    item(32, 20_000, 0, 1'b0, 1'b1);
    command_step(32, 0, 0, 20_100, 20_050);
    command_step(32, 400, 0, 20_600, 20_060);
    command_step(32, 800, 0, 20_970, 20_070);
    // the start's first activation takes the newest entry before P - 64 as
    // its reference, so the words stay
    want_a(CAR_START, 32'd0, "newest entry before P - 64 is set A");
    want_code(CODE_START);
    want_b(1'b1, 20_970);
    want_b_words(CAR_START - 32'd100, CODE_START - 32'd1);
    item(32, 21_000, 1);
    want_a(CAR_START - 32'd100, 32'd0, "set B entry as set A");
    want_code(CODE_START - 32'd1);
    command_step(32, 1200, 0, 21_250, 21_100);
    command_step(32, 1600, 0, 21_750, 21_200);
    command_step(32, 2000, 0, 22_250, 21_300);
    want_a(CAR_START - 32'd300, 32'd0, "second entry of the period as set A");
    want_code(CODE_START - 32'd1);
    want_b(1'b1, 22_250);
    item(32, 22_000, 2);
    want_a(CAR_START - 32'd400, 32'd0, "third period");
    want_code(CODE_START);
  endtask

  task automatic reject_test();
    set_params(33, 0, aid_params(1000));
    command_step(33, 0, 0, 1_000, 10);
    want_answer(1'b0, REJ_NOT_RUNNING, "never started");
    item(33, 50_000, 0, 1'b0, 1'b1);
    command_step(33, 0, 0, 100_000, 50_010);
    want_answer(1'b1, 0, "first entry");
    command_step(33, 0, 0, 100_064, 50_020);
    want_answer(1'b0, REJ_AID_ORDER, "64 windows after the newest");
    command_step(33, 0, 0, 99_000, 50_030);
    want_answer(1'b0, REJ_AID_ORDER, "before the newest");
    command_step(33, 0, 0, 100_065, 50_040);
    want_answer(1'b1, 0, "65 windows after the newest");
    command_step(33, 0, 0, 100_200, 50_050);
    want_answer(1'b1, 0, "third entry");
    command_step(33, 0, 0, 100_300, 50_060);
    want_answer(1'b1, 0, "fourth entry");
    command_step(33, 0, 0, 100_400, 50_070);
    want_answer(1'b0, REJ_AID_FULL, "fifth entry");
    command_step(33, 0, 0, 100_310, 50_080);
    want_answer(1'b0, REJ_AID_ORDER, "order is checked before room");
    item(33, 51_000, 1, 1'b0, 1'b0, 1'b1);
    command_step(33, 0, 0, 100_500, 51_010);
    want_answer(1'b0, REJ_NOT_RUNNING, "stopped");
  endtask

  // The cut-off is P - a > 64: 65 windows recomposes, 64 does not.
  task automatic recompose_test();
    set_params(34, 0, aid_params(1000));
    item(34, 40_000, 0, 1'b0, 1'b1);
    command_step(34, 400, -65536, 40_100, 40_935);
    want_counts(1, 0, "recomposed 65 windows before P");
    want_a(CAR_START, 32'd65536, "recomposed first entry");
    // D at P grows by R * 1,000 / 2^16 = 1,000 from the reference
    item(34, 41_000, 1);
    want_a(CAR_START, 32'd65536, "ramp below one word");
    command_step(34, 800, 0, 41_500, 41_935);
    want_counts(2, 0, "recomposed again");
    want_target(16'd2);
    want_a(CAR_START - 32'd101, 32'd0, "recomposed word, -100 words and -900 below");
    item(34, 42_000, 2);
    want_a(CAR_START - 32'd100, 32'd0, "residue carried");
    command_step(34, 1200, 0, 42_500, 42_936);
    want_counts(2, 0, "not recomposed 64 windows before P, not yet seen");
    want_target(16'd3);
    item(34, 43_000, 3);
    want_a(CAR_START - 32'd200, 32'd0, "late entry one epoch later");
    want_counts(2, 1, "late when the next item sees it");
    // stamped before the latest epoch and sent early: recomposed and late
    command_step(34, 1600, 0, 42_900, 43_100);
    want_counts(3, 2, "late, stamped before the latest epoch");
  endtask

  // The first activation keeps the words of a channel whose loop has moved
  // them, and the rate word extrapolates D from the stamp to P.
  task automatic first_test();
    set_params(35, 0, aid_params(1000));
    item(35, 60_000, 0, 1'b1, 1'b1, 1'b0, 777);
    // The code shares of 777 and 900 carrier words are 33,066 and 38,300 in
    // 2^-48, so the second code word carries one word out of the residue.
    item(35, 61_000, 1, 1'b1, 1'b0, 1'b0, 900);
    want_a(CAR_START + 32'd900, 32'h1234, "loop moved the word");
    want_code(CODE_START + 32'd1);
    // D0 = 0 and R = 3 * 2^16, so D grows by 3 per window in 2^-48
    command_step(35, 0, -3 * 65536, 61_500, 61_100);
    want_a(CAR_START + 32'd900, 32'd196608, "first activation keeps the loop's word");
    want_code(CODE_START + 32'd1);
    // item k has the term 3,000 * (k - 1), and the residues carry
    item(35, 62_000, 2, 1'b1, 1'b0, 1'b0, 900);
    item(35, 63_000, 3, 1'b1, 1'b0, 1'b0, 900);
    want_a(CAR_START + 32'd900, 32'd196608, "ramp below one word");
    for (int k = 4; k < 28; k++) item(35, 64'(60_000 + 1_000 * k), k, 1'b1, 1'b0, 1'b0, 900);
    want_a(CAR_START + 32'd902, 32'd196608, "term 78,000 with the carried residue");
    item(35, 88_000, 28, 1'b1, 1'b0, 1'b0, 900);
    item(35, 89_000, 29, 1'b1, 1'b0, 1'b0, 900);
    want_a(CAR_START + 32'd901, 32'd196608, "term 84,000 with the carried residue");
    // a rate word of 2^31 clamped
    command_step(35, 0, 32'h8000_0000, 95_000, 89_100);
    want_b(1'b1, 95_000);
    want_b_rate(32'h7FFF_FFFF);
  endtask

  // Stop completion empties the queue, so a smaller stamp is taken, and a start keeps it.
  task automatic clear_test();
    set_params(36, 0, aid_params(1000));
    item(36, 70_000, 0, 1'b0, 1'b1);
    command_step(36, 0, 0, 1_000_000, 70_010);
    command_step(36, 0, 0, 2_000_000, 70_020);
    command_step(36, 0, 0, 500, 70_030);
    want_answer(1'b0, REJ_AID_ORDER, "older stamp while queued");
    item(36, 71_000, 1, 1'b0, 1'b0, 1'b1);
    item(36, 80_000, 0, 1'b0, 1'b1);
    command_step(36, 0, 0, 500, 80_010);
    want_answer(1'b1, 0, "queue emptied by the stop");
    command_step(36, 0, 0, 3_000_000, 80_020);
    item(36, 90_000, 0, 1'b0, 1'b1);
    command_step(36, 0, 0, 600, 90_010);
    want_answer(1'b0, REJ_AID_ORDER, "queue kept by a start");
  endtask

  // A PERIOD of 50 windows puts the cut-off P - 64 fourteen windows before the epoch, so an entry
  // that arrives ten windows before an epoch is seen one composition later. The epochs cross
  // 2^32 windows, where P - a borrows from the high word.
  task automatic wrap_test();
    logic [63:0] wrap = 64'h1_0000_0000;
    set_params(37, 0, aid_params(50));
    item(37, wrap - 100, 0, 1'b0, 1'b1);
    command_step(37, 400, -3 * 65536, wrap - 200, wrap - 60);
    want_answer(1'b1, 0, "entry after the cut-off");
    want_counts(0, 0, "not visible");
    item(37, wrap - 50, 1);
    want_a(CAR_START, 32'h1234, "P - a = 60 across 2^32, not seen");
    want_b(1'b0);
    want_counts(0, 0, "not seen, not counted");
    item(37, wrap, 2);
    want_a(CAR_START, 32'd196608, "P - a = 110, first activation");
    want_b(1'b0);
    want_counts(0, 1, "late when first seen");
    item(37, wrap + 50, 3);
    want_a(CAR_START, 32'd196608, "set A kept after 2^32");
  endtask

  // The stream of the design review, scaled to 1,000 windows per period: an entry every period,
  // posted 300 windows after an epoch and stamped 2,700 windows after that, exactly at the third
  // epoch on. Every entry must be taken and be set B of the item before its epoch.
  task automatic stream_test();
    set_params(38, 0, aid_params(1000));
    for (int k = 0; k < 30; k++) begin
      item(38, 64'(10_000 + 1_000 * k), k, 1'b0, k == 0);
      if (k >= 3) want_b(1'b1, 64'(11_000 + 1_000 * k));
      command_step(38, 100 * k, 0, 64'(13_000 + 1_000 * k), 64'(10_300 + 1_000 * k));
      want_answer(1'b1, 0, "stream entry");
    end
    run_steps();
    `YF_CHECK(aid_taken == 30 && aid_full == 0 && aid_order == 0, "every stream entry taken");
  endtask

  // TWO LOADS
  // One sequence on two channels. On the first every item is offered at its epoch, and on the
  // second the held items come after the commands that follow their epochs, as when other
  // channels' items hold them back. The answers and every record word but the channel field must
  // be equal, and each run is checked against the reference and by hand as well.
  logic [8:0] load_answers[2][$];

  task automatic run_load(int load);
    steady = 1'b1;
    answers.delete();
    run_steps();
    load_answers[load] = answers;
    steady = 1'b0;
  endtask

  task automatic compare_loads(int unsigned first, int records);
    `YF_CHECK_EQ(load_answers[1].size(), load_answers[0].size(), "commands of both loads");
    foreach (load_answers[0][index]) begin
      if (index < load_answers[1].size()) begin
        `YF_CHECK_EQ(load_answers[1][index], load_answers[0][index], $sformatf("answer %0d of both loads", index));
      end
    end
    for (int target = 1; target <= records; target++) begin
      automatic int early = int'(first) * 65536 + target;
      automatic int held = int'(first + 1) * 65536 + target;
      `YF_CHECK(rec_seen.exists(early) && rec_seen.exists(held), $sformatf("record %0d of both loads", target));
      if (rec_seen.exists(early) && rec_seen.exists(held)) begin
        automatic logic [1023:0] moved = rec_seen[held];
        moved[14:8] = 7'(first);
        `YF_CHECK_EQ(moved, rec_seen[early], $sformatf("record %0d of both loads", target));
      end
    end
  endtask

  // A command after the start pass and before the first item's composition is taken, and one
  // after the final pass and before the final item's composition is refused.
  task automatic running_test();
    for (int load = 0; load < 2; load++) begin
      automatic int unsigned c = 60 + load;
      automatic bit held = load == 1;
      set_params(c, 0, aid_params(1000));
      lane_auto = 1'b0;
      lane_step(c, 1'b1, 1'b0, 8_999);
      if (!held) loop_step(c, 10_000, 0, 0, 0, 1'b1);
      command_step(c, 400, 0, 10_500, 9_500);
      want_answer(1'b1, 0, "entry after the start pass");
      if (held) begin
        loop_step(c, 10_000, 0, 0, 0, 1'b1);
        hold_item();
      end
      want_a(CAR_START, 32'd0, "start item with the entry");
      want_code(CODE_START);
      loop_step(c, 11_000, 1, 0, 0);
      want_a(CAR_START, 32'd0, "entry kept as set A");
      loop_step(c, 12_000, 2, 0, 0);
      lane_step(c, 1'b0, 1'b0, 12_999);
      if (!held) item(c, 13_000, 3, 1'b1, 1'b0, 1'b1);
      command_step(c, 800, 0, 14_000, 13_050);
      want_answer(1'b0, REJ_NOT_RUNNING, "entry after the final pass");
      if (held) begin
        item(c, 13_000, 3, 1'b1, 1'b0, 1'b1);
        hold_item();
      end
      run_load(load);
      lane_auto = 1'b1;
    end
    compare_loads(60, 4);
  endtask

  // An entry taken before the start item's composition is kept, and the start item or its
  // recomposition takes it as the reference of later entries.
  task automatic early_test();
    for (int load = 0; load < 2; load++) begin
      automatic int unsigned c = 62 + load;
      automatic bit held = load == 1;
      set_params(c, 0, aid_params(1000));
      lane_auto = 1'b0;
      lane_step(c, 1'b1, 1'b0, 8_999);
      if (!held) loop_step(c, 10_000, 0, 0, 0, 1'b1);
      command_step(c, 400, 0, 10_500, 9_500);
      want_answer(1'b1, 0, "entry before the start item's composition");
      if (held) begin
        loop_step(c, 10_000, 0, 0, 0, 1'b1);
        hold_item();
      end
      want_a(CAR_START, 32'd0, "first activation keeps the words");
      want_code(CODE_START);
      command_step(c, 800, 0, 11_500, 10_100);
      want_answer(1'b1, 0, "second entry");
      want_a(CAR_START, 32'd0, "the early entry is set A");
      want_b(1'b1, 11_500);
      loop_step(c, 11_000, 1, 0, 0);
      want_a(CAR_START - 32'd100, 32'd0, "the second entry against the early one");
      want_code(CODE_START - 32'd1);
      loop_step(c, 12_000, 2, 0, 0);
      want_a(CAR_START - 32'd100, 32'd0, "code residue carried");
      want_code(CODE_START);
      run_load(load);
      lane_auto = 1'b1;
    end
    compare_loads(62, 3);
  endtask

  // The item of epoch 12,000 waits while two commands are taken. The second, at 12,300, finds the
  // entry of 12,100 stamped and taken more than 128 windows earlier, so the old drop would remove
  // the entry of 11,100, which the waiting item selects. That entry arrived 1,200 windows before
  // the command, less than PERIOD + 128 windows, so it is kept.
  task automatic waiting_test();
    for (int load = 0; load < 2; load++) begin
      automatic int unsigned c = 64 + load;
      automatic bit held = load == 1;
      set_params(c, 0, aid_params(1000));
      lane_auto = 1'b0;
      lane_step(c, 1'b1, 1'b0, 8_999);
      loop_step(c, 10_000, 0, 0, 0, 1'b1);
      command_step(c, 400, 0, 10_500, 10_100);
      want_answer(1'b1, 0, "reference entry");
      loop_step(c, 11_000, 1, 0, 0);
      want_a(CAR_START, 32'd0, "reference entry as set A");
      command_step(c, 800, 0, 11_500, 11_100);
      want_answer(1'b1, 0, "entry for the waiting item");
      want_a(CAR_START - 32'd100, 32'd0, "recomposed with the entry");
      if (!held) begin
        loop_step(c, 12_000, 2, 0, 0);
        want_a(CAR_START - 32'd100, 32'd0, "item's own set A");
      end
      command_step(c, 1200, 0, 12_050, 12_100);
      want_answer(1'b1, 0, "entry after the epoch");
      command_step(c, 1600, 0, 13_500, 12_300);
      want_answer(1'b1, 0, "entry whose take drops");
      if (held) begin
        loop_step(c, 12_000, 2, 0, 0);
        hold_item();
      end
      want_a(CAR_START - 32'd200, 32'd0, "recomposed with the entry after the epoch");
      want_b(1'b1, 13_500);
      loop_step(c, 13_000, 3, 0, 0);
      want_a(CAR_START - 32'd300, 32'd0, "next item");
      run_load(load);
      lane_auto = 1'b1;
    end
    compare_loads(64, 4);
    `YF_CHECK_EQ(rec_seen[65*65536+3][23*32+:32], CAR_START - 32'd100,
                 "record of the waiting item with its own set A");
  endtask

  // ANSWER TIME UNDER LOAD
  // One channel's items and commands run twice on two channels. In the second run 15 other
  // channels each have an entry that arrived after their epoch, and before each of the channel's
  // epochs their items come in a burst while records are held for thousands of cycles. The
  // channel's first command of the epoch comes in the cycle of the burst's fifth take, when five
  // items are in flight and each needs a recomposition for its late entry, and the rest while the
  // output is full. Every answer must come exactly ANSWER_CYCLES after its command, and the
  // channel's answers, pending updates and records must not differ between the runs.
  localparam int unsigned OTHERS = 15;
  localparam int unsigned OTHER_FIRST = 100;
  localparam int unsigned REC_HOLD = 4000;  // cycles for which the burst's records are held

  logic [63:0] latency_epochs[5] = '{10_000, 11_000, 12_000, 13_000, 14_000};
  logic [8:0]  latency_answers[2][$];

  task automatic offer_update_fast(item_t it, loop_result_t res);
    while (busy[int'(it.channel)]) @(negedge clk);
    lane_sees(it);
    upd_item = it;
    upd_res = res;
    upd_filter = '0;
    upd_valid = 1'b1;
    do @(posedge clk); while (!upd_ready);
    @(negedge clk);
    upd_valid = 1'b0;
  endtask

  // The first command of a burst waits for the cycle in which the burst's fifth item is taken.
  task automatic latency_command(int unsigned channel, int range_rate, logic [63:0] stamp, logic [63:0] now,
                                 bit aligned, int load);
    @(negedge clk);
    while (aligned && !(upd_valid && upd_ready && burst_taken == BURST_TAKE - 1)) @(negedge clk);
    present_aiding(channel, range_rate, stamp, now);
    for (int waited = 0; rsp_expected && waited < 2 * ANSWER_CYCLES; waited++) @(negedge clk);
    // A composer whose answer waits for the record path gets its records back, so the run goes on.
    if (rsp_expected) begin
      `YF_CHECK(0, "no answer within twice the answer time");
      rec_ready = 1'b1;
      while (rsp_expected) @(negedge clk);
    end
    if (load >= 0) latency_answers[load].push_back({last_rsp_ok, last_rsp_reason});
  endtask

  task automatic latency_item(int unsigned channel, int k);
    item_t it = '0;
    loop_result_t res = '0;
    it.channel = ch_t'(channel);
    it.kind = k == 0 ? ITEM_EPOCH : ITEM_UPDATE;
    it.epoch_time = latency_epochs[k];
    it.seq = 16'(k);
    it.dflags.start = k == 0;
    it.dflags.final_dump = k == 4;
    it.car_freq = CAR_START;
    it.code_rate = CODE_START;
    res.car_corr = 10 * k;
    res.code_corr = k;
    res.cn0 = 16'd1000;
    offer(it, res, k != 0);
  endtask

  // Each other channel's entry arrives after its epoch and before its item.
  task automatic other_commands(int k);
    for (int j = 0; j < OTHERS; j++) begin
      latency_command(OTHER_FIRST + j, 100 * j, latency_epochs[k] + 600, latency_epochs[k] + 64'(20 + j), 1'b0,
                      -1);
      `YF_CHECK(last_rsp_ok, "other channel's entry taken");
    end
  endtask

  task automatic burst(int k);
    for (int j = 0; j < OTHERS; j++) begin
      automatic item_t it = random_item(OTHER_FIRST + j, 1'b1);
      it.gen = 1'b0;
      it.epoch_time = latency_epochs[k] - 64'(5 + 2 * j);
      it.seq = 16'(k + 1);
      offer_update_fast(it, random_result(1000));
    end
  endtask

  task automatic latency_test();
    logic [8:0] expected[9] = '{9'h100, {1'b0, REJ_AID_ORDER}, 9'h100, 9'h100, 9'h100, {1'b0, REJ_AID_FULL},
                                {1'b0, REJ_AID_FULL}, 9'h100, {1'b0, REJ_NOT_RUNNING}};
    for (int load = 0; load < 2; load++) begin
      automatic int unsigned c = 66 + load;
      automatic bit loaded = load == 1;
      set_params(c, 0, aid_params(1000));
      if (loaded) begin
        for (int j = 0; j < OTHERS; j++) begin
          automatic item_t it = random_item(OTHER_FIRST + j, 1'b0);
          set_params(OTHER_FIRST + j, 0, aid_params(1000));
          it.gen = 1'b0;
          it.dflags.start = 1'b1;
          it.epoch_time = latency_epochs[0] - 64'(1005 + 2 * j);
          it.seq = '0;
          offer(it, '0, 1'b0);
        end
        drain();
      end
      for (int k = 0; k < 5; k++) begin
        window_time = latency_epochs[k];
        if (k != 3) latency_item(c, k);
        if (loaded) begin
          other_commands(k);
          rec_ready = 1'b0;
          burst_on = 1'b1;
          burst_taken = 0;
          fork
            automatic int step = k;
            burst(step);
          join_none
        end
        case (k)
          0: begin
            latency_command(c, 400, 10_500, 10_100, loaded, load);
            latency_command(c, 0, 10_520, 10_110, 1'b0, load);
          end
          1: begin
            latency_command(c, 800, 11_500, 11_100, loaded, load);
            latency_command(c, 1200, 12_500, 11_200, 1'b0, load);
            latency_command(c, 1600, 13_500, 11_300, 1'b0, load);
            latency_command(c, 2000, 14_500, 11_400, 1'b0, load);
          end
          2: latency_command(c, 2000, 14_500, 12_100, loaded, load);
          3: latency_command(c, 2000, 14_500, 13_050, loaded, load);
          default: latency_command(c, 2400, 20_000, 14_100, loaded, load);
        endcase
        if (loaded) begin
          repeat (REC_HOLD) @(negedge clk);
          rec_ready = 1'b1;
          wait fork;
          burst_on = 1'b0;
        end
        // the item of epoch 13,000 comes after the entry of 13,050, so it is recomposed for it
        if (k == 3) latency_item(c, k);
        drain();
      end
    end

    `YF_CHECK_EQ(aligned_commands, 5, "commands in the cycle of a burst's fifth take");
    foreach (expected[index]) begin
      `YF_CHECK(index < latency_answers[0].size() && index < latency_answers[1].size(),
                $sformatf("answer %0d of both runs", index));
      if (index < latency_answers[0].size() && index < latency_answers[1].size()) begin
        `YF_CHECK_EQ(latency_answers[0][index], expected[index], $sformatf("answer %0d", index));
        `YF_CHECK_EQ(latency_answers[1][index], expected[index], $sformatf("answer %0d under load", index));
      end
    end
    // items 0 to 3, four command recompositions and the recomposition of item 3
    `YF_CHECK_EQ(pend_log[66].size(), 9, "pending updates alone");
    `YF_CHECK_EQ(pend_log[67].size(), 9, "pending updates under load");
    foreach (pend_log[66][index]) begin
      if (index < pend_log[67].size()) begin
        automatic pending_t moved = pend_log[67][index];
        moved.channel = ch_t'(66);
        `YF_CHECK_EQ(moved, pend_log[66][index], $sformatf("pending update %0d under load", index));
      end
    end
    `YF_CHECK_EQ(pend_log[66][8].b_stamp, 64'd14_500, "item 3 recomposed with the late entry as set B");
    for (int target = 2; target <= 5; target++) begin
      automatic int alone = 66 * 65536 + target;
      automatic int loaded = 67 * 65536 + target;
      `YF_CHECK(rec_seen.exists(alone) && rec_seen.exists(loaded), $sformatf("record %0d of both runs", target));
      if (rec_seen.exists(alone) && rec_seen.exists(loaded)) begin
        automatic logic [1023:0] moved = rec_seen[loaded];
        moved[14:8] = 7'd66;
        `YF_CHECK_EQ(moved, rec_seen[alone], $sformatf("record %0d under load", target));
      end
    end
    `YF_CHECK(rec_wait > 5 * REC_HOLD, "records held under load");
    $display("a command's recomposition written at most %0d cycles after the command", work_cycles_max);
  endtask

  // LOAD
  // One channel's sequence run twice, the second time 100,000 windows later on another channel
  // with 15 channels whose epochs fall just before its own. There, its item of the second epoch
  // waits behind their items, whose records are held, until after the fifth command. The
  // answers, the aiding counters other than AID_RECOMPOSED and the last pending update of every
  // target must not differ. The fifth command comes late enough after the first four that the
  // drop makes room for it.
  localparam int LOAD_EPOCHS = 6;

  task automatic load_item(int unsigned channel, logic [63:0] epoch_time, int seq);
    item_t it = random_item(channel, 1'b1);
    loop_result_t res = '0;
    it.gen = 1'b0;
    it.epoch_time = epoch_time;
    it.seq = 16'(seq);
    it.dflags.start = seq == 0;
    it.car_freq = CAR_START;
    it.code_rate = CODE_START;
    res.car_corr = 10 * seq;
    res.code_corr = seq;
    res.cn0 = 16'd1000;
    offer(it, res, 1'b1);
  endtask

  // One AIDING command, presented for one cycle from the current one.
  task automatic present_aiding(int unsigned channel, int range_rate, logic [63:0] stamp,
                                logic [63:0] now);
    window_time = now;
    unit_words = '0;
    unit_words[0] = {16'd0, 8'(channel), OP_AIDING};
    unit_words[1] = range_rate;
    unit_words[4] = stamp[31:0];
    unit_words[5] = stamp[63:32];
    unit_valid = 1'b1;
    @(negedge clk);
    unit_valid = 1'b0;
  endtask

  task automatic load_command(int unsigned channel, int range_rate, logic [63:0] stamp, logic [63:0] now);
    @(negedge clk);
    present_aiding(channel, range_rate, stamp, now);
  endtask

  task automatic read_aid_counts(output logic [31:0] counts[6]);
    read_reg(REG_AID_TAKEN, counts[0]);
    read_reg(REG_AID_LATE, counts[1]);
    read_reg(REG_AID_RECOMPOSED, counts[2]);
    read_reg(REG_AID_ORDER, counts[3]);
    read_reg(REG_AID_FULL, counts[4]);
    read_reg(REG_AID_NOT_RUNNING, counts[5]);
  endtask

  task automatic load_test();
    logic [63:0] epochs[LOAD_EPOCHS] = '{8_096, 12_192, 16_289, 20_385, 24_481, 28_577};
    logic [63:0] stamps[5] = '{11_692, 12_292, 13_492, 14_692, 15_692};
    logic [63:0] offset[2] = '{0, 100_000};
    int unsigned channel[2] = '{80, 81};
    bit          ok[2][5];
    logic [7:0]  reason[2][5];
    logic [31:0] first_counts[6];
    logic [31:0] last_counts[6];
    logic [31:0] counts[2][6];
    for (int c = 80; c < 97; c++) set_params(c, 0, aid_params(4096));
    for (int run = 0; run < 2; run++) begin
      automatic logic [63:0] base = offset[run];
      automatic int unsigned model_before[6] = '{aid_taken, aid_late, aid_recomposed, aid_order, aid_full,
                                                 aid_not_running};
      read_aid_counts(first_counts);
      for (int k = 0; k < LOAD_EPOCHS; k++) begin
        @(negedge clk);
        window_time = epochs[k] + base;
        // the four entries after the first item
        if (k == 1) begin
          for (int i = 0; i < 4; i++) begin
            load_command(channel[run], 400 * (i + 1), stamps[i] + base, 64'(11_596 + 4 * i) + base);
            while (rsp_expected) @(negedge clk);
            ok[run][i] = last_rsp_ok;
            reason[run][i] = last_rsp_reason;
          end
          @(negedge clk);
          window_time = epochs[k] + base;
        end
        // the other channels, and at the second epoch the fifth command while they wait
        if (run == 1) begin
          rec_ready = k != 1;
          fork
            for (int other = 0; other < 15; other++) begin
              load_item(82 + other, epochs[k] + base - 64'(5 + 2 * other), k);
            end
            if (k == 1) begin
              repeat (40) @(negedge clk);
              load_command(channel[run], 2000, stamps[4] + base, 64'd15_900 + base);
              repeat (300) @(negedge clk);
              rec_ready = 1'b1;
            end
          join
          if (k == 1) begin
            while (rsp_expected) @(negedge clk);
            ok[run][4] = last_rsp_ok;
            reason[run][4] = last_rsp_reason;
          end
        end
        load_item(channel[run], epochs[k] + base, k);
        if (run == 0 && k == 1) begin
          drain();
          load_command(channel[run], 2000, stamps[4] + base, 64'd15_900 + base);
          while (rsp_expected) @(negedge clk);
          ok[run][4] = last_rsp_ok;
          reason[run][4] = last_rsp_reason;
        end
        drain();
      end
      read_aid_counts(last_counts);
      foreach (last_counts[i]) counts[run][i] = last_counts[i] - first_counts[i];
      `YF_CHECK_EQ(counts[run][0], aid_taken - model_before[0], "AID_TAKEN of the run");
      `YF_CHECK_EQ(counts[run][1], aid_late - model_before[1], "AID_LATE of the run");
      `YF_CHECK_EQ(counts[run][2], aid_recomposed - model_before[2], "AID_RECOMPOSED of the run");
      `YF_CHECK_EQ(counts[run][3], aid_order - model_before[3], "AID_ORDER of the run");
      `YF_CHECK_EQ(counts[run][4], aid_full - model_before[4], "AID_FULL of the run");
      `YF_CHECK_EQ(counts[run][5], aid_not_running - model_before[5], "AID_NOT_RUNNING of the run");
    end

    for (int i = 0; i < 5; i++) begin
      `YF_CHECK(ok[0][i], $sformatf("entry %0d taken alone", i));
      `YF_CHECK_EQ(ok[1][i], ok[0][i], $sformatf("answer to entry %0d under load", i));
      `YF_CHECK_EQ(reason[1][i], reason[0][i], $sformatf("reason of entry %0d under load", i));
    end
    $display("AID_RECOMPOSED %0d alone and %0d under load", counts[0][2], counts[1][2]);
    for (int i = 0; i < 6; i++) begin
      if (i != 2) `YF_CHECK_EQ(counts[1][i], counts[0][i], $sformatf("aiding counter %0d under load", i));
    end
    for (int target = 1; target <= LOAD_EPOCHS; target++) begin
      automatic int alone = int'(channel[0]) * 65536 + target;
      automatic int loaded = int'(channel[1]) * 65536 + target;
      automatic pending_t moved;
      `YF_CHECK(final_pend.exists(alone) && final_pend.exists(loaded), $sformatf("pending update %0d", target));
      if (final_pend.exists(alone) && final_pend.exists(loaded)) begin
        moved = final_pend[loaded];
        moved.channel = ch_t'(channel[0]);
        if (moved.b_valid) moved.b_stamp -= offset[1];
        `YF_CHECK_EQ(moved, final_pend[alone], $sformatf("pending update %0d under load", target));
      end
    end
    // the record's set A, words 23 to 25, in both orders
    for (int target = 1; target <= LOAD_EPOCHS; target++) begin
      automatic int alone = int'(channel[0]) * 65536 + target;
      automatic int loaded = int'(channel[1]) * 65536 + target;
      `YF_CHECK(rec_seen.exists(alone) && rec_seen.exists(loaded), $sformatf("record %0d", target));
      if (rec_seen.exists(alone) && rec_seen.exists(loaded)) begin
        `YF_CHECK_EQ(rec_seen[loaded][32*23+:96], rec_seen[alone][32*23+:96],
                     $sformatf("set A of record %0d under load", target));
      end
    end
    // the fifth entry, 1,600 m/s above the reference, is set A from the second epoch's item on
    `YF_CHECK_EQ(final_pend[int'(channel[0]) * 65536 + 2].set_a.car_freq, CAR_START + 32'd10 - 32'd400,
                 "fifth entry as set A");
  endtask

  // Eight channels from the first on with random banks, both alike, and their first epochs.
  task automatic random_channels(int unsigned first, logic [63:0] now, output logic [63:0] epoch[8],
                                 output int seq[8], output bit running[8]);
    for (int c = 0; c < 8; c++) begin
      params_t p = random_params();
      p.period = $urandom_range(2000, 300);
      p.aid_scale = $urandom_range(32'hA000_0000, 32'h6000_0000);
      p.aid_acc_scale = $urandom_range(32'h0200_0000, 32'h0080_0000);
      set_params(first + c, 0, p);
      set_params(first + c, 1, p);
      epoch[c] = now + 64'($urandom_range(2000));
      seq[c] = $urandom_range(65535);
      running[c] = 1'b0;
    end
  endtask

  // Random entries, items and commands over eight channels. Receiver time
  // only moves forward: each step either offers the item of the channel with
  // the earliest epoch or sends a command before that epoch, often while
  // items are still in flight.
  // With late set, commands also come after the earliest epoch and before its item, so items are
  // composed after entries that arrived past their epoch.
  task automatic aid_random_test(bit late = 1'b0);
    logic [63:0] epoch[8];
    int          seq[8];
    bit          running[8];
    logic [63:0] now = 64'd1_000_000;
    random_channels(40, now, epoch, seq, running);
    for (int i = 0; i < 3000; i++) begin
      automatic int unsigned next = 0;
      for (int c = 1; c < 8; c++) begin
        if (epoch[c] < epoch[next]) next = c;
      end
      if ($urandom_range(99) < 55) begin
        automatic int unsigned c = next;
        automatic int unsigned ch = 40 + c;
        automatic bit update = $urandom_range(2) == 0;
        automatic item_t it = random_item(ch, update);
        automatic filter_result_t f = '0;
        if (!late || epoch[c] > now) now = epoch[c];
        window_time = now;
        it.gen = chans[ch].gen;
        it.epoch_time = epoch[c];
        it.seq = 16'(seq[c]);
        if (!running[c] || $urandom_range(99) < 2) begin
          it.dflags.start = 1'b1;
          running[c] = 1'b1;
        end else if ($urandom_range(99) < 3) begin
          it.gen = !chans[ch].gen;
        end else if ($urandom_range(99) < 2) begin
          it.dflags.final_dump = 1'b1;
          running[c] = 1'b0;
        end
        if (update && $urandom_range(3) == 0) f = random_filter(32'h0004_0000);
        offer(it, random_result(32'h0010_0000), update, f);
        epoch[c] += 64'(params[ch][0].period) + 64'($urandom_range(6)) - 64'd3;
        seq[c]++;
      end else begin
        automatic int unsigned c = $urandom_range(7);
        automatic int unsigned ch = 40 + c;
        automatic int period = int'(params[ch][0].period);
        automatic logic [63:0] stamp;
        automatic int rate = int'($urandom_range(2_000_000)) - 1_000_000;
        automatic int acc = int'($urandom_range(2_000_000)) - 1_000_000;
        if (late) begin
          automatic logic [63:0] limit = epoch[next] + 64'(period / 2);
          if (limit > now) now += 64'($urandom_range(int'(limit - now)));
        end else begin
          now += 64'($urandom_range(int'(epoch[next] - now)));
        end
        stamp = now + 64'($urandom_range(3 * period)) - 64'(period / 2);
        // closely spaced entries fill the queue
        if ($urandom_range(4) == 0 && queue_count[ch] > 0) begin
          stamp = queue[ch][queue_count[ch]-1].stamp + 64'($urandom_range(400, 60));
        end
        @(negedge clk);
        window_time = now;
        unit_words = '0;
        unit_words[0] = {16'd0, 8'(ch), OP_AIDING};
        unit_words[1] = rate;
        unit_words[2] = acc;
        unit_words[4] = stamp[31:0];
        unit_words[5] = stamp[63:32];
        unit_valid = 1'b1;
        @(negedge clk);
        unit_valid = 1'b0;
        while (rsp_expected) @(negedge clk);
      end
    end
    drain();
    $display("aiding: %0d taken, %0d late, %0d recomposed, %0d order, %0d full, %0d not running",
             aid_taken, aid_late, aid_recomposed, aid_order, aid_full, aid_not_running);
    $display("pending updates: %0d with an aided set A, %0d with set B", a_sets, b_sets);
    if (late) begin
      `YF_CHECK(late_repeats_made > 20 && aid_recomposed > 20, "recompositions for late entries seen");
    end else begin
      `YF_CHECK(aid_recomposed > 20 && aid_late > 5 && aid_order > 5 && aid_full > 5 && aid_not_running > 0,
                "every aiding case seen");
    end
    `YF_CHECK(b_sets > 20 && a_sets > 100, "sets A and B seen");
  endtask

  // PARAMETER WRITE BEFORE A READ
  // Writes one word of a bank, always changing it, and returns in the cycle after the write.
  // The reference takes the word at once.
  int unsigned prm_kinds[14];

  task automatic write_before(int unsigned channel, bit bank);
    int unsigned kind = $urandom_range(13);
    logic [31:0] value = $urandom;
    params_t p = params[channel][bank];
    @(negedge clk);
    prm_kinds[kind]++;
    case (kind)
      0: value = p.ctrl ^ 32'd1;
      1: p.car_if = value;
      2: value = $urandom_range(32'h7000_0000);
      3: p.ratio = value;
      4: value = p.car_if - $urandom_range(32'h0100_0000);
      5: value = p.car_if + $urandom_range(32'h0100_0000);
      6: value = p.code_nom - $urandom_range(32'h0010_0000);
      7: value = p.code_nom + $urandom_range(32'h0010_0000);
      9: value = $urandom_range(32'hA000_0000, 32'h6000_0000);
      10: value = $urandom_range(32'h0200_0000, 32'h0080_0000);
      11: value = $urandom_range(2000, 300);
      default: ;
    endcase
    case (kind)
      0: p.ctrl = value;
      2: p.code_nom = value;
      4: p.car_min = value;
      5: p.car_max = value;
      6: p.code_min = value;
      7: p.code_max = value;
      8: p.car_rate = value;
      9: p.aid_scale = value;
      10: p.aid_acc_scale = value;
      11: p.period = value;
      default: ;
    endcase
    prm_valid = 1'b1;
    if (kind < PRM_WORDS) begin
      prm = '{channel: ch_t'(channel), bank: bank, addr: {8'h03, 8'(kind)}, data: value};
      params[channel][bank] = p;
    end else if (kind == PRM_WORDS) begin
      prm = '{channel: ch_t'(channel), bank: bank, addr: {8'h00, 8'h09}, data: value};
      params[channel][bank].car_rate = value;
    end else begin
      prm = '{channel: ch_t'(channel), bank: bank, addr: {8'h04, 8'h00}, data: {31'd0, !kalman_bank[channel][bank]}};
      kalman_bank[channel][bank] = !kalman_bank[channel][bank];
    end
    @(negedge clk);
    prm_valid = 1'b0;
  endtask

  // Random items and commands over eight channels, as in aid_random, each in the cycle after a
  // write to the channel's inactive bank, the only bank that the host writes. Half of the items
  // start the channel or reconfigure it to that bank, so they read the word just written. The
  // composer is idle before each, so an item is taken in the cycle after the write.
  task automatic prm_next_cycle_test();
    logic [63:0] epoch[8];
    int          seq[8];
    bit          running[8];
    logic [63:0] now = 64'd1_000_000;
    int unsigned commands = 0;
    int unsigned new_bank = 0;  // items that read the bank just written
    random_channels(48, now, epoch, seq, running);
    for (int i = 0; i < 1500; i++) begin
      automatic int unsigned next = 0;
      for (int c = 1; c < 8; c++) begin
        if (epoch[c] < epoch[next]) next = c;
      end
      drain();
      if ($urandom_range(99) < 65) begin
        automatic int unsigned c = next;
        automatic int unsigned ch = 48 + c;
        automatic bit update = $urandom_range(2) == 0;
        automatic item_t it = random_item(ch, update);
        automatic filter_result_t f = '0;
        now = epoch[c];
        window_time = now;
        it.gen = chans[ch].gen;
        it.epoch_time = epoch[c];
        it.seq = 16'(seq[c]);
        if (!running[c] || $urandom_range(99) < 15) begin
          it.dflags.start = 1'b1;
          it.gen = !chans[ch].gen;
          running[c] = 1'b1;
          new_bank++;
        end else if ($urandom_range(99) < 40) begin
          it.gen = !chans[ch].gen;
          new_bank++;
        end else if ($urandom_range(99) < 5) begin
          it.dflags.final_dump = 1'b1;
          running[c] = 1'b0;
        end
        if (update && $urandom_range(3) == 0) f = random_filter(32'h0004_0000);
        write_before(ch, !chans[ch].gen);
        lane_sees(it);
        if (update) begin
          upd_item = it;
          upd_res = random_result(32'h0010_0000);
          upd_filter = f;
          upd_valid = 1'b1;
        end else begin
          epoch_item = it;
          epoch_valid = 1'b1;
        end
        @(posedge clk);
        `YF_CHECK(update ? upd_ready : epoch_ready, "item taken in the cycle after the write");
        @(negedge clk);
        upd_valid = 1'b0;
        epoch_valid = 1'b0;
        epoch[c] += 64'(params[ch][it.gen].period) + 64'($urandom_range(6)) - 64'd3;
        seq[c]++;
      end else begin
        automatic int unsigned c = $urandom_range(7);
        automatic int unsigned ch = 48 + c;
        automatic int period = int'(params[ch][chans[ch].gen].period);
        automatic logic [63:0] stamp;
        now += 64'($urandom_range(int'(epoch[next] - now)));
        stamp = now + 64'($urandom_range(3 * period)) - 64'(period / 2);
        write_before(ch, !chans[ch].gen);
        window_time = now;
        unit_words = '0;
        unit_words[0] = {16'd0, 8'(ch), OP_AIDING};
        unit_words[1] = int'($urandom_range(2_000_000)) - 1_000_000;
        unit_words[2] = int'($urandom_range(2_000_000)) - 1_000_000;
        unit_words[4] = stamp[31:0];
        unit_words[5] = stamp[63:32];
        unit_valid = 1'b1;
        @(negedge clk);
        unit_valid = 1'b0;
        while (rsp_expected) @(negedge clk);
        commands++;
      end
    end
    drain();
    $display("writes by word: %p", prm_kinds);
    $display("%0d items on the bank just written, %0d commands, %0d recomposed, %0d late", new_bank, commands,
             aid_recomposed, aid_late);
    foreach (prm_kinds[k]) `YF_CHECK(prm_kinds[k] > 20, $sformatf("writes of kind %0d", k));
    `YF_CHECK(new_bank > 300, "items on the bank just written");
    `YF_CHECK(aid_recomposed > 20, "recompositions seen");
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
      "kalman_limit": kalman_limit_test();
      "kalman_code": kalman_code_test();
      "kalman_isolated": kalman_isolated_test();
      "kalman_code_rate": kalman_code_rate_test();
      "kalman_entry": kalman_entry_test();
      "aid_exact": exact_test();
      "aid_ahead": ahead_test();
      "aid_two": two_test();
      "aid_reject": reject_test();
      "aid_recompose": recompose_test();
      "aid_first": first_test();
      "aid_clear": clear_test();
      "aid_wrap": wrap_test();
      "aid_random": aid_random_test();
      "aid_late": aid_random_test(1'b1);
      "aid_stream": stream_test();
      "aid_load": load_test();
      "aid_running": running_test();
      "aid_early": early_test();
      "aid_waiting": waiting_test();
      "aid_latency": latency_test();
      "prm_next_cycle": prm_next_cycle_test();
      default:   `YF_CHECK(0, {"unknown test ", test});
    endcase
    run_steps();

    drain();
    check_registers();
    `YF_CHECK(items_out == items_in && items_in > 0, "every item reported");
    $display("%0d items, %0d records, %0d saturated, %0d recomposed for late entries", items_out,
             records_out, sat_items, late_repeats_made);
    `YF_FINISH
  end

endmodule
