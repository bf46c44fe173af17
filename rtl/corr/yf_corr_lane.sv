// Correlator lane: eight channel slots time-multiplexed over one eight-stage pipeline.
module yf_corr_lane
  import yf_pkg::*;
  import yf_corr_pkg::*;
#(
    parameter int unsigned ACC_WIDTH = 24
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_window_start,
    input  band_samples_t                            i_samples,
    input  rx_time_t                                 i_window_time,
    input  logic                                     i_prm_valid,
    input  prm_write_t                               i_prm,
    input  logic                                     i_commit_valid,
    input  commit_req_t                              i_commit,
    input  logic                                     i_pend_valid,
    input  pending_t                                 i_pend,
    output logic          [SLOTS_PER_LANE-1:0]       o_cm_req,
    output logic          [SLOTS_PER_LANE-1:0][14:0] o_cm_addr,
    input  logic                                     i_cm_gnt_valid,
    input  logic          [        SLOT_W-1:0]       i_cm_gnt_slot,
    input  logic                                     i_cm_rsp_valid,
    input  logic          [        SLOT_W-1:0]       i_cm_rsp_slot,
    input  logic          [              31:0]       i_cm_rsp_data,
    output logic                                     o_dump_valid,
    output dump_t                                    o_dump,
    input  logic                                     i_dump_ready,
    input  logic          [               3:0]       i_lane_index,
    output logic          [SLOTS_PER_LANE-1:0]       o_running,
    output logic          [SLOTS_PER_LANE-1:0]       o_gen,
    output logic          [SLOTS_PER_LANE-1:0][15:0] o_late_count,
    output logic          [SLOTS_PER_LANE-1:0][15:0] o_drop_count,
    // HAND-OVER
    input  ho_watch_t                                i_ho_watch,
    output logic                                     o_ho_bus_valid,
    output ho_bus_t                                  o_ho_bus,
    input  logic                                     i_ho_start_valid,
    input  ho_start_t                                i_ho_start,
    output logic                                     o_ho_started,
    input  logic                                     i_ho_release_valid,
    input  logic          [        SLOT_W-1:0]       i_ho_release_slot,
    // measurement latch
    input  logic                                     i_latch,             // with i_window_start
    output logic                                     o_snap_valid,
    output snapshot_t                                o_snap,
    input  logic                                     i_snap_ready,
    output logic                                     o_snap_done
);

  localparam int unsigned NUM_ACC = NUM_CORR * 2;
  localparam logic signed [ACC_WIDTH:0] ACC_MAX = (ACC_WIDTH + 1)'((64'd1 << (ACC_WIDTH - 1)) - 1);
  localparam logic signed [ACC_WIDTH:0] ACC_MIN = -(ACC_WIDTH + 1)'(64'd1 << (ACC_WIDTH - 1));
  localparam int unsigned ACC_LOW = ACC_WIDTH / 2;

  typedef logic signed [ACC_WIDTH-1:0] acc_t;
  typedef logic signed [6:0] wiped_t;  // |x * table| stays below 64
  typedef logic signed [7:0] term_t;  // wiped value, negated or 0 by the tap
  typedef logic signed [ACC_WIDTH:0] sum_t;  // accumulator sum before the clamp

  // One slot's complete record as it moves through the pipeline.
  typedef struct packed {
    slot_state_t st;
    acc_t [NUM_ACC-1:0] acc;  // VE, E, P, L, VL, noise, I then Q
  } ring_word_t;

  localparam int unsigned RING_BITS = $bits(ring_word_t);

  // Words loaded at an epoch.
  typedef struct packed {
    logic load;  // words change
    logic [31:0] freq;
    logic [31:0] rate;
    logic [31:0] code_rate;
    logic [31:0] step;
  } load_t;

  typedef struct packed {
    logic valid;
    logic [SLOT_W-1:0] slot;
    band_samples_t samples;
    rx_time_t wtime;  // window of the sample
    ring_word_t ring;
    // carrier and tap values, stage 1
    wiped_t wi;
    wiped_t wq;
    logic [NUM_CORR-1:0][1:0] tap;  // +1, 0 or -1
    logic carry_phase;
    logic carry_freq;
    logic carry_code;
    logic carry_time;
    logic [31:0] freq_used;
    // stage 2
    rx_time_t etime;  // epoch time, window after the sample
    logic advance;  // chip index steps
    logic epoch;
    term_t [NUM_ACC-1:0] term;
    // stage 3
    logic flip;
    logic stop;
    logic reload;
    logic match;
    load_t words;
    logic use_b;
    logic start_wait;  // stopped with a start commit
    commit_flags_t commit_flags;
    logic commit_valid;
    logic commit_time_ok;
    logic commit_early;
    // stage 4
    logic carry_step;
    logic [31:0] step;
    logic flip_sec;  // secondary index restarts modulo the new length
    logic [HO_SEC_W-1:0] sec_rem;
    logic [6:0] sec_len;
    logic started;
    logic dropped;  // the dump of this pass did not fit
    load_report_t load_next;  // load report kept after the epoch
    logic load_end;  // interval end, which clears the report unless its dump is dropped
    // hand-over, stage 3
    logic ho_source;  // epoch of the armed source
    logic ho_time_ok;
    logic ho_due;  // the target starts in this pass
    logic ho_reset;  // the target was released since its last pass
  } pass_t;

  // SLOT STORAGE
  logic [SLOTS_PER_LANE-1:0][1:0][LANE_WORDS-1:0][31:0] prm_r;
  logic [SLOTS_PER_LANE-1:0] ring_init_r;  // the slot's ring word has been written
  logic [SLOTS_PER_LANE-1:0] running_r;
  logic [SLOTS_PER_LANE-1:0] gen_r;
  logic [SLOTS_PER_LANE-1:0][15:0] late_count_r;
  logic [SLOTS_PER_LANE-1:0][15:0] drop_count_r;

  logic [SLOTS_PER_LANE-1:0] pend_valid_r;
  pending_t [SLOTS_PER_LANE-1:0] pend_r;

  logic [SLOTS_PER_LANE-1:0] commit_valid_r;
  commit_req_t [SLOTS_PER_LANE-1:0] commit_r;
  logic [SLOTS_PER_LANE-1:0][TAKE_W-1:0] commit_take_r;  // low bits of the window time at the commit
  logic [SLOTS_PER_LANE-1:0] commit_early_r;  // the earliest start window has passed
  logic [SLOTS_PER_LANE-1:0] ho_reset_r;  // released hand-over target
  logic [SLOTS_PER_LANE-1:0] pend_valid_nxt;
  logic [SLOTS_PER_LANE-1:0] commit_valid_nxt;
  logic [SLOTS_PER_LANE-1:0] commit_early_nxt;
  logic [SLOTS_PER_LANE-1:0] ho_reset_nxt;

  // slot registers for the pass in stage 3
  logic pend_valid3_r;
  pending_t pend3_r;
  logic commit_valid3_r;
  commit_req_t commit3_r;
  logic [TAKE_W-1:0] commit_take3_r;
  logic commit_early3_r;
  logic ho_reset3_r;

  // PIPELINE
  logic window_active_r;
  logic [SLOT_W-1:0] window_slot_r;
  logic s0_valid;
  logic [SLOT_W-1:0] s0_slot;
  // Every stage carries the whole pass record, and each reads only part of it.
  /* verilator lint_off UNUSEDSIGNAL */
  pass_t p1, p2, p3, p4, p5, p6, p7;
  /* verilator lint_on UNUSEDSIGNAL */
  pass_t s1, s2, s3, s4, s5, s6;
  logic [RING_BITS-1:0] ring_rd_data;

  // PARAMETER BANKS
  always_ff @(posedge i_clk) begin
    if (i_prm_valid && i_prm.addr[15:8] == PRM_UNIT_LANE && 32'(i_prm.addr[7:0]) < LANE_WORDS) begin
      prm_r[i_prm.channel[SLOT_W-1:0]][i_prm.bank][i_prm.addr[3:0]] <= i_prm.data;
    end
  end

  // STAGE 0, RING READ
  // Slot s of a window is read in the strobe cycle plus s.
  assign s0_valid = i_window_start || window_active_r;
  assign s0_slot  = i_window_start ? '0 : window_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_active_r <= 1'b0;
      window_slot_r   <= '0;
    end else if (s0_valid) begin
      window_active_r <= (s0_slot != SLOT_W'(SLOTS_PER_LANE - 1));
      window_slot_r   <= s0_slot + SLOT_W'(1);
    end
  end

  yf_ram_1r1w #(
      .DEPTH(SLOTS_PER_LANE),
      .WIDTH(RING_BITS)
  ) u_ring (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (s0_valid),
      .i_rd_addr(s0_slot),
      .o_rd_data(ring_rd_data),
      .i_wr_en  (p7.valid),
      .i_wr_addr(p7.slot),
      .i_wr_data(p7.ring)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1.valid <= 1'b0;
    end else begin
      p1 <= '0;
      p1.valid <= s0_valid;
      p1.slot <= s0_slot;
      p1.samples <= i_samples;
      p1.wtime <= i_window_time;
    end
  end

  // Stage 1's bank is selected and decoded here, a cycle early, to keep the bank multiplexer off
  // the ring read path. The generation register and the ring word are written by the same
  // write-back, and writes go to the inactive bank, so the words are those of stage 1.
  /* verilator lint_off UNUSEDSIGNAL */
  slot_cfg_t cfg1_r;
  /* verilator lint_on UNUSEDSIGNAL */

  logic ring_init1_r;  // the slot in stage 1 has a ring word

  always_ff @(posedge i_clk) begin
    cfg1_r <= decode_cfg(prm_r[s0_slot][gen_r[s0_slot]]);
    ring_init1_r <= ring_init_r[s0_slot];
  end

  // Stages 2 to 4 take their banks from registers loaded a stage early, to keep the slot's bank
  // multiplexers off their paths. The active bank is never written. The inactive one is written
  // only before the commit that makes it count, so a pass that sees the commit in stage 3 read
  // it after the last write.
  /* verilator lint_off UNUSEDSIGNAL */
  slot_cfg_t cfg2_r;
  slot_cfg_t cfg3_r;
  slot_cfg_t cfg3_new_r;
  slot_cfg_t cfg4_r;
  slot_cfg_t cfg4_new_r;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    cfg2_r <= cfg1_r;
    cfg3_r <= cfg2_r;
    cfg3_new_r <= decode_cfg(prm_r[p2.slot][!p2.ring.st.gen]);
    cfg4_r <= cfg3_r;
    cfg4_new_r <= cfg3_new_r;
  end

  // STAGE 1, WIPE, TAPS AND LOW HALVES
  // Synthesis builds these sums as ripple adders, which take most of a cycle at 32 bits, so every
  // 32-bit NCO sum is written as a carry-select adder of two 16-bit halves.
  function automatic logic [32:0] add_split(input logic [31:0] a, input logic [31:0] b,
                                            input logic carry);
    logic [16:0] low;
    logic [16:0] high;
    logic [16:0] high_carry;
    low = 17'(a[15:0]) + 17'(b[15:0]) + 17'(carry);
    high = 17'(a[31:16]) + 17'(b[31:16]);
    high_carry = 17'(a[31:16]) + 17'(b[31:16]) + 17'd1;
    return low[16] ? {high_carry, low[15:0]} : {high, low[15:0]};
  endfunction

  // Stages decode a bank and use a few of its fields.
  /* verilator lint_off UNUSEDSIGNAL */
  slot_cfg_t cfg1;
  slot_cfg_t cfg2;
  slot_cfg_t cfg3;
  slot_cfg_t cfg3_new;
  pending_t pend3;
  commit_req_t commit3;
  slot_cfg_t cfg4;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    sample_t x;
    logic signed [2:0] cos_v, sin_v;
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [10:0] tap_phase;  // chip offset in [10:8], half-chip bit in [7]
    /* verilator lint_on UNUSEDSIGNAL */
    logic signed [2:0] tap_chip;
    logic [2:0] win_pos;
    logic signed [9:0] offsets[NUM_TAPS];
    logic [31:0] phase_lo;
    logic [31:0] freq_frac;
    logic [31:0] code_frac;

    s1 = p1;
    s1.ring = ring_word_t'(ring_rd_data);
    cfg1 = cfg1_r;
    x = (cfg1.band == BAND_L5) ? p1.samples.l5 : p1.samples.l1;

    // carrier table
    unique case (s1.ring.st.phase[31:29])
      3'd0: {cos_v, sin_v} = {3'sd3, 3'sd1};
      3'd1: {cos_v, sin_v} = {3'sd1, 3'sd3};
      3'd2: {cos_v, sin_v} = {-3'sd1, 3'sd3};
      3'd3: {cos_v, sin_v} = {-3'sd3, 3'sd1};
      3'd4: {cos_v, sin_v} = {-3'sd3, -3'sd1};
      3'd5: {cos_v, sin_v} = {-3'sd1, -3'sd3};
      3'd6: {cos_v, sin_v} = {3'sd1, -3'sd3};
      default: {cos_v, sin_v} = {3'sd3, -3'sd1};
    endcase
    s1.wi   = wiped_t'(x.i * cos_v) + wiped_t'(x.q * sin_v);
    s1.wq   = wiped_t'(x.q * cos_v) - wiped_t'(x.i * sin_v);

    // taps
    offsets = '{cfg1.tap_ve, cfg1.tap_e, cfg1.tap_p, cfg1.tap_l, cfg1.tap_vl};
    for (int t = 0; t < NUM_TAPS; t++) begin
      tap_phase = $signed({3'b000, s1.ring.st.code_frac[31:24]}) + 11'(offsets[t]);
      tap_chip  = tap_phase[10:8];
      win_pos   = 3'(WIN_BEHIND) + 3'(tap_chip);
      if (!s1.ring.st.win_valid[win_pos]) begin
        s1.tap[t] = 2'b00;
      end else if (s1.ring.st.win[win_pos] ^ (cfg1.boc && tap_phase[7])) begin
        s1.tap[t] = 2'b11;
      end else begin
        s1.tap[t] = 2'b01;
      end
    end
    s1.tap[CORR_N] = s1.ring.st.noise[14] ? -s1.tap[CORR_P] : s1.tap[CORR_P];

    // low halves
    s1.freq_used = s1.ring.st.freq;
    {s1.carry_time, s1.etime[31:0]} = 33'(p1.wtime[31:0]) + 33'd1;
    {s1.carry_phase, phase_lo} = add_split(s1.ring.st.phase[31:0], s1.ring.st.freq, 1'b0);
    {s1.carry_freq, freq_frac} = add_split(s1.ring.st.freq_frac, s1.ring.st.rate, 1'b0);
    {s1.carry_code, code_frac} = add_split(s1.ring.st.code_frac, s1.ring.st.code_rate, 1'b0);
    if (s1.ring.st.running) begin
      s1.ring.st.phase[31:0] = phase_lo;
      s1.ring.st.freq_frac   = freq_frac;
      s1.ring.st.code_frac   = code_frac;
    end

    // A slot whose ring word was never written is cleared after the stage's arithmetic, which
    // keeps the gate off those paths. Its results are unused, because it is not running.
    if (!ring_init1_r) begin
      s1.ring = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2.valid <= 1'b0;
    end else begin
      p2 <= s1;
    end
  end

  // STAGE 2, HIGH HALVES AND CHIP STEP

  always_comb begin
    logic [CHIP_W-1:0] next_chip;
    term_t term;

    s2 = p2;
    cfg2 = cfg2_r;
    s2.etime[63:32] = p2.wtime[63:32] + 32'(p2.carry_time);
    next_chip = p2.ring.st.chip + CHIP_W'(1);
    s2.advance = p2.ring.st.running && p2.carry_code;
    s2.epoch = s2.advance && (next_chip == cfg2.code_len);

    // accumulator terms
    for (int a = 0; a < NUM_ACC; a++) begin
      term = (a % 2 == 0) ? term_t'(p2.wi) : term_t'(p2.wq);
      unique case (p2.tap[a/2])
        2'b01:   s2.term[a] = term;
        2'b11:   s2.term[a] = -term;
        default: s2.term[a] = '0;
      endcase
      if (!p2.ring.st.running) begin
        s2.term[a] = '0;
      end
    end

    if (p2.ring.st.running) begin
      s2.ring.st.phase[63:32] =
          32'(add_split(p2.ring.st.phase[63:32], {32{p2.freq_used[31]}}, p2.carry_phase));
      s2.ring.st.freq = 32'(add_split(p2.freq_used, {32{p2.ring.st.rate[31]}}, p2.carry_freq));
      if (s2.epoch) begin
        s2.ring.st.chip = '0;
      end else if (s2.advance) begin
        s2.ring.st.chip = next_chip;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p3.valid <= 1'b0;
    end else begin
      p3 <= s2;
    end
  end

  // STAGE 3, ACCUMULATE, DUMP AND LOAD
  // carry-select sum of an accumulator and its term, split at ACC_LOW
  function automatic sum_t add_term(input acc_t acc, input term_t term);
    sum_t wide_acc;
    sum_t wide_term;
    logic [ACC_LOW:0] low;
    logic [ACC_WIDTH-ACC_LOW:0] high;
    logic [ACC_WIDTH-ACC_LOW:0] high_carry;
    wide_acc = sum_t'(acc);
    wide_term = sum_t'(term);
    low = (ACC_LOW + 1)'(wide_acc[ACC_LOW-1:0]) + (ACC_LOW + 1)'(wide_term[ACC_LOW-1:0]);
    high = wide_acc[ACC_WIDTH:ACC_LOW] + wide_term[ACC_WIDTH:ACC_LOW];
    high_carry = wide_acc[ACC_WIDTH:ACC_LOW] + wide_term[ACC_WIDTH:ACC_LOW] +
        (ACC_WIDTH - ACC_LOW + 1)'(1);
    return low[ACC_LOW] ? {high_carry, low[ACC_LOW-1:0]} : {high, low[ACC_LOW-1:0]};
  endfunction

  // The pending update and the commit are sampled here, so a write in this cycle is not seen.
  // A commit that arrives while i_window_time shows W is taken at W, and an untimed start is due
  // at W + 8, or W + 64 for a memory code. The pass of the window before starts the slot.
  logic pend_clear3;
  logic dump_wr3;
  logic dump_accept;
  dump_t dump3;
  sum_t [NUM_ACC-1:0] sum3;
  sum_t [NUM_ACC-1:0] sum4_r;

  always_comb begin
    seq_t seq_next;
    logic b_time_ok;
    logic discard;
    logic [TAKE_W-1:0] since_take;
    logic [TAKE_W-1:0] start_pass;

    s3 = p3;
    cfg3 = cfg3_r;
    cfg3_new = cfg3_new_r;
    pend3 = pend3_r;
    commit3 = commit3_r;

    // accumulators
    // The sums are clamped in stage 4, where the saturation flag is also set, because the clamp
    // after the add was the longest path of the block.
    for (int a = 0; a < NUM_ACC; a++) begin
      sum3[a] = add_term(p3.ring.acc[a], p3.term[a]);
    end
    if (p3.ring.st.running) begin
      s3.ring.st.samples = p3.ring.st.samples + NSAMP_W'(1);
    end

    // dump of the ending period
    dump3.channel = {i_lane_index, p3.slot};
    dump3.gen = p3.ring.st.gen;
    dump3.flags.start = p3.ring.st.first_dump;
    dump3.flags.flip = p3.ring.st.flip_armed;
    dump3.flags.final_dump = p3.ring.st.flip_armed && p3.ring.st.flip_stop;
    dump3.flags.late = p3.ring.st.late;
    dump3.flags.dropped = p3.ring.st.drop_pending;
    dump3.flags.sat = p3.ring.st.sat;  // with stage 4's clamps
    dump3.flags.set_b = p3.ring.st.set_b;
    dump3.flags.block_end = (p3.ring.st.frame.period == cfg3.blk_len - 5'd1);
    dump3.flags.interval_end = dump3.flags.block_end &&
        (p3.ring.st.frame.block == cfg3.int_len - 3'd1);
    dump3.seq = p3.ring.st.seq + SEQ_W'(1);
    dump3.epoch_time = p3.etime;
    dump3.samples = s3.ring.st.samples;
    dump3.frame = p3.ring.st.frame;
    dump3.car_freq = p3.ring.st.freq;
    dump3.code_rate = p3.ring.st.code_rate;
    dump3.car_phase = p3.ring.st.phase;
    dump3.code_frac = p3.ring.st.code_frac;
    dump3.sums = '0;  // taken from stage 4
    dump_wr3 = p3.valid && p3.epoch;

    // pending update for this epoch
    seq_next = p3.ring.st.seq + SEQ_W'(1);
    s3.match = pend_valid3_r && pend3.gen == p3.ring.st.gen && pend3.target == seq_next;
    discard = pend_valid3_r && !s3.match &&
        (pend3.gen != p3.ring.st.gen || $signed(pend3.target - seq_next) < 0);
    pend_clear3 = p3.valid && p3.epoch && (s3.match || discard || p3.ring.st.flip_armed);
    b_time_ok = p3.etime >= pend3.b_stamp;
    s3.flip = p3.ring.st.flip_armed;
    s3.stop = p3.ring.st.flip_armed && p3.ring.st.flip_stop;
    s3.reload = s3.flip && p3.ring.st.flip_reload && !p3.ring.st.flip_stop;
    s3.use_b = 1'b0;
    s3.words = '0;
    if (s3.reload) begin
      s3.words.load = 1'b1;
      s3.words.freq = cfg3_new.car_freq;
      s3.words.rate = cfg3_new.car_rate;
      s3.words.code_rate = cfg3_new.code_rate;
    end else if (s3.match) begin
      s3.use_b = pend3.b_valid && b_time_ok;
      s3.words.load = 1'b1;
      {s3.words.freq, s3.words.rate, s3.words.code_rate, s3.words.step} =
          s3.use_b ? pend3.set_b : pend3.set_a;
    end
    dump3.flags.loaded = s3.match && !s3.reload && !s3.stop;
    dump3.flags.stepped = dump3.flags.loaded && s3.words.step != '0;

    // load report
    dump3.load = '0;
    if (p3.ring.st.load.valid) begin
      dump3.load = p3.ring.st.load;
    end else if (dump3.flags.loaded) begin
      dump3.load.valid = 1'b1;
      dump3.load.first = p3.ring.st.load.first;
      dump3.load.seq   = dump3.seq;
    end
    s3.load_next = dump3.load;
    s3.load_end = dump3.flags.interval_end;

    // commit
    s3.commit_valid = commit_valid3_r;
    s3.commit_flags = commit3.flags;
    s3.commit_time_ok = !commit3.flags.timed || p3.etime >= commit3.not_before;
    since_take = p3.wtime[TAKE_W-1:0] - commit_take3_r;
    start_pass = cfg3_new.mem_src ? TAKE_W'(START_DELAY_MEM - 1) : TAKE_W'(START_DELAY - 1);
    s3.commit_early = commit_early3_r || since_take == start_pass;
    s3.start_wait = !p3.ring.st.running && s3.commit_valid && commit3.flags.enable;

    // hand-over
    s3.ho_source = i_ho_watch.armed && i_ho_watch.slot == p3.slot && p3.epoch && p3.ring.st.running;
    s3.ho_time_ok = p3.etime >= i_ho_watch.from;
    s3.ho_due = i_ho_start_valid && i_ho_start.slot == p3.slot && p3.etime >= i_ho_start.start_time;
    s3.ho_reset = ho_reset3_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p4.valid <= 1'b0;
    end else begin
      p4 <= s3;
      p4.dropped <= dump_wr3 && !dump_accept;
    end
  end

  always_ff @(posedge i_clk) begin
    sum4_r <= sum3;
  end

  // STAGE 4, EPOCH STEPS, START AND CODE SOURCE
  slot_cfg_t cfg4_new;
  slot_cfg_t src_cfg;
  slot_cfg_t arm_cfg;
  logic late4;
  logic commit_take4;
  logic commit_early4;
  logic src_init;
  logic src_arm;
  code_src_t src_r;
  logic [WIN_CHIPS-1:0] win_r;
  logic [WIN_CHIPS-1:0] win_valid_r;
  logic [2:0] src_shift_chips_r;
  logic prefill_on4;
  logic ho_start4;
  acc_t [NUM_ACC-1:0] acc4;
  logic sat4;

  // A sum is out of range when its two top bits differ, because a term is far smaller than the
  // accumulator's range.
  always_comb begin
    sat4 = 1'b0;
    for (int a = 0; a < NUM_ACC; a++) begin
      acc4[a] = acc_t'(sum4_r[a]);
      if (sum4_r[a][ACC_WIDTH] != sum4_r[a][ACC_WIDTH-1]) begin
        acc4[a] = sum4_r[a][ACC_WIDTH] ? acc_t'(ACC_MIN) : acc_t'(ACC_MAX);
        sat4 = 1'b1;
      end
    end
  end

  // A released target forgets its prepared start, so that the next start loads its source again.
  assign prefill_on4 = p4.ring.st.prefill_on && !p4.ho_reset;
  assign ho_start4 = p4.valid && p4.start_wait && p4.ho_due;

  assign src_cfg = (p4.ring.st.src.gen == p4.ring.st.gen) ? cfg4_r : cfg4_new_r;
  assign arm_cfg = (s4.ring.st.gen == p4.ring.st.gen) ? cfg4_new_r : cfg4_r;

  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    slot_state_t st;
    /* verilator lint_on UNUSEDSIGNAL */
    logic step_load;
    logic [32:0] step_sum;

    // The step is added to the phase as it comes from stage 3, and the choice is made after the
    // sum, so the start and load selects stay off the carry chain.
    step_sum = add_split(p4.ring.st.phase[31:0], p4.words.step, 1'b0);
    step_load = 1'b0;

    s4 = p4;
    st = p4.ring.st;
    st.prefill_on = prefill_on4;
    s4.ring.st.prefill_on = prefill_on4;
    cfg4 = cfg4_r;
    cfg4_new = cfg4_new_r;
    late4 = 1'b0;
    commit_take4 = 1'b0;
    commit_early4 = 1'b0;
    src_init = 1'b0;
    src_arm = 1'b0;
    s4.step = '0;
    s4.flip_sec = 1'b0;
    s4.sec_rem = HO_SEC_W'(st.frame.sec) + HO_SEC_W'(1);
    s4.sec_len = cfg4_new.sec_len;
    s4.started = 1'b0;
    s4.ring.acc = acc4;
    s4.ring.st.sat = st.sat || sat4;

    // epoch steps
    if (st.running && p4.epoch) begin
      s4.ring.st.drop_pending = p4.dropped;
      late4 = !p4.match && !p4.reload && !p4.stop && !st.expect_none;
      if (p4.words.load) begin
        s4.ring.st.freq = p4.words.freq;
        s4.ring.st.freq_frac = '0;
        s4.ring.st.rate = p4.words.rate;
        s4.ring.st.code_rate = p4.words.code_rate;
        s4.step = p4.words.step;
        step_load = 1'b1;
      end
      s4.ring.st.late  = late4;
      s4.ring.st.set_b = p4.use_b;
      // Clear the report only when its interval end reached the buffer. A dropped interval_end
      // dump closes no item, so the next item must still name this load.
      s4.ring.st.load  = p4.load_next;
      if (p4.flip || (p4.load_end && !p4.dropped)) begin
        s4.ring.st.load = LOAD_REPORT_CLEAR;
      end
      s4.ring.st.first_dump = 1'b0;
      s4.ring.st.expect_none = p4.flip;
      s4.ring.st.sat = 1'b0;
      s4.ring.st.samples = '0;
      s4.ring.acc = '0;
      s4.ring.st.seq = st.seq + SEQ_W'(1);

      // framing
      if (p4.flip) begin
        s4.ring.st.gen = !st.gen;
        s4.ring.st.flip_armed = 1'b0;
        s4.ring.st.running = !p4.stop;
        s4.ring.st.frame.period = '0;
        s4.ring.st.frame.block = '0;
        s4.flip_sec = 1'b1;
      end else begin
        if (st.frame.period + 5'd1 >= cfg4.blk_len) begin
          s4.ring.st.frame.period = '0;
          s4.ring.st.frame.block = (st.frame.block + 3'd1 >= cfg4.int_len) ? '0 :
              st.frame.block + 3'd1;
        end else begin
          s4.ring.st.frame.period = st.frame.period + 5'd1;
        end
        s4.ring.st.frame.sec = (8'(st.frame.sec) + 8'd1 >= 8'(cfg4.sec_len)) ? '0 :
            st.frame.sec + 7'd1;
      end

      // Deciding epoch: the period that opens now is the last of its interval.
      if (!p4.stop && p4.commit_valid && p4.commit_time_ok &&
          s4.ring.st.frame.period == (p4.flip ? cfg4_new.blk_len : cfg4.blk_len) - 5'd1 &&
          s4.ring.st.frame.block == (p4.flip ? cfg4_new.int_len : cfg4.int_len) - 3'd1) begin
        s4.ring.st.flip_armed = 1'b1;
        s4.ring.st.flip_stop = !p4.commit_flags.enable;
        s4.ring.st.flip_reload = p4.commit_flags.reload_nco;
        commit_take4 = 1'b1;
        src_arm = p4.commit_flags.enable;
      end
    end

    // start preparation and start
    if (p4.start_wait) begin
      if (!st.prefill_on) begin
        s4.ring.st.prefill_on = 1'b1;
        s4.ring.st.prefill_count = '0;
        src_init = 1'b1;
      end
      commit_early4 = p4.commit_early;
      if ((p4.commit_early && p4.commit_time_ok) || ho_start4) begin
        commit_take4 = 1'b1;
        s4.started = 1'b1;
        s4.ring.st.running = 1'b1;
        s4.ring.st.gen = !st.gen;
        s4.ring.st.prefill_on = 1'b0;
        s4.ring.st.flip_armed = 1'b0;
        s4.ring.st.flip_stop = 1'b0;
        s4.ring.st.flip_reload = 1'b0;
        s4.ring.st.expect_none = 1'b1;
        s4.ring.st.first_dump = 1'b1;
        s4.ring.st.late = 1'b0;
        s4.ring.st.set_b = 1'b0;
        s4.ring.st.sat = 1'b0;
        s4.ring.st.drop_pending = 1'b0;
        s4.ring.st.load = LOAD_REPORT_CLEAR;
        s4.ring.st.phase = {32'd0, cfg4_new.car_phase};
        s4.ring.st.freq = cfg4_new.car_freq;
        s4.ring.st.freq_frac = '0;
        s4.ring.st.rate = cfg4_new.car_rate;
        s4.ring.st.code_rate = cfg4_new.code_rate;
        s4.ring.st.code_frac = cfg4_new.code_frac;
        s4.ring.st.chip = '0;
        s4.ring.st.noise = '1;
        s4.ring.st.samples = '0;
        s4.ring.st.frame = cfg4_new.frame0;
        s4.ring.st.seq = '0;
        s4.ring.acc = '0;
      end
    end

    // hand-over start
    if (ho_start4) begin
      s4.ring.st.freq = i_ho_start.car_freq;
      s4.ring.st.code_rate = i_ho_start.code_rate;
      s4.ring.st.code_frac = i_ho_start.code_frac;
      s4.flip_sec = 1'b1;
      s4.sec_rem = HO_SEC_W'(cfg4_new.frame0.sec) + i_ho_start.sec_step;
    end

    // noise sequence steps with the chip index
    if (st.running && p4.advance) begin
      s4.ring.st.noise = {st.noise[13:0], st.noise[14] ^ st.noise[13]};
    end

    // A start never meets a load, because only a running slot loads words.
    s4.carry_step = 1'b0;
    if (step_load) begin
      {s4.carry_step, s4.ring.st.phase[31:0]} = step_sum;
    end
    if (!p4.valid) begin
      late4 = 1'b0;
      commit_take4 = 1'b0;
      commit_early4 = 1'b0;
    end
  end

  yf_code_src u_code_src (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(p4.valid),
      .i_slot(p4.slot),
      .i_state(p4.ring.st),
      .i_src_cfg(src_cfg),
      .i_new_cfg(cfg4_new),
      .i_advance(p4.advance),
      .i_prefill(p4.start_wait && prefill_on4 && p4.ring.st.prefill_count != 3'(PREFILL_CHIPS)),
      .i_init(src_init),
      .i_arm(src_arm),
      .i_arm_cfg(arm_cfg),
      .o_cm_req(o_cm_req),
      .o_cm_addr(o_cm_addr),
      .i_cm_gnt_valid(i_cm_gnt_valid),
      .i_cm_gnt_slot(i_cm_gnt_slot),
      .i_cm_rsp_valid(i_cm_rsp_valid),
      .i_cm_rsp_slot(i_cm_rsp_slot),
      .i_cm_rsp_data(i_cm_rsp_data),
      .o_src_r(src_r),
      .o_win_r(win_r),
      .o_win_valid_r(win_valid_r),
      .o_shift_chips_r(src_shift_chips_r)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p5.valid <= 1'b0;
    end else begin
      p5 <= s4;
    end
  end

  // STAGE 5, PHASE STEP HIGH HALF AND SECONDARY INDEX
  // The index after a flip or a hand-over start is reduced by restoring subtraction, five steps
  // here and four next. A hand-over start brings values up to 495.
  function automatic logic [HO_SEC_W-1:0] reduce(
      input logic [HO_SEC_W-1:0] rem, input logic [6:0] len, input int first, input int last);
    logic [15:0] part;
    for (int b = first; b >= last; b--) begin
      part = 16'(len) << b;
      if (16'(rem) >= part) begin
        rem = rem - HO_SEC_W'(part);
      end
    end
    return rem;
  endfunction

  always_comb begin
    s5 = p5;
    s5.ring.st.src = src_r;
    s5.ring.st.win = win_r;
    s5.ring.st.win_valid = win_valid_r;
    if (p5.ring.st.prefill_on) begin
      s5.ring.st.prefill_count = p5.ring.st.prefill_count + src_shift_chips_r;
    end
    s5.ring.st.phase[63:32] =
        32'(add_split(p5.ring.st.phase[63:32], {32{p5.step[31]}}, p5.carry_step));
    s5.sec_rem = reduce(p5.sec_rem, p5.sec_len, 8, 4);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p6.valid <= 1'b0;
    end else begin
      p6 <= s5;
    end
  end

  // STAGE 6
  always_comb begin
    s6 = p6;
    if (p6.flip_sec) begin
      s6.ring.st.frame.sec = (p6.sec_len == '0) ? '0 : 7'(reduce(p6.sec_rem, p6.sec_len, 3, 0));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p7.valid <= 1'b0;
    end else begin
      p7 <= s6;
    end
  end

  // STAGE 7 IS THE RING WRITE

  // SLOT REGISTERS OUTSIDE THE RING
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_init_r <= '0;
      running_r <= '0;
      gen_r <= '0;
      late_count_r <= '0;
      drop_count_r <= '0;
      pend_valid_r <= '0;
      commit_valid_r <= '0;
      commit_early_r <= '0;
      ho_reset_r <= '0;
    end else begin
      if (p7.valid) begin
        ring_init_r[p7.slot] <= 1'b1;
        running_r[p7.slot] <= p7.ring.st.running;
        gen_r[p7.slot] <= p7.ring.st.gen;
      end

      if (dump_wr3 && !dump_accept && drop_count_r[p3.slot] != '1) begin
        drop_count_r[p3.slot] <= drop_count_r[p3.slot] + 16'd1;
      end
      if (late4 && late_count_r[p4.slot] != '1) begin
        late_count_r[p4.slot] <= late_count_r[p4.slot] + 16'd1;
      end

      pend_valid_r <= pend_valid_nxt;
      commit_valid_r <= commit_valid_nxt;
      commit_early_r <= commit_early_nxt;
      ho_reset_r <= ho_reset_nxt;
    end
  end

  always_comb begin
    pend_valid_nxt = pend_valid_r;
    commit_valid_nxt = commit_valid_r;
    commit_early_nxt = commit_early_r;
    ho_reset_nxt = ho_reset_r;

    // A write in the load cycle wins over the clear of the word it replaces.
    if (pend_clear3) begin
      pend_valid_nxt[p3.slot] = 1'b0;
    end
    if (i_pend_valid) begin
      pend_valid_nxt[i_pend.channel[SLOT_W-1:0]] = 1'b1;
    end

    if (commit_early4) begin
      commit_early_nxt[p4.slot] = 1'b1;
    end
    if (commit_take4) begin
      commit_valid_nxt[p4.slot] = 1'b0;
    end
    if (p3.valid) begin
      ho_reset_nxt[p3.slot] = 1'b0;
    end
    if (i_ho_release_valid) begin
      ho_reset_nxt[i_ho_release_slot] = 1'b1;
      commit_valid_nxt[i_ho_release_slot] = 1'b0;
    end
    // A stop for a stopped slot completes at once and is not kept.
    if (i_commit_valid && (i_commit.flags.enable || running_r[i_commit.channel[SLOT_W-1:0]])) begin
      commit_valid_nxt[i_commit.channel[SLOT_W-1:0]] = 1'b1;
      commit_early_nxt[i_commit.channel[SLOT_W-1:0]] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_pend_valid) begin
      pend_r[i_pend.channel[SLOT_W-1:0]] <= i_pend;
    end
    if (i_commit_valid) begin
      commit_r[i_commit.channel[SLOT_W-1:0]] <= i_commit;
      commit_take_r[i_commit.channel[SLOT_W-1:0]] <= i_window_time[TAKE_W-1:0];
    end
  end

  // STAGE 3 COPIES
  // Stage 3 sees each slot register as it stands after the stage 2 cycle, so the next values are
  // registered for the slot in stage 2, with the words written in that cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid3_r <= 1'b0;
      commit_valid3_r <= 1'b0;
      commit_early3_r <= 1'b0;
      ho_reset3_r <= 1'b0;
    end else begin
      pend_valid3_r <= pend_valid_nxt[p2.slot];
      commit_valid3_r <= commit_valid_nxt[p2.slot];
      commit_early3_r <= commit_early_nxt[p2.slot];
      ho_reset3_r <= ho_reset_nxt[p2.slot];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_pend_valid && i_pend.channel[SLOT_W-1:0] == p2.slot) begin
      pend3_r <= i_pend;
    end else begin
      pend3_r <= pend_r[p2.slot];
    end
    if (i_commit_valid && i_commit.channel[SLOT_W-1:0] == p2.slot) begin
      commit3_r <= i_commit;
      commit_take3_r <= i_window_time[TAKE_W-1:0];
    end else begin
      commit3_r <= commit_r[p2.slot];
      commit_take3_r <= commit_take_r[p2.slot];
    end
  end

  // DUMP BUFFERS
  // Stage 3 chooses the dump's entry, and the dump is written in the next cycle with the clamped
  // sums of stage 4, so the accumulator adds do not run into the buffer RAM's input.
  /* verilator lint_off UNUSEDSIGNAL */
  dump_t dump4_r;  // the sums are not read
  /* verilator lint_on UNUSEDSIGNAL */
  dump_t dump4;

  always_ff @(posedge i_clk) begin
    dump4_r <= dump3;
  end

  always_comb begin
    dump4 = dump4_r;
    dump4.flags.sat = dump4_r.flags.sat || sat4;
    for (int t = 0; t < NUM_CORR; t++) begin
      dump4.sums[t].i = SUM_W'(acc4[2*t]);
      dump4.sums[t].q = SUM_W'(acc4[2*t+1]);
    end
  end

  yf_corr_dump_buf u_dump_buf (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_wr_valid  (dump_wr3),
      .i_wr_slot   (p3.slot),
      .i_wr_final  (dump3.flags.final_dump),
      .o_wr_accept (dump_accept),
      .i_wr_dump   (dump4),
      .o_dump_valid(o_dump_valid),
      .o_dump      (o_dump),
      .i_dump_ready(i_dump_ready)
  );

  // HAND-OVER BUS
  // The source's words after the epoch's loads, registered once on the way to the array.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ho_bus_valid <= 1'b0;
      o_ho_started   <= 1'b0;
    end else begin
      o_ho_bus_valid <= p4.valid && p4.ho_source && (p4.flip || p4.ho_time_ok);
      o_ho_started   <= ho_start4;
    end
  end

  always_ff @(posedge i_clk) begin
    o_ho_bus.disarm <= p4.flip;
    o_ho_bus.epoch_time <= p4.etime;
    o_ho_bus.code_frac <= p4.ring.st.code_frac;
    o_ho_bus.code_rate <= s4.ring.st.code_rate;
    o_ho_bus.car_freq <= s4.ring.st.freq;
    o_ho_bus.period <= s4.ring.st.frame.period;
    o_ho_bus.block <= s4.ring.st.frame.block;
    o_ho_bus.blk_len <= cfg4.blk_len;
  end

  // MEASUREMENT LATCH
  // A latched window copies every running slot's ring word as it leaves the RAM, before stage 1
  // adds the window's sample. The snapshots wait here, lowest slot first, until they are drained.
  logic window_latch_r;
  logic latch1_r;  // the pass in stage 1 belongs to a latched window
  logic [SLOTS_PER_LANE-1:0][15:0] cn0_r;
  logic [SLOTS_PER_LANE-1:0] snap_valid_r;
  snapshot_t [SLOTS_PER_LANE-1:0] snap_r;
  /* verilator lint_off UNUSEDSIGNAL */
  slot_state_t latch_state;  // the snapshot reads a few fields
  /* verilator lint_on UNUSEDSIGNAL */
  logic snap_take;
  logic [SLOT_W-1:0] snap_head;

  assign latch_state = slot_state_t'(ring_rd_data[RING_BITS-1-:$bits(
          slot_state_t
      )]);  // ring_word_t.st
  assign snap_take = latch1_r && ring_init1_r && latch_state.running;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_latch_r <= 1'b0;
      latch1_r <= 1'b0;
    end else begin
      if (i_window_start) begin
        window_latch_r <= i_latch;
      end
      latch1_r <= s0_valid && (i_window_start ? i_latch : window_latch_r);
    end
  end

  // C/N0 follows the loaded pending update and is cleared by a start.
  // The reset keeps synthesis from guessing a power-up value in builds where the field is always 0.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cn0_r <= '0;
    end else begin
      if (p3.valid && p3.epoch && s3.match && !s3.reload) begin
        cn0_r[p3.slot] <= pend3.cn0;
      end
      if (p4.valid && s4.started) begin
        cn0_r[p4.slot] <= '0;
      end
    end
  end

  always_comb begin
    snap_head = '0;
    for (int s = SLOTS_PER_LANE - 1; s >= 0; s--) begin
      if (snap_valid_r[s]) begin
        snap_head = SLOT_W'(s);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_valid_r <= '0;
      o_snap_done  <= 1'b0;
    end else begin
      o_snap_done <= latch1_r && p1.slot == SLOT_W'(SLOTS_PER_LANE - 1);
      if (o_snap_valid && i_snap_ready) begin
        snap_valid_r[snap_head] <= 1'b0;
      end
      if (snap_take) begin
        snap_valid_r[p1.slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (snap_take) begin
      snap_r[p1.slot] <= '{
          slot: p1.slot,
          gen: latch_state.gen,
          chip: latch_state.chip,
          code_frac: latch_state.code_frac,
          phase: latch_state.phase,
          freq: latch_state.freq,
          cn0: cn0_r[p1.slot]
      };
    end
  end

  assign o_snap_valid = |snap_valid_r;
  assign o_snap = snap_r[snap_head];

  assign o_running = running_r;
  assign o_gen = gen_r;
  assign o_late_count = late_count_r;
  assign o_drop_count = drop_count_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [SLOTS_PER_LANE-1:0] read_mask_r;  // slots read in the current window
  logic [SLOTS_PER_LANE-1:0] in_flight_r;  // read and not yet written back
  logic first_window_r;
  logic [SLOTS_PER_LANE-1:0][63:0] shadow_phase_r;
  logic [SLOTS_PER_LANE-1:0] shadow_valid_r;
  logic [63:0] p7_phase_expected;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_mask_r <= '0;
      in_flight_r <= '0;
      first_window_r <= 1'b1;
      shadow_valid_r <= '0;
    end else begin
      if (i_window_start) begin
        read_mask_r <= 8'b1;
        first_window_r <= 1'b0;
      end else if (s0_valid) begin
        read_mask_r[s0_slot] <= 1'b1;
      end
      if (p7.valid) begin
        in_flight_r[p7.slot] <= 1'b0;
      end
      if (s0_valid) begin
        in_flight_r[s0_slot] <= 1'b1;
      end
      if (p7.valid) begin
        shadow_phase_r[p7.slot] <= p7.ring.st.phase;
        shadow_valid_r[p7.slot] <= p7.ring.st.running;
      end
    end
  end

  // The shadow phase holds the value written back last, and a pass may only add F and the step.
  assign p7_phase_expected = shadow_phase_r[p7.slot] + 64'($signed(
      p7.freq_used
  )) + 64'($signed(
      p7.step
  ));

  a_window_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_window_start |=> !i_window_start [* 7]);

  a_every_slot_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_window_start && !first_window_r |-> read_mask_r == '1);

  a_slot_read_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s0_valid && !i_window_start |-> !read_mask_r[s0_slot]);

  a_write_back_before_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s0_valid |-> !in_flight_r[s0_slot]);

  a_one_commit_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_commit_valid |-> !commit_valid_r[i_commit.channel[SLOT_W-1:0]]);

  a_phase_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p7.valid && shadow_valid_r[p7.slot] && p7.ring.st.running && !p7.started
        |-> p7.ring.st.phase == p7_phase_expected);

  a_start_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p7.valid && p7.started |-> p7.ring.st.phase[63:32] == '0);

  a_ho_start_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ho_start4 |-> p4.etime == i_ho_start.start_time && p4.commit_early && prefill_on4);

  a_ho_source_bus :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p4.valid && p4.ho_source |-> !p4.start_wait);

  a_snap_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) snap_take |-> !snap_valid_r[p1.slot]);

  a_latch_whole_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) latch1_r |-> p1.valid);

  a_stage1_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p1.valid && s1.ring.st.running |-> cfg1_r == decode_cfg(
      prm_r[p1.slot][s1.ring.st.gen]
  ));

  // The banks read a stage early are those of the stage itself wherever a pass uses them. Words
  // never written compare as equal.
  a_stage3_new_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p3.valid && (commit_valid3_r || p3.ring.st.flip_armed)
        |-> cfg3_new_r === decode_cfg(
      prm_r[p3.slot][!p3.ring.st.gen]
  ));

  a_stage4_active_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p4.valid && p4.ring.st.running |-> cfg4_r === decode_cfg(
      prm_r[p4.slot][p4.ring.st.gen]
  ));

  a_stage4_new_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p4.valid && (p4.commit_valid || p4.ring.st.flip_armed)
        |-> cfg4_new_r === decode_cfg(
      prm_r[p4.slot][!p4.ring.st.gen]
  ));

  a_load_report_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p4.valid && p4.epoch && p4.ring.st.running && p4.ring.st.load.valid && !s4.ring.st.load.valid
        |-> p4.flip || (dump4_r.flags.interval_end && !p4.dropped));

  a_load_report_dropped_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p4.valid && p4.epoch && p4.ring.st.running && p4.dropped && !p4.flip
        |-> s4.ring.st.load == dump4_r.load);

  a_prefill_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p5.valid && p5.started |-> s5.ring.st.win_valid == 8'hfc);
`endif

endmodule
