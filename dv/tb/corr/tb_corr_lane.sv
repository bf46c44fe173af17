// Lane testbench: drives windows and items, checks every dump and the late and drop counters.
`include "yf_tb_pkg.svh"

module tb_corr_lane #(
    parameter int unsigned ACC_WIDTH = 24
);

  import yf_pkg::*;
  import tb_corr_model_pkg::*;

  localparam logic [3:0] LANE = 4'd5;
  localparam int CM_LATENCY = 2;

  logic clk = 1'b0;
  logic rst_n;
  logic window_start;
  band_samples_t samples;
  rx_time_t window_time;
  logic prm_valid;
  prm_write_t prm;
  logic commit_valid;
  commit_req_t commit;
  logic pend_valid;
  pending_t pend;
  logic [7:0] cm_req;
  logic [7:0][14:0] cm_addr;
  logic cm_gnt_valid;
  logic [2:0] cm_gnt_slot;
  logic cm_rsp_valid;
  logic [2:0] cm_rsp_slot;
  logic [31:0] cm_rsp_data;
  logic dump_valid;
  dump_t dump;
  logic dump_ready;
  logic [7:0] running;
  logic [7:0] gen;
  logic [7:0][15:0] late_count;
  logic [7:0][15:0] drop_count;
  logic latch;
  logic snap_valid;
  yf_corr_pkg::snapshot_t snap;
  logic snap_ready;
  logic snap_done;

  always #1 clk = !clk;

  yf_corr_lane #(
      .ACC_WIDTH(ACC_WIDTH)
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
      .o_cm_req      (cm_req),
      .o_cm_addr     (cm_addr),
      .i_cm_gnt_valid(cm_gnt_valid),
      .i_cm_gnt_slot (cm_gnt_slot),
      .i_cm_rsp_valid(cm_rsp_valid),
      .i_cm_rsp_slot (cm_rsp_slot),
      .i_cm_rsp_data (cm_rsp_data),
      .o_dump_valid  (dump_valid),
      .o_dump        (dump),
      .i_dump_ready  (dump_ready),
      .i_lane_index  (LANE),
      .o_running     (running),
      .o_gen         (gen),
      .o_late_count  (late_count),
      .o_drop_count  (drop_count),
      .i_ho_watch        ('0),
      .o_ho_bus_valid    (),
      .o_ho_bus          (),
      .i_ho_start_valid  (1'b0),
      .i_ho_start        ('0),
      .o_ho_started      (),
      .i_ho_release_valid(1'b0),
      .i_ho_release_slot ('0),
      .i_latch       (latch),
      .o_snap_valid  (snap_valid),
      .o_snap        (snap),
      .i_snap_ready  (snap_ready),
      .o_snap_done   (snap_done)
  );

  // SCENARIO
  stim_t items[int][$];  // by window
  band_samples_t window_samples[$];
  bit window_ready_low[$];
  bit [63:0] time_base = 64'h1000;
  dump_t expected[8][$];
  int expected_late[8];
  int expected_drop[8];
  bit use_model = 1'b1;
  bit gaps = 1'b0;
  string test_name = "gold_ca";
  lane_model model;
  int dumps_checked = 0;
  int flag_count[11];  // checked dumps with each flag, by bit
  int loads_without_step;
  int flag_needed[11];  // a scenario's floor, so that its corner cases are seen
  // floors on interval reports: dropped, periods 0 to 3, none, kept over a dropped interval
  // end at K = 1 and at K above 1
  int report_needed[8];
  int cycle_count = 0;

  // composer in the testbench: words for the next epoch from each model dump
  typedef enum {
    COMPOSE_NONE,
    COMPOSE_TRACK,  // set A and B with alternating stamps
    COMPOSE_STAMP,  // set B stamped exactly at the predicted epoch time
    COMPOSE_LOAD_CYCLE,  // update and commit at the slot's load cycle
    COMPOSE_LATE  // runs of one to three sets after their epochs, at the start of intervals
  } compose_e;
  compose_e compose[8];
  int compose_count[8];
  int compose_intervals[8];  // interval ends the composer has seen
  longint predicted_time[8];  // epoch time the composer predicted for the slot's next dump
  int predicted_hits = 0;
  int predicted_misses = 0;
  int late_writes = 0;

  `YF_WATCHDOG(clk, 4000000)

  // MEASUREMENT LATCH
  // With +latch=N the testbench latches at least every N windows, and more often at windows that
  // are an epoch time or a start window of some slot. The expected snapshots are the model's
  // state before each latched window's sample.
  int latch_every = 0;
  bit latch_window[int];
  int last_latch_window = -100;
  yf_corr_pkg::snapshot_t expected_snap[$];
  int latches = 0;
  int snaps_checked = 0;
  int snaps_at_epoch = 0;  // snapshots at one of the slot's epoch times
  int snaps_at_start = 0;  // snapshots at the slot's start window
  int stops_at_latch = 0;  // slots whose final epoch time was a latch time
  int cn0_nonzero = 0;
  bit latch_corners = 0;  // +latch_corners: a start and a stop must meet a latch

  // The drain takes two snapshots in three cycles.
  assign snap_ready = (cycle_count % 3) != 2;

  function automatic string snap_diff(yf_corr_pkg::snapshot_t got, yf_corr_pkg::snapshot_t exp);
    if (got.slot !== exp.slot) return $sformatf("slot %0d/%0d", got.slot, exp.slot);
    if (got.gen !== exp.gen) return $sformatf("gen %0h/%0h", got.gen, exp.gen);
    if (got.chip !== exp.chip) return $sformatf("chip %0d/%0d", got.chip, exp.chip);
    if (got.code_frac !== exp.code_frac)
      return $sformatf("code_frac %0h/%0h", got.code_frac, exp.code_frac);
    if (got.phase !== exp.phase) return $sformatf("phase %0h/%0h", got.phase, exp.phase);
    if (got.freq !== exp.freq) return $sformatf("freq %0h/%0h", got.freq, exp.freq);
    if (got.cn0 !== exp.cn0) return $sformatf("cn0 %0h/%0h", got.cn0, exp.cn0);
    return "";
  endfunction

  // The lane's copies of a window are complete nine cycles after its strobe.
  int latch_strobe_cycle = -100;
  int done_pulses = 0;

  always @(posedge clk) begin
    if (rst_n && window_start && latch) latch_strobe_cycle = cycle_count;
    if (rst_n && snap_done) begin
      `YF_CHECK_EQ(cycle_count - latch_strobe_cycle, 9, "copies done nine cycles after the strobe");
      done_pulses++;
    end
  end

  always @(posedge clk) begin
    if (rst_n && snap_valid && snap_ready) begin
      if (expected_snap.size() == 0) begin
        `YF_CHECK(0, $sformatf("extra snapshot slot %0d", snap.slot));
      end else begin
        automatic yf_corr_pkg::snapshot_t exp = expected_snap.pop_front();
        automatic string diff = snap_diff(snap, exp);
        `YF_CHECK(diff == "", $sformatf("snapshot %0d: %s", snaps_checked, diff));
        snaps_checked++;
      end
    end
  end

  // Decides whether window w latches, after the window's items reached the model.
  function automatic bit latch_decide(int w);
    bit at_epoch;
    bit at_start;
    bit at_stop;
    if (latch_every == 0 || w - last_latch_window < 4) return 0;
    at_epoch = 0;
    at_start = 0;
    at_stop = 0;
    for (int s = 0; s < 8; s++) begin
      if (model.slots[s].epoch_now) at_epoch = 1;
      if (model.slots[s].epoch_now && !model.slots[s].running) at_stop = 1;
      if (model.slots[s].start_due(time_base + 64'(w))) at_start = 1;
    end
    if (!(w - last_latch_window >= latch_every || at_start || at_stop ||
          (at_epoch && $urandom_range(1) == 0)))
      return 0;
    for (int s = 0; s < 8; s++) begin
      if (model.slots[s].epoch_now && model.slots[s].running) snaps_at_epoch++;
      if (model.slots[s].epoch_now && !model.slots[s].running) stops_at_latch++;
    end
    last_latch_window = w;
    latches++;
    return 1;
  endfunction

  function automatic void latch_expect(int w);
    for (int s = 0; s < 8; s++) begin
      slot_model m;
      m = model.slots[s];
      if (!m.pre_valid) continue;
      if (m.started_now) snaps_at_start++;
      if (m.pre_cn0 != 0) cn0_nonzero++;
      expected_snap.push_back('{slot: 3'(s), gen: m.pre_gen, chip: CHIP_W'(m.pre_chip),
                                code_frac: m.pre_code_frac, phase: m.pre_phase,
                                freq: m.pre_freq, cn0: m.pre_cn0});
    end
  endfunction

  always_ff @(posedge clk) cycle_count <= cycle_count + 1;

  // CODE MEMORY RESPONDER
  logic [CM_LATENCY-1:0] rsp_pipe_valid;
  logic [CM_LATENCY-1:0][2:0] rsp_pipe_slot;
  logic [CM_LATENCY-1:0][14:0] rsp_pipe_addr;
  int cm_busy_percent = 0;
  int cm_worst_wait = 0;  // when set, every request waits this many cycles for its grant
  logic [2:0] cm_next;
  logic cm_busy_r;  // the arbiter serves other lanes this cycle
  int cm_wait[8];

  always_comb begin
    cm_gnt_valid = 1'b0;
    cm_gnt_slot  = '0;
    if (cm_worst_wait > 0) begin
      // the longest waiting request once it has waited its full time
      for (int slot = 0; slot < 8; slot++) begin
        if (cm_req[slot] && cm_wait[slot] >= cm_worst_wait &&
            (!cm_gnt_valid || cm_wait[slot] > cm_wait[cm_gnt_slot])) begin
          cm_gnt_valid = 1'b1;
          cm_gnt_slot  = 3'(slot);
        end
      end
    end else begin
      for (int o = 0; o < 8; o++) begin
        if (!cm_gnt_valid && cm_req[3'(cm_next+3'(o))]) begin
          cm_gnt_valid = 1'b1;
          cm_gnt_slot  = 3'(cm_next + 3'(o));
        end
      end
      if (cm_busy_r) cm_gnt_valid = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < 8; slot++) begin
      if (!rst_n || !cm_req[slot] || (cm_gnt_valid && cm_gnt_slot == 3'(slot))) cm_wait[slot] <= 0;
      else cm_wait[slot] <= cm_wait[slot] + 1;
    end
  end

  // Count the grants that came later than the worst case, which the test may not need.
  int cm_late_grants = 0;
  always_ff @(posedge clk) begin
    if (rst_n && cm_worst_wait > 0 && cm_gnt_valid && cm_wait[cm_gnt_slot] > cm_worst_wait) begin
      cm_late_grants <= cm_late_grants + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_pipe_valid <= '0;
      cm_next <= '0;
      cm_busy_r <= 1'b0;
    end else begin
      cm_busy_r <= ($urandom_range(99) < cm_busy_percent);
      rsp_pipe_valid <= {rsp_pipe_valid[CM_LATENCY-2:0], cm_gnt_valid};
      rsp_pipe_slot <= {rsp_pipe_slot[CM_LATENCY-2:0], cm_gnt_slot};
      rsp_pipe_addr <= {rsp_pipe_addr[CM_LATENCY-2:0], cm_addr[cm_gnt_slot]};
      if (cm_gnt_valid) cm_next <= cm_gnt_slot + 3'd1;
    end
  end

  assign cm_rsp_valid = rsp_pipe_valid[CM_LATENCY-1];
  assign cm_rsp_slot = rsp_pipe_slot[CM_LATENCY-1];
  assign cm_rsp_data = cm_mem[rsp_pipe_addr[CM_LATENCY-1]];

  // COVER POINTS
  c_lane_late_update :
  cover property (@(posedge clk) rst_n && dump_valid && dump_ready && dump.flags.late);

  c_lane_dropped_dump :
  cover property (@(posedge clk) rst_n && dump_valid && dump_ready && dump.flags.dropped);

  // set B of a pending update whose stamp is exactly the epoch time of its target epoch
  rx_time_t aid_stamp [128];
  seq_t     aid_target[128];
  bit       aid_valid [128];

  always @(posedge clk) begin
    if (pend_valid) begin
      aid_stamp[pend.channel]  <= pend.b_stamp;
      aid_target[pend.channel] <= pend.target;
      aid_valid[pend.channel]  <= pend.b_valid;
    end
  end

  c_lane_aid_stamp_at_epoch :
  cover property (@(posedge clk) rst_n && dump_valid && dump_ready && dump.flags.loaded &&
                  aid_valid[dump.channel] && aid_target[dump.channel] == dump.seq &&
                  aid_stamp[dump.channel] == dump.epoch_time);

  // reconfiguration taken in the slot's load cycle at a deciding epoch
  int strobe_cycle = 0;
  rx_time_t strobe_time;
  rx_time_t commit_epoch[8];  // epoch time of the window whose load cycle took the commit
  bit commit_in_load[8];
  bit [31:0] frame_word[8][2];  // lane FRAME word by slot and bank
  logic commit_at_dump;

  always @(posedge clk) begin
    if (rst_n && window_start) begin
      strobe_cycle <= cycle_count;
      strobe_time  <= window_time;
    end
    if (rst_n && prm_valid && prm.addr == {PRM_UNIT_LANE, LANE_FRAME}) begin
      frame_word[prm.channel[2:0]][prm.bank] <= prm.data;
    end
    if (rst_n && commit_valid && !window_start) begin
      automatic int slot = int'(commit.channel[2:0]);
      if (cycle_count - strobe_cycle == slot + 3 && commit.flags.enable && running[slot]) begin
        commit_in_load[slot] <= 1'b1;
        commit_epoch[slot]   <= strobe_time + 64'd1;
      end
    end
  end

  // The dump's frame is the period that ended, so the epoch decides when the next period is the
  // interval's last.
  always_comb begin
    automatic int slot = int'(dump.channel[2:0]);
    automatic bit [31:0] frame = frame_word[slot][dump.gen];
    automatic int periods = int'(frame[4:0]) * int'(frame[7:5]);
    automatic int index = int'(dump.frame.block) * int'(frame[4:0]) + int'(dump.frame.period);
    commit_at_dump = periods > 0 && (index + 2) % periods == 0 && commit_in_load[slot] &&
        commit_epoch[slot] == dump.epoch_time;
  end

  c_lane_commit_at_dump :
  cover property (@(posedge clk) rst_n && dump_valid && dump_ready && commit_at_dump);

  // latch whose window is the epoch time of one of the slot's dumps
  rx_time_t latch_time;
  rx_time_t dump_epoch[8];
  bit dump_seen[8];
  rx_time_t snap_time[8];
  bit snap_seen[8];

  always @(posedge clk) begin
    if (rst_n && window_start && latch) latch_time <= window_time;
    if (rst_n && dump_valid && dump_ready) begin
      dump_seen[dump.channel[2:0]]  <= 1'b1;
      dump_epoch[dump.channel[2:0]] <= dump.epoch_time;
    end
    if (rst_n && snap_valid && snap_ready) begin
      snap_seen[snap.slot] <= 1'b1;
      snap_time[snap.slot] <= latch_time;
    end
  end

  // The dump of that epoch can leave before or after the snapshot, behind a full buffer.
  c_lane_latch_at_epoch :
  cover property (@(posedge clk) rst_n &&
                  ((snap_valid && snap_ready && dump_seen[snap.slot] &&
                    dump_epoch[snap.slot] == latch_time) ||
                   (dump_valid && dump_ready && snap_seen[dump.channel[2:0]] &&
                    snap_time[dump.channel[2:0]] == dump.epoch_time)));

  // DUMP CHECKER
  function automatic string dump_diff(dump_t got, dump_t exp);
    if (got.channel !== exp.channel) return $sformatf("channel %0h/%0h", got.channel, exp.channel);
    if (got.gen !== exp.gen) return $sformatf("gen %0h/%0h", got.gen, exp.gen);
    // The reference model's vectors do not carry loaded and stepped, so only the testbench model
    // checks them.
    if (!use_model) exp.flags.loaded = got.flags.loaded;
    if (!use_model) exp.flags.stepped = got.flags.stepped;
    if (got.flags !== exp.flags) return $sformatf("flags %03h/%03h", got.flags, exp.flags);
    if (use_model && got.load !== exp.load)
      return $sformatf("load report %0b %0b %0d/%0b %0b %0d", got.load.valid, got.load.first,
                       got.load.seq, exp.load.valid, exp.load.first, exp.load.seq);
    if (got.seq !== exp.seq) return $sformatf("seq %0h/%0h", got.seq, exp.seq);
    if (got.epoch_time !== exp.epoch_time)
      return $sformatf("epoch_time %0h/%0h", got.epoch_time, exp.epoch_time);
    if (got.samples !== exp.samples) return $sformatf("samples %0h/%0h", got.samples, exp.samples);
    if (got.frame.period !== exp.frame.period)
      return $sformatf("period %0h/%0h", got.frame.period, exp.frame.period);
    if (got.frame.block !== exp.frame.block)
      return $sformatf("block %0h/%0h", got.frame.block, exp.frame.block);
    if (got.frame.sec !== exp.frame.sec) return $sformatf("sec %0h/%0h", got.frame.sec, exp.frame.sec);
    if (got.car_freq !== exp.car_freq)
      return $sformatf("car_freq %0h/%0h", got.car_freq, exp.car_freq);
    if (got.code_rate !== exp.code_rate)
      return $sformatf("code_rate %0h/%0h", got.code_rate, exp.code_rate);
    if (got.car_phase !== exp.car_phase)
      return $sformatf("car_phase %0h/%0h", got.car_phase, exp.car_phase);
    if (got.code_frac !== exp.code_frac)
      return $sformatf("code_frac %0h/%0h", got.code_frac, exp.code_frac);
    for (int t = 0; t < NUM_CORR; t++) begin
      if (got.sums[t].i !== exp.sums[t].i)
        return $sformatf("sum %0d i %0h/%0h", t, got.sums[t].i, exp.sums[t].i);
      if (got.sums[t].q !== exp.sums[t].q)
        return $sformatf("sum %0d q %0h/%0h", t, got.sums[t].q, exp.sums[t].q);
    end
    return "";
  endfunction

  // START WINDOWS
  // A scenario can queue the start window of each start it commits, worked out from the window
  // in which it drove the commit, with the code kind and cycle of that commit. The first dump of
  // the start shows the window of its first sample as its epoch time less its sample count.
  bit [63:0] start_due[8][$];
  bit [3:0] start_point[8][$];  // memory code, then the cycle in the window
  bit [15:0] start_point_seen[8];  // by slot, starts on time by code kind and cycle
  int start_points_needed = 0;

  always @(posedge clk) begin
    if (rst_n && dump_valid && dump_ready && dump.flags.start &&
        start_due[dump.channel[2:0]].size() > 0) begin
      automatic int slot = int'(dump.channel[2:0]);
      automatic bit [63:0] due = start_due[slot].pop_front();
      automatic bit [3:0] point = start_point[slot].pop_front();
      automatic bit [63:0] first = dump.epoch_time - 64'(dump.samples);
      `YF_CHECK_EQ(first, due, $sformatf("slot %0d start window, %s code taken in cycle %0d", slot,
                                         point[3] ? "memory" : "Gold", point[2:0]));
      if (first == due) start_point_seen[slot][point] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && dump_valid && dump_ready) begin
      automatic int slot = int'(dump.channel[2:0]);
      if (expected[slot].size() == 0) begin
        `YF_CHECK(0, $sformatf("extra dump slot %0d seq %0d time %0h", slot, dump.seq,
                               dump.epoch_time));
      end else begin
        automatic dump_t exp = expected[slot].pop_front();
        automatic string diff;
        exp.channel = {LANE, 3'(slot)};
        diff = dump_diff(dump, exp);
        `YF_CHECK(diff == "", $sformatf("slot %0d seq %0d: %s", slot, exp.seq, diff));
        dumps_checked++;
        for (int b = 0; b < 11; b++) flag_count[b] += int'(dump.flags[b]);
        loads_without_step += int'(dump.flags.loaded && !dump.flags.stepped);
      end
    end
  end

  // ITEM HELPERS
  function automatic void add_prm(int window, int slot, bit bank, int addr, bit [31:0] data);
    stim_t item;
    item = '{kind: STIM_PRM, default: '0};
    item.kind = STIM_PRM;
    item.window = window;
    item.offset = -1;
    item.slot = slot;
    item.bank = bank;
    item.addr = addr;
    item.data = data;
    items[window].push_back(item);
  endfunction

  function automatic void add_words(int window, int slot, bit bank, bit [31:0] words[13]);
    for (int a = 0; a < 13; a++) add_prm(window, slot, bank, a, words[a]);
  endfunction

  function automatic void add_commit(int window, int slot, bit enable, bit reload, bit timed,
                                     bit [63:0] not_before, int offset = -1);
    stim_t item;
    item = '{kind: STIM_PRM, default: '0};
    item.kind = STIM_COMMIT;
    item.window = window;
    item.offset = offset;
    item.slot = slot;
    item.flags = '{enable: enable, reload_nco: reload, reload_loop: 1'b0, reload_filter: 1'b0,
                   timed: timed};
    item.not_before = not_before;
    items[window].push_back(item);
  endfunction

  function automatic void add_pend(int window, int slot, pending_t value, int offset = -1);
    stim_t item;
    item = '{kind: STIM_PRM, default: '0};
    item.kind = STIM_PEND;
    item.window = window;
    item.offset = offset;
    item.slot = slot;
    item.pend = value;
    items[window].push_back(item);
  endfunction

  // PARAMETER WORDS
  function automatic bit [13:0] ca_g2_init(int delay);
    bit [13:0] state;
    state = 14'h3ff;
    for (int j = 0; j < (1023 - delay) % 1023; j++) state = lfsr_step(state, 14'h3a6, 10);
    return state;
  endfunction

  function automatic void gold_words(output bit [31:0] w[13], input int length, input int g1_len,
                                     input bit [13:0] g1_mask, input bit [13:0] g1_init,
                                     input int g1_reload, input int g2_len,
                                     input bit [13:0] g2_mask, input bit [13:0] g2_init);
    foreach (w[a]) w[a] = '0;
    w[int'(LANE_CODE)] = 32'(length);
    w[int'(LANE_G1_CTRL)] = {14'd0, 4'(g1_len), g1_mask};
    w[int'(LANE_G1_STATE)] = {4'd0, 14'(g1_reload), g1_init};
    w[int'(LANE_G2_CTRL)] = {14'd0, 4'(g2_len), g2_mask};
    w[int'(LANE_G2_STATE)] = {18'd0, g2_init};
    set_taps(w, -256, -128, 0, 128, 256);
    set_frame(w, 1, 1, 1, 0, 0, 0);
  endfunction

  function automatic void ca_words(output bit [31:0] w[13], input int prn);
    int delays[32] = '{5, 6, 7, 8, 17, 18, 139, 140, 141, 251, 252, 254, 255, 256, 257, 258,
                       469, 470, 471, 472, 473, 474, 509, 512, 513, 514, 515, 516, 859, 860,
                       861, 862};
    gold_words(w, 1023, 10, 14'h204, 14'h3ff, 0, 10, 14'h3a6, ca_g2_init(delays[prn-1]));
  endfunction

  function automatic void mem_words(output bit [31:0] w[13], input int num, input int length,
                                    input bit boc);
    foreach (w[a]) w[a] = '0;
    w[int'(LANE_CODE)] = {9'd0, 1'b0, boc, 1'b1, 6'(num), 14'(length)};
    set_taps(w, -256, -128, 0, 128, 256);
    set_frame(w, 1, 1, 1, 0, 0, 0);
  endfunction

  function automatic void set_taps(ref bit [31:0] w[13], input int ve, input int e, input int p,
                                   input int l, input int vl);
    w[int'(LANE_TAPS_A)] = {2'd0, 10'(p), 10'(e), 10'(ve)};
    w[int'(LANE_TAPS_B)] = {12'd0, 10'(vl), 10'(l)};
  endfunction

  function automatic void set_frame(ref bit [31:0] w[13], input int n, input int m,
                                    input int sec_len, input int period0, input int block0,
                                    input int sec0);
    w[int'(LANE_FRAME)] = {2'd0, 7'(sec0), 3'(block0), 5'(period0), 7'(sec_len), 3'(m), 5'(n)};
  endfunction

  function automatic void set_nco(ref bit [31:0] w[13], input bit [31:0] car_freq,
                                  input bit [31:0] car_rate, input bit [31:0] code_rate,
                                  input bit [31:0] code_frac, input bit [31:0] car_phase);
    w[int'(LANE_CAR_FREQ)] = car_freq;
    w[int'(LANE_CAR_RATE)] = car_rate;
    w[int'(LANE_CODE_RATE)] = code_rate;
    w[int'(LANE_CODE_FRAC)] = code_frac;
    w[int'(LANE_CAR_PHASE)] = car_phase;
  endfunction

  function automatic void random_samples(int windows);
    for (int w = 0; w < windows; w++) begin
      window_samples.push_back(band_samples_t'($urandom()));
      window_ready_low.push_back(1'b0);
    end
  endfunction

  function automatic void random_nco(ref bit [31:0] w[13]);
    set_nco(w, $urandom(), $urandom_range(32'h0000ffff) - 32'h8000, 32'hd0000000 +
            $urandom_range(32'h0fffffff), $urandom(), $urandom());
  endfunction

  // COMPOSER
  // Window of the last sample of the epoch after a dump, from the code rate that stays in force.
  function automatic longint next_epoch_time(int slot, dump_t d);
    longint unsigned length, remaining, n;
    length = 64'(model.slots[slot].cfg(model.slots[slot].gen).code_len);
    remaining = (length << 32) - longint'(d.code_frac);
    n = (remaining + longint'(d.code_rate) - 1) / longint'(d.code_rate);
    return longint'(d.epoch_time) + longint'(n);
  endfunction

  function automatic nco_words_t track_words(dump_t d);
    nco_words_t words;
    words.car_freq = d.car_freq + 32'($urandom_range(2000)) - 32'd1000;
    words.car_rate = $urandom_range(32'h0000ffff) - 32'h8000;
    words.code_rate = d.code_rate;
    words.phase_step = $urandom();
    if (d.seq[1:0] == 2'd0) words.phase_step = '0;
    return words;
  endfunction

  function automatic void composer(int slot, dump_t d);
    pending_t value;
    longint next_time;
    int window;
    if (compose[slot] == COMPOSE_NONE || d.flags.final_dump) return;
    compose_count[slot]++;
    value = '0;
    value.channel = {LANE, 3'(slot)};
    value.gen = d.gen;
    value.target = d.seq + 16'd1;
    value.set_a = track_words(d);
    value.set_b = track_words(d);
    value.cn0 = 16'(d.car_freq ^ 32'(d.seq));
    window = int'(d.epoch_time - time_base) + 1 + (compose_count[slot] % 3);
    next_time = next_epoch_time(slot, d);
    if (predicted_time[slot] != 0) begin
      if (longint'(d.epoch_time) == predicted_time[slot]) predicted_hits++;
      else predicted_misses++;
    end
    predicted_time[slot] = next_time;
    case (compose[slot])
      COMPOSE_TRACK: begin
        value.b_valid = (compose_count[slot] % 2) == 1;
        value.b_stamp = d.epoch_time + 64'($urandom_range(200));
        add_pend(window, slot, value);
      end
      COMPOSE_STAMP: begin
        // exactly equal, one later, one earlier
        value.b_valid = 1'b1;
        value.b_stamp = 64'(next_time) + 64'((compose_count[slot] % 3) == 1) -
            64'((compose_count[slot] % 3) == 2);
        add_pend(window, slot, value);
      end
      COMPOSE_LOAD_CYCLE: begin
        // Odd updates arrive in the load cycle itself and must miss their epoch, even ones a
        // cycle earlier and must be loaded.
        automatic int last_window = int'(64'(next_time) - time_base) - 1;
        if (compose_count[slot] % 4 == 0) begin
          add_pend(window, slot, value);
        end else begin
          add_pend(last_window, slot, value, slot + 3 - (compose_count[slot] % 2));
        end
        // one reconfiguration per slot, taken in the load cycle on even slots
        if (compose_count[slot] == 6) begin
          bit [31:0] w[13];
          short_gold(w, 35 + 3 * slot, 20 + slot);
          add_words(window, slot, !d.gen, w);
          add_commit(last_window, slot, 1'b1, slot % 4 == 1, 1'b0, '0, slot + 2 + (slot % 2 == 0));
        end
      end
      COMPOSE_LATE: begin
        // The set for period j of the next interval goes out after its epoch, so the lane
        // discards it as stale. Of six intervals in turn, three have no late set, then periods 0
        // and 1, periods 0 to 2 and period 0 alone are late.
        automatic slot_cfg_t c = model.slots[slot].cfg(d.gen);
        automatic int periods = int'(c.blk_len) * int'(c.int_len);
        automatic int target = (int'(d.frame.block) * int'(c.blk_len) + int'(d.frame.period) + 1) %
            periods;
        automatic int late_sets;
        if (d.flags.interval_end) compose_intervals[slot]++;
        case (compose_intervals[slot] % 6)
          3: late_sets = 2;
          4: late_sets = 3;
          5: late_sets = 1;
          default: late_sets = 0;
        endcase
        value.b_valid = (compose_count[slot] % 2) == 1;
        value.b_stamp = d.epoch_time + 64'($urandom_range(200));
        if (target < late_sets) begin
          late_writes++;
          add_pend(int'(64'(next_time) - time_base) + 1, slot, value);
        end else begin
          add_pend(window, slot, value);
        end
      end
      default: ;
    endcase
  endfunction

  // DRIVER
  // Inputs change on the falling edge with blocking assignments, away from the sampling edge.
  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic drive_item(stim_t item);
    case (item.kind)
      STIM_PRM: begin
        prm_valid = 1'b1;
        prm = '{channel: {LANE, 3'(item.slot)}, bank: item.bank,
                 addr: {PRM_UNIT_LANE, 8'(item.addr)}, data: item.data};
      end
      STIM_COMMIT: begin
        commit_valid = 1'b1;
        commit = '{channel: {LANE, 3'(item.slot)}, flags: item.flags,
                    not_before: item.not_before};
      end
      default: begin
        pend_valid = 1'b1;
        pend = item.pend;
        pend.channel = {LANE, 3'(item.slot)};
      end
    endcase
  endtask

  task automatic clear_items();
    prm_valid = 1'b0;
    commit_valid = 1'b0;
    pend_valid = 1'b0;
  endtask

  // Items of a window for the model: between windows, or inside it before the slot's load cycle.
  // A window's receiver time counts the window itself, so an item between windows w-1 and w is
  // taken at the time of w-1 and one inside window w at the time of w.
  function automatic void model_window(int w);
    dump_t d;
    if (items.exists(w - 1)) begin
      foreach (items[w-1][i]) begin
        if (items[w-1][i].offset >= items[w-1][i].slot + 3) begin
          model.apply(items[w-1][i], time_base + 64'(w - 1));
        end
      end
    end
    if (items.exists(w)) begin
      foreach (items[w][i]) begin
        if (items[w][i].offset < 0) begin
          model.apply(items[w][i], time_base + 64'(w) - 64'd1);
        end else if (items[w][i].offset < items[w][i].slot + 3) begin
          model.apply(items[w][i], time_base + 64'(w));
        end
      end
    end
    if (!window_ready_low[w]) begin
      for (int s = 0; s < 8; s++) model.slots[s].buffer_full = 1'b0;
    end
    latch_window[w] = latch_decide(w);
    for (int s = 0; s < 8; s++) begin
      if (model.slots[s].window(time_base + 64'(w), window_samples[w], d)) begin
        expected[s].push_back(d);
        composer(s, d);
      end
    end
    if (latch_window[w]) latch_expect(w);
    if (!window_ready_low[w]) begin
      for (int s = 0; s < 8; s++) model.slots[s].buffer_full = 1'b0;
    end
  endfunction

  task automatic run_windows();
    bit previous_ready_low = 1'b0;
    for (int w = 0; w < window_samples.size(); w++) begin
      stim_t between[$];
      stim_t in_window[$];
      if (use_model) model_window(w);
      if (items.exists(w)) begin
        foreach (items[w][i]) begin
          if (items[w][i].offset < 0) between.push_back(items[w][i]);
          else in_window.push_back(items[w][i]);
        end
      end

      // gap before the window
      // A change of ready waits until the last window's dumps are out, then lets the buffers drain.
      if (window_ready_low[w] != previous_ready_low) begin
        idle(24);
        dump_ready = !window_ready_low[w];
        idle(16);
      end
      previous_ready_low = window_ready_low[w];
      if (between.size() > 0) begin
        idle(4);
        foreach (between[i]) begin
          clear_items();
          drive_item(between[i]);
          idle(1);
        end
        clear_items();
        if (between.size() < 12) idle(12 - between.size());
      end
      if (gaps && $urandom_range(3) == 0) idle($urandom_range(1, 20));

      // the window's eight cycles
      window_start = 1'b1;
      latch = latch_window.exists(w) && latch_window[w];
      samples = window_samples[w];
      window_time = time_base + 64'(w);
      // Load cycles of slots 5 to 7 fall after the window, which then waits for them.
      for (int c = 0; c < 8 || in_window.size() > 0; c++) begin
        clear_items();
        for (int i = in_window.size() - 1; i >= 0; i--) begin
          if (in_window[i].offset == c) begin
            drive_item(in_window[i]);
            in_window.delete(i);
          end
        end
        idle(1);
        window_start = 1'b0;
        latch = 1'b0;
      end
      clear_items();
    end
    dump_ready = 1'b1;
    idle(200);
  endtask

  // VECTOR FILES
  function automatic bit read_vectors(string dir);
    int fd, code;
    string line;
    string kind;
    fd = $fopen({dir, "/stim.txt"}, "r");
    if (fd == 0) begin
      `YF_CHECK(0, {"cannot open ", dir, "/stim.txt"});
      return 0;
    end
    while ($fgets(line, fd) != 0) begin
      int w, slot, bank, addr;
      bit [63:0] value, nb;
      bit [31:0] data, flags;
      if (line.len() < 2 || line[0] == "#") continue;
      kind = line.substr(0, 0);
      case (kind)
        "T": code = $sscanf(line, "T %h", time_base);
        "M": begin
          code = $sscanf(line, "M %h %h", addr, data);
          cm_mem[addr] = data;
        end
        "P": begin
          code = $sscanf(line, "P %h %h %h %h %h", w, slot, bank, addr, data);
          add_prm(w, slot, bank[0], addr, data);
          `YF_CHECK(code == 5, {"bad line ", line});
        end
        "C": begin
          code = $sscanf(line, "C %h %h %h %h", w, slot, flags, nb);
          add_commit(w, slot, flags[0], flags[1], flags[4], nb);
          `YF_CHECK(code == 4, {"bad line ", line});
        end
        "U": begin
          pending_t value_p;
          bit [31:0] f[8];
          bit [31:0] gen_v, target, b_valid;
          bit [63:0] stamp;
          code = $sscanf(line, "U %h %h %h %h %h %h %h %h %h %h %h %h %h %h", w, slot, gen_v,
                         target, f[0], f[1], f[2], f[3], f[4], f[5], f[6], f[7], b_valid, stamp);
          `YF_CHECK(code == 14, {"bad line ", line});
          value_p = '0;
          value_p.gen = gen_v[0];
          value_p.target = target[15:0];
          value_p.set_a = {f[0], f[1], f[2], f[3]};
          value_p.set_b = {f[4], f[5], f[6], f[7]};
          value_p.b_valid = b_valid[0];
          value_p.b_stamp = stamp;
          add_pend(w, slot, value_p);
        end
        "S": begin
          bit [31:0] l1, l5;
          code = $sscanf(line, "S %h %h %h", w, l1, l5);
          `YF_CHECK(code == 3 && w == window_samples.size(), {"bad line ", line});
          // tdata carries I in [3:0] and Q in [7:4]
          window_samples.push_back('{l5: '{i: l5[3:0], q: l5[7:4]}, l1: '{i: l1[3:0], q: l1[7:4]}});
          window_ready_low.push_back(1'b0);
        end
        default: `YF_CHECK(0, {"unknown line ", line});
      endcase
    end
    $fclose(fd);

    fd = $fopen({dir, "/expect.txt"}, "r");
    if (fd == 0) begin
      `YF_CHECK(0, {"cannot open ", dir, "/expect.txt"});
      return 0;
    end
    while ($fgets(line, fd) != 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      if (line[0] == "D") begin
        dump_t d;
        bit [31:0] slot, gen_v, seq, samples_v, period, block, sec, flags;
        bit [63:0] etime, phase;
        bit [31:0] car_freq, code_rate, code_frac;
        bit [31:0] s[12];
        code = $sscanf(line,
                       "D %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
                       slot, gen_v, seq, etime, samples_v, period, block, sec, flags, car_freq,
                       code_rate, phase, code_frac, s[0], s[1], s[2], s[3], s[4], s[5], s[6], s[7],
                       s[8], s[9], s[10], s[11]);
        `YF_CHECK(code == 25, {"bad line ", line});
        d = '0;
        d.gen = gen_v[0];
        d.flags = dump_flags_t'(flags[8:0]);
        d.seq = seq[15:0];
        d.epoch_time = etime;
        d.samples = samples_v[NSAMP_W-1:0];
        d.frame = '{period: period[4:0], block: block[2:0], sec: sec[6:0]};
        d.car_freq = car_freq;
        d.code_rate = code_rate;
        d.car_phase = phase;
        d.code_frac = code_frac;
        for (int t = 0; t < 6; t++) begin
          d.sums[t].i = s[2*t];
          d.sums[t].q = s[2*t+1];
        end
        expected[slot[2:0]].push_back(d);
      end else if (line[0] == "L") begin
        int slot, late_v, drop_v;
        code = $sscanf(line, "L %h %h %h", slot, late_v, drop_v);
        `YF_CHECK(code == 3, {"bad line ", line});
        expected_late[slot] = late_v;
        expected_drop[slot] = drop_v;
      end else begin
        `YF_CHECK(0, {"unknown line ", line});
      end
    end
    $fclose(fd);
    return 1;
  endfunction

  // SCENARIOS
  `include "tb_corr_scenarios.svh"

  // MAIN
  initial begin
    string dir;
    void'(yf_tb_pkg::seed_from_plusargs());
    void'($value$plusargs("test=%s", test_name));
    gaps = $test$plusargs("gaps");
    void'($value$plusargs("cm_busy=%d", cm_busy_percent));
    void'($value$plusargs("cm_worst=%d", cm_worst_wait));
    void'($value$plusargs("latch=%d", latch_every));
    latch_corners = $test$plusargs("latch_corners");
    model = new(ACC_WIDTH);
    loads_without_step = 0;
    foreach (flag_count[b]) begin
      flag_count[b]  = 0;
      flag_needed[b] = 0;
    end
    foreach (report_needed[r]) report_needed[r] = 0;
    foreach (compose[s]) begin
      compose[s] = COMPOSE_NONE;
      compose_count[s] = 0;
      compose_intervals[s] = 0;
      predicted_time[s] = 0;
    end
    foreach (cm_mem[a]) cm_mem[a] = $urandom();

    rst_n = 1'b0;
    window_start = 1'b0;
    latch = 1'b0;
    samples = '0;
    window_time = time_base - 64'd1;
    prm_valid = 1'b0;
    prm = '0;
    commit_valid = 1'b0;
    commit = '0;
    pend_valid = 1'b0;
    pend = '0;
    dump_ready = 1'b1;

    if ($test$plusargs("vectors")) begin
      use_model = 1'b0;
      if (!$value$plusargs("vec_dir=%s", dir)) void'($value$plusargs("test_dir=%s", dir));
      void'(read_vectors(dir));
      // With +model the vectors' stimulus runs against the testbench model instead.
      if ($test$plusargs("model")) begin
        use_model = 1'b1;
        foreach (expected[s]) expected[s].delete();
      end
    end else begin
      build_scenario(test_name);
    end
    window_time = time_base - 64'd1;

    idle(4);
    rst_n = 1'b1;
    idle(4);
    run_windows();

    // totals
    for (int s = 0; s < 8; s++) begin
      `YF_CHECK(expected[s].size() == 0, $sformatf("slot %0d: %0d dumps missing, next seq %0d", s,
                                                   expected[s].size(),
                                                   (expected[s].size() > 0) ? expected[s][0].seq : 16'd0));
      if (use_model) begin
        expected_late[s] = model.slots[s].late_count;
        expected_drop[s] = model.slots[s].drop_count;
      end
      `YF_CHECK_EQ(int'(late_count[s]), expected_late[s], $sformatf("slot %0d late count", s));
      `YF_CHECK_EQ(int'(drop_count[s]), expected_drop[s], $sformatf("slot %0d drop count", s));
    end
    `YF_CHECK(dumps_checked > 0, "no dump was checked");
    if (start_points_needed > 0) begin
      automatic int points = 0;
      for (int s = 0; s < 8; s++) begin
        `YF_CHECK(start_due[s].size() == 0, $sformatf("slot %0d: %0d starts never dumped", s,
                                                      start_due[s].size()));
        points += $countones(start_point_seen[s]);
      end
      `YF_CHECK(points >= start_points_needed,
                $sformatf("%0d of %0d slot, code and cycle points started on time", points,
                          start_points_needed));
      $display("start windows: %0d slot, code and cycle points started on time", points);
    end
    if (latch_every > 0) begin
      `YF_CHECK(expected_snap.size() == 0, $sformatf("%0d snapshots missing", expected_snap.size()));
      `YF_CHECK_EQ(done_pulses, latches, "one done pulse per latch");
      `YF_CHECK(snaps_checked >= 50 && snaps_at_epoch >= 5 && cn0_nonzero >= 5,
                "too few snapshots, or none at an epoch time or with a C/N0");
      if (latch_corners) begin
        `YF_CHECK(snaps_at_start >= 1 && stops_at_latch >= 1, "no latch at a start or a stop");
      end
      $display("latch: %0d latches, %0d snapshots checked, %0d at epoch times, %0d at starts, %0d stops at a latch time",
               latches, snaps_checked, snaps_at_epoch, snaps_at_start, stops_at_latch);
    end
    if (use_model && flag_needed[10] > 0) begin
      `YF_CHECK(loads_without_step >= 4, $sformatf("%0d loads without a phase step",
                                                   loads_without_step));
    end
    for (int b = 0; b < 11; b++) begin
      `YF_CHECK(flag_count[b] >= flag_needed[b], $sformatf("flag bit %0d seen %0d times, needed %0d",
                                                          b, flag_count[b], flag_needed[b]));
    end
    if (use_model && (test_name == "stamp" || test_name == "load_cycle")) begin
      // Stamps and load cycles need the composer's epoch prediction, so it must hold.
      `YF_CHECK(predicted_hits >= 100 && (test_name != "stamp" || predicted_misses == 0),
                $sformatf("epoch prediction: %0d right, %0d wrong", predicted_hits,
                          predicted_misses));
    end
    if (use_model) begin
      int reports[8];
      reports = '{default: 0};
      for (int s = 0; s < 8; s++) begin
        reports[0] += model.slots[s].reports_from_drop;
        for (int p = 0; p < 4; p++) reports[1+p] += model.slots[s].reports_at[p];
        reports[5] += model.slots[s].reports_none;
        reports[6] += model.slots[s].reports_over_end[0];
        reports[7] += model.slots[s].reports_over_end[1];
      end
      $display("interval reports kept over a dropped interval end: K = 1 %0d, K above 1 %0d",
               reports[6], reports[7]);
      $display("interval reports: first load in a dropped dump at the first epoch %0d, at period 0 %0d, 1 %0d, 2 %0d, 3 %0d, none %0d, late sets written %0d",
               reports[0], reports[1], reports[2], reports[3], reports[4], reports[5], late_writes);
      for (int r = 0; r < 8; r++) begin
        `YF_CHECK(reports[r] >= report_needed[r], $sformatf("interval report kind %0d seen %0d times, needed %0d",
                                                           r, reports[r], report_needed[r]));
      end
    end
    if (cm_worst_wait > 0) begin
      $display("code memory: every grant after %0d cycles, %0d grants later", cm_worst_wait,
               cm_late_grants);
    end
    $display("epoch predictions: %0d right, %0d wrong", predicted_hits, predicted_misses);
    $display("flags seen: loaded %0d stepped %0d start %0d flip %0d final %0d late %0d dropped %0d sat %0d set_b %0d block_end %0d interval_end %0d",
             flag_count[10], flag_count[9], flag_count[8], flag_count[7], flag_count[6], flag_count[5], flag_count[4],
             flag_count[3], flag_count[2], flag_count[1], flag_count[0]);
    $display("%0d dumps checked, %0d windows, %0d cycles", dumps_checked, window_samples.size(),
             cycle_count);
    `YF_FINISH
  end

endmodule
