// Behavioral lane model for the lane testbench, one window at a time.
package tb_corr_model_pkg;

  import yf_pkg::*;

  localparam int CM_WORDS = 20480;

  // Code memory shared by the testbench's responder and the model.
  bit [31:0] cm_mem[CM_WORDS];

  // STIMULUS ITEMS
  typedef enum {
    STIM_PRM,
    STIM_COMMIT,
    STIM_PEND
  } stim_kind_e;

  typedef struct {
    stim_kind_e kind;
    int window;  // applied before this window, or inside it when offset >= 0
    int offset;  // cycle after the window strobe, -1 between windows
    int slot;
    bit bank;
    int addr;
    bit [31:0] data;
    commit_flags_t flags;
    bit [63:0] not_before;
    pending_t pend;
  } stim_t;

  // CODES
  function automatic bit lfsr_out(bit [13:0] state, int length);
    return (length == 0) ? 1'b0 : state[length-1];
  endfunction

  function automatic bit [13:0] lfsr_step(bit [13:0] state, bit [13:0] mask, int length);
    bit [13:0] next;
    next = {state[12:0], ^(state & mask)};
    return next & 14'((1 << length) - 1);
  endfunction

  // Chips of one period, generated straight from the parameter words.
  function automatic void make_code(input bit [LANE_WORDS-1:0][31:0] words, ref bit chips[]);
    int length;
    length = int'(words[int'(LANE_CODE)][13:0]);
    chips = new[length];
    if (words[int'(LANE_CODE)][20]) begin
      int num;
      num = int'(words[int'(LANE_CODE)][19:14]);
      for (int j = 0; j < length; j++) begin
        chips[j] = cm_mem[320*num+j/32][j%32];
      end
    end else begin
      bit [13:0] state[2], mask[2], init[2];
      int len[2], reload[2], count[2];
      for (int g = 0; g < 2; g++) begin
        mask[g] = words[int'(LANE_G1_CTRL)+2*g][13:0];
        len[g] = int'(words[int'(LANE_G1_CTRL)+2*g][17:14]);
        init[g] = words[int'(LANE_G1_STATE)+2*g][13:0] & 14'((1 << len[g]) - 1);
        reload[g] = int'(words[int'(LANE_G1_STATE)+2*g][27:14]);
        state[g] = init[g];
        count[g] = 0;
      end
      for (int j = 0; j < length; j++) begin
        chips[j] = lfsr_out(state[0], len[0]) ^ lfsr_out(state[1], len[1]);
        for (int g = 0; g < 2; g++) begin
          count[g]++;
          if (reload[g] != 0 && count[g] == reload[g]) begin
            state[g] = init[g];
            count[g] = 0;
          end else begin
            state[g] = lfsr_step(state[g], mask[g], len[g]);
          end
        end
      end
    end
  endfunction

  // SLOT MODEL
  class slot_model;
    int slot;
    int acc_width;
    bit [LANE_WORDS-1:0][31:0] bank[2];

    bit running;
    bit gen;
    bit [63:0] phase;
    bit [31:0] freq;
    bit [31:0] freq_frac;
    bit [31:0] rate;
    bit [31:0] code_frac;
    int chip;
    bit [31:0] code_rate;
    bit [14:0] noise;
    longint acc[6][2];
    bit sat;
    int samples;
    frame_t frame;
    bit [15:0] seq;
    bit first_dump, expect_none, late, set_b, drop_pending;
    bit loaded, stepped;  // the epoch's own load, reported in its dump
    load_report_t load;  // first load since the last delivered interval end
    bit load_open;  // no epoch since the report was cleared
    bit load_over_end;  // the reported load came before a dropped interval end
    int load_position;  // periods from the interval's start to that load
    bit load_from_drop;  // the dump of that load was dropped
    int interval_periods;  // periods of the interval so far
    // delivered interval-end dumps, by the first load of their interval
    int reports_from_drop;  // at the first epoch, reported by a dropped dump
    int reports_at[4];  // at period 0 to 3 of the interval, reported by a delivered dump
    int reports_none;  // no load in an interval of more than one period
    int reports_over_end[2];  // load before a dropped interval end, at K = 1 and K above 1
    bit flip_armed, flip_stop, flip_reload;

    bit commit_valid;
    commit_flags_t commit_flags;
    bit [63:0] commit_nb;
    bit [63:0] commit_take;

    bit pend_valid;
    pending_t pend;

    bit buffer_full;
    int late_count;

    // measurement latch: C/N0 and the state before the last window's sample
    bit [15:0] cn0;
    bit pre_valid;
    bit pre_gen;
    int pre_chip;
    bit [31:0] pre_code_frac;
    bit [63:0] pre_phase;
    bit [31:0] pre_freq;
    bit [15:0] pre_cn0;
    bit started_now;  // the slot started at the last window
    bit epoch_now;  // the last window's sample ended a period
    int drop_count;

    // chips of the previous, current and next period
    bit have_prev;
    bit prev_code[];
    bit cur_code[];
    bit next_code[];

    function new(int slot, int acc_width);
      this.slot = slot;
      this.acc_width = acc_width;
      running = 0;
      gen = 0;
      commit_valid = 0;
      pend_valid = 0;
      buffer_full = 0;
      late_count = 0;
      drop_count = 0;
      reports_from_drop = 0;
      reports_at = '{default: 0};
      reports_none = 0;
      reports_over_end = '{default: 0};
      flip_armed = 0;
      for (int b = 0; b < 2; b++) bank[b] = '0;
    endfunction

    function slot_cfg_t cfg(bit b);
      slot_cfg_t c;
      bit [LANE_WORDS-1:0][31:0] w;
      w = bank[b];
      c = '0;
      c.code_len = w[int'(LANE_CODE)][13:0];
      c.code_num = w[int'(LANE_CODE)][19:14];
      c.mem_src = w[int'(LANE_CODE)][20];
      c.boc = w[int'(LANE_CODE)][21];
      c.band = band_e'(w[int'(LANE_CODE)][22]);
      c.tap_ve = w[int'(LANE_TAPS_A)][9:0];
      c.tap_e = w[int'(LANE_TAPS_A)][19:10];
      c.tap_p = w[int'(LANE_TAPS_A)][29:20];
      c.tap_l = w[int'(LANE_TAPS_B)][9:0];
      c.tap_vl = w[int'(LANE_TAPS_B)][19:10];
      c.blk_len = w[int'(LANE_FRAME)][4:0];
      c.int_len = w[int'(LANE_FRAME)][7:5];
      c.sec_len = w[int'(LANE_FRAME)][14:8];
      c.frame0 = {w[int'(LANE_FRAME)][19:15], w[int'(LANE_FRAME)][22:20], w[int'(LANE_FRAME)][29:23]};
      return c;
    endfunction

    // chip at a position relative to the current period, -1 when there is none
    function int chip_at(int pos);
      if (pos < 0) begin
        if (!have_prev) return -1;
        return int'(prev_code[prev_code.size()+pos]);
      end
      if (pos >= cur_code.size()) return int'(next_code[pos-cur_code.size()]);
      return int'(cur_code[pos]);
    endfunction

    function void commit(commit_flags_t flags, bit [63:0] not_before, bit [63:0] take);
      if (!running && !flags.enable) return;
      commit_valid = 1;
      commit_flags = flags;
      commit_nb = not_before;
      commit_take = take;
    endfunction

    function void start();
      slot_cfg_t c;
      gen = !gen;
      c = cfg(gen);
      running = 1;
      phase = {32'd0, bank[gen][int'(LANE_CAR_PHASE)]};
      freq = bank[gen][int'(LANE_CAR_FREQ)];
      freq_frac = 0;
      rate = bank[gen][int'(LANE_CAR_RATE)];
      code_rate = bank[gen][int'(LANE_CODE_RATE)];
      code_frac = bank[gen][int'(LANE_CODE_FRAC)];
      chip = 0;
      noise = '1;
      foreach (acc[t, c2]) acc[t][c2] = 0;
      sat = 0;
      samples = 0;
      frame = c.frame0;
      seq = 0;
      first_dump = 1;
      expect_none = 1;
      late = 0;
      set_b = 0;
      drop_pending = 0;
      load = '0;
      load_open = 1;
      load_over_end = 0;
      load_from_drop = 0;
      interval_periods = 0;
      flip_armed = 0;
      have_prev = 0;
      cn0 = 0;
      make_code(bank[gen], cur_code);
      next_code = cur_code;
      commit_valid = 0;
    endfunction

    // A memory code waits for its first three code-memory words.
    function bit [63:0] earliest_start();
      return commit_take + (cfg(!gen).mem_src ? 64 : 8);
    endfunction

    function bit start_due(bit [63:0] wtime);
      bit [63:0] start_time;
      if (running || !commit_valid || !commit_flags.enable) return 0;
      start_time = earliest_start();
      if (commit_flags.timed && commit_nb > start_time) start_time = commit_nb;
      return wtime == start_time;
    endfunction

    // One window: start if due, then the sample. Returns 1 with a dump when one is delivered.
    function bit window(bit [63:0] wtime, band_samples_t samples_in, output dump_t dump);
      slot_cfg_t c;
      sample_t x;
      int cos_v, sin_v, wi, wq;
      int tap_value[6];
      int offsets[5];
      longint limit;
      bit carry;
      bit [32:0] sum33;
      bit [63:0] fw;
      bit epoch;
      bit delivered;

      delivered = 0;
      dump = '0;
      pre_valid = 0;
      started_now = 0;
      epoch_now = 0;
      if (!running && commit_valid && commit_flags.enable) begin
        bit [63:0] start_time;
        start_time = earliest_start();
        if (commit_flags.timed && commit_nb > start_time) start_time = commit_nb;
        if (wtime == start_time) begin
          start();
          started_now = 1;
        end
      end
      if (!running) return 0;
      pre_valid = 1;
      pre_gen = gen;
      pre_chip = chip;
      pre_code_frac = code_frac;
      pre_phase = phase;
      pre_freq = freq;
      pre_cn0 = cn0;

      c = cfg(gen);
      x = (c.band == BAND_L5) ? samples_in.l5 : samples_in.l1;
      case (phase[31:29])
        0: begin cos_v = 3; sin_v = 1; end
        1: begin cos_v = 1; sin_v = 3; end
        2: begin cos_v = -1; sin_v = 3; end
        3: begin cos_v = -3; sin_v = 1; end
        4: begin cos_v = -3; sin_v = -1; end
        5: begin cos_v = -1; sin_v = -3; end
        6: begin cos_v = 1; sin_v = -3; end
        default: begin cos_v = 3; sin_v = -1; end
      endcase
      wi = int'(x.i) * cos_v + int'(x.q) * sin_v;
      wq = int'(x.q) * cos_v - int'(x.i) * sin_v;

      offsets = '{int'(c.tap_ve), int'(c.tap_e), int'(c.tap_p), int'(c.tap_l), int'(c.tap_vl)};
      for (int t = 0; t < 5; t++) begin
        int u, whole, b;
        u = int'(code_frac[31:24]) + offsets[t];
        whole = (u >= 0) ? u / 256 : -((-u + 255) / 256);
        b = chip_at(chip + whole);
        if (b < 0) tap_value[t] = 0;
        else begin
          tap_value[t] = (b == 1) ? -1 : 1;
          if (c.boc && ((u & 32'h80) != 0)) tap_value[t] = -tap_value[t];
        end
      end
      tap_value[5] = noise[14] ? -tap_value[2] : tap_value[2];

      limit = longint'(1) << (acc_width - 1);
      for (int t = 0; t < 6; t++) begin
        acc[t][0] += tap_value[t] * wi;
        acc[t][1] += tap_value[t] * wq;
        for (int q = 0; q < 2; q++) begin
          if (acc[t][q] > limit - 1) begin
            acc[t][q] = limit - 1;
            sat = 1;
          end
          if (acc[t][q] < -limit) begin
            acc[t][q] = -limit;
            sat = 1;
          end
        end
      end

      // advance
      phase = phase + {{32{freq[31]}}, freq};
      fw = {freq, freq_frac} + {{32{rate[31]}}, rate};
      {freq, freq_frac} = fw;
      sum33 = {1'b0, code_frac} + {1'b0, code_rate};
      code_frac = sum33[31:0];
      carry = sum33[32];
      samples++;
      epoch = 0;
      if (carry) begin
        chip++;
        noise = {noise[13:0], noise[14] ^ noise[13]};
        if (chip == int'(c.code_len)) begin
          chip = 0;
          epoch = 1;
        end
      end
      if (!epoch) return 0;
      epoch_now = 1;

      // dump
      dump.channel = 7'(slot);
      dump.gen = gen;
      dump.flags.start = first_dump;
      dump.flags.flip = flip_armed;
      dump.flags.final_dump = flip_armed && flip_stop;
      dump.flags.late = late;
      dump.flags.dropped = drop_pending;
      dump.flags.sat = sat;
      dump.flags.set_b = set_b;
      dump.flags.block_end = (int'(frame.period) == int'(c.blk_len) - 1);
      dump.flags.interval_end = dump.flags.block_end && (int'(frame.block) == int'(c.int_len) - 1);
      dump.seq = seq + 1;
      dump.epoch_time = wtime + 1;
      dump.samples = NSAMP_W'(samples);
      dump.frame = frame;
      dump.car_freq = freq;
      dump.code_rate = code_rate;
      dump.car_phase = phase;
      dump.code_frac = code_frac;
      for (int t = 0; t < 6; t++) begin
        dump.sums[t].i = 32'(acc[t][0]);
        dump.sums[t].q = 32'(acc[t][1]);
      end
      // A final dump is kept behind a full buffer and is never dropped.
      if (buffer_full && !dump.flags.final_dump) begin
        drop_count++;
        drop_pending = 1;
      end else begin
        buffer_full = 1;
        delivered = 1;
        drop_pending = 0;
      end
      epoch_steps(wtime + 1);
      dump.flags.loaded = loaded;
      dump.flags.stepped = stepped;
      if (!load.valid && loaded) begin
        load.valid = 1;
        load.first = load_open;
        load.seq = dump.seq;
        load_position = interval_periods;
        load_from_drop = !delivered;
      end
      load_open = 0;
      dump.load = load;
      interval_periods++;
      // The report is cleared at a flip and at a delivered interval end, and a dropped interval
      // end leaves it for the next interval.
      if (dump.flags.interval_end && !delivered && !dump.flags.flip) begin
        if (load.valid) load_over_end = 1;
      end else if (dump.flags.interval_end || dump.flags.flip) begin
        if (delivered && load.valid && load_from_drop && load.first) reports_from_drop++;
        if (delivered && load.valid && !load_from_drop && load_position < 4) begin
          reports_at[load_position]++;
        end
        if (delivered && !load.valid && interval_periods > 1) reports_none++;
        if (delivered && load.valid && load_over_end) begin
          reports_over_end[int'(c.blk_len) * int'(c.int_len) > 1]++;
        end
        load = '0;
        load_open = 1;
        load_over_end = 0;
        load_from_drop = 0;
        interval_periods = 0;
      end
      return delivered;
    endfunction

    function void epoch_steps(bit [63:0] etime);
      slot_cfg_t c, cn, cnext;
      bit match, reload, flip, stop, use_b;
      bit [15:0] seq_next;
      nco_words_t words;

      c = cfg(gen);
      cn = cfg(!gen);
      seq_next = seq + 1;
      flip = flip_armed;
      stop = flip_armed && flip_stop;
      reload = flip && flip_reload && !flip_stop;
      match = 0;
      use_b = 0;
      if (pend_valid) begin
        if (pend.gen == gen && pend.target == seq_next) begin
          match = 1;
          pend_valid = 0;
        end else if (pend.gen != gen || $signed(pend.target - seq_next) < 0) begin
          pend_valid = 0;
        end
      end
      if (reload) begin
        freq = bank[!gen][int'(LANE_CAR_FREQ)];
        freq_frac = 0;
        rate = bank[!gen][int'(LANE_CAR_RATE)];
        code_rate = bank[!gen][int'(LANE_CODE_RATE)];
      end else if (match) begin
        use_b = pend.b_valid && etime >= pend.b_stamp;
        words = use_b ? pend.set_b : pend.set_a;
        freq = words.car_freq;
        freq_frac = 0;
        rate = words.car_rate;
        code_rate = words.code_rate;
        phase = phase + {{32{words.phase_step[31]}}, words.phase_step};
        cn0 = pend.cn0;
      end
      late = !match && !reload && !stop && !expect_none;
      if (late) late_count++;
      set_b = use_b;
      loaded = match && !reload && !stop;
      stepped = loaded && words.phase_step != 0;
      first_dump = 0;
      expect_none = flip;
      sat = 0;
      samples = 0;
      foreach (acc[t, q]) acc[t][q] = 0;
      seq = seq_next;

      // frame and code of the next period
      have_prev = 1;
      prev_code = cur_code;
      cur_code = next_code;
      if (flip) begin
        frame.period = 0;
        frame.block = 0;
        frame.sec = (cn.sec_len == 0) ? 0 : 7'((int'(frame.sec) + 1) % int'(cn.sec_len));
        gen = !gen;
        flip_armed = 0;
        pend_valid = 0;
        if (stop) running = 0;
      end else begin
        if (int'(frame.period) + 1 >= int'(c.blk_len)) begin
          frame.period = 0;
          frame.block = (int'(frame.block) + 1 >= int'(c.int_len)) ? 0 : frame.block + 1;
        end else begin
          frame.period++;
        end
        frame.sec = (int'(frame.sec) + 1 >= int'(c.sec_len)) ? 0 : frame.sec + 1;
      end
      next_code = cur_code;

      // deciding epoch
      cnext = cfg(gen);
      if (running && commit_valid && (!commit_flags.timed || etime >= commit_nb) &&
          int'(frame.period) == int'(cnext.blk_len) - 1 &&
          int'(frame.block) == int'(cnext.int_len) - 1) begin
        flip_armed = 1;
        flip_stop = !commit_flags.enable;
        flip_reload = commit_flags.reload_nco;
        commit_valid = 0;
        if (!flip_stop) make_code(bank[!gen], next_code);
      end
    endfunction
  endclass

  // LANE MODEL
  class lane_model;
    slot_model slots[8];

    function new(int acc_width);
      for (int s = 0; s < 8; s++) slots[s] = new(s, acc_width);
    endfunction

    // take is the receiver time, in windows started, when the item arrived
    function void apply(stim_t item, bit [63:0] take);
      slot_model m;
      m = slots[item.slot];
      case (item.kind)
        STIM_PRM: m.bank[item.bank][item.addr] = item.data;
        STIM_COMMIT: m.commit(item.flags, item.not_before, take);
        default: begin
          m.pend_valid = 1;
          m.pend = item.pend;
        end
      endcase
    endfunction
  endclass

endpackage
