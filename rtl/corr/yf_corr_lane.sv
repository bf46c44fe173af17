// Correlator lane: eight channel slots time-multiplexed over one eight-stage pipeline.
module yf_corr_lane
  import yf_pkg::*;
  import yf_corr_pkg::*;
  import yf_corr_lane_pkg::*;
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

  localparam int unsigned STATE_BITS = $bits(slot_state_t);
  localparam int unsigned ACC_BITS = NUM_ACC * ACC_WIDTH;
  localparam int unsigned RING_BITS = STATE_BITS + ACC_BITS;  // state above the sums

  // SLOT REGISTERS AND BANKS FOR THE STAGES
  /* verilator lint_off UNUSEDSIGNAL */
  slot_cfg_t cfg1_r;  // stages read a few fields
  slot_cfg_t cfg2_r;
  slot_cfg_t cfg3_r;
  slot_cfg_t cfg3_new_r;
  slot_cfg_t cfg4_r;
  slot_cfg_t cfg4_new_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ring_init1_r;  // the slot in stage 1 has a ring word
  logic pend_valid3_r;
  pending_t pend3_r;
  logic commit_valid3_r;
  commit_req_t commit3_r;
  logic [TAKE_W-1:0] commit_take3_r;
  logic commit_early3_r;
  logic ho_reset3_r;
  logic sat4;  // a sum of stage 4 clamped
  cplx_sum_t [NUM_CORR-1:0] sums4;

  // PIPELINE
  logic window_active_r;
  logic [SLOT_W-1:0] window_slot_r;
  logic s0_valid;
  logic [SLOT_W-1:0] s0_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  lane_pass_t p1, p2, p3, p4, p5, p6, p7;
  /* verilator lint_on UNUSEDSIGNAL */
  lane_pass_t s1, s2, s3, s4, s5, s6;
  logic [RING_BITS-1:0] ring_rd_data;
  logic [ ACC_BITS-1:0] wr_acc;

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
      .i_wr_data({p7.ring.st, wr_acc})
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

  // STAGE 1, WIPE, TAPS AND LOW HALVES
  // Stages decode a bank and use a few of its fields.
  /* verilator lint_off UNUSEDSIGNAL */
  slot_cfg_t cfg1;
  slot_cfg_t cfg2;
  slot_cfg_t cfg3;
  slot_cfg_t cfg3_new;
  pending_t pend3;
  commit_req_t commit3;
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
    s1.ring.st = slot_state_t'(ring_rd_data[RING_BITS-1-:STATE_BITS]);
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

    s2 = p2;
    cfg2 = cfg2_r;
    s2.etime[63:32] = p2.wtime[63:32] + 32'(p2.carry_time);
    next_chip = p2.ring.st.chip + CHIP_W'(1);
    s2.advance = p2.ring.st.running && p2.carry_code;
    s2.epoch = s2.advance && (next_chip == cfg2.code_len);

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

  // STAGE 3, DUMP AND LOAD
  // The pending update and the commit are sampled here, so a write in this cycle is not seen.
  // A commit that arrives while i_window_time shows W is taken at W, and an untimed start is due
  // at W + 8, or W + 64 for a memory code. The pass of the window before starts the slot.
  logic  pend_clear3;
  logic  dump_wr3;
  logic  dump_accept;
  dump_t dump3;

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

    // sample count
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

  // STAGE 4, EPOCH STEPS, START AND CODE SOURCE
  logic late4;
  logic commit_take4;
  logic commit_early4;
  logic acc_clear4;
  code_src_t src_r;
  logic [WIN_CHIPS-1:0] win_r;
  logic [WIN_CHIPS-1:0] win_valid_r;
  logic [2:0] src_shift_chips_r;

  yf_corr_lane_stage4 u_stage4 (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_p4          (p4),
      .i_cfg4        (cfg4_r),
      .i_cfg4_new    (cfg4_new_r),
      .i_ho_start    (i_ho_start),
      .i_sat         (sat4),
      .o_s4          (s4),
      .o_late        (late4),
      .o_commit_take (commit_take4),
      .o_commit_early(commit_early4),
      .o_acc_clear   (acc_clear4),
      .o_src         (src_r),
      .o_win         (win_r),
      .o_win_valid   (win_valid_r),
      .o_shift_chips (src_shift_chips_r),
      .o_cm_req      (o_cm_req),
      .o_cm_addr     (o_cm_addr),
      .i_cm_gnt_valid(i_cm_gnt_valid),
      .i_cm_gnt_slot (i_cm_gnt_slot),
      .i_cm_rsp_valid(i_cm_rsp_valid),
      .i_cm_rsp_slot (i_cm_rsp_slot),
      .i_cm_rsp_data (i_cm_rsp_data),
      .o_ho_bus_valid(o_ho_bus_valid),
      .o_ho_bus      (o_ho_bus),
      .o_ho_started  (o_ho_started)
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
  yf_corr_lane_slots u_slots (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_window_low      (i_window_time[TAKE_W-1:0]),
      .i_prm_valid       (i_prm_valid),
      .i_prm             (i_prm),
      .i_commit_valid    (i_commit_valid),
      .i_commit          (i_commit),
      .i_pend_valid      (i_pend_valid),
      .i_pend            (i_pend),
      .i_ho_release_valid(i_ho_release_valid),
      .i_ho_release_slot (i_ho_release_slot),
      .i_s0_slot         (s0_slot),
      .i_s1              (s1),
      .i_p2              (p2),
      .i_p3              (p3),
      .i_p4              (p4),
      .i_p7              (p7),
      .i_pend_clear3     (pend_clear3),
      .i_drop3           (dump_wr3 && !dump_accept),
      .i_late4           (late4),
      .i_commit_take4    (commit_take4),
      .i_commit_early4   (commit_early4),
      .o_cfg1            (cfg1_r),
      .o_ring_init1      (ring_init1_r),
      .o_cfg2            (cfg2_r),
      .o_cfg3            (cfg3_r),
      .o_cfg3_new        (cfg3_new_r),
      .o_cfg4            (cfg4_r),
      .o_cfg4_new        (cfg4_new_r),
      .o_pend_valid3     (pend_valid3_r),
      .o_pend3           (pend3_r),
      .o_commit_valid3   (commit_valid3_r),
      .o_commit3         (commit3_r),
      .o_commit_take3    (commit_take3_r),
      .o_commit_early3   (commit_early3_r),
      .o_ho_reset3       (ho_reset3_r),
      .o_running         (o_running),
      .o_gen             (o_gen),
      .o_late_count      (o_late_count),
      .o_drop_count      (o_drop_count)
  );

  // ACCUMULATORS
  yf_corr_lane_acc #(
      .ACC_WIDTH(ACC_WIDTH)
  ) u_acc (
      .i_clk    (i_clk),
      .i_rd_acc (ring_rd_data[ACC_BITS-1:0]),
      .i_rd_init(ring_init1_r),
      .i_wi     (p2.wi),
      .i_wq     (p2.wq),
      .i_tap    (p2.tap),
      .i_running(p2.ring.st.running),
      .i_clear  (acc_clear4),
      .o_sat    (sat4),
      .o_sums   (sums4),
      .o_wr_acc (wr_acc)
  );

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
    dump4.sums = sums4;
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

  // MEASUREMENT LATCH
  yf_corr_lane_snap u_snap (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_window_start  (i_window_start),
      .i_latch         (i_latch),
      .i_s0_valid      (s0_valid),
      .i_valid1        (p1.valid),
      .i_slot1         (p1.slot),
      .i_ring_init1    (ring_init1_r),
      .i_state1        (slot_state_t'(ring_rd_data[RING_BITS-1-:STATE_BITS])),
      .i_cn0_load      (p3.valid && p3.epoch && s3.match && !s3.reload),
      .i_cn0_load_slot (p3.slot),
      .i_cn0           (pend3.cn0),
      .i_cn0_clear     (p4.valid && s4.started),
      .i_cn0_clear_slot(p4.slot),
      .o_snap_valid    (o_snap_valid),
      .o_snap          (o_snap),
      .i_snap_ready    (i_snap_ready),
      .o_snap_done     (o_snap_done)
  );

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

  a_every_slot_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_window_start && !first_window_r |-> read_mask_r == '1);

  a_slot_read_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s0_valid && !i_window_start |-> !read_mask_r[s0_slot]);

  a_write_back_before_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s0_valid |-> !in_flight_r[s0_slot]);

  a_phase_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p7.valid && shadow_valid_r[p7.slot] && p7.ring.st.running && !p7.started
        |-> p7.ring.st.phase == p7_phase_expected);

  a_start_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p7.valid && p7.started |-> p7.ring.st.phase[63:32] == '0);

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

  // The start window is checked against the whole receiver time of the take, which the design
  // keeps only in part.
  rx_time_t [SLOTS_PER_LANE-1:0] shadow_take_r;
  logic [64:0] p4_first_window;  // window after the pass in stage 4
  logic [64:0] p4_start_due;  // earliest start window of that slot

  always_ff @(posedge i_clk) begin
    if (i_commit_valid) begin
      shadow_take_r[i_commit.channel[SLOT_W-1:0]] <= i_window_time;
    end
  end

  assign p4_first_window = 65'(p4.wtime) + 65'd1;
  assign p4_start_due = 65'(shadow_take_r[p4.slot]) +
      65'(cfg4_new_r.mem_src ? START_DELAY_MEM : START_DELAY);

  a_start_not_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p4.valid && s4.started |-> p4_first_window >= p4_start_due);

  a_start_untimed_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p4.valid && p4.start_wait && !p4.commit_flags.timed && p4_first_window == p4_start_due
        |-> s4.started);

  yf_gap_check #(
      .CYCLES(7)
  ) u_window_spacing (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_trigger(i_window_start),
      .i_event  (i_window_start)
  );
`endif

endmodule
