// Dumps on many channels through yf_ext_integ, checked against a testbench model or vectors from dv/model.
`include "yf_tb_pkg.svh"

module tb_yf_ext_integ #(
    parameter int unsigned ACC_WIDTH = 24,
    parameter int unsigned MAX_M = 5
);

  import yf_pkg::*;

  localparam int unsigned SUM_WIDTH = ACC_WIDTH + 7;
  localparam int unsigned NUM_CH = MAX_CHANNELS;
  localparam logic [19:0] NH10 = 20'b0000000000_1010110000;  // chip 0 in bit 0
  localparam logic [19:0] NH20 = 20'b01110010101100100000;

  logic         clk = 1'b0;
  logic         rst_n;
  reg_req_t     reg_req;
  logic [31:0]  reg_rdata;
  logic         prm_valid;
  prm_write_t   prm;
  logic         dump_valid;
  dump_t        dump;
  logic         dump_ready;
  logic         item_valid;
  item_t        item;
  logic         item_ready;
  logic         rec_valid;
  rec_beat_t    rec;
  logic         rec_ready;

  always #1 clk = !clk;

  yf_ext_integ #(
      .ACC_WIDTH(ACC_WIDTH),
      .MAX_M(MAX_M)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_reg(reg_req),
      .o_reg_rdata(reg_rdata),
      .i_prm_valid(prm_valid),
      .i_prm(prm),
      .i_dump_valid(dump_valid),
      .i_dump(dump),
      .o_dump_ready(dump_ready),
      .o_item_valid(item_valid),
      .o_item(item),
      .i_item_ready(item_ready),
      .o_rec_valid(rec_valid),
      .o_rec(rec),
      .i_rec_ready(rec_ready)
  );

  `YF_WATCHDOG(clk, 2000000)

  // BANK PARAMETERS AND LANE FRAMING
  typedef struct {
    bit         data;
    bit         raw;
    int         sec_len;
    bit [99:0]  code;
    int         n;
    int         m;
  } bank_t;

  typedef struct {
    bank_t           bank[2];
    bit              gen;
    bit              running;
    bit              started;  // next dump is the first after a start
    int              period;
    int              block;
    int              sec;
    int unsigned     seq;
    bit              dropped;  // the next dump carries the dropped flag
    bit              missed;  // the last epoch loaded nothing, so the next dump is late
    bit              fresh;  // next dump is the first of a generation
    load_report_t    load;  // the first load since the last delivered interval end
    bit              load_open;  // no epoch since the report was cleared
    bit              load_dropped;  // that load's own dump was dropped
    bit              lost_end;  // an interval end was dropped since the last delivered one
    bit              open_run;  // saturation run: frame counters never close
    int              open_left;
    longint          big;  // magnitude of the saturation run's sums
    longint unsigned time_now;
  } lane_t;

  // Model of one channel's stored state.
  typedef struct {
    bit     known;
    longint block[12];
    longint interval[12];
    longint fll_cross;
    longint fll_dot;
    longint samples;
    int     periods;
    bit     sat;
    longint prev_i;
    longint prev_q;
    bit     prev_gen;
    int unsigned prev_seq;
    bit          prev_edge;  // the previous dump closed a block of several periods
    bit          prev_stepped;
  } model_t;

  lane_t       lanes[NUM_CH];
  model_t      model[NUM_CH];
  item_t       expected_items[$];
  logic [511:0] expected_records[$];
  dump_t       pending_dumps[$];
  int unsigned active_channels = 16;
  int unsigned item_ready_percent = 80;
  int unsigned rec_ready_percent = 80;
  int unsigned dump_percent = 60;
  int unsigned saturation_percent = 0;
  int unsigned flip_percent = 15;
  bit          no_secondary = 0;
  bit          sequential = 0;  // channels in turn, for the burst
  int unsigned dumps_sent = 0;
  int unsigned items_seen = 0;
  int unsigned records_seen = 0;
  int unsigned updates_expected = 0;
  int unsigned sum_sat_expected = 0;
  int unsigned pairs = 0;
  int unsigned opening_pairs = 0;  // pairs on a dump that opens an interval
  int unsigned negated = 0;
  int unsigned clamps = 0;
  int unsigned step_drops = 0;  // pairs dropped for a phase step alone
  int unsigned reports_loaded = 0;  // update items with step_loaded
  int unsigned reports_later = 0;  // with a first load after the interval's first epoch
  int unsigned reports_missed = 0;  // with no load, apart from the first interval of a generation
  int unsigned reports_flip = 0;  // with no load, on the first interval of a generation
  int unsigned reports_from_drop = 0;  // whose load was reported by a dropped dump
  int unsigned reports_old = 0;  // whose load is 20 or more periods before the interval end
  int unsigned reports_wide = 0;  // whose age needs more than seven bits
  localparam int unsigned AGE_CLAMP = 511;  // load_age clamp of the item
  int unsigned reports_lost_end = 0;  // that follow a dropped interval end
  int          beat = 0;
  int          last_channel = 0;
  int unsigned longest_wait = 0;  // cycles a vector dump was offered, for the log

  // ARITHMETIC FROM THE SPECIFICATION
  function automatic longint clamp(longint value, int bits, inout bit flag);
    longint top = (longint'(1) <<< (bits - 1)) - 1;
    longint bottom = -(longint'(1) <<< (bits - 1));
    if (value > top) begin
      flag = 1;
      return top;
    end
    if (value < bottom) begin
      flag = 1;
      return bottom;
    end
    return value;
  endfunction

  function automatic longint raw_sum(dump_t d, int k);
    return (k % 2 == 0) ? longint'(d.sums[k/2].i) : longint'(d.sums[k/2].q);
  endfunction

  function automatic void model_dump(dump_t d);
    int unsigned c = d.channel;
    bank_t bank = lanes[c].bank[d.gen];
    bit negate;
    bit first;
    bit open_interval;
    bit open_block;
    bit pair;
    bit block_flag = 0;
    bit fll_flag = 0;
    bit unused_flag = 0;
    longint wiped[12];
    longint p_i;
    longint p_q;
    item_t expect_item;
    logic [511:0] record;

    negate = d.frame.sec < 100 && bank.code[d.frame.sec];
    if (negate) negated++;
    for (int k = 0; k < 12; k++) wiped[k] = negate ? -raw_sum(d, k) : raw_sum(d, k);

    first = d.flags.start || !model[c].known || model[c].prev_gen != d.gen;
    open_interval = first || (d.frame.period == 0 && d.frame.block == 0);
    open_block = open_interval || d.frame.period == 0;
    if (open_block) begin
      for (int k = 0; k < 12; k++) model[c].block[k] = 0;
    end
    if (open_interval) begin
      for (int k = 0; k < 12; k++) model[c].interval[k] = 0;
      model[c].fll_cross = 0;
      model[c].fll_dot = 0;
      model[c].samples = 0;
      model[c].periods = 0;
      model[c].sat = 0;
    end
    pair = model[c].known && model[c].prev_gen == d.gen && !d.flags.start &&
           d.seq == 16'(model[c].prev_seq + 1) && !(bank.data && model[c].prev_edge);
    if (pair && model[c].prev_stepped) begin
      step_drops++;
      pair = 0;
    end

    for (int k = 0; k < 12; k++) begin
      model[c].block[k] = clamp(model[c].block[k] + wiped[k], SUM_WIDTH, block_flag);
    end
    if (d.flags.block_end || d.flags.interval_end) begin
      for (int k = 0; k < 12; k++) begin
        model[c].interval[k] = clamp(model[c].interval[k] + model[c].block[k], SUM_WIDTH,
                                     block_flag);
        model[c].block[k] = 0;
      end
    end
    model[c].samples = model[c].samples + d.samples;
    if (model[c].samples > 24'hffffff) model[c].samples = 24'hffffff;
    if (model[c].periods < 127) model[c].periods++;

    p_i = clamp(wiped[4] >>> (ACC_WIDTH - 16), 16, unused_flag);
    p_q = clamp(wiped[5] >>> (ACC_WIDTH - 16), 16, unused_flag);
    if (pair) begin
      pairs++;
      if (open_interval) opening_pairs++;
      model[c].fll_cross = clamp(model[c].fll_cross + (model[c].prev_i * p_q - model[c].prev_q * p_i),
                             BSUM_W, fll_flag);
      model[c].fll_dot = clamp(model[c].fll_dot + (model[c].prev_i * p_i + model[c].prev_q * p_q),
                           BSUM_W, fll_flag);
    end
    model[c].prev_i = p_i;
    model[c].prev_q = p_q;
    model[c].prev_gen = d.gen;
    model[c].prev_seq = d.seq;
    model[c].prev_edge = (d.flags.block_end || d.flags.interval_end) && d.frame.period != 0;
    model[c].prev_stepped = d.flags.stepped;
    model[c].known = 1;
    if (block_flag || fll_flag) begin
      model[c].sat = 1;
      clamps++;
    end

    expect_item = '0;
    expect_item.channel = d.channel;
    expect_item.gen = d.gen;
    expect_item.kind = d.flags.interval_end ? ITEM_UPDATE : ITEM_EPOCH;
    expect_item.dflags = d.flags;
    expect_item.seq = d.seq;
    expect_item.epoch_time = d.epoch_time;
    expect_item.frame = d.frame;
    expect_item.car_freq = d.car_freq;
    expect_item.code_rate = d.code_rate;
    expect_item.car_phase = d.car_phase;
    expect_item.code_frac = d.code_frac;
    if (d.flags.interval_end) begin
      updates_expected++;
      if (model[c].sat) sum_sat_expected++;
      expect_item.iflags.sum_sat = model[c].sat;
      // The item's load fields come from the interval-end dump's report alone.
      expect_item.iflags.step_loaded = d.load.valid && d.load.first;
      expect_item.iflags.set_loaded = d.load.valid;
      if (d.load.valid) begin
        int unsigned age = int'(16'(d.seq - d.load.seq));
        expect_item.load_age = (age > AGE_CLAMP) ? AGE_CLAMP : age;
        if (age >= 20) reports_old++;
        if (age > 127) reports_wide++;
      end
      if (d.load.valid && d.load.first) reports_loaded++;
      else if (d.load.valid) reports_later++;
      else if (first) reports_flip++;
      else reports_missed++;
      expect_item.samples = ISAMP_W'(model[c].samples);
      expect_item.periods = 7'(model[c].periods);
      expect_item.fll_cross = BSUM_W'(model[c].fll_cross);
      expect_item.fll_dot = BSUM_W'(model[c].fll_dot);
      for (int k = 0; k < 6; k++) begin
        expect_item.sums[k].i = BSUM_W'(model[c].interval[2*k]);
        expect_item.sums[k].q = BSUM_W'(model[c].interval[2*k+1]);
      end
      for (int k = 0; k < 12; k++) model[c].interval[k] = 0;
      model[c].fll_cross = 0;
      model[c].fll_dot = 0;
      model[c].samples = 0;
      model[c].periods = 0;
      model[c].sat = 0;
    end
    expected_items.push_back(expect_item);

    if (bank.raw) begin
      record = '0;
      record[2:0] = 3'd1;
      record[14:8] = d.channel;
      record[15] = d.gen;
      record[16] = d.flags.start;
      record[17] = d.flags.flip;
      record[18] = d.flags.final_dump;
      record[19] = d.flags.late;
      record[20] = d.flags.dropped;
      record[21] = d.flags.sat;
      record[22] = d.flags.set_b;
      record[23] = d.flags.block_end;
      record[24] = d.flags.interval_end;
      record[47:32] = d.seq;
      record[52:48] = d.frame.period;
      record[55:53] = d.frame.block;
      record[62:56] = d.frame.sec;
      record[127:64] = d.epoch_time;
      for (int k = 0; k < 12; k++) record[128+32*k+:32] = 32'(raw_sum(d, k));
      expected_records.push_back(record);
    end
  endfunction

  // STIMULUS
  function automatic bank_t random_bank();
    bank_t bank;
    int pick = $urandom_range(5);
    bank.raw = $urandom_range(99) < 40;
    bank.data = $urandom_range(99) < 25;
    bank.n = (pick < 2) ? 1 : (pick < 4) ? 4 : 20;
    bank.m = bank.data ? 1 : $urandom_range(MAX_M, 1);
    case (no_secondary ? 2 : $urandom_range(3))
      0: begin
        bank.sec_len = 10;
        bank.code = 100'(NH10[9:0]);
      end
      1: begin
        bank.sec_len = 20;
        bank.code = 100'(NH20);
      end
      2: begin
        bank.sec_len = 1;
        bank.code = {$urandom, $urandom, $urandom, $urandom};
      end
      default: begin
        bank.sec_len = $urandom_range(100, 2);
        bank.code = {$urandom, $urandom, $urandom, $urandom};
        for (int i = bank.sec_len; i < 100; i++) bank.code[i] = $urandom_range(1);
      end
    endcase
    return bank;
  endfunction

  // Parameter words of one bank, written one per cycle ahead of its dumps.
  prm_write_t prm_queue[$];

  function automatic void queue_bank(int unsigned c, bit b);
    bank_t bank = lanes[c].bank[b];
    prm_write_t write;
    logic [127:0] code = 128'(bank.code);
    write.channel = CH_W'(c);
    write.bank = b;
    write.addr = {PRM_UNIT_INTEG, 8'h00};
    write.data = {30'd0, bank.raw, bank.data};
    prm_queue.push_back(write);
    for (int w = 0; w < 4; w++) begin
      write.addr = {PRM_UNIT_INTEG, 8'(w + 1)};
      write.data = code[32*w+:32];
      if (w == 3) write.data[31:4] = $urandom;  // unused bits, ignored
      prm_queue.push_back(write);
    end
    // writes for other units and unlisted words are ignored
    write.addr = {PRM_UNIT_LANE, 8'h00};
    write.data = $urandom;
    prm_queue.push_back(write);
    write.addr = {PRM_UNIT_INTEG, 8'h05};
    prm_queue.push_back(write);
  endfunction

  function automatic longint random_sum(int unsigned c);
    longint top = (longint'(1) <<< (ACC_WIDTH - 1)) - 1;
    longint bottom = -(longint'(1) <<< (ACC_WIDTH - 1));
    int pick = $urandom_range(99);
    if (pick < 3) return top;
    if (pick < 6) return bottom;
    if (pick < 30) return longint'($signed($urandom)) >>> (33 - ACC_WIDTH);
    return longint'($signed($urandom)) >>> (40 - ACC_WIDTH);
  endfunction

  // Next dump of a channel as the lane would frame it.
  function automatic dump_t next_dump(int unsigned c);
    dump_t d = '0;
    bank_t bank;
    bit flip = 0;
    bit stop = 0;
    bit drop_end;
    bit saturating;

    if (!lanes[c].running) begin
      lanes[c].running = 1;
      lanes[c].started = 1;
      lanes[c].gen = !lanes[c].gen;
      bank = lanes[c].bank[lanes[c].gen];
      lanes[c].period = $urandom_range(bank.n - 1);
      lanes[c].block = $urandom_range(bank.m - 1);
      lanes[c].sec = $urandom_range(bank.sec_len - 1);
      lanes[c].seq = 0;
      lanes[c].open_run = $urandom_range(99) < saturation_percent;
      lanes[c].open_left = 140 + $urandom_range(200);
    end
    bank = lanes[c].bank[lanes[c].gen];

    d.channel = CH_W'(c);
    d.gen = lanes[c].gen;
    lanes[c].seq++;
    if (lanes[c].started) begin
      lanes[c].fresh = 1;
      lanes[c].load = '0;
      lanes[c].load_open = 1;
    end
    // Long intervals lose their interval end more often, to reach ages past K.
    drop_end = lanes[c].period == bank.n - 1 && lanes[c].block == bank.m - 1;
    if ($urandom_range(99) < ((drop_end && bank.n == 20) ? 50 : 2) && !lanes[c].open_run) begin
      // A dropped dump: its epoch may load a set, which the lane keeps, and a dropped interval
      // end leaves the report in the lane for the next interval.
      if (!lanes[c].fresh && !lanes[c].load.valid && $urandom_range(3) != 0) begin
        lanes[c].load = '{valid: 1'b1, first: lanes[c].load_open, seq: 16'(lanes[c].seq)};
        lanes[c].load_dropped = 1;
      end
      if (drop_end) lanes[c].lost_end = 1;
      lanes[c].load_open = 0;
      lanes[c].fresh = 0;
      lanes[c].seq++;
      lanes[c].dropped = 1;
      lanes[c].period++;
      lanes[c].sec++;
      if (lanes[c].period >= bank.n) begin
        lanes[c].period = 0;
        lanes[c].block = (lanes[c].block + 1 >= bank.m) ? 0 : lanes[c].block + 1;
      end
      if (lanes[c].sec >= bank.sec_len) lanes[c].sec = 0;
    end
    d.seq = 16'(lanes[c].seq);
    d.flags.start = lanes[c].started;
    d.flags.dropped = lanes[c].dropped;
    d.flags.late = lanes[c].missed;
    d.flags.set_b = $urandom_range(1);
    // The epoch that ends this period loads the next set, except after a start or a flip, where
    // nothing is composed for it, and in one dump of eight, where the set comes late.
    d.flags.loaded = !lanes[c].fresh && $urandom_range(7) != 0;
    // A saturation run needs its FLL pairs, so its channel takes no phase steps.
    d.flags.stepped = d.flags.loaded && !lanes[c].open_run && $urandom_range(3) != 0;
    lanes[c].missed = !d.flags.loaded && !lanes[c].fresh;
    lanes[c].fresh = 0;
    d.frame.sec = 7'(lanes[c].sec);

    saturating = lanes[c].open_run;
    if (lanes[c].open_run) begin
      // Saturation run: the frame counters never open or close a block until
      // the run ends with an interval end.
      lanes[c].open_left--;
      d.frame.period = 5'(bank.n > 1 ? 1 : 0);
      d.frame.block = 3'(bank.m > 1 ? 1 : 0);
      if (bank.n == 1 && bank.m == 1) d.frame.block = 0;
      if (bank.n == 1 && bank.m == 1) d.frame.period = 0;
      d.flags.block_end = lanes[c].open_left == 0;
      d.flags.interval_end = lanes[c].open_left == 0;
      if (lanes[c].open_left == 0) lanes[c].open_run = 0;
      if (bank.n == 1 && bank.m == 1) lanes[c].started = 0;
      lanes[c].period = 0;
      lanes[c].block = 0;
    end else begin
      d.frame.period = 5'(lanes[c].period);
      d.frame.block = 3'(lanes[c].block);
      d.flags.block_end = lanes[c].period == bank.n - 1;
      d.flags.interval_end = d.flags.block_end && lanes[c].block == bank.m - 1;
      lanes[c].period++;
      if (lanes[c].period >= bank.n) begin
        lanes[c].period = 0;
        lanes[c].block = (lanes[c].block + 1 >= bank.m) ? 0 : lanes[c].block + 1;
      end
    end
    lanes[c].sec = (lanes[c].sec + 1 >= bank.sec_len) ? 0 : lanes[c].sec + 1;

    // load report
    if (!lanes[c].load.valid && d.flags.loaded) begin
      lanes[c].load = '{valid: 1'b1, first: lanes[c].load_open, seq: d.seq};
      lanes[c].load_dropped = 0;
    end
    lanes[c].load_open = 0;
    d.load = lanes[c].load;
    if (d.flags.interval_end) begin
      if (lanes[c].load.valid && lanes[c].load_dropped) reports_from_drop++;
      if (lanes[c].lost_end) reports_lost_end++;
      lanes[c].load = '0;
      lanes[c].load_dropped = 0;
      lanes[c].load_open = 1;
      lanes[c].lost_end = 0;
    end

    if (d.flags.interval_end && $urandom_range(99) < flip_percent) begin
      flip = 1;
      stop = $urandom_range(3) == 0;
    end
    d.flags.flip = flip;
    d.flags.final_dump = stop;
    d.flags.sat = $urandom_range(19) == 0;

    d.samples = NSAMP_W'($urandom_range(20000, 1));
    if ($urandom_range(49) == 0) d.samples = '1;
    lanes[c].time_now += 75 + $urandom_range(3);
    d.epoch_time = lanes[c].time_now;
    d.car_freq = $urandom;
    d.code_rate = $urandom;
    d.car_phase = {$urandom, $urandom};
    d.code_frac = $urandom;
    for (int k = 0; k < 6; k++) begin
      d.sums[k].i = SUM_W'(random_sum(c));
      d.sums[k].q = SUM_W'(random_sum(c));
      if (saturating) begin
        bit chip = d.frame.sec < 100 && bank.code[d.frame.sec];
        longint top = (longint'(1) <<< (ACC_WIDTH - 1)) - 1;
        d.sums[k].i = SUM_W'(chip ? -top - 1 : top);
        d.sums[k].q = SUM_W'(chip ? top : -top - 1);
      end
    end
    lanes[c].started = 0;
    lanes[c].dropped = 0;

    if (flip) begin
      // The old bank gets a new configuration once the flip dump is taken. The set composed
      // from the flip dump has the old generation and is discarded.
      lanes[c].fresh = 1;
      lanes[c].gen = !lanes[c].gen;
      lanes[c].period = 0;
      lanes[c].block = 0;
      lanes[c].sec = lanes[c].sec % lanes[c].bank[lanes[c].gen].sec_len;
      lanes[c].running = !stop;
    end
    return d;
  endfunction

  // COVER POINTS
  // The prompt turning against that of the channel's previous dump, with no secondary chip step
  // between them, is a bit transition in that code period.
  longint last_prompt_i[128];
  longint last_prompt_q[128];
  logic   [6:0] last_sec[128];
  bit     last_known[128];
  logic   prompt_turned;

  always_comb begin
    prompt_turned = last_known[dump.channel] && dump.frame.sec == last_sec[dump.channel] &&
        ((longint'(dump.sums[CORR_P].i) * last_prompt_i[dump.channel]) >>> 1) +
        ((longint'(dump.sums[CORR_P].q) * last_prompt_q[dump.channel]) >>> 1) < 0;
  end

  always @(posedge clk) begin
    if (dump_valid && dump_ready) begin
      last_prompt_i[dump.channel] <= longint'(dump.sums[CORR_P].i);
      last_prompt_q[dump.channel] <= longint'(dump.sums[CORR_P].q);
      last_sec[dump.channel]      <= dump.frame.sec;
      last_known[dump.channel]    <= 1'b1;
    end
  end

  // interval_end in block 4 closes an interval of M = 5
  c_integ_last_period_bit :
  cover property (@(posedge clk) rst_n && dump_valid && dump_ready && dump.flags.interval_end &&
                  dump.frame.block == 3'd4 && prompt_turned);

  // CYCLE
  // The dump is taken at the rising edge that sees valid and ready.
  bit dump_ready_seen;
  always @(posedge clk) dump_ready_seen <= dump_valid && dump_ready;

  int unsigned cycle = 0;
  bit          stopping = 0;
  bit          presenting = 0;
  dump_t       current;

  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
    end
  end

  task automatic check_outputs(bit item_take, bit rec_take);
    if (item_valid && item_take) begin
      items_seen++;
      if (expected_items.size() == 0) begin
        `YF_CHECK(0, "item with no dump");
      end else begin
        item_t front = expected_items.pop_front();
        `YF_CHECK_EQ(item, front, $sformatf("item %0d, channel %0d seq %0d (got channel %0d seq %0d)",
                                            items_seen, front.channel, front.seq, item.channel,
                                            item.seq));
      end
    end
    if (rec_valid && rec_take) begin
      if (expected_records.size() == 0) begin
        `YF_CHECK(0, "record beat with no record");
      end else begin
        logic [511:0] front = expected_records[0];
        `YF_CHECK_EQ(rec.data, front[128*beat+:128], $sformatf("record beat %0d", beat));
        `YF_CHECK_EQ(rec.last, beat == 3, "record last");
        if (beat == 3) begin
          void'(expected_records.pop_front());
          records_seen++;
          beat = 0;
        end else begin
          beat++;
        end
      end
    end
  endtask

  task automatic run(int unsigned dumps, int unsigned channels, int unsigned same_percent);
    int unsigned sent = 0;
    while (sent < dumps || presenting || prm_queue.size() != 0) begin
      bit item_take;
      bit rec_take;
      @(negedge clk);
      item_take = $urandom_range(99) < item_ready_percent;
      rec_take = $urandom_range(99) < rec_ready_percent;
      check_outputs(item_take, rec_take);
      item_ready <= item_take;
      rec_ready <= rec_take;

      if (presenting && dump_ready_seen) begin
        presenting = 0;
        if (current.flags.flip) begin
          lanes[current.channel].bank[current.gen] = random_bank();
          queue_bank(current.channel, current.gen);
        end
      end
      prm_valid <= 1'b0;
      if (prm_queue.size() != 0) begin
        prm_valid <= 1'b1;
        prm <= prm_queue.pop_front();
      end else if (!presenting && sent < dumps && $urandom_range(99) < dump_percent) begin
        int unsigned c = sequential ? sent % channels :
                         ($urandom_range(99) < same_percent) ? last_channel :
                         $urandom_range(channels - 1);
        current = next_dump(c);
        last_channel = c;
        model_dump(current);
        presenting = 1;
        sent++;
        dumps_sent++;
      end
      dump_valid <= presenting;
      dump <= presenting ? current : dump_t'($urandom);
    end
    dump_valid <= 1'b0;
  endtask


  task automatic drain();
    int unsigned limit = 20000;
    while ((expected_items.size() != 0 || expected_records.size() != 0) && limit != 0) begin
      bit item_take = $urandom_range(99) < 70;
      bit rec_take = $urandom_range(99) < 70;
      @(negedge clk);
      check_outputs(item_take, rec_take);
      item_ready <= item_take;
      rec_ready <= rec_take;
      limit--;
    end
    `YF_CHECK(limit != 0, "outputs drain");
  endtask

  task automatic setup(int unsigned channels);
    for (int unsigned c = 0; c < channels; c++) begin
      lanes[c] = '{default: 0};
      lanes[c].bank[0] = random_bank();
      lanes[c].bank[1] = random_bank();
      lanes[c].time_now = $urandom_range(1000);
      model[c] = '{default: 0};
      queue_bank(c, 0);
      queue_bank(c, 1);
    end
  endtask

  // MODEL VECTORS
  // Parameter writes, dumps and expected items from the integration model of
  // dv/model, written by gen_integ_vectors.py. Each dump is followed by its item.
  task automatic run_vectors(string path);
    int fd;
    string line;
    int unsigned channel;
    int unsigned gen;
    int unsigned kind;
    int unsigned sat;
    int unsigned hypothesis;
    int unsigned negated_flag;
    logic [15:0] addr;
    logic [31:0] data;
    logic [63:0] field[13];
    logic [39:0] value[17];
    logic [31:0] sums[12];
    dump_t next;
    item_t expect_item;
    int count;
    bit take;
    int unsigned wait_cycles;

    fd = $fopen(path, "r");
    `YF_CHECK(fd != 0, {"open ", path});
    if (fd == 0) return;
    while ($fgets(line, fd) > 0) begin
      @(negedge clk);
      take = $urandom_range(99) < 80;
      check_outputs(take, 1);
      item_ready <= take;
      rec_ready <= 1'b1;
      prm_valid <= 1'b0;
      dump_valid <= 1'b0;
      if (line.substr(0, 0) == "P") begin
        count = $sscanf(line, "P %d %d %h %h", channel, gen, addr, data);
        `YF_CHECK_EQ(count, 4, "parameter line");
        prm_valid <= 1'b1;
        prm <= '{channel: CH_W'(channel), bank: gen[0], addr: addr, data: data};
      end else if (line.substr(0, 0) == "D") begin
        count = $sscanf(line,
                        "D %d %d %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
                        channel, gen, field[0], field[1], field[2], field[3], field[4], field[5],
                        field[6], field[7], field[8], field[9], field[10], sums[0], sums[1],
                        sums[2], sums[3], sums[4], sums[5], sums[6], sums[7], sums[8], sums[9],
                        sums[10], sums[11]);
        `YF_CHECK_EQ(count, 25, "dump line");
        next = '0;
        next.channel = CH_W'(channel);
        next.gen = gen[0];
        next.seq = field[0][15:0];
        next.epoch_time = field[1];
        next.samples = field[2][NSAMP_W-1:0];
        next.frame.period = field[3][4:0];
        next.frame.block = field[4][2:0];
        next.frame.sec = field[5][6:0];
        next.flags = field[6][8:0];
        next.car_freq = field[7][31:0];
        next.code_rate = field[8][31:0];
        next.car_phase = field[9];
        next.code_frac = field[10][31:0];
        for (int k = 0; k < 6; k++) begin
          next.sums[k].i = sums[2*k];
          next.sums[k].q = sums[2*k+1];
        end
        void'($fgets(line, fd));
        count = $sscanf(line, "I %d %h %h %d %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %d",
                        kind, value[0], value[1], sat, value[2], value[3], value[4], value[5],
                        value[6], value[7], value[8], value[9], value[10], value[11], value[12],
                        value[13], value[14], value[15], hypothesis, negated_flag);
        `YF_CHECK_EQ(count, 20, "item line");
        expect_item = '0;
        expect_item.channel = next.channel;
        expect_item.gen = next.gen;
        expect_item.kind = item_kind_e'(kind[0]);
        expect_item.dflags = next.flags;
        expect_item.seq = next.seq;
        expect_item.epoch_time = next.epoch_time;
        expect_item.frame = next.frame;
        expect_item.car_freq = next.car_freq;
        expect_item.code_rate = next.code_rate;
        expect_item.car_phase = next.car_phase;
        expect_item.code_frac = next.code_frac;
        expect_item.samples = value[0][ISAMP_W-1:0];
        expect_item.periods = value[1][6:0];
        expect_item.iflags.sum_sat = sat[0];
        expect_item.iflags.hypothesis = hypothesis[3:0];
        expect_item.iflags.negated = negated_flag[0];
        expect_item.fll_cross = value[2];
        expect_item.fll_dot = value[3];
        for (int k = 0; k < 6; k++) begin
          expect_item.sums[k].i = value[4+2*k];
          expect_item.sums[k].q = value[5+2*k];
        end
        expected_items.push_back(expect_item);
        dumps_sent++;
        if (kind[0]) updates_expected++;
        if (kind[0] && sat[0]) sum_sat_expected++;
        dump_valid <= 1'b1;
        dump <= next;
        wait_cycles = 0;
        do begin
          @(negedge clk);
          take = $urandom_range(99) < 80;
          check_outputs(take, 1);
          item_ready <= take;
          wait_cycles++;
        end while (!dump_ready_seen);
        if (wait_cycles > longest_wait) longest_wait = wait_cycles;
        dump_valid <= 1'b0;
      end
    end
    $fclose(fd);
    prm_valid <= 1'b0;
  endtask

  // PHASES
  // Each phase sets the knobs, sends its dumps and lets the outputs drain.
  // Run and drain are called from one place only, because the C++ build
  // copies a task into every place that calls it.
  typedef struct {
    int unsigned dumps;
    int unsigned channels;
    int unsigned same_percent;
    int unsigned item_percent;
    int unsigned rec_percent;
    int unsigned dump_percent;
    bit          burst;
  } phase_t;

  phase_t phases[$];

  // A clearing write of INTEG_DUMPS placed on a cycle that takes a dump must leave a count of 1.
  // The take is sampled a quarter period after the falling edge, when the run task's drives have
  // settled. A half-period delay would wake the probe on the rising edge itself, in an order
  // against the clock that the language leaves open, and Verilator then loses that edge.
  task automatic clear_probe(output int unsigned hits);
    int unsigned waited = 0;
    hits = 0;
    while (hits < 10 && waited < 30000) begin
      @(negedge clk);
      #0.5;
      waited++;
      if (!u_dut.dump_take) continue;
      reg_req = '{req: 1'b1, wr: 1'b1, addr: 12'h000, wdata: '0};
      @(negedge clk);
      reg_req = '{req: 1'b1, wr: 1'b0, addr: 12'h000, wdata: '0};
      @(negedge clk);
      reg_req = '0;
      `YF_CHECK_EQ(reg_rdata, 32'd1, "dump taken in the clearing cycle counts");
      hits++;
      repeat (13) @(negedge clk);
    end
  endtask

  // PARAMETER WRITE BEFORE A DUMP
  // Each write lands in the cycle before a dump of its channel and bank is taken. The channel's
  // earlier dumps saw the word from before the write. The next write waits for the item, because
  // the specification does not fix which word a dump in flight uses.
  int unsigned next_cycle_takes = 0;
  int unsigned prm_cases = 0;

  function automatic prm_write_t bank_word(int unsigned c, bit b, int w);
    prm_write_t write;
    logic [127:0] code = 128'(lanes[c].bank[b].code);
    write.channel = CH_W'(c);
    write.bank = b;
    write.addr = {PRM_UNIT_INTEG, 8'(w)};
    write.data = (w == 0) ? {30'd0, lanes[c].bank[b].raw, lanes[c].bank[b].data}
                          : code[32*(w-1)+:32];
    return write;
  endfunction

  function automatic void change_word(int unsigned c, bit b, int w, int unsigned sec);
    if (w == 0) begin
      lanes[c].bank[b].raw = !lanes[c].bank[b].raw;
    end else begin
      for (int i = 32 * (w - 1); i < 32 * w && i < 100; i++) begin
        lanes[c].bank[b].code[i] = $urandom_range(1);
      end
      lanes[c].bank[b].code[sec] = !lanes[c].bank[b].code[sec];
    end
  endfunction

  task automatic settle();
    int unsigned limit = 2000;
    while ((expected_items.size() != 0 || expected_records.size() != 0) && limit != 0) begin
      @(negedge clk);
      check_outputs(1, 1);
      item_ready <= 1'b1;
      rec_ready <= 1'b1;
      limit--;
    end
    `YF_CHECK(limit != 0, "outputs drain");
    repeat (4) begin
      @(negedge clk);
      check_outputs(1, 1);
    end
  endtask

  task automatic prm_next_cycle();
    int unsigned channels[5] = '{0, 1, 37, 64, 127};
    item_ready <= 1'b1;
    rec_ready <= 1'b1;
    foreach (channels[k]) begin
      int unsigned c = channels[k];
      lanes[c] = '{default: 0};
      model[c] = '{default: 0};
      for (int b = 0; b < 2; b++) begin
        lanes[c].bank[b] = random_bank();
        lanes[c].bank[b].data = 0;
        queue_bank(c, b);
      end
    end
    while (prm_queue.size() != 0) begin
      @(negedge clk);
      prm_valid <= 1'b1;
      prm <= prm_queue.pop_front();
    end
    @(negedge clk);
    prm_valid <= 1'b0;

    for (int round = 0; round < 4; round++) begin
      foreach (channels[k]) begin
        for (int w = 0; w < 5; w++) begin
          int unsigned c = channels[k];
          bit b = (round + w) % 2;
          int unsigned sec = (w == 0) ? $urandom_range(99)
                                      : 32 * (w - 1) + $urandom_range(w == 4 ? 3 : 31);
          dump_t d = '0;
          int unsigned waited = 0;
          settle();

          // write, then the dump in the next cycle
          change_word(c, b, w, sec);
          @(negedge clk);
          check_outputs(1, 1);
          prm_valid <= 1'b1;
          prm <= bank_word(c, b, w);
          d.channel = CH_W'(c);
          d.gen = b;
          d.seq = 16'(lanes[c].seq++);
          d.flags.start = 1'b1;
          d.flags.block_end = 1'b1;
          d.flags.interval_end = 1'b1;
          d.frame.sec = 7'(sec);
          d.samples = NSAMP_W'($urandom_range(20000, 1));
          d.epoch_time = {$urandom, $urandom};
          d.car_freq = $urandom;
          d.code_rate = $urandom;
          d.car_phase = {$urandom, $urandom};
          d.code_frac = $urandom;
          for (int j = 0; j < 6; j++) begin
            d.sums[j].i = SUM_W'(random_sum(c));
            d.sums[j].q = SUM_W'(random_sum(c));
          end
          model_dump(d);
          dumps_sent++;
          @(negedge clk);
          check_outputs(1, 1);
          prm_valid <= 1'b0;
          dump_valid <= 1'b1;
          dump <= d;
          do begin
            @(negedge clk);
            check_outputs(1, 1);
            waited++;
          end while (!dump_ready_seen);
          if (waited == 1) next_cycle_takes++;
          dump_valid <= 1'b0;
          dump <= dump_t'($urandom);
          prm_cases++;
        end
      end
    end
    settle();
  endtask

  initial begin
    string name;
    int unsigned start_cycle;
    logic [11:0] offsets[4];
    int unsigned expected[4];
    offsets = '{12'h000, 12'h004, 12'h008, 12'h00C};
    name = "random";
    void'(yf_tb_pkg::seed_from_plusargs());
    void'($value$plusargs("scenario=%s", name));
    $display("ACC_WIDTH %0d MAX_M %0d scenario %s", ACC_WIDTH, MAX_M, name);
    rst_n = 1'b0;
    reg_req = '0;
    prm_valid = 1'b0;
    prm = '0;
    dump_valid = 1'b0;
    dump = '0;
    item_ready = 1'b0;
    rec_ready = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    if (name == "clear") begin
      int unsigned hits;
      setup(NUM_CH);
      item_ready_percent = 80;
      rec_ready_percent = 80;
      fork
        run(4000, NUM_CH, 0);
        clear_probe(hits);
      join
      drain();
      `YF_CHECK_EQ(hits, 10, "clears placed on a dump");
      `YF_FINISH
    end

    if (name == "prm_next_cycle") begin
      prm_next_cycle();
      $display("%0d writes before a dump, %0d dumps taken in the cycle after the write",
               prm_cases, next_cycle_takes);
      `YF_CHECK_EQ(next_cycle_takes, prm_cases, "dumps taken in the cycle after the write");
      `YF_CHECK_EQ(items_seen, dumps_sent, "one item per dump");
      `YF_FINISH
    end

    if (name == "saturation") begin
      saturation_percent = 60;
      setup(8);
      phases.push_back('{8000, 8, 0, 80, 80, 60, 0});
    end else if (name == "vectors") begin
      string test_dir;
      test_dir = ".";
      void'($value$plusargs("test_dir=%s", test_dir));
      run_vectors({test_dir, "/integ_vectors.txt"});
      phases.push_back('{0, 1, 0, 100, 100, 100, 0});
    end else begin
      setup(NUM_CH);
      phases.push_back('{6000, 24, 10, 80, 80, 60, 0});
      phases.push_back('{2000, NUM_CH, 5, 20, 10, 60, 0});
      phases.push_back('{6000, NUM_CH, 0, 95, 95, 100, 0});
      // A burst of one dump per channel with free outputs and no records,
      // as after 128 aligned epochs: at most four cycles per dump.
      phases.push_back('{NUM_CH, NUM_CH, 0, 100, 100, 100, 1});
    end

    foreach (phases[p]) begin
      item_ready_percent = phases[p].item_percent;
      rec_ready_percent = phases[p].rec_percent;
      dump_percent = phases[p].dump_percent;
      if (phases[p].burst) begin
        for (int unsigned c = 0; c < NUM_CH; c++) begin
          lanes[c].bank[0].raw = 0;
          lanes[c].bank[1].raw = 0;
          queue_bank(c, 0);
          queue_bank(c, 1);
        end
        flip_percent = 0;
        sequential = 1;
        while (prm_queue.size() != 0) begin
          @(negedge clk);
          prm_valid <= 1'b1;
          prm <= prm_queue.pop_front();
        end
        @(negedge clk);
        prm_valid <= 1'b0;
      end
      start_cycle = cycle;
      run(phases[p].dumps, phases[p].channels, phases[p].same_percent);
      if (phases[p].burst) begin
        $display("burst of %0d dumps took %0d cycles", NUM_CH, cycle - start_cycle);
        `YF_CHECK(cycle - start_cycle <= 4 * NUM_CH, "burst within four cycles per dump");
      end
      drain();
    end
    if (name == "saturation") begin
      `YF_CHECK(sum_sat_expected >= 4, $sformatf("saturation reached in %0d intervals",
                                                 sum_sat_expected));
    end

    // COUNTERS
    expected = '{dumps_sent, updates_expected, records_seen, sum_sat_expected};
    for (int r = 0; r < 4; r++) begin
      @(negedge clk);
      reg_req.req <= 1'b1;
      reg_req.wr <= 1'b0;
      reg_req.addr <= offsets[r];
      @(negedge clk);
      reg_req.req <= 1'b0;
      `YF_CHECK_EQ(reg_rdata, expected[r], $sformatf("counter at 'h%0h", offsets[r]));
    end
    `YF_CHECK_EQ(items_seen, dumps_sent, "one item per dump");
    $display("dumps %0d updates %0d records %0d", dumps_sent, updates_expected, records_seen);
    if (name == "vectors") $display("longest dump offer %0d cycles", longest_wait);
    if (name != "vectors") begin
      $display("pairs %0d (%0d opening) negated %0d clamped %0d", pairs, opening_pairs, negated,
               clamps);
      `YF_CHECK(pairs > 0 && opening_pairs > 0 && negated > 0, "pairs and wipe-offs exercised");
      $display("pairs dropped for a step %0d, load reports: first epoch %0d later %0d none %0d new generation %0d from a dropped dump %0d 20 or more periods old %0d",
               step_drops, reports_loaded, reports_later, reports_missed, reports_flip,
               reports_from_drop, reports_old);
      $display("load reports after a dropped interval end %0d, ages past 127 periods %0d",
               reports_lost_end, reports_wide);
    end
    if (name == "random") begin
      `YF_CHECK(step_drops >= 20 && reports_loaded >= 20 && reports_later >= 5 &&
                reports_missed >= 5 && reports_flip >= 5 && reports_from_drop >= 3 &&
                reports_old >= 3 && reports_lost_end >= 5,
                "load reports and dropped pairs exercised");
      if (MAX_M >= 4) `YF_CHECK(reports_wide >= 3, "load ages past seven bits exercised");
    end
    `YF_FINISH
  end

endmodule
