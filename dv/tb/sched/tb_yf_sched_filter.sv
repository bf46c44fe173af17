// Filter class of the update scheduler between models of the loop unit, the Kalman engine and the composer.
`include "yf_tb_pkg.svh"

module tb_yf_sched_filter #(
    parameter int unsigned NUM_LANES = 16
);

  import yf_pkg::*;

  localparam int unsigned N = SLOTS_PER_LANE * NUM_LANES;
  localparam int unsigned THREADS = 16;
  localparam int unsigned WAIT_DEPTH = THREADS + 2;  // threads and the filter queue
  localparam int unsigned LOOP_CAPACITY = 4;
  localparam logic [PRM_ADDR_W-1:0] FILTER_CTRL = {PRM_UNIT_FILTER, 8'h00};

  logic           clk = 1'b0;
  logic           rst_n = 1'b0;
  logic           prm_valid = 1'b0;
  prm_write_t     prm = '0;
  logic           item_valid = 1'b0;
  item_t          item = '0;
  logic           item_ready;
  logic           loop_valid;
  item_t          loop_item;
  logic           loop_ready = 1'b0;
  logic           epoch_valid;
  item_t          epoch_item;
  logic           epoch_ready = 1'b0;
  logic           done_valid = 1'b0;
  ch_t            done_channel = '0;
  logic           lres_valid = 1'b0;
  item_t          lres_item = '0;
  loop_result_t   lres = '0;
  logic           lres_ready;
  logic           kf_valid;
  item_t          kf_item;
  logic           kf_ready = 1'b0;
  logic           kf_res_valid = 1'b0;
  ch_t            kf_res_channel = '0;
  filter_result_t kf_res = '0;
  logic           kf_res_ready;
  logic           scalar_notice;
  ch_t            scalar_channel;
  logic           upd_valid;
  item_t          upd_item;
  loop_result_t   upd_res;
  filter_result_t upd_filter;
  logic           upd_ready = 1'b0;

  always #1 clk = !clk;

  yf_update_sched #(
      .NUM_LANES(NUM_LANES)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_reg('0),
      .o_reg_rdata(),
      .i_prm_valid(prm_valid),
      .i_prm(prm),
      .i_item_valid(item_valid),
      .i_item(item),
      .o_item_ready(item_ready),
      .o_loop_valid(loop_valid),
      .o_loop_item(loop_item),
      .i_loop_ready(loop_ready),
      .o_epoch_valid(epoch_valid),
      .o_epoch_item(epoch_item),
      .i_epoch_ready(epoch_ready),
      .i_done_valid(done_valid),
      .i_done_channel(done_channel),
      .i_lres_valid(lres_valid),
      .i_lres_item(lres_item),
      .i_lres(lres),
      .o_lres_ready(lres_ready),
      .o_kf_valid(kf_valid),
      .o_kf_item(kf_item),
      .i_kf_ready(kf_ready),
      .i_kf_res_valid(kf_res_valid),
      .i_kf_res_channel(kf_res_channel),
      .i_kf_res(kf_res),
      .o_kf_res_ready(kf_res_ready),
      .o_scalar_valid(scalar_notice),
      .o_scalar_channel(scalar_channel),
      .o_upd_valid(upd_valid),
      .o_upd_item(upd_item),
      .o_upd_res(upd_res),
      .o_upd_filter(upd_filter),
      .i_upd_ready(upd_ready)
  );

  `YF_WATCHDOG(clk, 2000000)

  // ENVIRONMENT SETTINGS
  // Each ready is high with its own percentage, and latencies are drawn
  // uniformly from their ranges.
  int unsigned loop_percent = 50;
  int unsigned kf_percent = 50;
  int unsigned upd_percent = 50;
  int unsigned epoch_percent = 50;
  int unsigned loop_latency[2] = '{1, 30};
  int unsigned engine_latency[2] = '{1, 200};
  int unsigned done_latency[2] = '{1, 20};
  int unsigned mode_write_percent = 0;  // chance of a parameter write in a cycle
  int unsigned gen_flip_percent = 0;  // chance that a sent item starts a new generation
  int unsigned kalman_percent = 50;  // share of Kalman bits in random CTRL writes

  // MODEL STATE
  typedef struct {
    int unsigned    channel;
    bit             update;
    bit             looped;  // taken by the loop unit
    bit             kalman;  // route chosen at the loop result
    bit             filtered;  // the engine's result was taken
    bit             delivered;
    item_t          item;  // as the loop unit took it
    loop_result_t   res;
    filter_result_t filter;
  } record_t;

  typedef struct {
    longint unsigned id;
    longint unsigned due;
  } timed_t;

  record_t         records[longint unsigned];
  bit              held[N];  // accepted and not yet transferred
  bit              flight[N];
  longint unsigned done_due[N];  // 0 for none
  bit              gen[N];
  bit              kalman_bank[N][2];
  timed_t          loop_queue[$];
  timed_t          engine_queue[$];
  longint unsigned scalar_order[$];  // loop results in scalar mode, in arrival order
  longint unsigned engine_order[$];  // loop results in Kalman mode, not yet taken by the engine
  longint unsigned kalman_order[$];  // engine results taken, not yet delivered
  int unsigned     notice_order[$];  // channels of scalar results, notice not yet seen
  longint unsigned channel_last[N];  // id of the channel's last delivered item
  longint unsigned cycle = 0;
  longint unsigned next_id = 1;
  bit              merges_allowed = 1'b0;
  int unsigned     merged_items = 0;
  bit              item_taken = 1'b0;
  bit              lres_taken = 1'b0;
  bit              kf_res_taken = 1'b0;
  bit              prm_pending = 1'b0;
  prm_write_t      prm_last;

  // coverage of the run
  int unsigned     delivered_scalar = 0;
  int unsigned     notices = 0;
  int unsigned     delivered_kalman = 0;
  int unsigned     kalman_by_bank[2] = '{0, 0};
  int unsigned     stalled_lres = 0;
  int unsigned     stalled_kf = 0;
  int unsigned     stalled_kf_res = 0;
  int unsigned     stalled_upd = 0;
  int unsigned     both_offered = 0;
  int unsigned     alternations = 0;
  int unsigned     scalar_past_full = 0;
  int unsigned     most_waiting = 0;
  int unsigned     lost_in_reset = 0;

  // previous cycle, for the held checks
  bit              kf_stall_last = 1'b0;
  item_t           kf_item_last;
  bit              upd_stall_last = 1'b0;
  item_t           upd_item_last;
  loop_result_t    upd_res_last;
  filter_result_t  upd_filter_last;
  bit              last_kalman_delivery = 1'b0;
  bit              loaded = 1'b0;  // a result entered the output register since the reset
  int unsigned     output_held = 0;  // results taken by the output and skid registers, not yet sent
  int unsigned     skid_used = 0;  // cycles that began with both registers full
  bit              last_load_kalman = 1'b0;

  // SOURCE
  // Items are sent only to channels with nothing held, so none is dropped, except for the items
  // of the merge test, which are sent as they are given.
  typedef struct {
    int unsigned channel;
    bit          update;
    int unsigned gap;
    bit          given;
    item_t       value;
  } send_t;

  send_t           send_queue[$];
  int unsigned     random_left = 0;
  int unsigned     random_epoch_percent = 20;

  function automatic loop_result_t random_loop_result();
    logic [$bits(loop_result_t)-1:0] bits;
    for (int i = 0; i < $bits(bits); i += 32) bits = (bits << 32) | $bits(bits)'($urandom);
    return loop_result_t'(bits);
  endfunction

  function automatic filter_result_t random_filter_result();
    logic [$bits(filter_result_t)-1:0] bits;
    for (int i = 0; i < $bits(bits); i += 32) bits = (bits << 32) | $bits(bits)'($urandom);
    return filter_result_t'(bits);
  endfunction

  function automatic item_t random_item(int unsigned channel, bit update);
    item_t value;
    logic [$bits(item_t)-1:0] bits;
    for (int i = 0; i < $bits(bits); i += 32) bits = (bits << 32) | $bits(bits)'($urandom);
    value = item_t'(bits);
    value.channel = ch_t'(channel);
    value.gen = gen[channel];
    value.kind = update ? ITEM_UPDATE : ITEM_EPOCH;
    value.iflags.sched_late = 1'b0;
    value.iflags.sched_dropped = 1'b0;
    value.epoch_time = next_id;
    return value;
  endfunction

  function automatic longint unsigned due_after(int unsigned range[2], longint unsigned previous);
    longint unsigned due = cycle + 64'($urandom_range(range[1], range[0]));
    return (due < previous) ? previous : due;
  endfunction

  function automatic void model_reset();
    records.delete();
    foreach (held[c]) begin
      held[c] = 1'b0;
      flight[c] = 1'b0;
      done_due[c] = 0;
      kalman_bank[c] = '{0, 0};
      channel_last[c] = 0;
    end
    loop_queue.delete();
    engine_queue.delete();
    scalar_order.delete();
    notice_order.delete();
    engine_order.delete();
    kalman_order.delete();
    prm_pending = 1'b0;
  endfunction

  // TRANSFERS
  function automatic void on_item(item_t in);
    int unsigned c = int'(in.channel);
    if (held[c]) begin
      `YF_CHECK(merges_allowed, $sformatf("item of channel %0d sent with one held", c));
      // a merged item is never sent on
      records[in.epoch_time] = '{channel: c, update: in.kind == ITEM_UPDATE, delivered: 1'b1,
                                 default: 0};
      merged_items++;
      return;
    end
    held[c] = 1'b1;
    records[in.epoch_time] = '{channel: c, update: in.kind == ITEM_UPDATE, default: 0};
  endfunction

  function automatic void on_dispatch(item_t out, bit update);
    longint unsigned id = out.epoch_time;
    int unsigned c = int'(out.channel);
    `YF_CHECK(records.exists(id), $sformatf("dispatch of unknown item %0d", id));
    if (!records.exists(id)) return;
    `YF_CHECK_EQ(records[id].channel, c, "channel of a dispatched item");
    `YF_CHECK_EQ(records[id].update, update, "class of a dispatched item");
    `YF_CHECK(!flight[c], $sformatf("second item in flight on channel %0d", c));
    held[c] = 1'b0;
    flight[c] = 1'b1;
    if (update) begin
      records[id].item = out;
      records[id].res = random_loop_result();
      records[id].looped = 1'b1;
      loop_queue.push_back('{id: id, due: due_after(loop_latency,
                                                    loop_queue.size() != 0 ? loop_queue[$].due : 0)});
    end else begin
      records[id].delivered = 1'b1;
      done_due[c] = due_after(done_latency, 0);
    end
  endfunction

  // The mode is the model's own copy of the CTRL bits before any write of
  // the same cycle.
  function automatic void on_loop_result(item_t in);
    longint unsigned id = in.epoch_time;
    int unsigned c = int'(in.channel);
    records[id].kalman = kalman_bank[c][in.gen];
    if (records[id].kalman) begin
      engine_order.push_back(id);
      kalman_by_bank[in.gen]++;
    end else begin
      scalar_order.push_back(id);
      notice_order.push_back(c);
    end
  endfunction

  function automatic void on_engine_take(item_t in);
    longint unsigned id = in.epoch_time;
    `YF_CHECK(engine_order.size() != 0, "engine item with no Kalman result waiting");
    if (engine_order.size() == 0) return;
    `YF_CHECK_EQ(id, engine_order[0], "engine items in the order of the loop results");
    void'(engine_order.pop_front());
    if (!records.exists(id)) return;
    `YF_CHECK_EQ(in, records[id].item, $sformatf("engine item %0d", id));
    records[id].filter = random_filter_result();
    engine_queue.push_back('{id: id, due: due_after(engine_latency,
                                                    engine_queue.size() != 0 ? engine_queue[$].due : 0)});
  endfunction

  function automatic void on_delivery();
    longint unsigned id = upd_item.epoch_time;
    filter_result_t expected_filter;
    int unsigned c;
    `YF_CHECK(records.exists(id), $sformatf("delivery of unknown item %0d", id));
    if (!records.exists(id)) return;
    c = records[id].channel;
    `YF_CHECK(records[id].looped, $sformatf("item %0d delivered before its loop result", id));
    `YF_CHECK(!records[id].delivered, $sformatf("item %0d delivered twice", id));
    `YF_CHECK_EQ(upd_item, records[id].item, $sformatf("item %0d at the composer", id));
    `YF_CHECK_EQ(upd_res, records[id].res, $sformatf("loop result of item %0d", id));
    expected_filter = '0;
    if (records[id].kalman) begin
      `YF_CHECK(records[id].filtered, $sformatf("Kalman item %0d delivered before its engine result", id));
      expected_filter = records[id].filter;
      expected_filter.kalman = 1'b1;
      `YF_CHECK(kalman_order.size() != 0 && kalman_order[0] == id, "Kalman path order");
      if (kalman_order.size() != 0 && kalman_order[0] == id) void'(kalman_order.pop_front());
      delivered_kalman++;
    end else begin
      `YF_CHECK(scalar_order.size() != 0 && scalar_order[0] == id, "scalar path order");
      if (scalar_order.size() != 0 && scalar_order[0] == id) void'(scalar_order.pop_front());
      delivered_scalar++;
    end
    `YF_CHECK_EQ(upd_filter, expected_filter, $sformatf("filter result of item %0d", id));
    `YF_CHECK(id > channel_last[c], $sformatf("channel %0d order", c));
    channel_last[c] = id;
    if (records[id].kalman != last_kalman_delivery) alternations++;
    last_kalman_delivery = records[id].kalman;
    records[id].delivered = 1'b1;
    done_due[c] = due_after(done_latency, 0);
  endfunction

  // CYCLE MODEL
  always @(posedge clk) begin
    item_taken = 1'b0;
    lres_taken = 1'b0;
    kf_res_taken = 1'b0;
    if (!rst_n) begin
      model_reset();
      kf_stall_last = 1'b0;
      upd_stall_last = 1'b0;
      loaded = 1'b0;
      output_held = 0;
    end else begin
      // The two paths take turns when both offer to a free output. The output is free while its
      // skid register is empty, whatever the composer's ready.
      begin
        automatic bit out_free = output_held < 2;
        `YF_CHECK_EQ(upd_valid, output_held != 0, "update offered while a result is held");
        if (!out_free) skid_used++;
        if (loaded && out_free && u_dut.scalar_valid && u_dut.wait_valid && kf_res_valid) begin
          `YF_CHECK_EQ(kf_res_ready, !last_load_kalman, "paths in turn");
        end
        if (kf_res_valid && kf_res_ready) begin
          `YF_CHECK(out_free, "engine result taken only into a free output");
          loaded = 1'b1;
          last_load_kalman = 1'b1;
          output_held++;
        end else if (out_free && u_dut.scalar_valid) begin
          loaded = 1'b1;
          last_load_kalman = 1'b0;
          output_held++;
        end
        if (upd_valid && upd_ready) output_held--;
      end

      // one notice per scalar result, in order
      if (scalar_notice) begin
        `YF_CHECK(notice_order.size() != 0, "scalar notice with no scalar result");
        if (notice_order.size() != 0) begin
          `YF_CHECK_EQ(int'(scalar_channel), notice_order[0], "channel of a scalar notice");
          void'(notice_order.pop_front());
        end
        notices++;
      end

      // outputs hold until taken
      if (kf_stall_last) begin
        `YF_CHECK(kf_valid && kf_item == kf_item_last, "engine item held");
      end
      if (upd_stall_last) begin
        `YF_CHECK(upd_valid && upd_item == upd_item_last && upd_res == upd_res_last &&
                  upd_filter == upd_filter_last, "update result held");
      end
      kf_stall_last = kf_valid && !kf_ready;
      kf_item_last = kf_item;
      upd_stall_last = upd_valid && !upd_ready;
      upd_item_last = upd_item;
      upd_res_last = upd_res;
      upd_filter_last = upd_filter;

      // coverage
      stalled_lres += lres_valid && !lres_ready;
      stalled_kf += kf_valid && !kf_ready;
      stalled_kf_res += kf_res_valid && !kf_res_ready;
      stalled_upd += upd_valid && !upd_ready;
      both_offered += kf_res_valid && u_dut.wait_valid && u_dut.scalar_valid;
      if (int'(u_dut.wait_count) > most_waiting) most_waiting = int'(u_dut.wait_count);
      if (lres_valid && lres_ready && !kalman_bank[int'(lres_item.channel)][lres_item.gen] &&
          int'(u_dut.wait_count) == WAIT_DEPTH) begin
        scalar_past_full++;
      end

      if (loop_valid && loop_ready) on_dispatch(loop_item, 1'b1);
      if (epoch_valid && epoch_ready) on_dispatch(epoch_item, 1'b0);
      if (lres_valid && lres_ready) begin
        on_loop_result(lres_item);
        lres_taken = 1'b1;
      end
      if (kf_valid && kf_ready) on_engine_take(kf_item);
      if (kf_res_valid && kf_res_ready) begin
        automatic longint unsigned id = engine_queue[0].id;
        `YF_CHECK(engine_queue.size() != 0, "engine result with none pending");
        void'(engine_queue.pop_front());
        records[id].filtered = 1'b1;
        kalman_order.push_back(id);
        kf_res_taken = 1'b1;
      end
      if (upd_valid && upd_ready) on_delivery();
      if (done_valid) flight[int'(done_channel)] = 1'b0;
      if (item_valid && item_ready) begin
        on_item(item);
        item_taken = 1'b1;
      end

      // a parameter write applies from the next cycle on
      if (prm_valid && prm.addr == FILTER_CTRL) begin
        kalman_bank[int'(prm.channel)][prm.bank] = prm.data[0];
      end
    end
    cycle++;
  end

  // DRIVERS
  int unsigned gap_left = 0;

  function automatic int pick_channel();
    int start = $urandom_range(N - 1);
    for (int k = 0; k < N; k++) begin
      automatic int c = (start + k) % N;
      if (!held[c]) return c;
    end
    return -1;
  endfunction

  function automatic void offer_item(int unsigned channel, bit update);
    if (gen_flip_percent != 0 && $urandom_range(99) < gen_flip_percent) gen[channel] = !gen[channel];
    item = random_item(channel, update);
    next_id++;
    item_valid = 1'b1;
  endfunction

  always @(negedge clk) begin
    // items
    if (item_taken) item_valid = 1'b0;
    if (!item_valid && send_queue.size() != 0 &&
        (!held[send_queue[0].channel] || send_queue[0].given)) begin
      if (gap_left < send_queue[0].gap) begin
        gap_left++;
      end else begin
        automatic send_t next = send_queue.pop_front();
        gap_left = 0;
        if (next.given) begin
          item = next.value;
          item.epoch_time = next_id;
          next_id++;
          item_valid = 1'b1;
        end else begin
          offer_item(next.channel, next.update);
        end
      end
    end else if (!item_valid && send_queue.size() == 0 && random_left != 0 && $urandom_range(3) != 0) begin
      automatic int c = pick_channel();
      if (c >= 0) begin
        offer_item(c, $urandom_range(99) >= random_epoch_percent);
        random_left--;
      end
    end

    // loop unit
    if (lres_taken) begin
      lres_valid = 1'b0;
      void'(loop_queue.pop_front());
    end
    if (!lres_valid && rst_n && loop_queue.size() != 0 && loop_queue[0].due <= cycle) begin
      automatic longint unsigned id = loop_queue[0].id;
      lres_valid = 1'b1;
      lres_item = records[id].item;
      lres = records[id].res;
    end
    loop_ready = rst_n && loop_queue.size() < LOOP_CAPACITY && $urandom_range(99) < loop_percent;

    // engine, with one thread per update until its result is taken
    if (kf_res_taken) kf_res_valid = 1'b0;
    if (!kf_res_valid && rst_n && engine_queue.size() != 0 && engine_queue[0].due <= cycle) begin
      automatic longint unsigned id = engine_queue[0].id;
      kf_res_valid = 1'b1;
      kf_res_channel = ch_t'(records[id].channel);
      kf_res = records[id].filter;
    end
    kf_ready = rst_n && engine_queue.size() < THREADS && $urandom_range(99) < kf_percent;

    // composer
    upd_ready = $urandom_range(99) < upd_percent;
    epoch_ready = $urandom_range(99) < epoch_percent;

    // one done per cycle, the earliest due first
    done_valid = 1'b0;
    if (rst_n) begin
      automatic longint unsigned best = 0;
      automatic int best_channel = -1;
      foreach (done_due[c]) begin
        if (flight[c] && done_due[c] != 0 && done_due[c] <= cycle && (best_channel < 0 || done_due[c] < best)) begin
          best = done_due[c];
          best_channel = c;
        end
      end
      if (best_channel >= 0) begin
        done_valid = 1'b1;
        done_channel = ch_t'(best_channel);
        done_due[best_channel] = 0;
      end
    end

    // parameter writes: CTRL of any bank, and words of other units that carry bit 0
    prm_valid = 1'b0;
    if (prm_pending) begin
      prm_valid = 1'b1;
      prm = prm_last;
      prm_pending = 1'b0;
    end else if (mode_write_percent != 0 && $urandom_range(99) < mode_write_percent) begin
      prm_valid = 1'b1;
      prm = '0;
      prm.channel = ch_t'($urandom_range(N - 1));
      prm.bank = 1'($urandom_range(1));
      prm.data = $urandom;
      prm.data[0] = $urandom_range(99) < kalman_percent;
      case ($urandom_range(3))
        0: prm.addr = {PRM_UNIT_FILTER, 8'h01};
        1: prm.addr = {PRM_UNIT_LOOP, 8'h00};
        default: prm.addr = FILTER_CTRL;
      endcase
    end
  end

  // TASKS
  task automatic write_mode(int unsigned channel, bit bank, bit kalman);
    @(negedge clk);
    while (prm_pending) @(negedge clk);
    prm_last = '0;
    prm_last.channel = ch_t'(channel);
    prm_last.bank = bank;
    prm_last.addr = FILTER_CTRL;
    prm_last.data = {31'($urandom), kalman};
    prm_pending = 1'b1;
    @(negedge clk);
  endtask

  task automatic send(int unsigned channel, bit update, int unsigned gap = 0);
    send_queue.push_back('{channel: channel, update: update, gap: gap, given: 1'b0, value: '0});
  endtask

  // An item with the given sequence number and load fields, and no other fields but its kind's
  function automatic item_t merge_item(int unsigned channel, bit update, int unsigned seq,
                                       bit set_loaded = 1'b0, bit step_loaded = 1'b0,
                                       int unsigned load_age = 0, bit start = 1'b0);
    item_t value = '0;
    value.channel = ch_t'(channel);
    value.gen = gen[channel];
    value.kind = update ? ITEM_UPDATE : ITEM_EPOCH;
    value.seq = seq_t'(seq);
    value.dflags.interval_end = update;
    value.dflags.start = start;
    value.iflags.set_loaded = set_loaded;
    value.iflags.step_loaded = step_loaded;
    value.load_age = LOAD_AGE_W'(load_age);
    return value;
  endfunction

  task automatic send_item(item_t value, int unsigned gap = 2);
    send_queue.push_back('{channel: int'(value.channel), update: value.kind == ITEM_UPDATE,
                           gap: gap, given: 1'b1, value: value});
  endtask

  function automatic bit idle();
    bit busy = send_queue.size() != 0 || random_left != 0 || item_valid;
    foreach (held[c]) busy |= held[c] || flight[c];
    return !busy;
  endfunction

  task automatic drain();
    while (!idle()) @(posedge clk);
    repeat (4) @(posedge clk);
    `YF_CHECK(!loop_valid && !epoch_valid && !lres_valid && !kf_valid && !kf_res_valid && !upd_valid,
              "no valid left after the drain");
  endtask

  function automatic void check_all_delivered(string where);
    int unsigned missing = 0;
    foreach (records[id]) missing += !records[id].delivered;
    `YF_CHECK_EQ(missing, 0, {where, ": items not delivered"});
  endfunction

  task automatic reset_dut(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    lres_valid = 1'b0;
    kf_res_valid = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic random_modes(int unsigned percent);
    for (int c = 0; c < N; c++) begin
      for (int b = 0; b < 2; b++) write_mode(c, 1'(b), $urandom_range(99) < percent);
    end
  endtask

  // SCENARIOS
  task automatic mix_test(int unsigned items);
    random_modes(50);
    mode_write_percent = 2;
    gen_flip_percent = 10;
    random_left = items;
    drain();
    check_all_delivered("mix");
    `YF_CHECK(kalman_by_bank[0] > 0 && kalman_by_bank[1] > 0, "Kalman results in both banks");
    `YF_CHECK(stalled_lres > 0 && stalled_kf > 0 && stalled_kf_res > 0 && stalled_upd > 0,
              "backpressure on every filter port");
    `YF_CHECK(both_offered > 0, "both paths offered at once");
    `YF_CHECK(skid_used > 0, $sformatf("skid register full in %0d cycles", skid_used));
  endtask

  // Channel 9 is scalar in bank 0 and Kalman in bank 1, and channel 10 the
  // reverse, so each change of generation changes the route.
  task automatic gen_test();
    int unsigned kalman_before;
    write_mode(9, 1'b0, 1'b0);
    write_mode(9, 1'b1, 1'b1);
    write_mode(10, 1'b0, 1'b1);
    write_mode(10, 1'b1, 1'b0);
    for (int round = 0; round < 8; round++) begin
      gen[9] = 1'(round % 2);
      gen[10] = 1'(round % 2);
      kalman_before = delivered_kalman;
      send(9, 1'b1);
      send(10, 1'b1);
      drain();
      `YF_CHECK_EQ(delivered_kalman - kalman_before, 1, $sformatf("one Kalman item in generation round %0d", round));
    end
    `YF_CHECK_EQ(kalman_by_bank[0], 4, "Kalman items of bank 0");
    `YF_CHECK_EQ(kalman_by_bank[1], 4, "Kalman items of bank 1");

    // a change of the bank in use while the channel's next item waits in the loop unit
    loop_latency = '{200, 200};
    gen[9] = 1'b1;
    kalman_before = delivered_kalman;
    send(9, 1'b1);
    repeat (100) @(posedge clk);
    `YF_CHECK(loop_queue.size() == 1, "item in the loop unit");
    write_mode(9, 1'b1, 1'b0);
    drain();
    `YF_CHECK_EQ(delivered_kalman, kalman_before, "bank written before the loop result takes the scalar path");
    loop_latency = '{1, 30};
    check_all_delivered("generations");
  endtask

  // A slow engine and composer fill the waiting FIFO, and scalar results
  // still pass.
  task automatic full_test();
    random_modes(75);
    engine_latency = '{400, 900};
    loop_percent = 90;
    kf_percent = 90;
    upd_percent = 30;
    done_latency = '{1, 4};
    random_epoch_percent = 5;
    random_left = 3000;
    drain();
    check_all_delivered("full");
    `YF_CHECK_EQ(most_waiting, WAIT_DEPTH, "waiting FIFO filled");
    `YF_CHECK(scalar_past_full > 0, "scalar results taken while the Kalman path is full");
    `YF_CHECK(stalled_lres > 0, "loop unit held back");
  endtask

  // A held item takes the merged items, and the channel's next update item must carry the first
  // load since the channel's last accepted update item. The expected fields are those of the
  // rule in the specification, worked out by hand for each case.
  typedef struct {
    string       name;
    item_t       later[$];  // merged into the held item
    item_t       next;
    bit          held_update;  // the held item is an update item
    bit          set_loaded;  // expected fields of the next item
    bit          step_loaded;
    int unsigned load_age;
    bit          kalman;
  } merge_case_t;

  merge_case_t merge_cases[$];

  function automatic void add_merge_case(string name, item_t next, bit set_loaded,
                                         bit step_loaded, int unsigned load_age,
                                         bit kalman = 1'b1, bit held_update = 1'b0);
    merge_case_t value;
    value.name = name;
    value.next = next;
    value.held_update = held_update;
    value.set_loaded = set_loaded;
    value.step_loaded = step_loaded;
    value.load_age = load_age;
    value.kalman = kalman;
    merge_cases.push_back(value);
  endfunction

  function automatic void add_later(item_t value);
    merge_cases[$].later.push_back(value);
  endfunction

  task automatic run_merge_case(merge_case_t test);
    longint unsigned id;
    int unsigned merged_before = merged_items;
    int unsigned c = int'(test.next.channel);
    loop_latency = '{400, 400};
    send(c, 1'b1);
    while (!flight[c]) @(posedge clk);
    send_item(merge_item(c, test.held_update, 1 + int'(test.next.seq) % 3, 1'b1, 1'b1, 0), 5);
    foreach (test.later[i]) send_item(test.later[i]);
    while (send_queue.size() != 0 || item_valid) @(posedge clk);
    `YF_CHECK(flight[c] && held[c], {test.name, ": first item in flight and the second held"});
    `YF_CHECK_EQ(merged_items - merged_before, test.later.size(), {test.name, ": items merged"});
    drain();
    loop_latency = '{1, 30};
    id = next_id;
    send_item(test.next);
    drain();
    `YF_CHECK(records.exists(id) && records[id].looped,
              {test.name, ": next update item reached the loop unit"});
    if (!records.exists(id)) return;
    `YF_CHECK_EQ(records[id].kalman, test.kalman, {test.name, ": mode of the next item"});
    `YF_CHECK_EQ(records[id].filtered, test.kalman, {test.name, ": taken by the engine"});
    `YF_CHECK_EQ({records[id].item.iflags.set_loaded, records[id].item.iflags.step_loaded,
                  32'(records[id].item.load_age)},
                 {test.set_loaded, test.step_loaded, test.load_age},
                 {test.name, ": load fields of the next update item"});
  endtask

  task automatic merge_test();
    item_t next;
    write_mode(21, 1'b0, 1'b1);
    write_mode(21, 1'b1, 1'b1);
    write_mode(22, 1'b0, 1'b1);
    write_mode(22, 1'b1, 1'b0);

    // load at the first epoch of the merged interval, none in the next
    add_merge_case("first epoch", merge_item(21, 1'b1, 108), 1'b1, 1'b1, 7);
    add_later(merge_item(21, 1'b1, 104, 1'b1, 1'b1, 3));

    // later load, and the next interval's own load ignored
    add_merge_case("later load", merge_item(21, 1'b1, 208, 1'b1, 1'b0, 2), 1'b1, 1'b0, 5);
    add_later(merge_item(21, 1'b1, 204, 1'b1, 1'b0, 1));

    // no load in the merged interval: the next interval's load, without the phase step
    add_merge_case("no load", merge_item(21, 1'b1, 308, 1'b1, 1'b1, 2), 1'b1, 1'b0, 2);
    add_later(merge_item(21, 1'b1, 304));
    add_merge_case("no load at all", merge_item(21, 1'b1, 408), 1'b0, 1'b0, 0);
    add_later(merge_item(21, 1'b1, 404));

    // two merged update items, with an epoch item between them
    add_merge_case("second load", merge_item(21, 1'b1, 512), 1'b1, 1'b0, 6);
    add_later(merge_item(21, 1'b1, 504));
    add_later(merge_item(21, 1'b0, 505));
    add_later(merge_item(21, 1'b1, 508, 1'b1, 1'b1, 2));
    add_merge_case("first of two loads", merge_item(21, 1'b1, 612), 1'b1, 1'b1, 11);
    add_later(merge_item(21, 1'b1, 604, 1'b1, 1'b1, 3));
    add_later(merge_item(21, 1'b1, 608, 1'b1, 1'b0, 1));

    // the clamp, at 100 periods per interval and after a clamped age
    add_merge_case("clamp", merge_item(21, 1'b1, 1400), 1'b1, 1'b1, 499);
    add_later(merge_item(21, 1'b1, 1000, 1'b1, 1'b1, 99));
    add_merge_case("clamp reached", merge_item(21, 1'b1, 2100), 1'b1, 1'b1, 511);
    add_later(merge_item(21, 1'b1, 2000, 1'b1, 1'b1, 450));
    add_merge_case("clamped age", merge_item(21, 1'b1, 3001), 1'b1, 1'b0, 511);
    add_later(merge_item(21, 1'b1, 3000, 1'b1, 1'b0, 511));

    // sequence numbers wrap at 2^16
    add_merge_case("wrap", merge_item(21, 1'b1, 2), 1'b1, 1'b1, 7);
    add_later(merge_item(21, 1'b1, 65534, 1'b1, 1'b1, 3));

    // a start drops the merged report
    add_merge_case("start", merge_item(21, 1'b1, 3, 1'b1, 1'b1, 0, 1'b1), 1'b1, 1'b1, 0);
    add_later(merge_item(21, 1'b1, 704, 1'b1, 1'b1, 3));

    // held update item: it keeps its own fields, and the next one takes the merged report
    add_merge_case("held update", merge_item(21, 1'b1, 806), 1'b1, 1'b0, 1, 1'b1, 1'b1);
    add_later(merge_item(21, 1'b1, 805, 1'b1, 1'b0, 0));

    // a generation flip between the merge and the next item, into the other Kalman bank
    next = merge_item(21, 1'b1, 908);
    next.gen = 1'b1;
    add_merge_case("flip", next, 1'b1, 1'b1, 7);
    add_later(merge_item(21, 1'b1, 904, 1'b1, 1'b1, 3));

    // a flip into scalar mode: the item reaches the loop unit with the same fields
    next = merge_item(22, 1'b1, 108);
    next.gen = 1'b1;
    add_merge_case("scalar", next, 1'b1, 1'b1, 7, 1'b0);
    add_later(merge_item(22, 1'b1, 104, 1'b1, 1'b1, 3));

    merges_allowed = 1'b1;
    foreach (merge_cases[i]) run_merge_case(merge_cases[i]);
    merges_allowed = 1'b0;
  endtask

  task automatic reset_test();
    random_modes(50);
    mode_write_percent = 2;
    gen_flip_percent = 10;
    random_left = 2000;
    repeat (3000) @(posedge clk);
    `YF_CHECK(!idle() && (loop_queue.size() != 0 || engine_queue.size() != 0), "traffic in the filter path at the reset");

    // every bank in Kalman mode just before the reset
    mode_write_percent = 0;
    for (int c = 0; c < N; c++) begin
      write_mode(c, 1'b0, 1'b1);
      write_mode(c, 1'b1, 1'b1);
    end
    random_left = 0;
    send_queue.delete();
    foreach (records[id]) lost_in_reset += !records[id].delivered;

    // an item offered through the reset is taken in the first cycle after it
    @(negedge clk);
    rst_n = 1'b0;
    lres_valid = 1'b0;
    kf_res_valid = 1'b0;
    item_valid = 1'b0;
    repeat (2) @(negedge clk);
    foreach (gen[c]) gen[c] = 1'b0;
    offer_item(7, 1'b1);
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    `YF_CHECK(item_taken, "item taken in the first cycle after the reset");
    drain();
    check_all_delivered("after reset");

    // the reset cleared every mode bit
    begin
      automatic int unsigned kalman_before = delivered_kalman;
      gen_flip_percent = 50;
      for (int c = 0; c < N; c++) send(c, 1'b1);
      drain();
      `YF_CHECK_EQ(delivered_kalman, kalman_before, "scalar mode everywhere after the reset");
    end
    mix_test(2000);
  endtask

  initial begin
    automatic string test = "mix";
    void'(yf_tb_pkg::seed_from_plusargs());
    void'($value$plusargs("test=%s", test));
    $display("test %s, %0d channels", test, N);
    foreach (gen[c]) gen[c] = 1'b0;
    reset_dut(5);

    case (test)
      "mix":   mix_test(6000);
      "gen":   gen_test();
      "full":  full_test();
      "reset": reset_test();
      "merge": merge_test();
      default: `YF_CHECK(0, {"unknown test ", test});
    endcase

    drain();
    check_all_delivered("end");
    `YF_CHECK(delivered_scalar > 0, "scalar items delivered");
    `YF_CHECK(notices > 0 && notice_order.size() == 0, "a scalar notice for every scalar item");
    `YF_CHECK(delivered_kalman > 0, "Kalman items delivered");
    $display("delivered %0d scalar and %0d Kalman items (bank 0 %0d, bank 1 %0d), %0d path changes",
             delivered_scalar, delivered_kalman, kalman_by_bank[0], kalman_by_bank[1], alternations);
    $display("stalled cycles: loop results %0d, engine items %0d, engine results %0d, updates %0d",
             stalled_lres, stalled_kf, stalled_kf_res, stalled_upd);
    $display("most waiting %0d of %0d, scalar past a full Kalman path %0d, lost in reset %0d",
             most_waiting, WAIT_DEPTH, scalar_past_full, lost_in_reset);
    `YF_FINISH
  end

endmodule
