// Kalman engine testbench driven by commands and results from the instruction-set simulator.
`include "yf_tb_pkg.svh"

module tb_yf_kf_engine;
  import yf_pkg::*;
  import yf_kf_pkg::*;

  parameter int unsigned NUM_LANES = 16;

  localparam int unsigned MAX_EXPECTED = 4096;
  localparam logic [REG_ADDR_W-1:0] REG_MAX_LATENCY = 12'h028;

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  reg_req_t               reg_req;
  logic           [ 31:0] reg_rdata;
  logic                   prm_valid;
  prm_write_t             prm;
  logic [2*8*NUM_LANES-1:0] reload_filter;  // bit 2c+g: channel c, generation g
  logic                   restart_valid;
  ch_t                    restart_channel;
  logic                   scalar_valid;
  ch_t                    scalar_channel;
  logic                   item_valid;
  item_t                  item;
  logic                   item_ready;
  logic                   res_valid;
  ch_t                    res_channel;
  filter_result_t         res;
  logic                   res_ready;
  logic                   ev_valid;
  event_t                 ev;
  logic                   ev_ready;

  always #1 clk = ~clk;

  `YF_WATCHDOG(clk, 400000)

  yf_kf_engine #(
      .NUM_LANES(NUM_LANES)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_reg(reg_req),
      .o_reg_rdata(reg_rdata),
      .i_prm_valid(prm_valid),
      .i_prm(prm),
      .i_reload_filter(reload_filter),
      .i_restart_valid(restart_valid),
      .i_restart_channel(restart_channel),
      .i_scalar_valid(scalar_valid),
      .i_scalar_channel(scalar_channel),
      .i_item_valid(item_valid),
      .i_item(item),
      .o_item_ready(item_ready),
      .o_res_valid(res_valid),
      .o_res_channel(res_channel),
      .o_res(res),
      .i_res_ready(res_ready),
      .o_ev_valid(ev_valid),
      .o_ev(ev),
      .i_ev_ready(ev_ready)
  );

  string       test_dir = ".";
  int unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // EXPECTED RESULTS
  // A segment ends at a reset, and results of a segment still in flight at the
  // reset are never given.
  typedef struct {
    bit             reset_mark;
    ch_t            channel;
    filter_result_t res;
    rx_time_t       time_stamp;
  } expected_t;

  expected_t   expected[MAX_EXPECTED];
  int unsigned expected_count = 0;
  int unsigned next_expected = 0;
  int unsigned received = 0;

  task automatic load_expected();
    int fd;
    string tag;
    logic [31:0] channel, phase, freq, fail, run, isolated, new_isolation;
    logic [31:0] state[5];
    logic [63:0] time_stamp;
    fd = $fopen({test_dir, "/expected.txt"}, "r");
    if (fd == 0) $fatal(1, "no expected.txt in %s", test_dir);
    forever begin
      void'($fscanf(fd, "%s", tag));
      if (tag == "end") break;
      if (tag == "reset") begin
        expected[expected_count] = '{reset_mark: 1'b1, channel: '0, res: '0, time_stamp: '0};
      end else if (tag == "res") begin
        void'($fscanf(fd, "%h %h %h %h %h %h %h %h", channel, phase, freq, state[0], state[1], state[2],
                      state[3], state[4]));
        void'($fscanf(fd, "%h %h %h %h %h", fail, run, isolated, new_isolation, time_stamp));
        expected[expected_count].reset_mark        = 1'b0;
        expected[expected_count].channel           = ch_t'(channel);
        expected[expected_count].res.kalman        = 1'b1;
        expected[expected_count].res.isolated      = isolated[0];
        expected[expected_count].res.new_isolation = new_isolation[0];
        expected[expected_count].res.fail          = fail[5:0];
        expected[expected_count].res.fail_run      = run[7:0];
        expected[expected_count].res.phase_step    = phase;
        expected[expected_count].res.freq_step     = freq;
        for (int k = 0; k < 5; k++) expected[expected_count].res.state[k] = state[k];
        expected[expected_count].time_stamp = time_stamp;
      end else begin
        $fatal(1, "expected.txt: unknown line '%s'", tag);
      end
      expected_count++;
    end
    $fclose(fd);
  endtask

  // BACKPRESSURE
  int unsigned res_percent = 100;
  int unsigned ev_percent = 100;

  always @(posedge clk) begin
    res_ready <= ($urandom_range(99) < res_percent);
    ev_ready  <= ($urandom_range(99) < ev_percent);
  end

  // RESULT MONITOR
  // The event of a result may be taken before, with or after the result.
  bit [127:0]  in_flight = '0;
  int unsigned accept_cycles[$];
  int unsigned take_cycles[$];
  int unsigned observed_max_latency = 0;
  int unsigned events_seen = 0;
  bit          event_early = 1'b0;  // the head result's event is taken
  bit          event_owed = 1'b0;  // a taken result's event is not
  int unsigned owed_index = 0;

  function automatic int unsigned head_index();
    int unsigned index;
    index = next_expected;
    while (index < expected_count && expected[index].reset_mark) index++;
    return index;
  endfunction

  always @(posedge clk) begin
    int unsigned index;
    if (rst_n && ev_valid && ev_ready) begin
      if (event_owed) begin
        index = owed_index;
        event_owed = 1'b0;
      end else begin
        index = head_index();
        event_early = 1'b1;
      end
      `YF_CHECK(index < expected_count, "event beyond the expected results");
      if (index < expected_count) begin
        `YF_CHECK(expected[index].res.new_isolation, $sformatf("event of result %0d", index));
        `YF_CHECK_EQ(ev.code, EV_ISOLATED, "event code");
        `YF_CHECK_EQ(ev.channel, expected[index].channel, "event channel");
        `YF_CHECK_EQ(ev.arg, 16'(expected[index].res.fail_run), "event argument");
        `YF_CHECK_EQ(ev.time_stamp, expected[index].time_stamp, "event time");
        `YF_CHECK_EQ({ev.data0, ev.data1}, 64'b0, "event data");
      end
      events_seen++;
    end

    if (rst_n && res_valid && res_ready) begin
      next_expected = head_index();
      `YF_CHECK(next_expected < expected_count, "result beyond the expected ones");
      if (next_expected < expected_count) begin
        `YF_CHECK_EQ(res_channel, expected[next_expected].channel, $sformatf("result %0d channel", received));
        `YF_CHECK_EQ(res, expected[next_expected].res, $sformatf("result %0d fields", received));
        if (res !== expected[next_expected].res) begin
          $display("  got      %p", res);
          $display("  expected %p", expected[next_expected].res);
        end
        if (expected[next_expected].res.new_isolation && !event_early) begin
          event_owed = 1'b1;
          owed_index = next_expected;
        end
        event_early = 1'b0;
        next_expected++;
      end
      in_flight[res_channel] = 1'b0;
      if (accept_cycles.size() > 0) begin
        if (cycle - accept_cycles[0] > observed_max_latency) observed_max_latency = cycle - accept_cycles[0];
        void'(accept_cycles.pop_front());
      end
      take_cycles.push_back(cycle);
      received++;
    end
  end

  // REGISTER BUS
  // Read data is zero in every cycle after one without a request.
  logic reg_req_seen;

  always @(posedge clk) begin
    reg_req_seen <= reg_req.req;
    if (rst_n && !reg_req_seen) begin
      `YF_CHECK_EQ(reg_rdata, 32'b0, "read data without a request");
    end
  end

  task automatic reg_write(logic [REG_ADDR_W-1:0] addr, logic [31:0] data);
    reg_req <= '{req: 1'b1, wr: 1'b1, addr: addr, wdata: data};
    @(posedge clk);
    reg_req <= '0;
    if (addr == REG_MAX_LATENCY) observed_max_latency = 0;
    @(posedge clk);
  endtask

  task automatic reg_read(logic [REG_ADDR_W-1:0] addr, output logic [31:0] data);
    reg_req <= '{req: 1'b1, wr: 1'b0, addr: addr, wdata: '0};
    @(posedge clk);
    reg_req <= '0;
    @(negedge clk);
    data = reg_rdata;
    @(posedge clk);
  endtask

  // DRIVER
  // Each pulse is cleared one edge before the next can start, so a signal never
  // takes two nonblocking writes in one time step.
  function automatic item_t item_value(input logic [31:0] channel, input logic [31:0] gen,
                                       input logic [31:0] start, input logic [63:0] epoch_time,
                                       input logic [39:0] sums[6], input logic [31:0] samples,
                                       input logic [31:0] periods, input logic [31:0] loaded);
    item_t value;
    value = '0;
    value.channel = ch_t'(channel);
    value.gen = gen[0];
    value.kind = ITEM_UPDATE;
    value.dflags.start = start[0];
    value.dflags.interval_end = 1'b1;
    value.iflags.step_loaded = loaded[0];
    value.iflags.set_loaded = loaded[1];
    value.load_age = loaded[10:2];
    value.epoch_time = epoch_time;
    value.samples = samples[ISAMP_W-1:0];
    value.periods = periods[6:0];
    value.sums[CORR_E].i = sums[0];
    value.sums[CORR_E].q = sums[1];
    value.sums[CORR_P].i = sums[2];
    value.sums[CORR_P].q = sums[3];
    value.sums[CORR_L].i = sums[4];
    value.sums[CORR_L].q = sums[5];
    // noise in the fields the engine does not read
    value.sums[CORR_VE] = cplx_bsum_t'({$urandom, $urandom, $urandom});
    value.sums[CORR_N] = cplx_bsum_t'({$urandom, $urandom, $urandom});
    value.car_freq = $urandom;
    return value;
  endfunction

  task automatic send_item(input logic [31:0] channel, input logic [31:0] gen, input logic [31:0] start,
                           input logic [63:0] epoch_time, input logic [39:0] sums[6],
                           input logic [31:0] samples, input logic [31:0] periods,
                           input logic [31:0] loaded);
    item_t value;
    value = item_value(channel, gen, start, epoch_time, sums, samples, periods, loaded);
    // a channel has at most one item in the engine
    while (in_flight[value.channel]) @(posedge clk);
    item_valid <= 1'b1;
    item <= value;
    @(posedge clk);
    while (!item_ready) @(posedge clk);
    item_valid <= 1'b0;
    item <= item_t'({$urandom, $urandom, $urandom});
    in_flight[value.channel] = 1'b1;
    accept_cycles.push_back(cycle);
    @(posedge clk);
  endtask

  // SIDE EVENTS
  // Reload flag changes, RESTARTs and scalar notices queued for the cycle before the next item's
  // acceptance, the cycle of the acceptance or the cycle after it.
  typedef struct {
    string       when;
    string       kind;
    logic [31:0] channel;
    logic [31:0] gen;
    logic [31:0] value;
  } side_t;

  side_t sides[$];

  // Each signal takes one nonblocking write, because Verilator dropped the earlier of two
  // nonblocking writes to bits of one vector in a time step.
  task automatic drive_sides(input string when);
    logic [2*8*NUM_LANES-1:0] flags;
    logic restart, scalar;
    ch_t restart_to, scalar_to;
    flags      = reload_filter;
    restart    = 1'b0;
    scalar     = 1'b0;
    restart_to = restart_channel;
    scalar_to  = scalar_channel;
    foreach (sides[k]) begin
      if (sides[k].when == when) begin
        case (sides[k].kind)
          "reloadf": flags[{sides[k].channel[6:0], sides[k].gen[0]}] = sides[k].value[0];
          "restart": begin
            restart    = 1'b1;
            restart_to = ch_t'(sides[k].channel);
          end
          "scalar": begin
            scalar    = 1'b1;
            scalar_to = ch_t'(sides[k].channel);
          end
          default:   $fatal(1, "cmds.txt: unknown side event '%s'", sides[k].kind);
        endcase
      end
    end
    reload_filter   <= flags;
    restart_valid   <= restart;
    restart_channel <= restart_to;
    scalar_valid    <= scalar;
    scalar_channel  <= scalar_to;
  endtask

  // The item is offered once the engine is ready, which it stays until it takes an item, so the
  // acceptance falls in the cycle of the offer.
  task automatic send_item_timed(input logic [31:0] channel, input logic [31:0] gen,
                                 input logic [31:0] start, input logic [63:0] epoch_time,
                                 input logic [39:0] sums[6], input logic [31:0] samples,
                                 input logic [31:0] periods, input logic [31:0] loaded);
    item_t value;
    value = item_value(channel, gen, start, epoch_time, sums, samples, periods, loaded);
    while (in_flight[value.channel]) @(posedge clk);
    @(negedge clk);
    while (!item_ready) @(negedge clk);
    @(posedge clk);
    drive_sides("before");
    @(posedge clk);
    item_valid <= 1'b1;
    item <= value;
    drive_sides("accept");
    @(posedge clk);
    `YF_CHECK(item_ready, "item taken in the cycle of its offer");
    item_valid <= 1'b0;
    item <= item_t'({$urandom, $urandom, $urandom});
    in_flight[value.channel] = 1'b1;
    accept_cycles.push_back(cycle);
    drive_sides("after");
    @(posedge clk);
    restart_valid <= 1'b0;
    scalar_valid  <= 1'b0;
    sides.delete();
    @(posedge clk);
  endtask

  task automatic wait_drained();
    while (accept_cycles.size() > 0 || event_owed) @(posedge clk);
    // late flags of a thread's last instructions
    repeat (64) @(posedge clk);
  endtask

  task automatic check_cost(int unsigned slots);
    int unsigned count;
    int unsigned worst;
    int unsigned spacing;
    int unsigned base;
    count = take_cycles.size();
    worst = 0;
    base = (count > 48) ? count - 48 : 0;
    for (int k = base + THREADS; k < count; k++) begin
      spacing = take_cycles[k] - take_cycles[k-THREADS];
      if (spacing > worst) worst = spacing;
    end
    $display("cost per update: %0d cycles = 16 * %0d + %0d (results %0d to %0d)", worst, slots,
             int'(worst) - int'(16 * slots), base, count - 1);
    `YF_CHECK(count >= base + 2 * THREADS, "enough results for the cost");
    `YF_CHECK(worst <= 16 * slots + 32, $sformatf("cost %0d above 16 * %0d + 32", worst, slots));
  endtask

  initial begin
    int fd;
    string tag;
    logic [31:0] a, b, c, d, e, f;
    logic [63:0] epoch_time;
    logic [39:0] sums[6];
    logic [31:0] data;

    void'(yf_tb_pkg::seed_from_plusargs());
    void'($value$plusargs("test_dir=%s", test_dir));
    load_expected();

    reg_req         = '0;
    prm_valid       = 1'b0;
    prm             = '0;
    reload_filter   = '0;
    restart_valid   = 1'b0;
    restart_channel = '0;
    scalar_valid    = 1'b0;
    scalar_channel  = '0;
    item_valid      = 1'b0;
    item            = '0;
    res_ready       = 1'b1;
    ev_ready        = 1'b1;
    repeat (5) @(posedge clk);
    `YF_CHECK(!item_ready, "not ready in reset");
    rst_n <= 1'b1;

    fd = $fopen({test_dir, "/cmds.txt"}, "r");
    if (fd == 0) $fatal(1, "no cmds.txt in %s", test_dir);
    forever begin
      void'($fscanf(fd, "%s", tag));
      if (tag == "end") begin
        break;
      end else if (tag == "prm") begin
        void'($fscanf(fd, "%h %h %h %h", a, b, c, d));
        prm_valid <= 1'b1;
        prm <= '{channel: ch_t'(a), bank: b[0], addr: {PRM_UNIT_FILTER, c[7:0]}, data: d};
        @(posedge clk);
        // a write to another unit is ignored
        prm <= '{channel: ch_t'(a), bank: b[0], addr: {PRM_UNIT_LOOP, c[7:0]}, data: ~d};
        @(posedge clk);
        prm_valid <= 1'b0;
        @(posedge clk);
      end else if (tag == "item") begin
        void'($fscanf(fd, "%h %h %h %h", a, b, c, epoch_time));
        for (int k = 0; k < 6; k++) void'($fscanf(fd, "%h", sums[k]));
        void'($fscanf(fd, "%h %h %h", d, e, f));
        if (sides.size() > 0) send_item_timed(a, b, c, epoch_time, sums, d, e, f);
        else send_item(a, b, c, epoch_time, sums, d, e, f);
      end else if (tag == "side") begin
        side_t side;
        void'($fscanf(
            fd, "%s %s %h %h %h", side.when, side.kind, side.channel, side.gen, side.value
        ));
        sides.push_back(side);
      end else if (tag == "reloadf") begin
        void'($fscanf(fd, "%h %h %h", a, b, c));
        reload_filter[{a[6:0], b[0]}] <= c[0];
        @(posedge clk);
      end else if (tag == "restart") begin
        void'($fscanf(fd, "%h", a));
        restart_valid   <= 1'b1;
        restart_channel <= ch_t'(a);
        @(posedge clk);
        restart_valid <= 1'b0;
        @(posedge clk);
      end else if (tag == "scalar") begin
        void'($fscanf(fd, "%h", a));
        scalar_valid   <= 1'b1;
        scalar_channel <= ch_t'(a);
        @(posedge clk);
        scalar_valid <= 1'b0;
        @(posedge clk);
      end else if (tag == "both") begin
        void'($fscanf(fd, "%h %h", a, b));
        restart_valid   <= 1'b1;
        restart_channel <= ch_t'(a);
        scalar_valid    <= 1'b1;
        scalar_channel  <= ch_t'(b);
        @(posedge clk);
        restart_valid <= 1'b0;
        scalar_valid  <= 1'b0;
        @(posedge clk);
      end else if (tag == "wait") begin
        void'($fscanf(fd, "%h", a));
        repeat (a) @(posedge clk);
      end else if (tag == "drain") begin
        wait_drained();
      end else if (tag == "ready") begin
        void'($fscanf(fd, "%h %h", a, b));
        res_percent = a;
        ev_percent  = b;
      end else if (tag == "wreg") begin
        void'($fscanf(fd, "%h %h", a, b));
        reg_write(a[REG_ADDR_W-1:0], b);
      end else if (tag == "rreg") begin
        void'($fscanf(fd, "%h %h", a, b));
        reg_read(a[REG_ADDR_W-1:0], data);
        `YF_CHECK_EQ(data, b, $sformatf("register %03h", a));
      end else if (tag == "rlat") begin
        reg_read(REG_MAX_LATENCY, data);
        `YF_CHECK_EQ(data, observed_max_latency, "MAX_LATENCY against the observed latency");
        $display("max latency %0d cycles", data);
      end else if (tag == "reset") begin
        void'($fscanf(fd, "%h", a));
        rst_n <= 1'b0;
        repeat (a) @(posedge clk);
        `YF_CHECK(!item_ready, "not ready in reset");
        rst_n <= 1'b1;
        in_flight = '0;
        accept_cycles.delete();
        observed_max_latency = 0;
        event_early = 1'b0;
        event_owed = 1'b0;
        reload_filter <= '0;
        // skip the results lost at the reset
        while (next_expected < expected_count && !expected[next_expected].reset_mark) next_expected++;
        // the next item is offered in the first cycle after the reset
        void'($fscanf(fd, "%s", tag));
        if (tag != "item") $fatal(1, "cmds.txt: reset must be followed by an item");
        void'($fscanf(fd, "%h %h %h %h", a, b, c, epoch_time));
        for (int k = 0; k < 6; k++) void'($fscanf(fd, "%h", sums[k]));
        void'($fscanf(fd, "%h %h %h", d, e, f));
        @(negedge clk);
        `YF_CHECK(item_ready, "ready in the first cycle after reset");
        data = cycle;
        send_item(a, b, c, epoch_time, sums, d, e, f);
        `YF_CHECK_EQ(accept_cycles[$], data, "item taken in the first cycle after reset");
      end else if (tag == "cost") begin
        void'($fscanf(fd, "%h", a));
        check_cost(a);
      end else begin
        $fatal(1, "cmds.txt: unknown command '%s'", tag);
      end
    end
    $fclose(fd);

    wait_drained();
    while (next_expected < expected_count && expected[next_expected].reset_mark) next_expected++;
    `YF_CHECK_EQ(next_expected, expected_count, "every expected result received");
    $display("%0d results, %0d events", received, events_seen);
    `YF_FINISH
  end

endmodule
