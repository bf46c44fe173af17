// Update scheduler against a cycle model of the request buffer, queues and flags.
`include "yf_tb_pkg.svh"

module tb_yf_update_sched #(
    parameter int unsigned NUM_LANES = 16
);

  import yf_pkg::*;

  localparam int unsigned N = SLOTS_PER_LANE * NUM_LANES;
  localparam int unsigned UPDATE = 0;
  localparam int unsigned EPOCH = 1;
  localparam int unsigned ACCEPT[2] = '{16, 8};  // loop unit, composer
  localparam int unsigned BOUND[2] = '{16 * N + 1, 8 * N + 1};

  localparam logic [11:0] REG_LATE = 12'h000;
  localparam logic [11:0] REG_MERGED = 12'h004;
  localparam logic [11:0] REG_MAX_LATENCY = 12'h008;
  localparam logic [11:0] REG_OCCUPANCY = 12'h00C;

  logic       clk = 1'b0;
  logic       rst_n = 1'b0;
  reg_req_t   reg_req = '0;
  logic [31:0] reg_rdata;
  logic       item_valid = 1'b0;
  item_t      item = '0;
  logic       item_ready;
  logic       loop_valid;
  item_t      loop_item;
  logic       loop_ready = 1'b0;
  logic       epoch_valid;
  item_t      epoch_item;
  logic       epoch_ready = 1'b0;
  logic       done_valid = 1'b0;
  ch_t        done_channel = '0;
  logic       kf_valid;
  logic       upd_valid;

  always #1 clk = !clk;

  yf_update_sched #(
      .NUM_LANES(NUM_LANES)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_reg(reg_req),
      .o_reg_rdata(reg_rdata),
      .i_prm_valid(1'b0),
      .i_prm('0),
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
      .i_lres_valid(1'b0),
      .i_lres_item('0),
      .i_lres('0),
      .o_lres_ready(),
      .o_kf_valid(kf_valid),
      .o_kf_item(),
      .i_kf_ready(1'b1),
      .i_kf_res_valid(1'b0),
      .i_kf_res_channel('0),
      .i_kf_res('0),
      .o_kf_res_ready(),
      .o_scalar_valid(),
      .o_scalar_channel(),
      .o_upd_valid(upd_valid),
      .o_upd_item(),
      .o_upd_res(),
      .o_upd_filter(),
      .i_upd_ready(1'b1)
  );

  `YF_WATCHDOG(clk, 3000000)

  // ENVIRONMENT SETTINGS
  // A paced destination takes an item exactly when its acceptance interval
  // has passed, which is the case the service bound is stated for.
  typedef enum int {
    READY_PACED,
    READY_RANDOM,
    READY_STALLED
  } ready_mode_e;

  ready_mode_e ready_mode[2] = '{READY_PACED, READY_PACED};
  int unsigned ready_percent = 50;
  int unsigned done_min = 2;
  int unsigned done_max = 40;
  int unsigned since[2] = '{1000, 1000};
  longint unsigned paced_since[2] = '{0, 0};  // the bound holds for items queued from here on

  // MODEL STATE
  typedef struct {
    bit              valid;
    longint unsigned id;
    bit              update;
    bit              late;
    bit              dropped;  // later items merged into it
    dump_flags_t     flags;
    bit              step_loaded;  // load fields, kept from the held item in a merge
    bit              set_loaded;
    int unsigned     load_age;
    bit              parked;
    longint unsigned arrival;
    longint unsigned queued;
    int unsigned     overtaken;
  } held_t;

  // Load report of the update items merged away since the channel's last accepted update item
  typedef struct {
    bit          valid;
    bit          set_loaded;
    bit          step_loaded;
    seq_t        seq;  // of the merged item that reported the load
    int unsigned load_age;
  } merged_t;

  held_t           held[N];  // accepted, not yet offered
  merged_t         merged[N];
  int unsigned     folds = 0;  // update items that took a merged report
  held_t           sending[N];  // offered, not yet transferred
  bit              flight[N];
  longint unsigned flight_arrival[N];
  longint unsigned done_due[N];  // 0 for none
  int unsigned     order[2][$];
  longint unsigned cycle = 0;
  int unsigned     late_count = 0;
  int unsigned     drop_count = 0;
  longint unsigned max_latency = 0;
  longint unsigned done_latency[longint unsigned];  // latency of each report, by cycle
  bit              release_last = 1'b0;
  longint unsigned worst_wait[2] = '{0, 0};
  int unsigned     worst_overtaken = 0;
  int unsigned     transfers[2] = '{0, 0};
  bit              accepted = 1'b0;
  longint unsigned next_id = 1;

  typedef struct {
    int unsigned channel;
    bit          update;
    int unsigned gap;  // idle cycles before the item
  } send_t;

  send_t send_queue[$];

  function automatic void model_reset();
    foreach (held[c]) begin
      held[c] = '{default: 0};
      flight[c] = 1'b0;
      done_due[c] = 0;
      sending[c] = '{default: 0};
      merged[c] = '{default: 0};
    end
    order[0].delete();
    order[1].delete();
    late_count = 0;
    drop_count = 0;
    max_latency = 0;
    release_last = 1'b0;
    since = '{1000, 1000};
  endfunction

  // TRANSFER
  function automatic void on_transfer(item_t out, int unsigned k);
    int unsigned c = int'(out.channel);
    longint unsigned wait_cycles;
    transfers[k]++;
    `YF_CHECK(c < N, "transfer channel in range");
    if (c >= N) return;
    `YF_CHECK(sending[c].valid, $sformatf("transfer of channel %0d with no item offered", c));
    `YF_CHECK(!flight[c], $sformatf("second item in flight on channel %0d", c));
    `YF_CHECK_EQ(out.epoch_time, sending[c].id, $sformatf("item of channel %0d", c));
    `YF_CHECK_EQ(out.kind == ITEM_UPDATE, k == UPDATE, "class of the output");
    `YF_CHECK_EQ(out.iflags.sched_late, sending[c].late, $sformatf("sched_late of channel %0d", c));
    `YF_CHECK_EQ(out.iflags.sched_dropped, sending[c].dropped, $sformatf("sched_dropped of channel %0d", c));
    `YF_CHECK_EQ(out.dflags, sending[c].flags, $sformatf("dump flags of channel %0d", c));
    `YF_CHECK_EQ({out.iflags.step_loaded, out.iflags.set_loaded, 32'(out.load_age)},
                 {sending[c].step_loaded, sending[c].set_loaded, sending[c].load_age},
                 $sformatf("load fields of channel %0d", c));
    if (order[k].size() != 0) begin
      `YF_CHECK_EQ(order[k][0], c, "queue order");
      if (order[k][0] == c) begin
        void'(order[k].pop_front());
      end
    end else begin
      `YF_CHECK(0, "transfer with an empty model queue");
    end
    for (int i = 0; i < order[k].size(); i++) begin
      held[order[k][i]].overtaken++;
      if (held[order[k][i]].overtaken > worst_overtaken) worst_overtaken = held[order[k][i]].overtaken;
    end
    wait_cycles = cycle - sending[c].queued;
    if (ready_mode[k] == READY_PACED && sending[c].queued >= paced_since[k]) begin
      if (wait_cycles > worst_wait[k]) worst_wait[k] = wait_cycles;
      `YF_CHECK(wait_cycles <= 64'(BOUND[k]), $sformatf("service bound: channel %0d waited %0d cycles", c, wait_cycles));
    end
    flight[c] = 1'b1;
    flight_arrival[c] = sending[c].arrival;
    done_due[c] = cycle + 64'(done_min) + 64'($urandom_range(done_max - done_min));
    sending[c].valid = 1'b0;
    since[k] = 0;
  endfunction

  // OFFER
  function automatic void on_offer(item_t out);
    int unsigned c = int'(out.channel);
    if (c >= N || sending[c].valid) return;
    `YF_CHECK(held[c].valid && !held[c].parked, $sformatf("offer of channel %0d with no item queued", c));
    sending[c] = held[c];
    held[c].valid = 1'b0;
  endfunction

  // ARRIVAL
  function automatic void on_arrival(item_t in);
    int unsigned c = int'(in.channel);
    bit busy = flight[c] || sending[c].valid;
    bit update = in.kind == ITEM_UPDATE;
    bit step_loaded = in.iflags.step_loaded;
    bit set_loaded = in.iflags.set_loaded;
    int unsigned load_age = int'(in.load_age);
    if (in.dflags.start) merged[c] = '{default: 0};
    if (held[c].valid) begin
      drop_count++;
      held[c].dropped = 1'b1;
      held[c].flags = held[c].flags | in.dflags;
      // the first load since the last accepted update item is kept
      if (update && (!merged[c].valid || (!merged[c].set_loaded && set_loaded))) begin
        merged[c] = '{valid: 1'b1, set_loaded: set_loaded,
                      step_loaded: step_loaded && !merged[c].valid, seq: in.seq,
                      load_age: load_age};
      end
      return;
    end
    if (update && merged[c].valid) begin
      folds++;
      if (merged[c].set_loaded) begin
        automatic seq_t distance = in.seq - (merged[c].seq - seq_t'(merged[c].load_age));
        step_loaded = merged[c].step_loaded;
        set_loaded = 1'b1;
        load_age = (int'(distance) > LOAD_AGE_MAX) ? LOAD_AGE_MAX : int'(distance);
      end else begin
        step_loaded = 1'b0;
      end
    end
    if (update) merged[c] = '{default: 0};
    held[c] = '{valid: 1'b1, id: in.epoch_time, update: update, late: busy,
                dropped: 1'b0, flags: in.dflags, step_loaded: step_loaded,
                set_loaded: set_loaded, load_age: load_age, parked: busy,
                arrival: cycle, queued: cycle, overtaken: 0};
    if (busy) begin
      late_count++;
    end else begin
      order[held[c].update ? UPDATE : EPOCH].push_back(c);
    end
  endfunction

  // CYCLE MODEL
  // Transfers and dones of a cycle come before its arrival, and a released
  // item enters its queue after that arrival.
  always @(posedge clk) begin
    automatic int unsigned released[$];
    accepted = 1'b0;
    if (!rst_n) begin
      model_reset();
    end else begin
      `YF_CHECK_EQ(item_ready, !release_last, "item ready");
      `YF_CHECK(!kf_valid && !upd_valid, "no filter path output without loop results");
      release_last = 1'b0;
      since[0]++;
      since[1]++;
      // an offer starts before the arrival of its cycle
      if (loop_valid) on_offer(loop_item);
      if (epoch_valid) on_offer(epoch_item);
      if (loop_valid && loop_ready) on_transfer(loop_item, UPDATE);
      if (epoch_valid && epoch_ready) on_transfer(epoch_item, EPOCH);
      if (done_valid) begin
        automatic int unsigned c = int'(done_channel);
        flight[c] = 1'b0;
        if (cycle - flight_arrival[c] > max_latency) max_latency = cycle - flight_arrival[c];
        done_latency[cycle] = cycle - flight_arrival[c];
        if (held[c].valid && held[c].parked) begin
          held[c].parked = 1'b0;
          held[c].queued = cycle + 1;
          released.push_back(c);
          release_last = 1'b1;
        end
      end
      if (item_valid && item_ready) begin
        on_arrival(item);
        accepted = 1'b1;
      end
      foreach (released[i]) begin
        order[held[released[i]].update ? UPDATE : EPOCH].push_back(released[i]);
      end
    end
    cycle++;
  end

  // DRIVERS
  int unsigned gap_left = 0;

  always @(negedge clk) begin
    // items
    if (accepted) begin
      item_valid = 1'b0;
    end
    if (!item_valid && send_queue.size() != 0) begin
      if (gap_left < send_queue[0].gap) begin
        gap_left++;
      end else begin
        automatic send_t next = send_queue.pop_front();
        gap_left = 0;
        item = '0;
        item.channel = ch_t'(next.channel);
        item.kind = next.update ? ITEM_UPDATE : ITEM_EPOCH;
        item.seq = seq_t'(next_id);
        item.dflags = dump_flags_t'($urandom);
        item.epoch_time = next_id;
        // Load fields follow the item's number, so that the random stream stays as it was.
        if (next.update) begin
          item.iflags.set_loaded = next_id % 4 != 0;
          item.iflags.step_loaded = item.iflags.set_loaded && next_id % 3 != 0;
          if (item.iflags.set_loaded) item.load_age = LOAD_AGE_W'(next_id * 37);
        end
        next_id++;
        item_valid = 1'b1;
      end
    end

    // destinations
    loop_ready = ready_now(UPDATE);
    epoch_ready = ready_now(EPOCH);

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
  end

  function automatic logic ready_now(int unsigned k);
    case (ready_mode[k])
      READY_PACED:  return since[k] + 1 >= ACCEPT[k];
      READY_RANDOM: return $urandom_range(99) < ready_percent;
      default:      return 1'b0;
    endcase
  endfunction

  // TASKS
  task automatic send(int unsigned channel, bit update, int unsigned gap = 0);
    send_queue.push_back('{channel: channel, update: update, gap: gap});
  endtask

  task automatic wait_sent();
    while (send_queue.size() != 0 || item_valid) @(posedge clk);
  endtask

  function automatic bit idle();
    bit busy = 1'b0;
    foreach (held[c]) busy |= held[c].valid || sending[c].valid || flight[c];
    return !busy && send_queue.size() == 0 && !item_valid;
  endfunction

  task automatic drain();
    for (int k = 0; k < 2; k++) begin
      if (ready_mode[k] != READY_PACED) begin
        ready_mode[k] = READY_PACED;
        paced_since[k] = cycle;
      end
    end
    while (!idle()) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  task automatic read_reg(logic [11:0] addr, output logic [31:0] value);
    @(negedge clk);
    reg_req = '{req: 1'b1, wr: 1'b0, addr: addr, wdata: '0};
    @(negedge clk);
    reg_req = '0;
    value = reg_rdata;
  endtask

  task automatic write_reg(logic [11:0] addr);
    @(negedge clk);
    reg_req = '{req: 1'b1, wr: 1'b1, addr: addr, wdata: '0};
    @(negedge clk);
    reg_req = '0;
  endtask

  task automatic check_registers(string where);
    logic [31:0] value;
    read_reg(REG_LATE, value);
    `YF_CHECK_EQ(value, late_count, {where, ": LATE"});
    read_reg(REG_MERGED, value);
    `YF_CHECK_EQ(value, drop_count, {where, ": MERGED"});
    read_reg(REG_MAX_LATENCY, value);
    `YF_CHECK_EQ(value, 32'(max_latency), {where, ": MAX_LATENCY"});
    read_reg(REG_OCCUPANCY, value);
    `YF_CHECK_EQ(value, 32'(occupancy()), {where, ": OCCUPANCY"});
  endtask

  function automatic int unsigned occupancy();
    int unsigned held_count = 0;
    int unsigned flight_count = 0;
    foreach (held[c]) begin
      held_count += 32'(held[c].valid) + 32'(sending[c].valid);
      flight_count += flight[c];
    end
    return (flight_count << 8) | held_count;
  endfunction

  task automatic reset_dut(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // SCENARIOS
  task automatic burst_test();
    // every channel at once, updates and then epochs
    for (int c = 0; c < N; c++) send(c, 1'b1);
    wait_sent();
    for (int c = 0; c < N; c++) send(c, 1'b0);
    wait_sent();
    drain();
    check_registers("burst");

    // a second wave while the first is in flight gives late and merged items
    done_min = 200;
    done_max = 400;
    for (int c = 0; c < N; c++) send(c, 1'b1);
    for (int c = 0; c < N; c++) send(c, c % 2 == 0);
    for (int c = 0; c < N; c += 3) send(c, 1'b0);
    wait_sent();
    drain();
    check_registers("second wave");
    `YF_CHECK(late_count > 0 && drop_count > 0, "second wave made late and merged items");
  endtask

  task automatic late_drop_test();
    logic [31:0] value;
    done_min = 300;
    done_max = 300;
    send(5, 1'b1);
    send(5, 1'b0, 40);  // arrives while the first is in flight
    send(5, 1'b1, 5);  // arrives while the second is held: merged into it
    send(6, 1'b0, 2);
    wait_sent();
    repeat (700) @(posedge clk);
    send(5, 1'b0);  // after everything: a clean item
    wait_sent();
    drain();
    check_registers("late and drop");
    read_reg(REG_LATE, value);
    `YF_CHECK_EQ(value, 32'd1, "one late item");
    read_reg(REG_MERGED, value);
    `YF_CHECK_EQ(value, 32'd1, "one merged item");
    write_reg(REG_MERGED);
    read_reg(REG_MERGED, value);
    `YF_CHECK_EQ(value, 32'd0, "MERGED cleared by a write");
    drop_count = 0;
  endtask

  task automatic stall_test();
    int unsigned epochs_before;
    ready_mode[UPDATE] = READY_STALLED;
    for (int c = 0; c < N; c++) send(c, c % 4 == 0);
    wait_sent();
    epochs_before = transfers[EPOCH];
    repeat (3000) @(posedge clk);
    `YF_CHECK_EQ(transfers[UPDATE], 0, "no update leaves while the loop unit stalls");
    `YF_CHECK_EQ(transfers[EPOCH], 3 * N / 4, "every epoch item passes the stalled loop unit");
    // channels whose epoch item is in flight send again, and those items pass too
    done_min = 1;
    done_max = 5;
    for (int c = 1; c < N; c += 4) send(c, 1'b0);
    wait_sent();
    repeat (2000) @(posedge clk);
    `YF_CHECK_EQ(transfers[EPOCH], 3 * N / 4 + N / 4, "later epoch items pass the stalled loop unit");
    `YF_CHECK(epochs_before <= transfers[EPOCH], "epoch count");
    check_registers("stalled loop unit");
    drain();
    check_registers("after the stall");
  endtask

  task automatic random_test(int unsigned items);
    ready_mode = '{READY_RANDOM, READY_RANDOM};
    done_min = 1;
    done_max = 300;
    for (int i = 0; i < items; i++) begin
      send($urandom_range(N - 1), $urandom_range(3) == 0, $urandom_range(3) == 0 ? $urandom_range(20) : 0);
    end
    wait_sent();
    drain();
    check_registers("random");
  endtask

  task automatic reset_test();
    ready_mode = '{READY_RANDOM, READY_RANDOM};
    done_min = 1;
    done_max = 100;
    for (int i = 0; i < 400; i++) send($urandom_range(N - 1), 1'($urandom_range(1)));
    repeat (300) @(posedge clk);
    `YF_CHECK(!idle(), "traffic in flight at the reset");

    // an item offered through the reset is taken in the first cycle after it
    send_queue.delete();
    @(negedge clk);
    rst_n = 1'b0;
    send(7, 1'b1);
    repeat (3) @(negedge clk);
    `YF_CHECK(item_valid, "an item is offered during the reset");
    rst_n = 1'b1;
    @(negedge clk);
    `YF_CHECK(accepted, "item taken in the first cycle after the reset");
    check_registers("after reset");
    random_test(500);
  endtask

  // A report's latency reaches MAX_LATENCY two cycles after the report. The write is placed in
  // that cycle, and the value read after it must be that report's latency.
  task automatic clear_test();
    int hits = 0;
    longint unsigned limit;
    done_min = 20;
    done_max = 300;
    for (int round = 0; round < 4; round++) begin
      for (int c = 0; c < N; c++) send(c, (c + round) % 3 != 0);
    end
    limit = cycle + 40000;
    while (hits < 10 && cycle < limit) begin
      longint unsigned expected;
      @(negedge clk);
      if (!u_dut.latency_valid_r || !done_latency.exists(cycle - 2)) continue;
      expected = done_latency[cycle - 2];
      reg_req = '{req: 1'b1, wr: 1'b1, addr: REG_MAX_LATENCY, wdata: '0};
      @(negedge clk);
      reg_req = '{req: 1'b1, wr: 1'b0, addr: REG_MAX_LATENCY, wdata: '0};
      @(negedge clk);
      reg_req = '0;
      `YF_CHECK_EQ(reg_rdata, 32'(expected), "latency reported in the clearing cycle is kept");
      hits++;
      repeat (17) @(negedge clk);
    end
    `YF_CHECK_EQ(hits, 10, "clears placed on a report");
  endtask

  initial begin
    automatic string test = "burst";
    automatic int unsigned seed;
    seed = yf_tb_pkg::seed_from_plusargs();
    void'($value$plusargs("test=%s", test));
    $display("test %s, %0d channels", test, N);
    reset_dut(5);

    case (test)
      "burst":     burst_test();
      "late_drop": late_drop_test();
      "stall":     stall_test();
      "random":    random_test(6000);
      "clear":     clear_test();
      "reset": begin
        send(3, 1'b1);
        repeat (1) @(posedge clk);
        reset_test();
      end
      default:     `YF_CHECK(0, {"unknown test ", test});
    endcase

    drain();
    `YF_CHECK(idle(), "every accepted item left");
    `YF_CHECK(worst_overtaken <= N - 1, "no item overtaken by more than N - 1 items of its class");
    $display("service bound %0d cycles for updates, %0d for epochs; worst paced wait %0d and %0d cycles",
             BOUND[UPDATE], BOUND[EPOCH], worst_wait[UPDATE], worst_wait[EPOCH]);
    $display("worst overtaking %0d (bound %0d), late %0d, dropped %0d, worst latency %0d cycles",
             worst_overtaken, N - 1, late_count, drop_count, max_latency);
    $display("%0d update items took the load report of merged update items", folds);
    `YF_FINISH
  end

endmodule
