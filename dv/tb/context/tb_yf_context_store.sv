// Commit protocol scenarios and random traffic on yf_context_store against a testbench model.
`include "yf_tb_pkg.svh"

module tb_yf_context_store #(
    parameter int unsigned NUM_LANES = 2
);

  import yf_pkg::*;

  localparam int unsigned NUM_CH = SLOTS_PER_LANE * NUM_LANES;
  localparam int unsigned EPOCH_CYCLES = 12;  // lane stub: one code period
  localparam int unsigned INTERVAL_PERIODS = 4;  // lane stub: N times M
  localparam int unsigned COMPOSER_DELAY = 5;

  logic          clk = 1'b0;
  logic          rst_n;
  reg_req_t      reg_req;
  logic [31:0]   reg_rdata;
  logic          prm_valid;
  prm_write_t    prm;
  logic          req_valid;
  logic          req_commit;
  ch_t           req_channel;
  commit_flags_t req_flags;
  rx_time_t      req_not_before;
  logic          rsp_valid;
  logic          rsp_ok;
  logic [7:0]    rsp_reason;
  logic          rsp_bank;
  logic          commit_valid;
  commit_req_t   commit;
  logic          done_valid;
  commit_done_t  done;
  logic          ev_valid;
  event_t        ev;
  logic          ev_ready;
  logic [2*NUM_CH-1:0] reload_loop;  // bit 2c+g: channel c, generation g
  logic [2*NUM_CH-1:0] reload_filter;
  logic [2*NUM_CH-1:0] reload_nco;
  logic [NUM_CH-1:0] running;
  logic          ho_req_valid;
  ch_t           ho_source;
  ch_t           ho_target;
  logic          ho_rsp_valid;
  logic          ho_rsp_ok;
  logic [7:0]    ho_rsp_reason;
  logic          ho_release_valid;
  ch_t           ho_release_channel;

  always #1 clk = !clk;

  yf_context_store #(
      .NUM_LANES(NUM_LANES)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_reg(reg_req),
      .o_reg_rdata(reg_rdata),
      .i_prm_valid(prm_valid),
      .i_prm(prm),
      .i_req_valid(req_valid),
      .i_req_commit(req_commit),
      .i_req_channel(req_channel),
      .i_req_flags(req_flags),
      .i_req_not_before(req_not_before),
      .o_rsp_valid(rsp_valid),
      .o_rsp_ok(rsp_ok),
      .o_rsp_reason(rsp_reason),
      .o_rsp_bank(rsp_bank),
      .i_ho_req_valid(ho_req_valid),
      .i_ho_req_source(ho_source),
      .i_ho_req_target(ho_target),
      .o_ho_rsp_valid(ho_rsp_valid),
      .o_ho_rsp_ok(ho_rsp_ok),
      .o_ho_rsp_reason(ho_rsp_reason),
      .i_ho_release_valid(ho_release_valid),
      .i_ho_release_channel(ho_release_channel),
      .o_commit_valid(commit_valid),
      .o_commit(commit),
      .i_done_valid(done_valid),
      .i_done(done),
      .o_ev_valid(ev_valid),
      .o_ev(ev),
      .i_ev_ready(ev_ready),
      .o_reload_loop(reload_loop),
      .o_reload_filter(reload_filter),
      .o_reload_nco(reload_nco),
      .o_running(running)
  );

  `YF_WATCHDOG(clk, 400000)

  // MODEL STATE
  typedef enum int {
    KIND_NONE,
    KIND_START,
    KIND_RECONFIG,
    KIND_STOP
  } kind_e;

  typedef struct {
    bit    running;
    bit    gen;
    bit    busy;
    kind_e pending;
    bit    reload_loop;  // latest commit, for the status
    bit    reload_filter;
    bit    gen_reload_loop[2];  // of the commit that made each generation
    bit    gen_reload_filter[2];
    bit    gen_reload_nco[2];
    bit    data_flag[2];
    bit    multi_block[2];
  } model_t;

  // Bank contents that the COMMIT checks read, from the parameter tables of the specification.
  typedef struct {
    bit          lane_written[13];
    bit          integ_written[5];
    bit          loop_written[16];
    bit          composer_written[12];
    bit          filter_written[22];
    bit          filter_not_finite[22];  // binary32 words 0x04 to 0x15 out of range
    int unsigned code_length;
    int unsigned code_number;
    bit          memory;
    bit          band;
    int unsigned periods;
    int unsigned blocks;
    bit          data;
    bit          costas;
    bit          aided;
    bit          kalman;
  } bank_model_t;

  bank_model_t banks[NUM_CH][2];

  typedef struct {
    int unsigned channel;
    done_kind_e  kind;
    longint unsigned due;  // cycle of the completion
    longint unsigned epoch;
  } completion_t;

  model_t          model[NUM_CH];
  event_t          expected_events[NUM_CH][$];
  event_t          expected_order[$];  // every channel's events, in the order they leave
  completion_t     completions[$];
  int unsigned     queued_events;  // events in the DUT's FIFO
  bit              stop_waiting;  // an immediate stop accepted in the last cycle
  event_t          waiting_stop;
  int unsigned     places[NUM_CH];  // event places taken, as counted at the start of a cycle
  int unsigned     place_refusals;  // COMMITs and reservations refused with staging free
  bit              taken_now;  // an event is taken at the next edge
  int unsigned     taken_channel;
  longint unsigned cycle = 0;

  // answers of a scenario, kept to compare two runs of it
  bit              logging = 0;
  logic [63:0]     answer_log[$];  // [39:32] channel of the request
  event_t          event_log[$];  // events taken from the DUT while logging
  event_t          happened[$];  // completions and immediate stops while logging, as they come
  bit              drove_request;  // what the last cycle drove
  bit              drove_done;

  // expectations for the next cycle
  bit              expect_rsp;
  int unsigned     expect_channel;
  bit              expect_ok;
  logic [7:0]      expect_reason;
  bit              expect_bank;
  bit              expect_commit;
  commit_req_t     expect_commit_req;
  bit              expect_rdata;
  logic [31:0]     expect_rdata_value;
  bit              expect_ho;
  int unsigned     expect_ho_channel;
  bit              expect_ho_ok;
  logic [7:0]      expect_ho_reason;

  // counts for the register check
  int unsigned     commits_accepted;
  int unsigned     cfg_accepted;
  int unsigned     rejects_busy;
  int unsigned     rejects_param;
  int unsigned     events_seen;
  int unsigned     rejects_incomplete;
  int unsigned     rejects_short_code;
  int unsigned     rejects_mode;
  int unsigned     rejects_nonfinite;

  // lane stub: when each channel's next interval end falls
  longint unsigned lane_phase[NUM_CH];

  // DRIVE VALUES FOR THE NEXT CYCLE
  bit              d_req;
  bit              d_commit;
  int unsigned     d_channel;
  commit_flags_t   d_flags;
  rx_time_t        d_not_before;
  bit              d_done;
  completion_t     d_completion;
  bit              d_prm;
  prm_write_t      d_prm_write;
  int unsigned     ev_ready_percent = 100;
  bit              d_reg;
  bit              d_reg_wr;
  logic [11:0]     d_reg_addr;
  bit              d_ho;
  int unsigned     d_ho_source;
  int unsigned     d_ho_target;
  bit              d_release;
  int unsigned     d_release_channel;

  function automatic void model_reset();
    for (int c = 0; c < NUM_CH; c++) begin
      model[c] = '{default: 0, pending: KIND_NONE};
      expected_events[c].delete();
      places[c] = 0;
    end
    expected_order.delete();
    completions.delete();
    queued_events = 0;
    stop_waiting = 0;
    place_refusals = 0;
    taken_now = 0;
    expect_rsp = 0;
    expect_commit = 0;
    expect_rdata = 0;
    expect_ho = 0;
    commits_accepted = 0;
    cfg_accepted = 0;
    rejects_busy = 0;
    rejects_param = 0;
    events_seen = 0;
    rejects_incomplete = 0;
    rejects_short_code = 0;
    rejects_mode = 0;
    rejects_nonfinite = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int bank = 0; bank < 2; bank++) banks[c][bank] = '{default: 0};
    end
  endfunction

  function automatic void bank_write(prm_write_t write);
    int unsigned c = write.channel;
    int unsigned unit = write.addr[15:8];
    int unsigned word = write.addr[7:0];
    bit b = write.bank;
    logic [31:0] data = write.data;
    case (unit)
      0: if (word < 13) banks[c][b].lane_written[word] = 1;
      1: if (word < 5) banks[c][b].integ_written[word] = 1;
      2: if (word < 16) banks[c][b].loop_written[word] = 1;
      3: if (word < 12) banks[c][b].composer_written[word] = 1;
      4: if (word < 22) banks[c][b].filter_written[word] = 1;
      default: ;
    endcase
    // the lane's CAR_RATE writes the composer's too
    if (unit == 0 && word == 9) banks[c][b].composer_written[8] = 1;
    if (unit == 0 && word == 0) begin
      banks[c][b].code_length = data[13:0];
      banks[c][b].code_number = data[19:14];
      banks[c][b].memory = data[20];
      banks[c][b].band = data[22];
    end
    if (unit == 0 && word == 7) begin
      banks[c][b].periods = data[4:0];
      banks[c][b].blocks = data[7:5];
    end
    if (unit == 1 && word == 0) banks[c][b].data = data[0];
    if (unit == 2 && word == 0) banks[c][b].costas = data[0];
    if (unit == 3 && word == 0) banks[c][b].aided = data[0];
    if (unit == 4 && word == 0) banks[c][b].kalman = data[0];
    if (unit == 4 && word >= 4 && word <= 'h15) begin
      // TS, R20 and the initial variances must be positive normal numbers
      bit positive = word == 'h04 || word == 'h0C || word >= 'h11;
      banks[c][b].filter_not_finite[word] = &data[30:23] ||
          (positive && (data[31] || data[30:23] == 0));
    end
  endfunction

  // Reason of the bank checks for a COMMIT with enable set, 0 when it passes.
  function automatic logic [7:0] bank_reason(int unsigned c, bit running, bit active,
                                             commit_flags_t flags);
    bank_model_t next = banks[c][!active];
    bank_model_t now = banks[c][active];
    bit complete = 1;
    foreach (next.lane_written[w]) complete &= next.lane_written[w];
    foreach (next.integ_written[w]) complete &= next.integ_written[w];
    foreach (next.loop_written[w]) complete &= next.loop_written[w];
    for (int w = 0; w <= 8; w++) complete &= next.composer_written[w];
    if (next.kalman) foreach (next.filter_written[w]) complete &= next.filter_written[w];
    if (!complete) return REJ_INCOMPLETE;
    if (running) begin
      if (now.code_length < 8 || next.code_length < 8) return REJ_SHORT_CODE;
      if (next.memory && now.code_length < 22) return REJ_SHORT_CODE;
    end
    if (next.data && next.periods == 1 && (next.blocks > 1 || !next.costas)) return REJ_MODE;
    if (next.kalman && !next.aided) return REJ_MODE;
    if (running && (now.kalman || next.kalman) && (flags.reload_nco || flags.reload_loop) &&
        !flags.reload_filter) return REJ_MODE;
    if (running && !now.kalman && next.kalman &&
        (!flags.reload_filter || (flags.reload_loop && !flags.reload_nco))) return REJ_MODE;
    if (next.kalman) foreach (next.filter_not_finite[w]) if (next.filter_not_finite[w]) return REJ_NONFINITE;
    return 0;
  endfunction

  function automatic void clear_drive();
    d_ho = 0;
    d_release = 0;
    d_req = 0;
    d_done = 0;
    d_prm = 0;
    d_reg = 0;
    d_reg_wr = 0;
  endfunction

  function automatic logic [31:0] model_status(int unsigned c);
    logic [31:0] value = '0;
    if (c >= NUM_CH) return '0;
    value[0] = model[c].running;
    value[1] = model[c].gen;
    value[2] = model[c].busy;
    value[4:3] = 2'(model[c].pending);
    value[5] = model[c].reload_loop;
    value[6] = model[c].reload_filter;
    value[7] = model[c].data_flag[0];
    value[8] = model[c].data_flag[1];
    value[9] = model[c].multi_block[0];
    value[10] = model[c].multi_block[1];
    return value;
  endfunction

  // Lane stub: the flip falls at the interval end whose deciding epoch comes
  // after the cycle the lane takes the commit. A start completes one code
  // period after a start time eight windows on.
  function automatic void lane_take(commit_req_t request, kind_e kind);
    completion_t item;
    longint unsigned flip;
    int unsigned c = request.channel;
    longint unsigned interval = EPOCH_CYCLES * INTERVAL_PERIODS;
    item.channel = c;
    if (kind == KIND_START) begin
      item.kind = DONE_START;
      lane_phase[c] = cycle + 8 + EPOCH_CYCLES;
      flip = lane_phase[c];
    end else begin
      item.kind = (kind == KIND_STOP) ? DONE_STOP : DONE_COMMIT;
      flip = lane_phase[c];
      while (flip - EPOCH_CYCLES <= cycle) flip += interval;
      if (kind == KIND_RECONFIG) flip += EPOCH_CYCLES;  // first item of the new generation
    end
    item.epoch = flip;
    item.due = flip + COMPOSER_DELAY;
    completions.push_back(item);
  endfunction

  // CYCLE
  // Runs at the falling edge: checks what the last rising edge produced,
  // drives the next one, and moves the model across it.
  event cycle_done;
  bit   started = 0;
  bit   d_reset = 0;

  task automatic tick();
    @(cycle_done);
  endtask

  always @(negedge clk) cycle_body();

  task automatic cycle_body();
    completion_t chosen;
    int chosen_index;
    bit ready;
    model_t target;
    bit ok;
    logic [7:0] reason;
    bit immediate;
    bit inactive;
    bit popped;  // the FIFO count drops after this edge's decision
    event_t done_item;
    event_t stop_item;
    event_t offered[$];
    chosen_index = -1;
    popped = 0;
    if (!started) begin
      ->cycle_done;
      return;
    end
    if (d_reset) begin
      rst_n <= 1'b0;
      req_valid <= 1'b1;
      req_commit <= $urandom_range(1);
      req_channel <= CH_W'($urandom_range(NUM_CH - 1));
      done_valid <= 1'b0;
      prm_valid <= 1'b0;
      model_reset();
      clear_drive();
      d_reset = 0;
      ->cycle_done;
      return;
    end
    cycle++;

    // CHECKS
    `YF_CHECK_EQ(rsp_valid, expect_rsp, "response valid");
    if (expect_rsp) begin
      `YF_CHECK_EQ(rsp_ok, expect_ok, $sformatf("response ok, channel %0d", d_channel));
      `YF_CHECK_EQ(rsp_reason, expect_reason, "response reason");
      if (expect_ok) `YF_CHECK_EQ(rsp_bank, expect_bank, "response bank");
    end
    `YF_CHECK_EQ(commit_valid, expect_commit, "commit valid");
    if (expect_commit) `YF_CHECK_EQ(commit, expect_commit_req, "commit to the lane");
    if (logging && rsp_valid) begin
      answer_log.push_back({8'(expect_channel), 8'h01, 8'(rsp_ok), rsp_reason, 8'(rsp_bank)});
    end
    if (logging && ho_rsp_valid) begin
      answer_log.push_back({8'(expect_ho_channel), 8'h02, 8'(ho_rsp_ok), ho_rsp_reason, 8'h00});
    end
    if (logging && commit_valid) begin
      answer_log.push_back({8'(commit.channel), 8'h03, 8'(commit.channel), 8'(commit.flags), 8'h00});
    end
    if (expect_rdata) `YF_CHECK_EQ(reg_rdata, expect_rdata_value, "register read");
    `YF_CHECK_EQ(ho_rsp_valid, expect_ho, "reservation response valid");
    if (expect_ho) begin
      `YF_CHECK_EQ(ho_rsp_ok, expect_ho_ok, "reservation response ok");
      `YF_CHECK_EQ(ho_rsp_reason, expect_ho_reason, "reservation response reason");
    end
    for (int c = 0; c < NUM_CH; c++) begin
      `YF_CHECK_EQ(running[c], model[c].running, $sformatf("running %0d", c));
      for (int g = 0; g < 2; g++) begin
        `YF_CHECK_EQ(reload_loop[2*c+g], model[c].gen_reload_loop[g],
                     $sformatf("reload loop %0d generation %0d", c, g));
        `YF_CHECK_EQ(reload_filter[2*c+g], model[c].gen_reload_filter[g],
                     $sformatf("reload filter %0d generation %0d", c, g));
        `YF_CHECK_EQ(reload_nco[2*c+g], model[c].gen_reload_nco[g],
                     $sformatf("reload NCO %0d generation %0d", c, g));
      end
    end
    `YF_CHECK_EQ(running >> NUM_CH, 128'd0, "running outside the build");

    if (expect_commit) lane_take(expect_commit_req, model[expect_commit_req.channel].pending);

    // EVENTS
    ready = ($urandom_range(99) < ev_ready_percent);
    taken_now = 0;
    if (ev_valid && ready) begin
      int unsigned c = ev.channel;
      events_seen++;
      if ($test$plusargs("trace")) $display("%0t event ch %0d code %0d time %0d", $time, c, ev.code, ev.time_stamp);
      if (c >= NUM_CH || expected_events[c].size() == 0) begin
        `YF_CHECK(0, $sformatf("unexpected event code %0h channel %0d time %0d", ev.code, c, ev.time_stamp));
      end else begin
        event_t front = expected_events[c].pop_front();
        `YF_CHECK_EQ(ev, front, $sformatf("event of channel %0d", c));
      end
      if (expected_order.size() != 0) begin
        event_t next = expected_order.pop_front();
        `YF_CHECK_EQ(ev, next, "event in the order of its completion or request");
      end
      if (logging) event_log.push_back(ev);
      popped = 1;
      taken_now = 1;
      taken_channel = c;
    end

    // DRIVE
    rst_n <= 1'b1;
    ev_ready <= ready;
    if (!d_done) begin
      for (int i = 0; i < completions.size(); i++) begin
        if (completions[i].due <= cycle && (chosen_index < 0 || completions[i].due < chosen.due)) begin
          chosen = completions[i];
          chosen_index = i;
        end
      end
      if (chosen_index >= 0) begin
        completions.delete(chosen_index);
        d_done = 1;
        d_completion = chosen;
      end
    end
    done_valid <= d_done;
    done.channel <= d_done ? CH_W'(d_completion.channel) : '0;
    done.kind <= d_completion.kind;
    done.epoch_time <= d_completion.epoch;
    req_valid <= d_req;
    req_commit <= d_commit;
    req_channel <= CH_W'(d_channel);
    req_flags <= d_flags;
    req_not_before <= d_not_before;
    prm_valid <= d_prm;
    prm <= d_prm_write;
    reg_req.req <= d_reg;
    reg_req.wr <= d_reg_wr;
    reg_req.addr <= d_reg_addr;
    reg_req.wdata <= '0;
    ho_req_valid <= d_ho;
    ho_source <= CH_W'(d_ho_source);
    ho_target <= CH_W'(d_ho_target);
    ho_release_valid <= d_release;
    ho_release_channel <= CH_W'(d_release_channel);

    drove_request = d_req;
    drove_done = d_done;

    // MODEL: COMPLETION, THEN REQUEST, THEN PARAMETER WRITE
    expect_rsp = d_req;
    expect_channel = d_channel;
    expect_commit = 0;
    expect_rdata = d_reg && !d_reg_wr;
    if (expect_rdata) begin
      expect_rdata_value = 0;
      if (d_reg_addr[11:10] == 2'b01) expect_rdata_value = model_status(d_reg_addr[9:2]);
      else if (d_reg_addr == 12'h000) expect_rdata_value = commits_accepted;
      else if (d_reg_addr == 12'h004) expect_rdata_value = cfg_accepted;
      else if (d_reg_addr == 12'h008) expect_rdata_value = rejects_busy;
      else if (d_reg_addr == 12'h00C) expect_rdata_value = rejects_param;
      else if (d_reg_addr == 12'h010) expect_rdata_value = events_seen - popped;
      else if (d_reg_addr == 12'h014) expect_rdata_value = rejects_incomplete;
      else if (d_reg_addr == 12'h018) expect_rdata_value = rejects_short_code;
      else if (d_reg_addr == 12'h01C) expect_rdata_value = rejects_mode;
      else if (d_reg_addr == 12'h020) expect_rdata_value = rejects_nonfinite;
    end

    done_item = '0;
    if (d_done) begin
      int unsigned c = d_completion.channel;
      `YF_CHECK(model[c].busy, "testbench completes only busy channels");
      model[c].busy = 0;
      model[c].pending = KIND_NONE;
      model[c].gen = !model[c].gen;
      model[c].running = d_completion.kind != DONE_STOP;
      done_item.code = (d_completion.kind == DONE_START) ? EV_START_DONE :
                  (d_completion.kind == DONE_STOP) ? EV_STOP_DONE : EV_COMMIT_DONE;
      done_item.channel = CH_W'(c);
      done_item.time_stamp = d_completion.epoch;
      if (logging) happened.push_back(done_item);
    end

    if (d_req) begin
      target = model[d_channel];
      inactive = !target.gen;
      immediate = d_commit && !d_flags.enable && !target.running;
      ok = 1;
      reason = 0;
      if (target.busy) begin
        ok = 0;
        reason = REJ_BUSY;
      end else if (d_commit && places[d_channel] == 2) begin
        ok = 0;
        reason = REJ_BUSY;
        place_refusals++;
      end else if (d_commit && d_flags.enable && bank_reason(d_channel, target.running, target.gen, d_flags) != 0) begin
        ok = 0;
        reason = bank_reason(d_channel, target.running, target.gen, d_flags);
      end
      expect_ok = ok;
      if ($test$plusargs("trace")) $display("%0t req ch %0d commit %0d en %0d ok %0d reason %0d imm %0d run %0d busy %0d", $time, d_channel, d_commit, d_flags.enable, ok, reason, immediate, target.running, target.busy);
      expect_reason = reason;
      expect_bank = inactive;
      if (reason == REJ_BUSY) rejects_busy++;
      if (reason == REJ_PARAM) rejects_param++;
      if (reason == REJ_INCOMPLETE) rejects_incomplete++;
      if (reason == REJ_SHORT_CODE) rejects_short_code++;
      if (reason == REJ_MODE) rejects_mode++;
      if (reason == REJ_NONFINITE) rejects_nonfinite++;
      if (ok && !d_commit) cfg_accepted++;
      if (ok && d_commit) begin
        commits_accepted++;
        places[d_channel]++;
        model[d_channel].reload_loop = d_flags.reload_loop;
        model[d_channel].reload_filter = d_flags.reload_filter;
        // the generation that the commit makes, the inactive one for an immediate stop
        model[d_channel].gen_reload_loop[inactive] = d_flags.reload_loop;
        model[d_channel].gen_reload_filter[inactive] = d_flags.reload_filter;
        model[d_channel].gen_reload_nco[inactive] = d_flags.reload_nco;
        if (immediate) begin
          stop_item = '0;
          stop_item.code = EV_STOP_DONE;
          stop_item.channel = CH_W'(d_channel);
          if (logging) happened.push_back(stop_item);
        end else begin
          model[d_channel].busy = 1;
          model[d_channel].pending = !d_flags.enable ? KIND_STOP :
                                     target.running ? KIND_RECONFIG : KIND_START;
          expect_commit = 1;
          expect_commit_req.channel = CH_W'(d_channel);
          expect_commit_req.flags = d_flags;
          expect_commit_req.not_before = d_not_before;
        end
      end
    end
    // RESERVATION AND RELEASE OF A HAND-OVER TARGET
    expect_ho = d_ho;
    expect_ho_channel = d_ho_target;
    if (d_ho) begin
      model_t source = model[d_ho_source];
      model_t target = model[d_ho_target];
      commit_flags_t none = '0;
      expect_ho_ok = 0;
      if (!source.running || source.busy || banks[d_ho_source][source.gen].band) begin
        expect_ho_reason = REJ_HO_SOURCE;
      end else if (target.running || target.busy || !banks[d_ho_target][!target.gen].band ||
                   banks[d_ho_target][!target.gen].memory ||
                   bank_reason(d_ho_target, 0, target.gen, none) != 0) begin
        expect_ho_reason = REJ_HO_TARGET;
      end else if (places[d_ho_target] == 2) begin
        expect_ho_reason = REJ_BUSY;
        place_refusals++;
      end else begin
        expect_ho_ok = 1;
        expect_ho_reason = 0;
        places[d_ho_target]++;
        model[d_ho_target].busy = 1;
        model[d_ho_target].pending = KIND_START;
        model[d_ho_target].reload_loop = 0;
        model[d_ho_target].reload_filter = 0;
        model[d_ho_target].gen_reload_loop[!target.gen] = 0;
        model[d_ho_target].gen_reload_filter[!target.gen] = 0;
        model[d_ho_target].gen_reload_nco[!target.gen] = 0;
        expect_commit = 1;
        expect_commit_req.channel = CH_W'(d_ho_target);
        expect_commit_req.flags = '{enable: 1'b1, timed: 1'b1, default: 1'b0};
        expect_commit_req.not_before = '1;
      end
    end
    if (d_release) begin
      places[d_release_channel]--;
      model[d_release_channel].busy = 0;
      model[d_release_channel].pending = KIND_NONE;
      for (int i = completions.size() - 1; i >= 0; i--) begin
        if (completions[i].channel == d_release_channel) completions.delete(i);
      end
    end

    // EVENT QUEUE
    // The stop accepted in the last cycle goes in ahead of this cycle's completion. Every event is
    // kept. The places of a taken event and of a release are free from the next cycle.
    offered.delete();
    if (stop_waiting) offered.push_back(waiting_stop);
    if (d_done) offered.push_back(done_item);
    foreach (offered[i]) begin
      queued_events++;
      expected_events[offered[i].channel].push_back(offered[i]);
      expected_order.push_back(offered[i]);
    end
    stop_waiting = d_req && d_commit && expect_ok && immediate;
    waiting_stop = stop_item;
    if (popped) begin
      queued_events--;
      places[taken_channel]--;
    end

    // A clearing write keeps the count of its own cycle.
    if (d_reg && d_reg_wr) begin
      case (d_reg_addr)
        12'h000: commits_accepted = d_req && d_commit && expect_ok;
        12'h004: cfg_accepted = d_req && !d_commit && expect_ok;
        12'h008: rejects_busy = d_req && expect_reason == REJ_BUSY;
        12'h00C: rejects_param = d_req && expect_reason == REJ_PARAM;
        12'h010: events_seen = popped;
        12'h014: rejects_incomplete = d_req && expect_reason == REJ_INCOMPLETE;
        12'h018: rejects_short_code = d_req && expect_reason == REJ_SHORT_CODE;
        12'h01C: rejects_mode = d_req && expect_reason == REJ_MODE;
        12'h020: rejects_nonfinite = d_req && expect_reason == REJ_NONFINITE;
        default: ;
      endcase
    end

    if (d_prm) begin
      int unsigned c = d_prm_write.channel;
      bank_write(d_prm_write);
      if (d_prm_write.addr == {PRM_UNIT_LANE, LANE_FRAME}) begin
        model[c].multi_block[d_prm_write.bank] = d_prm_write.data[7:5] > 1;
      end
      if (d_prm_write.addr == {PRM_UNIT_INTEG, 8'h00}) begin
        model[c].data_flag[d_prm_write.bank] = d_prm_write.data[0];
      end
    end

    clear_drive();
    ->cycle_done;
  endtask

  // SCENARIO HELPERS
  task automatic request(bit is_commit, int unsigned c, bit enable, bit timed = 0);
    d_req = 1;
    d_commit = is_commit;
    d_channel = c;
    d_flags = '0;
    d_flags.enable = enable;
    d_flags.timed = timed;
    d_flags.reload_loop = $urandom_range(1);
    d_flags.reload_filter = $urandom_range(1);
    d_flags.reload_nco = $urandom_range(1);
    d_not_before = {$urandom, $urandom};
  endtask

  task automatic param(int unsigned c, bit bank, logic [15:0] addr, logic [31:0] data);
    d_prm = 1;
    d_prm_write.channel = CH_W'(c);
    d_prm_write.bank = bank;
    d_prm_write.addr = addr;
    d_prm_write.data = data;
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) tick();
  endtask

  task automatic wait_idle(int unsigned c);
    int unsigned limit = 1000;
    while ((model[c].busy || expected_events[c].size() != 0) && limit != 0) begin
      tick();
      limit--;
    end
    `YF_CHECK(limit != 0, $sformatf("channel %0d settles", c));
  endtask

  task automatic configure(int unsigned c, bit data, int unsigned m);
    fill_bank(c, !model[c].gen, 1023, 0);
    param(c, !model[c].gen, {PRM_UNIT_INTEG, 8'h00}, {31'd0, data});
    tick();
    param(c, !model[c].gen, {PRM_UNIT_LANE, LANE_FRAME}, {24'd0, 3'(m), 5'd4});
    tick();
    tick();
  endtask

  // Every word that every mode requires, for a Gold code of the given length, Costas set and
  // carrier-aided code set. The checks see the writes from the second cycle on. The carrier rate
  // can be left out of the lane words or the composer words.
  task automatic fill_bank(int unsigned c, bit bank, int unsigned length, bit band,
                           bit lane_rate = 1, bit composer_rate = 1);
    for (int w = 0; w < 13; w++) begin
      logic [31:0] data = '0;
      if (w == 0) data = {9'd0, band, 8'd0, 14'(length)};
      if (w == 7) data = {24'd0, 3'd1, 5'd4};
      if (w == 9 && !lane_rate) continue;
      param(c, bank, {PRM_UNIT_LANE, 8'(w)}, data);
      tick();
    end
    for (int w = 0; w < 5; w++) begin
      param(c, bank, {PRM_UNIT_INTEG, 8'(w)}, '0);
      tick();
    end
    for (int w = 0; w < 16; w++) begin
      param(c, bank, {PRM_UNIT_LOOP, 8'(w)}, w == 0 ? 32'h1 : $urandom);
      tick();
    end
    for (int w = 0; w < 9; w++) begin
      if (w == 8 && !composer_rate) continue;
      param(c, bank, {PRM_UNIT_COMPOSER, 8'(w)}, w == 0 ? 32'h1 : $urandom);
      tick();
    end
    tick();
  endtask

  // The request set up before this call is driven, and its response checked.
  task automatic expect_response(bit ok, logic [7:0] reason);
    tick();
    tick();
    `YF_CHECK_EQ(rsp_ok, ok, "scenario response");
    `YF_CHECK_EQ(rsp_reason, reason, "scenario reason");
  endtask

  task automatic read_status_all();
    for (int unsigned c = 0; c < NUM_CH + 2; c++) begin
      d_reg = 1;
      d_reg_addr = 12'h400 + 12'(4 * c);
      tick();
    end
    for (int a = 0; a <= 'h20; a += 4) begin
      d_reg = 1;
      d_reg_addr = 12'(a);
      tick();
    end
    tick();
  endtask

  // SCENARIOS
  // Stop and restart one channel several times. The lane stub takes the stop
  // mid-interval, at the deciding epoch, or at the interval end.
  task automatic scenario_restart();
    int unsigned c = 3;
    longint unsigned interval = EPOCH_CYCLES * INTERVAL_PERIODS;
    for (int round = 0; round < 6; round++) begin
      configure(c, 0, 2);
      request(0, c, 0);
      expect_response(1, 0);
      request(1, c, 1);
      expect_response(1, 0);
      wait_idle(c);
      `YF_CHECK(model[c].running, "restarted");
      idle(round * 7);
      case (round % 3)
        0: idle(3);
        1: while ((cycle - lane_phase[c]) % interval != interval - EPOCH_CYCLES - 1) tick();
        default: while ((cycle - lane_phase[c]) % interval != interval - 1) tick();
      endcase
      request(1, c, 0);
      expect_response(1, 0);
      request(0, c, 0);
      expect_response(0, REJ_BUSY);
      wait_idle(c);
      `YF_CHECK(!model[c].running, "stopped");
      request(0, c, 0);
      expect_response(1, 0);
    end
    request(1, c, 0);
    expect_response(1, 0);
    wait_idle(c);
  endtask

  task automatic scenario_two_commits();
    int unsigned c = 5;
    configure(c, 1, 1);
    request(1, c, 1);
    tick();
    request(1, c, 1);
    tick();
    `YF_CHECK_EQ(rsp_ok, 1'b1, "first commit accepted");
    tick();
    `YF_CHECK_EQ(rsp_reason, REJ_BUSY, "second commit rejected");
    wait_idle(c);
    `YF_CHECK(model[c].gen, "one toggle only");
    request(1, c, 1);
    expect_response(1, 0);
    request(1, c, 0);
    expect_response(0, REJ_BUSY);
    wait_idle(c);
    request(1, c, 0);
    expect_response(1, 0);
    wait_idle(c);
  endtask

  task automatic scenario_busy_cfg();
    int unsigned c = 1;
    configure(c, 0, 5);
    request(1, c, 1);
    expect_response(1, 0);
    for (int i = 0; i < 4; i++) begin
      request(0, c, 0);
      expect_response(0, REJ_BUSY);
      idle(2);
    end
    wait_idle(c);
    request(0, c, 0);
    expect_response(1, 0);
  endtask

  // A completion and a request for one channel in the same cycle: the
  // completion goes first, so the request is accepted.
  task automatic scenario_same_cycle();
    int unsigned c = NUM_CH - 1;
    configure(c, 0, 1);
    request(1, c, 1);
    expect_response(1, 0);
    completions.delete();
    request(0, c, 0);
    d_done = 1;
    d_completion.channel = c;
    d_completion.kind = DONE_START;
    d_completion.epoch = 64'h1234;
    tick();
    tick();
    `YF_CHECK_EQ(rsp_ok, 1'b1, "cfg write in the completion cycle accepted");
    `YF_CHECK_EQ(rsp_bank, 1'b0, "bank after the toggle");
    request(1, c, 0);
    expect_response(1, 0);
    completions.delete();
    request(1, c, 1);
    d_done = 1;
    d_completion.channel = c;
    d_completion.kind = DONE_STOP;
    d_completion.epoch = 64'h5678;
    tick();
    tick();
    `YF_CHECK_EQ(rsp_ok, 1'b1, "start in the stop completion cycle accepted");
    wait_idle(c);
    `YF_CHECK(model[c].running, "running after the same-cycle start");
  endtask

  task automatic scenario_data_multi_block();
    int unsigned c = 2;
    for (int m = 1; m <= 5; m++) begin
      configure(c, 1, m);
      request(1, c, 1);
      expect_response(1, 0);
      wait_idle(c);
    end
    configure(c, 0, 5);
    request(1, c, 1);
    expect_response(1, 0);
    wait_idle(c);
    configure(c, 1, 3);
    request(1, c, 0);
    expect_response(1, 0);
    wait_idle(c);
    configure(c, 1, 3);
    request(1, c, 1);
    expect_response(1, 0);
    wait_idle(c);
    configure(c, 1, 1);
    request(1, c, 1);
    expect_response(1, 0);
    wait_idle(c);
  endtask

  // A parameter write is never followed by a request in the next cycle, as in the decoder.
  task automatic random_traffic(int unsigned cycles, int unsigned channels);
    bit wrote = 0;
    repeat (cycles) begin
      int unsigned c = $urandom_range(channels - 1);
      int unsigned pick = $urandom_range(99);
      if (!wrote) begin
        if (pick < 15) request(0, c, 0);
        else if (pick < 40) request(1, c, $urandom_range(3) != 0);
      end
      wrote = $urandom_range(99) < 20;
      if (wrote) random_param($urandom_range(channels - 1), $urandom_range(1));
      tick();
    end
    if (wrote) tick();
  endtask

  // Mostly the words that the checks read, with values near their limits.
  task automatic random_param(int unsigned c, bit bank);
    int unsigned pick = $urandom_range(10);
    logic [31:0] specials[6] = '{32'h7F80_0000, 32'hFF80_0000, 32'h7FC0_0000, 32'h7F80_0001,
                                 32'h7F7F_FFFF, 32'h3F80_0000};
    logic [31:0] data = $urandom;
    logic [15:0] addr;
    int unsigned lengths[6] = '{1, 7, 8, 63, 64, 1023};
    case (pick)
      0: begin
        addr = {PRM_UNIT_LANE, LANE_CODE};
        data = {9'd0, 1'($urandom_range(1)), 1'b0, 1'($urandom_range(1)), 6'($urandom_range(2)),
                14'(lengths[$urandom_range(5)])};
      end
      1: begin
        addr = {PRM_UNIT_LANE, LANE_FRAME};
        data = {24'd0, 3'($urandom_range(1, 3)), 5'($urandom_range(1, 2))};
      end
      2: addr = {PRM_UNIT_INTEG, 8'h00};
      3: addr = {PRM_UNIT_LOOP, 8'h00};
      4: addr = {PRM_UNIT_COMPOSER, 8'h00};
      5: addr = {PRM_UNIT_FILTER, 8'h00};
      6: begin
        addr = {PRM_UNIT_FILTER, 8'($urandom_range(3, 'h16))};
        data = specials[$urandom_range(5)];
      end
      default: addr = {8'($urandom_range(5)), 8'($urandom_range(23))};
    endcase
    param(c, bank, addr, data);
  endtask

  // Reset in mid-traffic, then a request in the first cycle after reset.
  task automatic scenario_reset();
    ev_ready_percent = 60;
    random_traffic(300, NUM_CH);
    repeat (3) begin
      d_reset = 1;
      tick();
    end
    request(1, 4, 1);
    expect_response(0, REJ_INCOMPLETE);
    request(0, 4, 0);
    expect_response(1, 0);
    `YF_CHECK_EQ(rsp_bank, 1'b1, "bank after reset");
    fill_all();
    random_traffic(2000, NUM_CH);
  endtask

  task automatic fill_all();
    for (int unsigned c = 0; c < NUM_CH; c++) begin
      fill_bank(c, 0, 1023, 0);
      fill_bank(c, 1, 1023, 0);
    end
  endtask

  // The COMMIT checks one at a time on channel 6, from reset, against reasons written out here.
  task automatic run_commit(bit enable, bit ok, logic [7:0] reason);
    request(1, 6, enable);
    expect_response(ok, reason);
    if (ok) wait_idle(6);
  endtask

  task automatic run_commit_flags(bit reload_nco, bit reload_loop, bit reload_filter, bit ok,
                                  logic [7:0] reason);
    request(1, 6, 1);
    d_flags.reload_nco = reload_nco;
    d_flags.reload_loop = reload_loop;
    d_flags.reload_filter = reload_filter;
    expect_response(ok, reason);
    if (ok) wait_idle(6);
  endtask

  task automatic set_word(bit bank, logic [7:0] unit, logic [7:0] word, logic [31:0] data);
    param(6, bank, {unit, word}, data);
    tick();
    tick();
  endtask

  function automatic logic [31:0] code_data(int unsigned length, bit memory, int unsigned number);
    return {11'd0, memory, 6'(number), 14'(length)};
  endfunction

  // CLEARING WRITES AGAINST SAME-CYCLE COUNTS
  task automatic clear_with(logic [11:0] addr);
    d_reg = 1;
    d_reg_wr = 1;
    d_reg_addr = addr;
  endtask

  task automatic expect_count(logic [11:0] addr, logic [31:0] value, string what);
    d_reg = 1;
    d_reg_addr = addr;
    tick();
    tick();
    `YF_CHECK_EQ(reg_rdata, value, what);
  endtask

  task automatic scenario_clear_same_cycle();
    int unsigned c = 5;
    ev_ready_percent = 100;
    d_reset = 1;
    tick();
    idle(2);
    fill_bank(c, 0, 1023, 0);
    fill_bank(c, 1, 1023, 0);

    // an accepted COMMIT, then a busy reject, each with its counter's clearing write
    request(1, c, 1);
    clear_with(12'h000);
    tick();
    tick();
    expect_count(12'h000, 1, "CTX_COMMITS keeps the count of the clearing cycle");
    request(1, c, 1);
    clear_with(12'h008);
    tick();
    tick();
    expect_count(12'h008, 1, "CTX_REJECT_BUSY keeps the count of the clearing cycle");
    wait_idle(c);
    request(0, c, 0);
    clear_with(12'h004);
    tick();
    tick();
    expect_count(12'h004, 1, "CTX_CFG_WRITES keeps the count of the clearing cycle");

    // a completion event taken in the cycle of the clearing write
    ev_ready_percent = 0;
    request(1, c, 0);
    expect_response(1, 0);
    while (!ev_valid) tick();
    ev_ready_percent = 100;
    clear_with(12'h010);
    tick();
    tick();
    expect_count(12'h010, 1, "CTX_EVENTS keeps the count of the clearing cycle");
    wait_idle(c);

    // the three bank checks
    param(c, !model[c].gen, {PRM_UNIT_FILTER, 8'h00}, 32'h1);
    tick();
    tick();
    request(1, c, 1);
    clear_with(12'h014);
    tick();
    tick();
    expect_count(12'h014, 1, "CTX_REJECT_INCOMPLETE keeps the count of the clearing cycle");
    param(c, !model[c].gen, {PRM_UNIT_FILTER, 8'h00}, 32'h0);
    tick();
    param(c, !model[c].gen, {PRM_UNIT_LOOP, 8'h00}, 32'h0);
    tick();
    param(c, !model[c].gen, {PRM_UNIT_INTEG, 8'h00}, 32'h1);
    tick();
    param(c, !model[c].gen, {PRM_UNIT_LANE, LANE_FRAME}, {24'd0, 3'd1, 5'd1});
    tick();
    tick();
    request(1, c, 1);
    clear_with(12'h01C);
    tick();
    tick();
    expect_count(12'h01C, 1, "CTX_REJECT_MODE keeps the count of the clearing cycle");
    param(c, !model[c].gen, {PRM_UNIT_INTEG, 8'h00}, 32'h0);
    tick();
    tick();
    request(1, c, 1);
    expect_response(1, 0);
    wait_idle(c);
    param(c, !model[c].gen, {PRM_UNIT_LANE, LANE_CODE}, 32'd5);
    tick();
    tick();
    request(1, c, 1);
    clear_with(12'h018);
    tick();
    tick();
    expect_count(12'h018, 1, "CTX_REJECT_SHORT_CODE keeps the count of the clearing cycle");

    // a clearing write without a count
    clear_with(12'h018);
    tick();
    expect_count(12'h018, 0, "CTX_REJECT_SHORT_CODE cleared");
    clear_with(12'h00C);
    tick();
    expect_count(12'h00C, 0, "CTX_REJECT_PARAM cleared");
  endtask

  task automatic scenario_bank_checks();
    d_reset = 1;
    tick();
    idle(2);

    // words never written
    run_commit(1, 0, REJ_INCOMPLETE);
    run_commit(0, 1, 0);
    fill_bank(6, 0, 1023, 0);
    set_word(1, PRM_UNIT_LANE, 8'h00, code_data(1023, 0, 0));
    run_commit(1, 0, REJ_INCOMPLETE);
    fill_bank(6, 1, 1023, 0);

    // one required word missing from a bank that has all the others
    d_reset = 1;
    tick();
    idle(2);
    for (int unsigned w = 0; w < 13; w++) begin
      if (w != 9) set_word(1, PRM_UNIT_LANE, 8'(w), w == 7 ? 32'h24 : 32'd1023);
    end
    for (int unsigned w = 0; w < 5; w++) set_word(1, PRM_UNIT_INTEG, 8'(w), 0);
    for (int unsigned w = 0; w < 16; w++) set_word(1, PRM_UNIT_LOOP, 8'(w), 1);
    for (int unsigned w = 0; w < 8; w++) set_word(1, PRM_UNIT_COMPOSER, 8'(w), 1);
    for (int unsigned w = 9; w < 12; w++) set_word(1, PRM_UNIT_COMPOSER, 8'(w), 1);
    run_commit(1, 0, REJ_INCOMPLETE);
    set_word(1, PRM_UNIT_COMPOSER, 8'h08, 0);
    run_commit(1, 0, REJ_INCOMPLETE);
    set_word(1, PRM_UNIT_LANE, LANE_CAR_RATE, 0);

    // Kalman mode needs the filter words and carrier-aided code
    set_word(1, PRM_UNIT_FILTER, 8'h00, 1);
    run_commit(1, 0, REJ_INCOMPLETE);
    for (int unsigned w = 1; w < 21; w++) set_word(1, PRM_UNIT_FILTER, 8'(w), 32'h3f80_0000);
    run_commit(1, 0, REJ_INCOMPLETE);
    set_word(1, PRM_UNIT_FILTER, 8'd21, 32'h3f80_0000);
    set_word(1, PRM_UNIT_COMPOSER, 8'h00, 0);
    run_commit(1, 0, REJ_MODE);
    set_word(1, PRM_UNIT_FILTER, 8'h00, 0);
    run_commit(1, 1, 0);
    `YF_CHECK(model[6].running && model[6].gen, "started from bank 1");

    // data channel framing and Costas, checked in the inactive bank 0
    fill_bank(6, 0, 1023, 0);
    set_word(0, PRM_UNIT_INTEG, 8'h00, 1);
    set_word(0, PRM_UNIT_LANE, LANE_FRAME, {24'd0, 3'd2, 5'd1});
    run_commit(1, 0, REJ_MODE);
    set_word(0, PRM_UNIT_LANE, LANE_FRAME, {24'd0, 3'd1, 5'd1});
    set_word(0, PRM_UNIT_LOOP, 8'h00, 0);
    run_commit(1, 0, REJ_MODE);
    set_word(0, PRM_UNIT_LOOP, 8'h00, 1);
    set_word(0, PRM_UNIT_LANE, LANE_FRAME, {24'd0, 3'd2, 5'd2});
    run_commit(1, 1, 0);

    // short codes at a flip of the running channel
    set_word(!model[6].gen, PRM_UNIT_LANE, 8'h00, code_data(7, 0, 0));
    run_commit(1, 0, REJ_SHORT_CODE);
    run_commit(0, 1, 0);
    `YF_CHECK(!model[6].running, "stopped");
    set_word(!model[6].gen, PRM_UNIT_LANE, 8'h00, code_data(7, 0, 0));
    run_commit(1, 1, 0);
    `YF_CHECK(model[6].running, "a stopped channel starts on a 7-chip code");
    set_word(!model[6].gen, PRM_UNIT_LANE, 8'h00, code_data(1023, 0, 0));
    run_commit(1, 0, REJ_SHORT_CODE);
    set_word(!model[6].gen, PRM_UNIT_LANE, 8'h00, code_data(8, 0, 0));
    run_commit(1, 0, REJ_SHORT_CODE);
    run_commit(0, 1, 0);
    set_word(!model[6].gen, PRM_UNIT_LANE, 8'h00, code_data(8, 0, 0));
    run_commit(1, 1, 0);
    set_word(!model[6].gen, PRM_UNIT_LANE, 8'h00, code_data(1023, 0, 0));
    run_commit(1, 1, 0);

    // a memory code needs 22 chips of the code it leaves, whatever its number
    set_word(!model[6].gen, PRM_UNIT_LANE, 8'h00, code_data(30, 0, 0));
    run_commit(1, 1, 0);
    set_word(!model[6].gen, PRM_UNIT_LANE, 8'h00, code_data(1023, 1, 5));
    run_commit(1, 1, 0);
    set_word(!model[6].gen, PRM_UNIT_LANE, 8'h00, code_data(12, 1, 5));
    run_commit(1, 1, 0);
    set_word(!model[6].gen, PRM_UNIT_LANE, 8'h00, code_data(12, 1, 5));
    run_commit(1, 0, REJ_SHORT_CODE);
    run_commit(0, 1, 0);
    set_word(!model[6].gen, PRM_UNIT_LANE, 8'h00, code_data(21, 0, 0));
    run_commit(1, 1, 0);
    set_word(!model[6].gen, PRM_UNIT_LANE, 8'h00, code_data(1023, 1, 6));
    run_commit(1, 0, REJ_SHORT_CODE);
    set_word(!model[6].gen, PRM_UNIT_LANE, 8'h00, code_data(22, 1, 6));
    run_commit(1, 0, REJ_SHORT_CODE);
    set_word(!model[6].gen, PRM_UNIT_LANE, 8'h00, code_data(22, 0, 0));
    run_commit(1, 1, 0);
    set_word(!model[6].gen, PRM_UNIT_LANE, 8'h00, code_data(1023, 1, 6));
    run_commit(1, 1, 0);
    set_word(!model[6].gen, PRM_UNIT_LANE, 8'h00, code_data(100, 0, 0));
    run_commit(1, 1, 0);

    // Kalman mode in either bank needs reload filter with reload NCO or reload loop
    for (int unsigned w = 1; w < 22; w++) begin
      set_word(!model[6].gen, PRM_UNIT_FILTER, 8'(w), 32'h3f80_0000);
    end
    set_word(!model[6].gen, PRM_UNIT_FILTER, 8'h00, 1);
    run_commit_flags(1, 0, 0, 0, REJ_MODE);
    run_commit_flags(0, 1, 0, 0, REJ_MODE);
    run_commit_flags(1, 1, 0, 0, REJ_MODE);
    run_commit_flags(1, 0, 1, 1, 0);
    `YF_CHECK(model[6].running, "running in Kalman mode");
    run_commit_flags(0, 0, 0, 1, 0);
    `YF_CHECK(model[6].running, "left Kalman mode with no reload");
    run_commit_flags(0, 1, 0, 0, REJ_MODE);
    run_commit_flags(0, 0, 1, 1, 0);
    run_commit(0, 1, 0);
    run_commit_flags(1, 1, 0, 1, 0);
    `YF_CHECK(model[6].running, "a stopped channel starts in Kalman mode with any reload");

    // the counters against the reasons above
    for (int a = 'h14; a <= 'h1C; a += 4) begin
      d_reg = 1;
      d_reg_addr = 12'(a);
      tick();
    end
    tick();
    `YF_CHECK_EQ(rejects_incomplete, 4, "incomplete rejects since the second reset");
    `YF_CHECK_EQ(rejects_short_code, 6, "short-code rejects counted by the model");
    `YF_CHECK_EQ(rejects_mode, 7, "mode rejects counted by the model");

    // six words in consecutive cycles, then a COMMIT in the first cycle the decoder allows
    d_reset = 1;
    tick();
    idle(2);
    for (int unsigned w = 6; w < 13; w++) set_word(1, PRM_UNIT_LANE, 8'(w), w == 7 ? 32'h24 : 32'd1023);
    for (int unsigned w = 0; w < 5; w++) set_word(1, PRM_UNIT_INTEG, 8'(w), 0);
    for (int unsigned w = 0; w < 16; w++) set_word(1, PRM_UNIT_LOOP, 8'(w), 1);
    for (int unsigned w = 0; w < 9; w++) set_word(1, PRM_UNIT_COMPOSER, 8'(w), 1);
    run_commit(1, 0, REJ_INCOMPLETE);
    for (int unsigned w = 0; w < 6; w++) begin
      param(6, 1, {PRM_UNIT_LANE, 8'(w)}, w == 0 ? code_data(1023, 0, 0) : 32'd0);
      tick();
    end
    tick();
    run_commit(1, 1, 0);
  endtask

  // Every reload combination into Kalman mode from scalar mode, out of it and between Kalman banks.
  task automatic scenario_kalman_entry();
    bit scalar;
    bit kalman;
    bit flags[3];
    bit ok;
    int unsigned mode_count;
    d_reset = 1;
    tick();
    idle(2);
    fill_bank(6, 0, 1023, 0);
    fill_bank(6, 1, 1023, 0);
    run_commit(1, 1, 0);
    `YF_CHECK(model[6].running && model[6].gen, "started in scalar mode from bank 1");
    mode_count = 0;

    for (int unsigned combo = 0; combo < 8; combo++) begin
      // scalar to Kalman: reload filter always, reload loop only with reload NCO
      flags = '{combo[0], combo[1], combo[2]};
      ok = flags[2] && !(flags[1] && !flags[0]);
      kalman = !model[6].gen;
      for (int unsigned w = 1; w < 22; w++) set_word(kalman, PRM_UNIT_FILTER, 8'(w), 32'h3f80_0000);
      set_word(kalman, PRM_UNIT_FILTER, 8'h00, 1);
      run_commit_flags(flags[0], flags[1], flags[2], ok, ok ? 8'h00 : REJ_MODE);
      if (!ok) begin
        mode_count++;
        run_commit_flags(1, 1, 1, 1, 0);
      end
      `YF_CHECK(model[6].running && model[6].gen == kalman, "running in Kalman mode");

      // Kalman to Kalman keeps the filter with no reload
      set_word(!kalman, PRM_UNIT_FILTER, 8'h00, 1);
      for (int unsigned w = 1; w < 22; w++) set_word(!kalman, PRM_UNIT_FILTER, 8'(w), 32'h3f80_0000);
      run_commit_flags(0, 0, 0, 1, 0);
      `YF_CHECK(model[6].gen != kalman, "flipped between Kalman banks");
      run_commit_flags(0, 0, 0, 1, 0);

      // Kalman to scalar has only the reload-filter rule
      scalar = !model[6].gen;
      set_word(scalar, PRM_UNIT_FILTER, 8'h00, 0);
      ok = flags[2] || !(flags[0] || flags[1]);
      run_commit_flags(flags[0], flags[1], flags[2], ok, ok ? 8'h00 : REJ_MODE);
      if (!ok) begin
        mode_count++;
        run_commit_flags(0, 0, 0, 1, 0);
      end
      `YF_CHECK(model[6].gen == scalar, "back in scalar mode");
    end

    // a stopped channel starts in Kalman mode with any reload
    run_commit(0, 1, 0);
    set_word(!model[6].gen, PRM_UNIT_FILTER, 8'h00, 1);
    run_commit_flags(0, 1, 0, 1, 0);
    `YF_CHECK(model[6].running, "started in Kalman mode with reload loop alone");

    d_reg = 1;
    d_reg_addr = 12'h01C;
    tick();
    tick();
    `YF_CHECK_EQ(mode_count, 8, "mode rejects written out");
    `YF_CHECK_EQ(rejects_mode, mode_count, "mode rejects counted by the model");
    `YF_CHECK_EQ(reg_rdata, mode_count, "CTX_REJECT_MODE");
  endtask

  // Filter words that must be positive and normal, against values on both sides of each bound.
  task automatic scenario_filter_range();
    logic [31:0] bad_values[6];
    logic [31:0] good_values[3];
    logic [7:0] words[7];
    int unsigned refused;
    bad_values = '{32'h0000_0000, 32'h8000_0000, 32'h0000_0001, 32'h007F_FFFF, 32'hBF80_0000,
                   32'hFF7F_FFFF};
    good_values = '{32'h0080_0000, 32'h3F80_0000, 32'h7F7F_FFFF};
    words = '{8'h04, 8'h0C, 8'h11, 8'h12, 8'h13, 8'h14, 8'h15};
    d_reset = 1;
    tick();
    idle(2);
    kalman_bank(0);
    kalman_bank(1);
    run_commit(1, 1, 0);
    refused = 0;

    foreach (words[i]) begin
      foreach (bad_values[v]) begin
        set_word(!model[6].gen, PRM_UNIT_FILTER, words[i], bad_values[v]);
        run_commit_flags(0, 0, 1, 0, REJ_NONFINITE);
        refused++;
      end
      foreach (good_values[v]) begin
        set_word(!model[6].gen, PRM_UNIT_FILTER, words[i], good_values[v]);
        run_commit_flags(0, 0, 1, 1, 0);
        kalman_bank(!model[6].gen);
      end
    end

    // the other binary32 words take zero and negative values
    for (int unsigned w = 5; w < 'h11; w++) begin
      if (w == 'h0C) continue;
      set_word(!model[6].gen, PRM_UNIT_FILTER, 8'(w), 32'h8000_0000);
      run_commit_flags(0, 0, 1, 1, 0);
      set_word(!model[6].gen, PRM_UNIT_FILTER, 8'(w), 32'hBF80_0000);
      run_commit_flags(0, 0, 1, 1, 0);
      kalman_bank(!model[6].gen);
    end

    d_reg = 1;
    d_reg_addr = 12'h020;
    tick();
    tick();
    `YF_CHECK_EQ(refused, 42, "range rejects written out");
    `YF_CHECK_EQ(rejects_nonfinite, refused, "range rejects counted by the model");
    `YF_CHECK_EQ(reg_rdata, refused, "CTX_REJECT_NONFINITE");
  endtask

  // Non-finite binary32 words of a Kalman bank, on channel 6 from reset.
  task automatic kalman_bank(bit bank, int unsigned c = 6, bit band = 0);
    fill_bank(c, bank, 1023, band);
    for (int unsigned w = 1; w < 22; w++) begin
      param(c, bank, {PRM_UNIT_FILTER, 8'(w)}, 32'h3f80_0000);
      tick();
      tick();
    end
    param(c, bank, {PRM_UNIT_FILTER, 8'h00}, 32'h1);
    tick();
    tick();
  endtask

  task automatic reserve(int unsigned source, int unsigned target);
    d_ho = 1;
    d_ho_source = source;
    d_ho_target = target;
    tick();
    tick();
  endtask

  // The lane's CAR_RATE is written once for both units, from reset on channels 6 to 9.
  task automatic scenario_car_rate();
    d_reset = 1;
    tick();
    idle(2);
    fill_bank(6, 1, 1023, 0);
    run_commit(1, 1, 0);
    `YF_CHECK(model[6].running && model[6].gen, "source started from bank 1");

    // hand-over targets on L5, from channel 6 on L1
    fill_bank(7, 1, 1023, 1, 1, 0);
    reserve(6, 7);
    `YF_CHECK(ho_rsp_ok, "reservation of a target whose rate came through the lane word");
    release_target(7);
    fill_bank(8, 1, 1023, 1, 0, 0);
    param(8, 0, {PRM_UNIT_LANE, LANE_CAR_RATE}, 32'h0000_1234);
    tick();
    tick();
    reserve(6, 8);
    `YF_CHECK(!ho_rsp_ok && ho_rsp_reason == REJ_HO_TARGET, "target without a rate refused");
    param(8, 1, {PRM_UNIT_LANE, LANE_CAR_RATE}, 32'h0000_1234);
    tick();
    tick();
    reserve(6, 8);
    `YF_CHECK(ho_rsp_ok, "reservation after the lane's rate");
    release_target(8);

    // a reconfiguration and a start whose composer rate came through the lane word
    fill_bank(6, 0, 1023, 0, 0, 0);
    run_commit(1, 0, REJ_INCOMPLETE);
    set_word(1, PRM_UNIT_LANE, LANE_CAR_RATE, 32'h0000_1234);
    run_commit(1, 0, REJ_INCOMPLETE);
    set_word(0, PRM_UNIT_LANE, LANE_CAR_RATE, 32'h0000_1234);
    run_commit(1, 1, 0);
    `YF_CHECK(model[6].running && !model[6].gen, "reconfigured to bank 0");
    fill_bank(9, 1, 1023, 0, 1, 0);
    request(1, 9, 1);
    expect_response(1, 0);
    wait_idle(9);
    `YF_CHECK(model[9].running, "started from a bank whose rate came through the lane word");

    d_reg = 1;
    d_reg_addr = 12'h014;
    tick();
    tick();
    `YF_CHECK_EQ(rejects_incomplete, 2, "incomplete rejects counted by the model");
    `YF_CHECK_EQ(reg_rdata, 2, "CTX_REJECT_INCOMPLETE");
  endtask

  task automatic release_target(int unsigned c);
    tick();
    if (!ho_rsp_ok) return;
    d_release = 1;
    d_release_channel = c;
    tick();
    idle(2);
  endtask

  task automatic scenario_nonfinite();
    bit bank;
    d_reset = 1;
    tick();
    idle(2);

    // a finite Kalman bank starts the channel
    kalman_bank(1);
    set_word(1, PRM_UNIT_FILTER, 8'h0E, 32'hBF00_0000);
    set_word(1, PRM_UNIT_FILTER, 8'h0F, 32'h3F00_0000);
    run_commit(1, 1, 0);
    `YF_CHECK(model[6].running && model[6].gen, "started in Kalman mode from bank 1");

    // infinite tap offsets in the bank of a reconfiguration
    bank = 0;
    kalman_bank(bank);
    set_word(bank, PRM_UNIT_FILTER, 8'h0E, 32'h7F80_0000);
    run_commit_flags(0, 0, 1, 0, REJ_NONFINITE);
    set_word(bank, PRM_UNIT_FILTER, 8'h0E, 32'hFF80_0000);
    run_commit_flags(0, 0, 1, 0, REJ_NONFINITE);
    set_word(bank, PRM_UNIT_FILTER, 8'h0E, 32'hBF00_0000);
    set_word(bank, PRM_UNIT_FILTER, 8'h0F, 32'hFF80_0000);
    run_commit_flags(0, 0, 1, 0, REJ_NONFINITE);
    set_word(bank, PRM_UNIT_FILTER, 8'h0F, 32'h7F80_0000);
    run_commit_flags(0, 0, 1, 0, REJ_NONFINITE);
    set_word(bank, PRM_UNIT_FILTER, 8'h0F, 32'h3F00_0000);

    // NaNs of either sign and kind, at both ends of the binary32 words
    set_word(bank, PRM_UNIT_FILTER, 8'h0B, 32'h7FC0_0000);
    run_commit_flags(0, 0, 1, 0, REJ_NONFINITE);
    set_word(bank, PRM_UNIT_FILTER, 8'h0B, 32'h3F80_0000);
    set_word(bank, PRM_UNIT_FILTER, 8'h04, 32'hFFC0_0001);
    run_commit_flags(0, 0, 1, 0, REJ_NONFINITE);
    set_word(bank, PRM_UNIT_FILTER, 8'h04, 32'h3F80_0000);
    set_word(bank, PRM_UNIT_FILTER, 8'h15, 32'h7F80_0001);
    run_commit_flags(0, 0, 1, 0, REJ_NONFINITE);
    set_word(bank, PRM_UNIT_FILTER, 8'h15, 32'h3F80_0000);

    // MODE is checked first
    set_word(bank, PRM_UNIT_FILTER, 8'h0E, 32'h7F80_0000);
    set_word(bank, PRM_UNIT_COMPOSER, 8'h00, 0);
    run_commit_flags(0, 0, 1, 0, REJ_MODE);
    set_word(bank, PRM_UNIT_COMPOSER, 8'h00, 1);

    // back-to-back writes: the infinity overwritten in the next cycle, then one kept
    param(6, bank, {PRM_UNIT_FILTER, 8'h0E}, 32'h7F80_0000);
    tick();
    param(6, bank, {PRM_UNIT_FILTER, 8'h0E}, 32'hBF00_0000);
    tick();
    param(6, bank, {PRM_UNIT_FILTER, 8'h0F}, 32'h7F80_0000);
    tick();
    param(6, bank, {PRM_UNIT_FILTER, 8'h10}, 32'h3F80_0000);
    tick();
    tick();
    run_commit_flags(0, 0, 1, 0, REJ_NONFINITE);
    set_word(bank, PRM_UNIT_FILTER, 8'h0F, 32'h3F00_0000);

    // integer and reserved words, and the largest finite value, are not refused
    set_word(bank, PRM_UNIT_FILTER, 8'h03, 32'h7F80_0000);
    set_word(bank, PRM_UNIT_FILTER, 8'h16, 32'h7FC0_0000);
    set_word(bank, PRM_UNIT_FILTER, 8'h05, 32'h7F7F_FFFF);
    set_word(bank, PRM_UNIT_FILTER, 8'h06, 32'hFF7F_FFFF);
    run_commit_flags(0, 0, 1, 1, 0);
    `YF_CHECK(model[6].running && !model[6].gen, "reconfigured to bank 0");

    // outside Kalman mode the filter words are not read
    bank = 1;
    set_word(bank, PRM_UNIT_FILTER, 8'h0E, 32'h7F80_0000);
    set_word(bank, PRM_UNIT_FILTER, 8'h00, 0);
    run_commit_flags(0, 0, 1, 1, 0);
    `YF_CHECK(model[6].running && model[6].gen, "reconfigured to bank 1 outside Kalman mode");

    // a stopped channel's start is checked too, here with the infinity left in bank 1
    run_commit(0, 1, 0);
    bank = !model[6].gen;
    set_word(bank, PRM_UNIT_FILTER, 8'h00, 1);
    run_commit(1, 0, REJ_NONFINITE);
    set_word(bank, PRM_UNIT_FILTER, 8'h0E, 32'hBF00_0000);
    run_commit(1, 1, 0);
    `YF_CHECK(model[6].running, "started after the offset was made finite");

    // a hand-over target on L5 with an infinite tap offset, from channel 6 on L1
    wait_idle(6);
    kalman_bank(1, 7, 1);
    param(7, 1, {PRM_UNIT_FILTER, 8'h0F}, 32'hFF80_0000);
    tick();
    tick();
    reserve(6, 7);
    `YF_CHECK(!ho_rsp_ok && ho_rsp_reason == REJ_HO_TARGET, "reservation refused");
    param(7, 1, {PRM_UNIT_FILTER, 8'h0F}, 32'h3F00_0000);
    tick();
    tick();
    reserve(6, 7);
    `YF_CHECK(ho_rsp_ok, "reservation of the finite bank");
    tick();
    d_release = 1;
    d_release_channel = 7;
    tick();
    idle(2);

    d_reg = 1;
    d_reg_addr = 12'h020;
    tick();
    tick();
    `YF_CHECK_EQ(rejects_nonfinite, 9, "non-finite rejects counted by the model");
    `YF_CHECK_EQ(reg_rdata, 9, "CTX_REJECT_NONFINITE");
  endtask

  // EVENTS HELD BY THE HOST
  // A request with fixed flags, so that two runs ask the same.
  task automatic plain_request(bit is_commit, int unsigned c, bit enable);
    request(is_commit, c, enable);
    d_flags = '0;
    d_flags.enable = enable;
    d_not_before = '0;
  endtask

  task automatic wait_free(int unsigned first, int unsigned last);
    int unsigned limit = 2000;
    bit busy = 1;
    while (busy && limit != 0) begin
      busy = 0;
      for (int unsigned c = first; c <= last; c++) busy |= model[c].busy;
      if (busy) tick();
      limit--;
    end
    `YF_CHECK(limit != 0, $sformatf("channels %0d to %0d settle", first, last));
  endtask

  // Channels 0 to NUM_CH - 4 start and stop, and channel NUM_CH - 3 takes an immediate stop in
  // every cycle between the stops and until they complete. Then channel NUM_CH - 3 starts and
  // NUM_CH - 2, on L1, hands over to NUM_CH - 1, on L5. Channel NUM_CH - 3 asks for more events
  // than its two places hold, so some of its COMMITs are refused, and with the events held all but
  // its first two. Every event is kept and taken once the events flow. Returns the number of
  // events made, one for each accepted COMMIT to NUM_CH - 3 and two for each other channel.
  task automatic events_held_run(bit held, output int unsigned made);
    int unsigned last_filler = NUM_CH - 4;
    int unsigned stopped = NUM_CH - 3;
    int unsigned source = NUM_CH - 2;
    int unsigned target = NUM_CH - 1;
    int unsigned immediate_stops = 0;
    int unsigned stopped_answers = 0;
    int unsigned stopped_accepted = 0;
    bit busy;
    ev_ready_percent = 100;
    d_reset = 1;
    tick();
    idle(2);
    fill_all();
    fill_bank(target, 1, 1023, 1);
    ev_ready_percent = held ? 0 : 100;
    idle(4);
    event_log.delete();
    happened.delete();
    logging = 1;

    plain_request(1, source, 1);
    expect_response(1, 0);
    wait_free(source, source);
    for (int unsigned c = 0; c <= last_filler; c++) begin
      plain_request(1, c, 1);
      tick();
      tick();
    end
    wait_free(0, last_filler);
    for (int unsigned c = 0; c <= last_filler; c++) begin
      plain_request(1, c, 0);
      tick();
      plain_request(1, stopped, 0);
      tick();
      immediate_stops++;
    end
    busy = 1;
    while (busy && immediate_stops < 8 * NUM_CH) begin
      plain_request(1, stopped, 0);
      tick();
      immediate_stops++;
      busy = 0;
      for (int unsigned c = 0; c <= last_filler; c++) busy |= model[c].busy;
    end
    `YF_CHECK(!busy, "stops complete");

    // Flowing events leave the stopped channel's places free before its start.
    idle(16);
    plain_request(1, stopped, 1);
    expect_response(!held, held ? REJ_BUSY : 8'h00);
    `YF_CHECK_EQ(commit_valid, !held, "start of the stopped channel passed to the lane");
    reserve(source, target);
    `YF_CHECK(ho_rsp_ok, "reservation of the other channel");
    if (ho_rsp_ok) begin
      d_release = 1;
      d_release_channel = target;
      tick();
    end
    wait_free(stopped, stopped);
    idle(4);

    `YF_CHECK(model[source].running && model[stopped].running == !held &&
              !model[target].running, "channels after the run");
    foreach (answer_log[i]) begin
      if (answer_log[i][39:32] == stopped && answer_log[i][31:24] == 8'h01) begin
        if (answer_log[i][23:16] != 0) stopped_accepted++;
        if (held) begin
          `YF_CHECK_EQ(answer_log[i][23:16], 8'(stopped_answers < 2),
                       $sformatf("answer %0d to the stopped channel with the events held",
                                 stopped_answers));
          if (stopped_answers >= 2) `YF_CHECK_EQ(answer_log[i][15:8], REJ_BUSY, "reason");
        end
        stopped_answers++;
      end
    end
    `YF_CHECK_EQ(stopped_answers, immediate_stops + 1, "answers to the stopped channel");
    made = 1 + 2 * (last_filler + 1) + stopped_accepted;
    ev_ready_percent = 100;
    drain();
    logging = 0;
    `YF_CHECK_EQ(happened.size(), made, "completions and immediate stops");
    `YF_CHECK_EQ(event_log.size(), made, "events taken");
    foreach (happened[i]) begin
      if (i < event_log.size()) `YF_CHECK_EQ(event_log[i], happened[i], $sformatf("event %0d in order", i));
    end
  endtask

  task automatic drain();
    int unsigned limit = 4 * NUM_CH;
    while (expected_order.size() != 0 && limit != 0) begin
      tick();
      limit--;
    end
    `YF_CHECK(limit != 0, "events drained");
    idle(4);
  endtask

  task automatic scenario_events_held();
    logic [63:0] answers_free[$];
    logic [63:0] answers_held[$];
    int unsigned made_free;
    int unsigned made_held;
    int unsigned refusals;
    answer_log.delete();
    events_held_run(0, made_free);
    foreach (answer_log[i]) if (answer_log[i][39:32] != NUM_CH - 3) answers_free.push_back(answer_log[i]);
    answer_log.delete();
    events_held_run(1, made_held);
    foreach (answer_log[i]) if (answer_log[i][39:32] != NUM_CH - 3) answers_held.push_back(answer_log[i]);
    `YF_CHECK_EQ(made_held, 1 + 2 * (NUM_CH - 3) + 2, "events made with the events held");
    `YF_CHECK(made_held > NUM_CH, "more events held than one place per channel");

    // every other channel's answers and commits
    `YF_CHECK_EQ(answers_held.size(), answers_free.size(), "answers in the two runs");
    foreach (answers_free[i]) begin
      if (i < answers_held.size()) begin
        `YF_CHECK_EQ(answers_held[i], answers_free[i], $sformatf("answer %0d with the events held", i));
      end
    end
    answer_log.delete();

    // random traffic with the events taken slowly, against the model's places
    refusals = place_refusals;
    ev_ready_percent = 5;
    random_traffic(4000, NUM_CH);
    `YF_CHECK(place_refusals > refusals, "COMMITs refused for their own events in random traffic");
    ev_ready_percent = 100;
    idle(600);
  endtask

  // EVENT PLACES
  // With the events held, every channel but the probe and the hand-over pair starts and stops, so
  // nearly two events per channel wait. The probe makes an immediate stop and a start, and its
  // third COMMIT is refused until the host interface takes one of its events. The hand-over target
  // shows that a release gives its place back and that a reservation finds the places full only
  // after the source and target checks. Every expected answer here follows from the two places
  // per channel alone.
  task automatic scenario_event_places();
    int unsigned probe = 1;
    int unsigned source = NUM_CH - 2;
    int unsigned target = NUM_CH - 1;
    int unsigned fillers[$];
    int unsigned limit;
    int unsigned made;
    longint first_probe_take;
    longint accepted_drive;
    event_t probe_events[$];
    event_t probe_happened[$];
    ev_ready_percent = 100;
    d_reset = 1;
    tick();
    idle(2);
    fill_all();
    fill_bank(target, 1, 1023, 1);
    for (int unsigned c = 0; c < source; c++) if (c != probe) fillers.push_back(c);
    ev_ready_percent = 0;
    idle(4);
    event_log.delete();
    happened.delete();
    logging = 1;

    // every other channel's start and stop are accepted while the events pile up
    plain_request(1, source, 1);
    expect_response(1, 0);
    foreach (fillers[i]) begin
      plain_request(1, fillers[i], 1);
      expect_response(1, 0);
    end
    wait_free(0, NUM_CH - 1);
    plain_request(1, probe, 0);
    expect_response(1, 0);
    foreach (fillers[i]) begin
      plain_request(1, fillers[i], 0);
      expect_response(1, 0);
      if (i == fillers.size() / 2) begin
        plain_request(1, probe, 1);
        expect_response(1, 0);
      end
    end
    wait_free(0, NUM_CH - 1);
    `YF_CHECK(model[probe].running, "probe started");

    // the probe's own two events refuse its COMMITs, and not its CFG_WRITE
    plain_request(1, probe, 0);
    expect_response(0, REJ_BUSY);
    plain_request(1, probe, 1);
    expect_response(0, REJ_BUSY);
    plain_request(0, probe, 0);
    expect_response(1, 0);
    d_reg = 1;
    d_reg_addr = 12'h400 + 12'(4 * probe);
    tick();
    tick();
    `YF_CHECK_EQ(reg_rdata[2], 1'b0, "probe's staging free while refused");

    // a release gives the target's place back, and full places refuse after the other checks
    plain_request(1, target, 0);
    expect_response(1, 0);
    reserve(source, target);
    `YF_CHECK(ho_rsp_ok, "reservation with one place of the target taken");
    d_release = 1;
    d_release_channel = target;
    tick();
    plain_request(1, target, 0);
    expect_response(1, 0);
    plain_request(1, target, 0);
    expect_response(0, REJ_BUSY);
    reserve(source, target);
    `YF_CHECK_EQ({ho_rsp_ok, ho_rsp_reason}, {1'b0, REJ_BUSY}, "reservation with both places taken");
    reserve(fillers[0], target);
    `YF_CHECK_EQ({ho_rsp_ok, ho_rsp_reason}, {1'b0, REJ_HO_SOURCE}, "source check first");
    reserve(source, fillers[0]);
    `YF_CHECK_EQ({ho_rsp_ok, ho_rsp_reason}, {1'b0, REJ_HO_TARGET}, "target check first");
    tick();

    // the source's second place, which fills the queue
    plain_request(1, source, 1);
    expect_response(1, 0);
    wait_free(source, source);
    made = 2 + 2 * fillers.size() + 2 + 2;
    `YF_CHECK_EQ(made, 2 * NUM_CH, "events waiting");
    idle(4000);
    `YF_CHECK_EQ(ev_valid, 1'b1, "events still waiting");

    // The probe's COMMIT in every cycle: refused up to the cycle in which its first event is
    // taken, and accepted in the next.
    ev_ready_percent = 100;
    first_probe_take = -1;
    accepted_drive = -1;
    limit = 8 * NUM_CH;
    tick();
    while (accepted_drive < 0 && limit != 0) begin
      plain_request(1, probe, 0);
      tick();
      if (taken_now && taken_channel == probe && first_probe_take < 0) first_probe_take = cycle;
      tick_answer(accepted_drive);
      limit--;
    end
    `YF_CHECK(limit != 0, "probe's COMMIT accepted");
    `YF_CHECK(first_probe_take >= 0, "probe's event taken");
    `YF_CHECK_EQ(accepted_drive, first_probe_take + 1, "accepted in the cycle after the take");
    wait_free(probe, probe);
    drain();
    logging = 0;

    // every event once, in order, and the probe's immediate stop, start and stop among them
    `YF_CHECK_EQ(happened.size(), made + 1, "completions and immediate stops");
    `YF_CHECK_EQ(event_log.size(), happened.size(), "events taken");
    foreach (happened[i]) begin
      if (i < event_log.size()) `YF_CHECK_EQ(event_log[i], happened[i], $sformatf("event %0d in order", i));
    end
    foreach (event_log[i]) if (event_log[i].channel == probe) probe_events.push_back(event_log[i]);
    foreach (happened[i]) if (happened[i].channel == probe) probe_happened.push_back(happened[i]);
    `YF_CHECK_EQ(probe_events.size(), 3, "probe's events");
    if (probe_events.size() == 3 && probe_happened.size() == 3) begin
      `YF_CHECK_EQ(probe_events[0].code, EV_STOP_DONE, "probe's immediate stop first");
      `YF_CHECK_EQ(probe_events[0].time_stamp, 64'd0, "immediate stop at time 0");
      `YF_CHECK_EQ(probe_events[1].code, EV_START_DONE, "probe's start second");
      `YF_CHECK_EQ(probe_events[1].time_stamp, probe_happened[1].time_stamp, "start time");
      `YF_CHECK_EQ(probe_events[2].code, EV_STOP_DONE, "probe's stop last");
    end
  endtask

  // The answer seen after a tick is that of the request driven one cycle earlier, which must be
  // accepted or refused with BUSY. Gives the driving cycle of an accept.
  task automatic tick_answer(inout longint accepted_drive);
    if (!rsp_valid) return;
    if (rsp_ok) accepted_drive = cycle - 1;
    else `YF_CHECK_EQ(rsp_reason, REJ_BUSY, "probe's COMMIT refused");
  endtask

  // IMMEDIATE STOPS AMONG COMPLETIONS
  // Channels 0 to 9 start in consecutive cycles, so they complete in consecutive cycles. Two
  // immediate stops of stopped channels come in the cycle of a completion and in the next one.
  task automatic scenario_stop_in_completions();
    int unsigned first_stop = NUM_CH - 2;
    int unsigned second_stop = NUM_CH - 1;
    int unsigned limit = 200;
    ev_ready_percent = 100;
    d_reset = 1;
    tick();
    idle(2);
    fill_all();
    event_log.delete();
    happened.delete();
    logging = 1;
    for (int unsigned c = 0; c < 10; c++) begin
      plain_request(1, c, 1);
      tick();
    end
    while (!drove_done && limit != 0) begin
      tick();
      limit--;
    end
    `YF_CHECK(limit != 0, "completions come");
    plain_request(1, first_stop, 0);
    tick();
    `YF_CHECK(drove_request && drove_done, "first stop in the cycle of a completion");
    plain_request(1, second_stop, 0);
    tick();
    `YF_CHECK(drove_request && drove_done, "second stop in the cycle of a completion");
    `YF_CHECK_EQ(rsp_ok, 1'b1, "first immediate stop accepted");
    tick();
    `YF_CHECK_EQ(rsp_ok, 1'b1, "second immediate stop accepted");
    `YF_CHECK(drove_done, "completions go on");
    wait_free(0, 9);
    drain();
    logging = 0;
    `YF_CHECK_EQ(happened.size(), 12, "ten completions and two stops");
    `YF_CHECK_EQ(event_log.size(), happened.size(), "events taken");
    foreach (happened[i]) begin
      if (i < event_log.size()) `YF_CHECK_EQ(event_log[i], happened[i], $sformatf("event %0d in order", i));
    end
  endtask

  initial begin
    string name;
    name = "all";
    void'(yf_tb_pkg::seed_from_plusargs());
    void'($value$plusargs("scenario=%s", name));
    rst_n = 1'b0;
    reg_req = '0;
    prm_valid = 0;
    prm = '0;
    req_valid = 0;
    req_commit = 0;
    req_channel = '0;
    req_flags = '0;
    req_not_before = '0;
    done_valid = 0;
    done = '0;
    ev_ready = 0;
    ho_req_valid = 0;
    ho_source = '0;
    ho_target = '0;
    ho_release_valid = 0;
    ho_release_channel = '0;
    for (int c = 0; c < NUM_CH; c++) lane_phase[c] = 0;
    model_reset();
    clear_drive();
    repeat (4) @(negedge clk);
    started = 1;

    if (name != "bank_checks" && name != "nonfinite" && name != "kalman_entry" &&
        name != "filter_range" && name != "car_rate" && name != "events_held" &&
        name != "stop_in_completions" && name != "event_places") fill_all();
    if (name == "all" || name == "restart") scenario_restart();
    if (name == "all" || name == "two_commits") scenario_two_commits();
    if (name == "all" || name == "busy_cfg") scenario_busy_cfg();
    if (name == "all" || name == "same_cycle") scenario_same_cycle();
    if (name == "all" || name == "data_m") scenario_data_multi_block();
    if (name == "all" || name == "random") begin
      ev_ready_percent = 30;
      random_traffic(20000, NUM_CH);
      ev_ready_percent = 100;
      idle(600);
    end
    if (name == "all" || name == "reset") scenario_reset();
    if (name == "all" || name == "clear_same_cycle") scenario_clear_same_cycle();
    if (name == "all" || name == "bank_checks") scenario_bank_checks();
    if (name == "all" || name == "nonfinite") scenario_nonfinite();
    if (name == "all" || name == "car_rate") scenario_car_rate();
    if (name == "all" || name == "kalman_entry") scenario_kalman_entry();
    if (name == "all" || name == "filter_range") scenario_filter_range();
    if (name == "all" || name == "events_held") scenario_events_held();
    if (name == "all" || name == "stop_in_completions") scenario_stop_in_completions();
    if (name == "all" || name == "event_places") scenario_event_places();
    read_status_all();
    ev_ready_percent = 100;
    idle(400);
    for (int c = 0; c < NUM_CH; c++) begin
      `YF_CHECK_EQ(expected_events[c].size(), 0, $sformatf("events left for channel %0d", c));
    end
    `YF_CHECK_EQ(expected_order.size(), 0, "events left");
    `YF_FINISH
  end

endmodule
