// Stage 4 of a lane: epoch steps, start, hand-over start and the code source.
module yf_corr_lane_stage4
  import yf_pkg::*;
  import yf_corr_pkg::*;
  import yf_corr_lane_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  lane_pass_t                            i_p4,
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_cfg_t                             i_cfg4,          // stages read a few fields
    input  slot_cfg_t                             i_cfg4_new,
    input  ho_start_t                             i_ho_start,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                  i_sat,           // a sum of this pass clamped
    output lane_pass_t                            o_s4,
    output logic                                  o_late,
    output logic                                  o_commit_take,
    output logic                                  o_commit_early,
    output logic                                  o_acc_clear,
    // code source, for stage 5
    output code_src_t                             o_src,
    output logic       [     WIN_CHIPS-1:0]       o_win,
    output logic       [     WIN_CHIPS-1:0]       o_win_valid,
    output logic       [               2:0]       o_shift_chips,
    output logic       [SLOTS_PER_LANE-1:0]       o_cm_req,
    output logic       [SLOTS_PER_LANE-1:0][14:0] o_cm_addr,
    input  logic                                  i_cm_gnt_valid,
    input  logic       [        SLOT_W-1:0]       i_cm_gnt_slot,
    input  logic                                  i_cm_rsp_valid,
    input  logic       [        SLOT_W-1:0]       i_cm_rsp_slot,
    input  logic       [              31:0]       i_cm_rsp_data,
    // hand-over bus
    output logic                                  o_ho_bus_valid,
    output ho_bus_t                               o_ho_bus,
    output logic                                  o_ho_started
);

  lane_pass_t p4;
  lane_pass_t s4;
  slot_cfg_t cfg4;
  slot_cfg_t cfg4_new;
  slot_cfg_t src_cfg;
  slot_cfg_t arm_cfg;
  logic late4;
  logic commit_take4;
  logic commit_early4;
  logic acc_clear;
  logic src_init;
  logic src_arm;
  logic prefill_on4;
  logic ho_start4;

  assign p4 = i_p4;
  assign cfg4 = i_cfg4;
  assign cfg4_new = i_cfg4_new;

  // A released target forgets its prepared start, so that the next start loads its source again.
  assign prefill_on4 = p4.ring.st.prefill_on && !p4.ho_reset;
  assign ho_start4 = p4.valid && p4.start_wait && p4.ho_due;

  assign src_cfg = (p4.ring.st.src.gen == p4.ring.st.gen) ? cfg4 : cfg4_new;
  assign arm_cfg = (s4.ring.st.gen == p4.ring.st.gen) ? cfg4_new : cfg4;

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
    late4 = 1'b0;
    commit_take4 = 1'b0;
    commit_early4 = 1'b0;
    acc_clear = 1'b0;
    src_init = 1'b0;
    src_arm = 1'b0;
    s4.step = '0;
    s4.flip_sec = 1'b0;
    s4.sec_rem = HO_SEC_W'(st.frame.sec) + HO_SEC_W'(1);
    s4.sec_len = cfg4_new.sec_len;
    s4.started = 1'b0;
    s4.ring.st.sat = st.sat || i_sat;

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
      acc_clear = 1'b1;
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
        acc_clear = 1'b1;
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
      .o_src_r(o_src),
      .o_win_r(o_win),
      .o_win_valid_r(o_win_valid),
      .o_shift_chips_r(o_shift_chips)
  );


  assign o_s4 = s4;
  assign o_late = late4;
  assign o_commit_take = commit_take4;
  assign o_commit_early = commit_early4;
  assign o_acc_clear = acc_clear;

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

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ho_start_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ho_start4 |-> p4.etime == i_ho_start.start_time && p4.commit_early && prefill_on4);

  a_ho_source_bus :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p4.valid && p4.ho_source |-> !p4.start_wait);
`endif

endmodule
