// Hand-over testbench: two real lanes, the hand-over unit and the context store against the slot model.
`include "yf_tb_pkg.svh"

module tb_corr_handover;

  import yf_pkg::*;
  import tb_corr_model_pkg::*;

  localparam int NUM_LANES = 2;
  localparam int CHANNELS = 8 * NUM_LANES;
  localparam logic [11:0] CTX_STATUS = 12'h400;
  localparam logic [11:0] HO_RATIO = 12'h020;
  localparam logic [11:0] HO_IF_SOURCE = 12'h024;
  localparam logic [11:0] HO_IF_TARGET = 12'h028;
  localparam logic [11:0] HO_STATUS = 12'h02C;
  localparam logic [11:0] HO_TRANSFERS = 12'h030;
  localparam logic [11:0] HO_DISARMS = 12'h034;
  localparam logic [11:0] HO_REJECT_RANGE = 12'h038;
  localparam logic [11:0] HO_REJECT_SOURCE = 12'h03C;
  localparam logic [11:0] HO_REJECT_TARGET = 12'h040;
  localparam bit [31:0] RATIO_RESET = 32'd3207280773;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic window_start = 1'b0;
  band_samples_t samples = '0;
  rx_time_t window_time = '0;

  // decoder side
  logic prm_valid = 1'b0;
  prm_write_t prm = '0;
  logic req_valid = 1'b0;
  logic req_commit = 1'b0;
  ch_t req_channel = '0;
  commit_flags_t req_flags = '0;
  rx_time_t req_not_before = '0;
  logic rsp_valid;
  logic rsp_ok;
  logic [7:0] rsp_reason;
  logic rsp_bank;
  logic unit_valid = 1'b0;
  cmd_words_t unit_words = '0;
  logic unit_rsp_valid;
  logic unit_rsp_ok;
  logic [7:0] unit_rsp_reason;

  // between the units
  logic commit_valid;
  commit_req_t commit;
  logic reserve_valid;
  ch_t reserve_source;
  ch_t reserve_target;
  logic reserve_rsp_valid;
  logic reserve_rsp_ok;
  logic [7:0] reserve_rsp_reason;
  logic release_valid;
  ch_t release_channel;

  // composer side
  logic pend_valid = 1'b0;
  pending_t pend = '0;
  logic done_valid = 1'b0;
  commit_done_t done = '0;
  logic dump_valid;
  dump_t dump;

  // events and registers
  logic ho_ev_valid;
  event_t ho_ev;
  logic ho_ev_ready = 1'b1;
  logic ctx_ev_valid;
  event_t ctx_ev;
  reg_req_t array_reg = '0;
  logic [31:0] array_rdata;
  reg_req_t ctx_reg = '0;
  logic [31:0] ctx_rdata;
  /* verilator lint_off UNUSEDSIGNAL */
  logic load_ready;
  logic acq_ready;
  logic acq_rvalid;
  logic [31:0] acq_rdata;
  logic [2*CHANNELS-1:0] reload_loop;
  logic [2*CHANNELS-1:0] reload_filter;
  logic [CHANNELS-1:0] running;
  /* verilator lint_on UNUSEDSIGNAL */

  always #1 clk = !clk;

  yf_corr_array #(
      .NUM_LANES(NUM_LANES),
      .ACC_WIDTH(24)
  ) u_array (
      .i_clk                  (clk),
      .i_rst_n                (rst_n),
      .i_window_start         (window_start),
      .i_samples              (samples),
      .i_window_time          (window_time),
      .i_prm_valid            (prm_valid),
      .i_prm                  (prm),
      .i_commit_valid         (commit_valid),
      .i_commit               (commit),
      .i_pend_valid           (pend_valid),
      .i_pend                 (pend),
      .o_dump_valid           (dump_valid),
      .o_dump                 (dump),
      .i_dump_ready           (1'b1),
      .i_load_valid           (1'b0),
      .o_load_ready           (load_ready),
      .i_load_addr            ('0),
      .i_load_data            ('0),
      .i_acq_valid            (1'b0),
      .o_acq_ready            (acq_ready),
      .i_acq_addr             ('0),
      .o_acq_rvalid           (acq_rvalid),
      .o_acq_rdata            (acq_rdata),
      .i_latch                (1'b0),
      .i_latch_trigger        ('0),
      .o_latch_busy           (),
      .o_rec_valid            (),
      .o_rec                  (),
      .i_rec_ready            (1'b1),
      .i_reg                  (array_reg),
      .o_reg_rdata            (array_rdata),
      .i_unit_valid           (unit_valid),
      .i_unit_words           (unit_words),
      .o_unit_rsp_valid       (unit_rsp_valid),
      .o_unit_rsp_ok          (unit_rsp_ok),
      .o_unit_rsp_reason      (unit_rsp_reason),
      .o_ho_reserve_valid     (reserve_valid),
      .o_ho_reserve_source    (reserve_source),
      .o_ho_reserve_target    (reserve_target),
      .i_ho_reserve_rsp_valid (reserve_rsp_valid),
      .i_ho_reserve_rsp_ok    (reserve_rsp_ok),
      .i_ho_reserve_rsp_reason(reserve_rsp_reason),
      .o_ho_release_valid     (release_valid),
      .o_ho_release_channel   (release_channel),
      .o_ev_valid             (ho_ev_valid),
      .o_ev                   (ho_ev),
      .i_ev_ready             (ho_ev_ready),
      .o_running              (),
      .o_gen                  ()
  );

  yf_context_store #(
      .NUM_LANES(NUM_LANES)
  ) u_context (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_reg               (ctx_reg),
      .o_reg_rdata         (ctx_rdata),
      .i_prm_valid         (prm_valid),
      .i_prm               (prm),
      .i_req_valid         (req_valid),
      .i_req_commit        (req_commit),
      .i_req_channel       (req_channel),
      .i_req_flags         (req_flags),
      .i_req_not_before    (req_not_before),
      .o_rsp_valid         (rsp_valid),
      .o_rsp_ok            (rsp_ok),
      .o_rsp_reason        (rsp_reason),
      .o_rsp_bank          (rsp_bank),
      .i_ho_req_valid      (reserve_valid),
      .i_ho_req_source     (reserve_source),
      .i_ho_req_target     (reserve_target),
      .o_ho_rsp_valid      (reserve_rsp_valid),
      .o_ho_rsp_ok         (reserve_rsp_ok),
      .o_ho_rsp_reason     (reserve_rsp_reason),
      .i_ho_release_valid  (release_valid),
      .i_ho_release_channel(release_channel),
      .o_commit_valid      (commit_valid),
      .o_commit            (commit),
      .i_done_valid        (done_valid),
      .i_done              (done),
      .o_ev_valid          (ctx_ev_valid),
      .o_ev                (ctx_ev),
      .i_ev_ready          (1'b1),
      .o_reload_loop       (reload_loop),
      .o_reload_filter     (reload_filter),
      .o_reload_nco        (),
      .o_running           (running)
  );

  `YF_WATCHDOG(clk, 3000000)

  // MODEL STATE
  slot_model slots[CHANNELS];
  dump_t expected[CHANNELS][$];
  int dumps_checked[CHANNELS];
  bit gaps = 1'b0;
  bit windows_on = 1'b0;

  // hand-over as the testbench expects it
  typedef struct {
    bit armed;
    int source;
    int target;
    bit four_ms;
    bit [15:0] offset;
    bit [63:0] from;  // earliest transfer epoch time
    bit transfer_seen;
    bit disarm_seen;
    bit [63:0] epoch_time;
    bit [63:0] start_window;  // first sample of the target
    bit [31:0] code_frac;
    bit [31:0] code_rate;
    bit [31:0] car_freq;
    int sec_step;
  } ho_expect_t;

  ho_expect_t ho;
  bit [31:0] ratio = RATIO_RESET;
  bit [31:0] if_source = '0;
  bit [31:0] if_target = '0;
  event_t ho_events[$];
  event_t ctx_events[$];

  // composer in the testbench
  typedef enum {
    PEND_NONE_TB,
    PEND_START_TB,
    PEND_RECONFIG_TB,
    PEND_STOP_TB
  } tb_pending_e;
  tb_pending_e tb_pending[CHANNELS];
  bit tb_commit_gen[CHANNELS];
  bit compose_on[CHANNELS];
  bit [63:0] start_done_time[CHANNELS];
  bit [63:0] window_time_prev = '0;
  bit [63:0] accept_time = '0;

  // INDEPENDENT TARGET WORDS
  function automatic void derive(input bit [31:0] f, input bit [31:0] c, input bit [31:0] f_car,
                                 input int period, input int block, input int blocks,
                                 output bit [31:0] frac, output bit [31:0] rate,
                                 output bit [31:0] freq, output int step);
    longint d;
    longint q;
    d = longint'($signed(f_car - if_source));
    q = (d * longint'({32'd0, ratio})) >>> 32;
    frac = 32'(64'd10 * (64'(f) + 64'd2 * 64'(c)) + (64'(ho.offset) << 16));
    rate = 32'(64'd10 * 64'(c));
    freq = 32'(64'(if_target) + 64'(q));
    step = (block * blocks + period) * (ho.four_ms ? 4 : 1);
  endfunction

  function automatic void model_ho_start(int ch);
    slot_model m;
    slot_cfg_t c;
    m = slots[ch];
    m.start();
    c = m.cfg(m.gen);
    m.freq = ho.car_freq;
    m.code_rate = ho.code_rate;
    m.code_frac = ho.code_frac;
    m.frame.sec = (c.sec_len == 0) ? 7'd0 : 7'((int'(c.frame0.sec) + ho.sec_step) % int'(c.sec_len));
  endfunction

  // One window of the model for the channels of one slot number, with the hand-over rules.
  function automatic void model_window(bit [63:0] w, band_samples_t x, int slot);
    for (int ch = slot; ch < CHANNELS; ch += 8) begin
      dump_t d;
      bit got;
      if (ho.transfer_seen && ch == ho.target && w == ho.start_window) model_ho_start(ch);
      slots[ch].buffer_full = 0;
      got = slots[ch].window(w, x, d);
      if (!got) continue;
      d.channel = 7'(ch);
      expected[ch].push_back(d);
      if (ho.armed && ch == ho.source) begin
        if (d.flags.flip) begin
          ho.armed = 0;
          ho.disarm_seen = 1;
          ho.epoch_time = d.epoch_time;
          slots[ho.target].commit_valid = 0;
          tb_pending[ho.target] = PEND_NONE_TB;
        end else if (d.epoch_time >= ho.from) begin
          slot_model s;
          slot_cfg_t sc;
          s = slots[ch];
          sc = s.cfg(s.gen);
          ho.armed = 0;
          ho.transfer_seen = 1;
          ho.epoch_time = d.epoch_time;
          ho.start_window = d.epoch_time + 2;
          derive(s.code_frac, s.code_rate, s.freq, int'(s.frame.period), int'(s.frame.block),
                 int'(sc.blk_len), ho.code_frac, ho.code_rate, ho.car_freq, ho.sec_step);
        end
      end
    end
  endfunction

  // WINDOWS
  initial begin
    forever begin
      @(negedge clk);
      if (windows_on && rst_n) begin
        window_start = 1'b1;
        window_time  = window_time + 1;
        samples      = band_samples_t'($urandom);
        @(negedge clk);
        window_start = 1'b0;
        repeat (6 + (gaps ? $urandom_range(3) : 0)) @(negedge clk);
      end
    end
  end

  // DUMPS, COMPOSER AND COMMIT TRACKING
  always @(posedge clk) begin
    if (rst_n && dump_valid) begin
      int ch;
      dump_t e;
      ch = int'(dump.channel);
      if (expected[ch].size() == 0) begin
        `YF_CHECK(0, $sformatf("unexpected dump of channel %0d seq %0d", ch, dump.seq));
      end else begin
        e = expected[ch].pop_front();
        `YF_CHECK_EQ(dump, e, $sformatf("dump of channel %0d seq %0d", ch, e.seq));
        if (dump !== e) begin
          $display("  got  frame %0h frac %0h rate %0h freq %0h time %0d", dump.frame,
                   dump.code_frac, dump.code_rate, dump.car_freq, dump.epoch_time);
          $display("  want frame %0h frac %0h rate %0h freq %0h time %0d", e.frame,
                   e.code_frac, e.code_rate, e.car_freq, e.epoch_time);
        end
        dumps_checked[ch]++;
      end
    end
  end

  // Completion and the next epoch's words, one cycle after the dump.
  always @(negedge clk) begin
    done_valid <= 1'b0;
    pend_valid <= 1'b0;
    if (rst_n && dump_valid) begin
      int ch;
      bit complete;
      ch = int'(dump.channel);
      complete = 0;
      case (tb_pending[ch])
        PEND_START_TB: complete = dump.flags.start;
        PEND_RECONFIG_TB: complete = dump.gen != tb_commit_gen[ch];
        PEND_STOP_TB: complete = dump.flags.final_dump;
        default: complete = 0;
      endcase
      if (complete) begin
        done_valid <= 1'b1;
        done.channel <= dump.channel;
        done.epoch_time <= dump.epoch_time;
        done.kind <= (tb_pending[ch] == PEND_START_TB) ? DONE_START :
            (tb_pending[ch] == PEND_STOP_TB) ? DONE_STOP : DONE_COMMIT;
        if (tb_pending[ch] == PEND_START_TB) start_done_time[ch] = dump.epoch_time;
        tb_pending[ch] = PEND_NONE_TB;
      end
      if (compose_on[ch] && !dump.flags.flip && !dump.flags.final_dump) begin
        pending_t p;
        p = '0;
        p.channel = dump.channel;
        p.gen = dump.gen;
        p.target = dump.seq + 16'd1;
        p.set_a.car_freq = dump.car_freq + 32'($urandom_range(2000)) - 32'd1000;
        p.set_a.car_rate = 32'($urandom_range(64)) - 32'd32;
        p.set_a.code_rate = dump.code_rate + 32'($urandom_range(200)) - 32'd100;
        p.set_a.phase_step = $urandom;
        pend_valid <= 1'b1;
        pend <= p;
        slots[ch].pend_valid = 1;
        slots[ch].pend = p;
      end
    end
  end

  // The model takes a slot's window in the edge that ends the slot's stage 2, after any commit of
  // that edge, because the lane samples commits and updates in stage 3.
  typedef struct {
    bit [63:0] w;
    band_samples_t x;
    int age;
  } model_window_t;
  model_window_t windows_due[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (commit_valid) begin
        slots[int'(commit.channel)].commit(commit.flags, commit.not_before, window_time);
      end
      if (window_start) windows_due.push_back('{w: window_time, x: samples, age: 0});
      foreach (windows_due[i]) begin
        if (windows_due[i].age >= 2) begin
          model_window(windows_due[i].w, windows_due[i].x, windows_due[i].age - 2);
        end
        windows_due[i].age++;
      end
      while (windows_due.size() != 0 && windows_due[0].age > 9) void'(windows_due.pop_front());
      if (unit_rsp_valid) accept_time = window_time_prev;
      if (ho_ev_valid && ho_ev_ready) ho_events.push_back(ho_ev);
      if (ctx_ev_valid) ctx_events.push_back(ctx_ev);
      window_time_prev = window_time;
      ho_ev_ready <= ($urandom_range(3) != 0);
    end
  end

  // DRIVERS
  task automatic reg_access(input bit ctx, input bit write, input logic [11:0] addr,
                            input logic [31:0] wdata, output logic [31:0] rdata);
    @(negedge clk);
    if (ctx) ctx_reg = '{req: 1'b1, wr: write, addr: addr, wdata: wdata};
    else array_reg = '{req: 1'b1, wr: write, addr: addr, wdata: wdata};
    @(negedge clk);
    ctx_reg = '0;
    array_reg = '0;
    rdata = ctx ? ctx_rdata : array_rdata;
  endtask

  task automatic array_write(input logic [11:0] addr, input logic [31:0] wdata);
    logic [31:0] unused;
    reg_access(0, 1, addr, wdata, unused);
  endtask

  function automatic bit [31:0] lane_word(int ch, bit bank, int word);
    return slots[ch].bank[bank][word];
  endfunction

  // CFG_WRITE of one lane word into the inactive bank, through the context store.
  task automatic cfg_write(input int ch, input int word, input bit [31:0] data);
    bit bank;
    @(negedge clk);
    req_valid = 1'b1;
    req_commit = 1'b0;
    req_channel = 7'(ch);
    @(negedge clk);
    req_valid = 1'b0;
    `YF_CHECK(rsp_valid && rsp_ok, $sformatf("cfg write to channel %0d accepted", ch));
    bank = rsp_bank;
    prm_valid = 1'b1;
    prm = '{channel: 7'(ch), bank: bank, addr: {PRM_UNIT_LANE, 8'(word)}, data: data};
    slots[ch].bank[bank][word] = data;
    @(negedge clk);
    prm_valid = 1'b0;
  endtask

  task automatic commit_channel(input int ch, input bit enable, input bit reload,
                                output bit ok);
    @(negedge clk);
    req_valid = 1'b1;
    req_commit = 1'b1;
    req_channel = 7'(ch);
    req_flags = '{enable: enable, reload_nco: reload, default: 1'b0};
    req_not_before = '0;
    @(negedge clk);
    req_valid = 1'b0;
    ok = rsp_ok;
    if (ok) begin
      tb_commit_gen[ch] = slots[ch].gen;
      tb_pending[ch] = !enable ? PEND_STOP_TB : slots[ch].running ? PEND_RECONFIG_TB : PEND_START_TB;
    end
  endtask

  task automatic handover(input int source, input int target, input bit four_ms,
                          input bit [15:0] offset, input bit [63:0] not_before,
                          output bit ok, output bit [7:0] reason);
    cmd_words_t words;
    words = '0;
    words[0] = {16'd0, 1'b0, 7'(source), OP_HANDOVER};
    words[1] = {23'd0, four_ms, 1'b0, 7'(target)};
    words[2] = not_before[31:0];
    words[3] = not_before[63:32];
    words[4] = {16'd0, offset};
    @(negedge clk);
    unit_valid = 1'b1;
    unit_words = words;
    @(negedge clk);
    unit_valid = 1'b0;
    while (!unit_rsp_valid) @(negedge clk);
    ok = unit_rsp_ok;
    reason = unit_rsp_reason;
    @(posedge clk);
    @(negedge clk);
    if (ok) begin
      bit [63:0] earliest;
      earliest = accept_time + 8;
      ho.armed = 1;
      ho.source = source;
      ho.target = target;
      ho.four_ms = four_ms;
      ho.offset = offset;
      ho.from = (not_before > earliest) ? not_before : earliest;
      ho.transfer_seen = 0;
      ho.disarm_seen = 0;
      tb_pending[target] = PEND_START_TB;
      compose_on[target] = 1;
    end
  endtask

  task automatic expect_reject(input int source, input int target, input bit [15:0] offset,
                               input bit [7:0] reason, input string what);
    bit ok;
    bit [7:0] got;
    logic [31:0] status_before;
    logic [31:0] status_after;
    reg_access(1, 0, CTX_STATUS + 12'(4 * target), '0, status_before);
    handover(source, target, 0, offset, window_time + 2000, ok, got);
    `YF_CHECK(!ok, {what, " rejected"});
    `YF_CHECK_EQ(got, reason, {what, " reason"});
    reg_access(1, 0, CTX_STATUS + 12'(4 * target), '0, status_after);
    `YF_CHECK_EQ(status_after, status_before, {what, " leaves the target's context alone"});
  endtask

  task automatic wait_windows(input int count);
    bit [63:0] end_time;
    end_time = window_time + 64'(count);
    while (window_time < end_time) @(negedge clk);
  endtask

  // CHANNEL SETUP
  // Source codes of 20 chips near the highest code rate of the rules, targets of 200 chips at ten
  // times the rate, so that both have a period of about 1,230 windows.
  localparam bit [31:0] SOURCE_RATE = 32'd70000000;

  task automatic configure(input int ch, input bit l5, input int prn, input bit [31:0] frame);
    bit [31:0] g2_init;
    g2_init = 32'(prn * 37 + 5) & 32'h3ff;
    cfg_write(ch, int'(LANE_CODE), {9'd0, l5, 1'b0, 1'b0, 6'd0, l5 ? 14'd200 : 14'd20});
    cfg_write(ch, int'(LANE_G1_CTRL), {14'd0, 4'd10, 14'h204});
    cfg_write(ch, int'(LANE_G1_STATE), {18'd0, 14'h3ff});
    cfg_write(ch, int'(LANE_G2_CTRL), {14'd0, 4'd10, 14'h3a6});
    cfg_write(ch, int'(LANE_G2_STATE), g2_init);
    cfg_write(ch, int'(LANE_TAPS_A), {2'd0, 10'd0, 10'd128, 10'd256});
    cfg_write(ch, int'(LANE_TAPS_B), {12'd0, 10'h300, 10'h380});
    cfg_write(ch, int'(LANE_FRAME), frame);
    cfg_write(ch, int'(LANE_CAR_FREQ), 32'h0400_0000 + $urandom_range(1 << 20));
    cfg_write(ch, int'(LANE_CAR_RATE), 32'($urandom_range(64)));
    cfg_write(ch, int'(LANE_CODE_RATE), l5 ? 32'd10 * SOURCE_RATE : SOURCE_RATE + $urandom_range(4096));
    cfg_write(ch, int'(LANE_CODE_FRAC), $urandom);
    cfg_write(ch, int'(LANE_CAR_PHASE), $urandom);
    other_units(ch);
  endtask

  // The words of the other units that every COMMIT requires, written as zero into both banks
  // straight to the context store. Only the store reads them here.
  task automatic other_units(input int ch);
    int counts[3] = '{PRM_INTEG_WORDS, PRM_LOOP_WORDS, 9};
    for (int bank = 0; bank < 2; bank++) begin
      for (int unit = 0; unit < 3; unit++) begin
        for (int word = 0; word < counts[unit]; word++) begin
          @(negedge clk);
          prm_valid = 1'b1;
          prm = '{channel: 7'(ch), bank: 1'(bank), addr: {8'(unit + 1), 8'(word)}, data: '0};
        end
      end
    end
    @(negedge clk);
    prm_valid = 1'b0;
  endtask

  function automatic bit [31:0] frame_word(int n, int m, int sec_len, int period, int block,
                                           int sec);
    return {2'd0, 7'(sec), 3'(block), 5'(period), 7'(sec_len), 3'(m), 5'(n)};
  endfunction

  task automatic start_channel(input int ch, input bit l5, input bit [31:0] frame);
    bit ok;
    configure(ch, l5, ch, frame);
    commit_channel(ch, 1, 0, ok);
    `YF_CHECK(ok, $sformatf("start of channel %0d accepted", ch));
    compose_on[ch] = 1;
  endtask

  task automatic wait_started(input int ch);
    int guard;
    guard = 0;
    while (tb_pending[ch] != PEND_NONE_TB && guard < 6000) begin
      wait_windows(1);
      guard++;
    end
    `YF_CHECK(tb_pending[ch] == PEND_NONE_TB, $sformatf("channel %0d completed its commit", ch));
    wait_windows(4);
  endtask

  // CHECKS OF ONE HAND-OVER
  task automatic check_outcome(input bit transferred, input int count_transfers,
                               input int count_disarms);
    logic [31:0] value;
    event_t e;
    int guard;
    guard = 0;
    while (ho_events.size() == 0 && guard < 200000) begin
      @(negedge clk);
      guard++;
    end
    `YF_CHECK_EQ(ho.transfer_seen, transferred, "model outcome");
    `YF_CHECK_EQ(ho.disarm_seen, !transferred, "model disarm");
    `YF_CHECK_EQ(ho_events.size(), 1, "one hand-over event");
    if (ho_events.size() != 0) begin
      e = ho_events.pop_front();
      `YF_CHECK_EQ(e.code, EV_HANDOVER, "event code");
      `YF_CHECK_EQ(e.channel, 7'(ho.source), "event channel");
      `YF_CHECK_EQ(e.arg, transferred ? 16'd0 : 16'd1, "event argument");
      `YF_CHECK_EQ(e.time_stamp, ho.epoch_time, "event time");
      `YF_CHECK_EQ(e.data0, 32'(ho.source), "event source");
      `YF_CHECK_EQ(e.data1, 32'(ho.target), "event target");
    end
    wait_windows(2);
    reg_access(0, 0, HO_STATUS, '0, value);
    `YF_CHECK_EQ(value, {9'd0, 7'(ho.target), 1'b0, 7'(ho.source), 8'd0}, "status after the end");
    reg_access(0, 0, HO_TRANSFERS, '0, value);
    `YF_CHECK_EQ(value, 32'(count_transfers), "transfer count");
    reg_access(0, 0, HO_DISARMS, '0, value);
    `YF_CHECK_EQ(value, 32'(count_disarms), "disarm count");
    reg_access(1, 0, CTX_STATUS + 12'(4 * ho.target), '0, value);
    if (transferred) begin
      `YF_CHECK_EQ(value[4:2], {2'd1, 1'b1}, "target staging busy with a start end_time START_DONE");
    end else begin
      `YF_CHECK_EQ(value[4:0], {2'd0, 1'b0, slots[ho.target].gen, 1'b0},
                   "released target: not busy, not running, generation kept");
    end
  endtask

  task automatic check_target_started(input int first_dumps);
    logic [31:0] value;
    int base;
    base = dumps_checked[ho.target];
    wait_started(ho.target);
    `YF_CHECK(start_done_time[ho.target] != 0, "target start completed");
    reg_access(1, 0, CTX_STATUS + 12'(4 * ho.target), '0, value);
    `YF_CHECK_EQ(value[2:0], {1'b0, slots[ho.target].gen, 1'b1}, "target running status_after START_DONE");
    while (dumps_checked[ho.target] < base + first_dumps) wait_windows(16);
  endtask

  // SCENARIOS
  task automatic armed_and_check(input int source, input int target, input bit four_ms,
                                 input bit [15:0] offset, input longint ahead,
                                 output bit ok);
    bit [7:0] reason;
    logic [31:0] value;
    handover(source, target, four_ms, offset, window_time + 64'(ahead), ok, reason);
    `YF_CHECK(ok, $sformatf("hand-over %0d to %0d accepted (reason %0h)", source, target, reason));
    reg_access(0, 0, HO_STATUS, '0, value);
    `YF_CHECK_EQ(value, {9'd0, 7'(target), 1'b0, 7'(source), 8'd1}, "status while armed");
    reg_access(1, 0, CTX_STATUS + 12'(4 * target), '0, value);
    `YF_CHECK_EQ(value[4:2], {2'd1, 1'b1}, "target busy with a pending start");
  endtask

  task automatic run_transfer();
    bit ok;
    start_channel(7, 0, frame_word(1, 1, 1, 0, 0, 0));
    start_channel(3, 0, frame_word(2, 2, 5, 1, 0, 2));
    start_channel(12, 1, frame_word(1, 1, 1, 0, 0, 0));
    wait_started(7);
    wait_started(3);
    wait_started(12);
    configure(8, 1, 8, frame_word(1, 1, 1, 0, 0, 0));
    array_write(HO_IF_SOURCE, 32'h0400_0000);
    if_source = 32'h0400_0000;
    array_write(HO_IF_TARGET, 32'h0300_0000);
    if_target = 32'h0300_0000;

    // source in slot 7 of lane 0, target in slot 0 of lane 1
    armed_and_check(7, 8, 0, 16'h1234, 2500, ok);
    check_outcome(1, 1, 0);
    check_target_started(4);

    // source in slot 3 of lane 0, target in slot 7 of lane 1, with the largest offset
    configure(15, 1, 15, frame_word(4, 2, 10, 2, 1, 9));
    armed_and_check(3, 15, 0, 16'h7fff, 1500, ok);
    check_outcome(1, 2, 0);
    check_target_started(4);
  endtask

  task automatic run_reject();
    bit ok;
    bit [7:0] reason;
    logic [31:0] value;
    start_channel(1, 0, frame_word(1, 1, 1, 0, 0, 0));
    start_channel(10, 1, frame_word(1, 1, 1, 0, 0, 0));
    wait_started(1);
    wait_started(10);
    configure(9, 1, 9, frame_word(1, 1, 1, 0, 0, 0));

    expect_reject(2, 9, 16'h0100, REJ_HO_SOURCE, "stopped source");
    expect_reject(1, 10, 16'h0100, REJ_HO_TARGET, "running target");
    expect_reject(1, 1, 16'h0100, REJ_HO_TARGET, "target equal to the source");
    expect_reject(1, 9, 16'h8000, REJ_RANGE, "offset of half a chip");

    // busy staging of the target (a start is pending) and of the source (a reconfiguration)
    configure(4, 0, 4, frame_word(1, 1, 1, 0, 0, 0));
    commit_channel(4, 1, 0, ok);
    `YF_CHECK(ok, "start of channel 4 accepted");
    expect_reject(1, 4, 16'h0100, REJ_HO_TARGET, "target with busy staging");
    wait_started(4);
    configure(10, 1, 10, frame_word(1, 1, 1, 0, 0, 0));
    commit_channel(10, 1, 0, ok);
    `YF_CHECK(ok, "reconfiguration of channel 10 accepted");
    expect_reject(10, 9, 16'h0100, REJ_HO_SOURCE, "source with busy staging");
    wait_started(10);

    // bands: a source on L5/E5a, a target bank on L1/E1, a target bank never written
    expect_reject(10, 9, 16'h0100, REJ_HO_SOURCE, "source on L5/E5a");
    configure(12, 0, 12, frame_word(1, 1, 1, 0, 0, 0));
    expect_reject(1, 12, 16'h0100, REJ_HO_TARGET, "target bank on L1/E1");
    expect_reject(1, 14, 16'h0100, REJ_HO_TARGET, "target bank never written");

    // target banks on L5/E5a that a COMMIT could not start, or on a memory code
    configure(13, 1, 13, frame_word(1, 1, 1, 0, 0, 0));
    cfg_write(13, int'(LANE_CODE), {9'd0, 1'b1, 1'b0, 1'b1, 6'd3, 14'd200});
    expect_reject(1, 13, 16'h0100, REJ_HO_TARGET, "target bank on a memory code");
    cfg_write(5, int'(LANE_CODE), {9'd0, 1'b1, 1'b0, 1'b0, 6'd0, 14'd200});
    expect_reject(1, 5, 16'h0100, REJ_HO_TARGET, "target bank incomplete");
    configure(6, 1, 6, frame_word(1, 2, 1, 0, 0, 0));
    for (int bank = 0; bank < 2; bank++) begin
      @(negedge clk);
      prm_valid = 1'b1;
      prm = '{channel: 7'd6, bank: 1'(bank), addr: {PRM_UNIT_INTEG, 8'h00}, data: 32'd1};
    end
    @(negedge clk);
    prm_valid = 1'b0;
    expect_reject(1, 6, 16'h0100, REJ_HO_TARGET, "target bank failing the mode check");

    reg_access(0, 0, HO_REJECT_SOURCE, '0, value);
    `YF_CHECK_EQ(value, 32'd3, "source reject count");
    reg_access(0, 0, HO_REJECT_TARGET, '0, value);
    `YF_CHECK_EQ(value, 32'd8, "target reject count");
    reg_access(0, 0, HO_REJECT_RANGE, '0, value);
    `YF_CHECK_EQ(value, 32'd1, "range reject count");

    // a second hand-over while one is armed
    armed_and_check(1, 9, 0, 16'h0100, 2000, ok);
    handover(4, 11, 0, 16'h0100, window_time + 3000, ok, reason);
    `YF_CHECK(!ok, "second hand-over rejected");
    `YF_CHECK_EQ(reason, REJ_HO_ARMED, "second hand-over reason");
    check_outcome(1, 1, 0);
    check_target_started(3);
  endtask

  task automatic run_disarm(input bit stop);
    bit ok;
    start_channel(5, 0, frame_word(1, 1, 1, 0, 0, 0));
    start_channel(0, 0, frame_word(1, 1, 1, 0, 0, 0));
    wait_started(5);
    wait_started(0);
    configure(13, 1, 13, frame_word(1, 1, 1, 0, 0, 0));

    // the source flips long status_before the not-status_before time
    armed_and_check(5, 13, 0, 16'h0200, 8000, ok);
    wait_windows(300);
    if (!stop) configure(5, 0, 21, frame_word(1, 1, 1, 0, 0, 0));
    commit_channel(5, !stop, 0, ok);
    `YF_CHECK(ok, "source commit accepted while armed");
    check_outcome(0, 0, 1);
    wait_started(5);

    // a new hand-over of the same target, from a second source
    armed_and_check(0, 13, 0, 16'h0200, 1500, ok);
    check_outcome(1, 1, 1);
    check_target_started(3);

    // status_after a disarm the target starts normally with COMMIT
    configure(14, 1, 14, frame_word(1, 1, 1, 0, 0, 0));
    armed_and_check(0, 14, 0, 16'h0000, 9000, ok);
    wait_windows(200);
    commit_channel(0, 0, 0, ok);
    `YF_CHECK(ok, "stop of the second source accepted");
    check_outcome(0, 1, 2);
    configure(14, 1, 22, frame_word(1, 1, 1, 0, 0, 0));
    commit_channel(14, 1, 0, ok);
    `YF_CHECK(ok, "ordinary start of a released target accepted");
    compose_on[14] = 1;
    wait_started(14);
    while (dumps_checked[14] < 3) wait_windows(16);
  endtask

  task automatic run_e1();
    bit ok;
    // N of 20 and M of 5, so the transfer can find the source deep in its frame
    start_channel(6, 0, frame_word(20, 5, 1, 17, 3, 0));
    wait_started(6);
    configure(11, 1, 11, frame_word(5, 4, 37, 3, 2, 30));
    array_write(HO_RATIO, 32'hC000_1234);
    ratio = 32'hC000_1234;
    array_write(HO_IF_SOURCE, 32'h0410_0000);
    if_source = 32'h0410_0000;
    array_write(HO_IF_TARGET, 32'hFF00_0000);
    if_target = 32'hFF00_0000;
    armed_and_check(6, 11, 1, 16'h0040, 1300 * 3, ok);
    check_outcome(1, 1, 0);
    $display("e1 hand-over: secondary step %0d", ho.sec_step);
    `YF_CHECK(ho.sec_step >= 4 * 64, "transfer deep in the source frame");
    check_target_started(4);

    // a secondary length of 1 needs every step of the reduction
    configure(12, 1, 12, frame_word(1, 1, 1, 0, 0, 0));
    armed_and_check(6, 12, 1, 16'h0040, 1300, ok);
    check_outcome(1, 2, 0);
    $display("e1 hand-over: secondary step %0d", ho.sec_step);
    `YF_CHECK(ho.sec_step >= 256, "secondary step above 255");
    check_target_started(3);
  endtask

  task automatic run_now();
    bit ok;
    start_channel(2, 0, frame_word(1, 1, 1, 0, 0, 0));
    wait_started(2);
    configure(9, 1, 9, frame_word(1, 1, 1, 0, 0, 0));
    armed_and_check(2, 9, 0, 16'h0000, -1000, ok);
    check_outcome(1, 1, 0);
    `YF_CHECK(ho.epoch_time >= accept_time + 8, "transfer not status_before A + 8");
    check_target_started(3);
  endtask

  // MAIN
  initial begin
    string test;
    logic [31:0] value;
    void'(yf_tb_pkg::seed_from_plusargs());
    gaps = $test$plusargs("gaps");
    test = "transfer";
    void'($value$plusargs("test=%s", test));
    for (int ch = 0; ch < CHANNELS; ch++) begin
      slots[ch] = new(ch % 8, 24);
      tb_pending[ch] = PEND_NONE_TB;
      compose_on[ch] = 0;
      start_done_time[ch] = 0;
      dumps_checked[ch] = 0;
    end
    ho = '{default: 0};
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    window_time = 64'd100000;
    windows_on = 1'b1;
    repeat (4) @(negedge clk);

    reg_access(0, 0, HO_RATIO, '0, value);
    `YF_CHECK_EQ(value, RATIO_RESET, "HO_RATIO reset value");
    reg_access(0, 0, HO_STATUS, '0, value);
    `YF_CHECK_EQ(value, 32'd0, "HO_STATUS reset value");

    case (test)
      "transfer": run_transfer();
      "reject": run_reject();
      "stop": run_disarm(1);
      "reconfig": run_disarm(0);
      "e1": run_e1();
      "now": run_now();
      default: `YF_CHECK(0, {"unknown test ", test});
    endcase

    // every expected dump delivered
    windows_on = 1'b0;
    repeat (200) @(negedge clk);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      `YF_CHECK_EQ(expected[ch].size(), 0, $sformatf("expected dumps left for channel %0d", ch));
      if (dumps_checked[ch] != 0) $display("channel %0d: %0d dumps checked", ch, dumps_checked[ch]);
    end
    `YF_FINISH
  end

endmodule
