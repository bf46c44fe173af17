// Loop-unit testbench driven by vectors from the reference model.
`include "yf_tb_pkg.svh"

module tb_yf_loop_unit;
  import yf_pkg::*;

  parameter int unsigned ACC_WIDTH = 24;

  localparam int unsigned MAX_RESULTS = 4096;
  localparam int unsigned SPACING = 16;

  logic                 clk = 1'b0;
  logic                 rst_n = 1'b0;
  reg_req_t             reg_req;
  logic         [ 31:0] reg_rdata;
  logic                 prm_valid;
  prm_write_t           prm;
  logic                 req_valid;
  item_t                req;
  logic                 req_ready;
  logic                 res_valid;
  item_t                res_item;
  loop_result_t         res;
  logic                 res_ready;
  logic         [255:0] reload_loop;  // bit 2c+g: channel c, generation g
  logic                 ev_valid;
  event_t               ev;
  logic                 ev_ready;

  always #1 clk = ~clk;

  `YF_WATCHDOG(clk, 200000)

  yf_loop_unit #(
      .ACC_WIDTH(ACC_WIDTH)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_reg(reg_req),
      .o_reg_rdata(reg_rdata),
      .i_prm_valid(prm_valid),
      .i_prm(prm),
      .i_req_valid(req_valid),
      .i_req(req),
      .o_req_ready(req_ready),
      .o_res_valid(res_valid),
      .o_res_item(res_item),
      .o_res(res),
      .i_res_ready(res_ready),
      .i_reload_loop(reload_loop),
      .o_ev_valid(ev_valid),
      .o_ev(ev),
      .i_ev_ready(ev_ready)
  );

  // EXPECTED VALUES
  loop_result_t expected                 [MAX_RESULTS];
  ch_t          expected_channel         [MAX_RESULTS];
  rx_time_t     expected_time            [MAX_RESULTS];
  loop_result_t actual                   [MAX_RESULTS];
  event_t       expected_event           [MAX_RESULTS];
  int           float_index              [          $];
  int           float_field              [          $];
  longint       float_value              [          $];
  longint       float_tolerance          [          $];
  int unsigned  expected_count = 0;
  int unsigned  event_count = 0;
  int unsigned  result_count = 0;
  int unsigned  seen_events = 0;
  int unsigned  requests = 0;
  item_t        sent                     [          $];
  string        test_dir = ".";
  int unsigned  stall_percent = 0;
  bit           check_spacing = 1'b1;
  bit           registers_written = 1'b0;
  int unsigned  requests_at_reset = 0;  // counters restart at a reset
  int unsigned  events_at_reset = 0;
  longint       last_prm_edge = -10;  // rising edge that took the latest parameter write
  int unsigned  next_cycle_requests = 0;  // requests taken in the cycle after a parameter write
  int           next_cycle_expected = -1;

  task automatic load_expected();
    int fd;
    string tag;
    int unsigned index, phase, code_err, closure, pll, fll, cn0, metric, k, atten, changed, channel;
    longint unsigned freq, car, code_corr, epoch, arg, data0, data1;
    longint value, tolerance;
    fd = $fopen({test_dir, "/expect.txt"}, "r");
    if (fd == 0) $fatal(1, "no expect.txt in %s", test_dir);
    forever begin
      void'($fscanf(fd, "%s", tag));
      if (tag == "E") break;
      if (tag == "X") begin
        void'($fscanf(
            fd,
            "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
            index,
            phase,
            freq,
            code_err,
            car,
            code_corr,
            closure,
            pll,
            fll,
            cn0,
            metric,
            k,
            atten,
            changed,
            channel,
            epoch
        ));
        expected[index]              = '0;
        expected[index].phase_err    = 16'(phase);
        expected[index].freq_err     = 32'(freq);
        expected[index].code_err     = 16'(code_err);
        expected[index].car_corr     = 32'(car);
        expected[index].code_corr    = 32'(code_corr);
        expected[index].closure      = closure_e'(closure);
        expected[index].pll_lock     = pll[0];
        expected[index].fll_lock     = fll[0];
        expected[index].cn0          = 16'(cn0);
        expected[index].lock_metric  = 16'(metric);
        expected[index].false_k      = 8'(k);
        expected[index].false_atten  = 16'(atten);
        expected[index].lock_changed = changed[0];
        expected_channel[index]      = ch_t'(channel);
        expected_time[index]         = epoch;
        expected_count++;
      end else if (tag == "F") begin
        void'($fscanf(fd, "%d %d %d %d", index, closure, value, tolerance));
        float_index.push_back(int'(index));
        float_field.push_back(int'(closure));
        float_value.push_back(value);
        float_tolerance.push_back(tolerance);
      end else if (tag == "N") begin
        void'($fscanf(fd, "%d", next_cycle_expected));
      end else if (tag == "V") begin
        void'($fscanf(fd, "%h %h %h %h %h", channel, arg, epoch, data0, data1));
        expected_event[event_count]            = '0;
        expected_event[event_count].code       = EV_LOCK;
        expected_event[event_count].channel    = ch_t'(channel);
        expected_event[event_count].arg        = 16'(arg);
        expected_event[event_count].time_stamp = epoch;
        expected_event[event_count].data0      = 32'(data0);
        expected_event[event_count].data1      = 32'(data1);
        event_count++;
      end else begin
        $fatal(1, "unknown line %s in expect.txt", tag);
      end
    end
    $fclose(fd);
  endtask

  // STIMULUS
  task automatic run_stimulus();
    int fd;
    string tag;
    int unsigned channel, bank, word, gen, start, reload, gap;
    longint unsigned data, epoch;
    logic [39:0] sums[10];
    longint last_accept = -1;
    fd = $fopen({test_dir, "/stim.txt"}, "r");
    if (fd == 0) $fatal(1, "no stim.txt in %s", test_dir);
    forever begin
      void'($fscanf(fd, "%s", tag));
      if (tag == "E") break;
      if (tag == "P") begin
        void'($fscanf(fd, "%h %h %h %h", channel, bank, word, data));
        @(negedge clk);
        req_valid   = 1'b0;
        prm_valid   = 1'b1;
        prm.channel = ch_t'(channel);
        prm.bank    = bank[0];
        prm.addr    = {PRM_UNIT_LOOP, 8'(word)};
        prm.data    = 32'(data);
        last_prm_edge = $time + 1;
        last_accept = -1;
      end else if (tag == "K") begin
        void'($fscanf(fd, "%h %h %h", channel, bank, data));
        @(negedge clk);
        req_valid   = 1'b0;
        prm_valid   = 1'b1;
        prm.channel = ch_t'(channel);
        prm.bank    = bank[0];
        prm.addr    = {PRM_UNIT_FILTER, 8'h00};
        prm.data    = 32'(data);
        last_prm_edge = $time + 1;
        last_accept = -1;
      end else if (tag == "R") begin
        item_t item;
        void'($fscanf(fd, "%h %h %h %h %h %h", channel, gen, start, reload, epoch, gap));
        for (int j = 0; j < 10; j++) void'($fscanf(fd, "%h", sums[j]));
        @(negedge clk);
        prm_valid = 1'b0;
        req_valid = 1'b0;
        repeat (gap) @(negedge clk);
        item                     = '0;
        item.channel             = ch_t'(channel);
        item.gen                 = gen[0];
        item.kind                = ITEM_UPDATE;
        item.dflags.start        = start[0];
        item.dflags.interval_end = 1'b1;
        item.seq                 = seq_t'(requests);
        item.epoch_time          = epoch;
        item.car_freq            = $urandom;
        item.samples             = 24'd75000;
        item.periods             = 7'd1;
        item.sums[CORR_P].i      = sums[0];
        item.sums[CORR_P].q      = sums[1];
        item.sums[CORR_E].i      = sums[2];
        item.sums[CORR_E].q      = sums[3];
        item.sums[CORR_L].i      = sums[4];
        item.sums[CORR_L].q      = sums[5];
        item.sums[CORR_N].i      = sums[6];
        item.sums[CORR_N].q      = sums[7];
        item.sums[CORR_VE].i     = 40'($urandom);
        item.sums[CORR_VL].q     = 40'($urandom);
        item.fll_cross           = sums[8];
        item.fll_dot             = sums[9];
        req_valid                = 1'b1;
        req                      = item;
        // The other generation holds the flags of another commit, here the opposite ones, so
        // that a read of the wrong bit shows.
        reload_loop[2*channel+gen[0]]  = reload[0];
        reload_loop[2*channel+!gen[0]] = !reload[0];
        do @(posedge clk); while (!req_ready);
        sent.push_back(item);
        if (gap == 0 && last_accept >= 0 && check_spacing) begin
          `YF_CHECK_EQ(longint'($time / 2) - last_accept, longint'(SPACING), "request spacing");
        end
        last_accept = $time / 2;
        if ($time == last_prm_edge + 2) next_cycle_requests++;
        requests++;
      end else if (tag == "W" || tag == "Q") begin
        logic [31:0] value;
        void'($fscanf(fd, "%h %h", word, data));
        @(negedge clk);
        prm_valid = 1'b0;
        req_valid = 1'b0;
        while (result_count < requests) @(negedge clk);
        repeat (4) @(negedge clk);
        if (tag == "W") begin
          reg_write(12'(word), 32'(data));
          registers_written = 1'b1;
        end else begin
          reg_read(12'(word), value);
          `YF_CHECK_EQ(value, 32'(data), $sformatf("register 'h%03h", word));
        end
        last_accept = -1;
      end else if (tag == "D") begin
        @(negedge clk);
        prm_valid = 1'b0;
        req_valid = 1'b0;
        while (result_count < requests) @(negedge clk);
        last_accept = -1;
      end else if (tag == "Z") begin
        int unsigned events_before;
        void'($fscanf(fd, "%h", events_before));
        @(negedge clk);
        prm_valid = 1'b0;
        req_valid = 1'b0;
        while (result_count < requests || seen_events < events_before) @(negedge clk);
        repeat (4) @(negedge clk);
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        requests_at_reset = requests;
        events_at_reset = seen_events;
        last_accept = -1;
      end else begin
        $fatal(1, "unknown line %s in stim.txt", tag);
      end
    end
    $fclose(fd);
    @(negedge clk);
    prm_valid = 1'b0;
    req_valid = 1'b0;
  endtask

  // RESULTS
  always @(posedge clk) begin
    if (rst_n && res_valid && res_ready) begin
      item_t item;
      if (result_count >= expected_count || sent.size() == 0) begin
        `YF_CHECK(0, "result without a request");
      end else begin
        item = sent.pop_front();
        `YF_CHECK(res_item === item, $sformatf("result %0d item passed through", result_count));
        `YF_CHECK_EQ(res_item.channel, expected_channel[result_count], "result channel");
        `YF_CHECK_EQ(res_item.epoch_time, expected_time[result_count], "result epoch time");
        `YF_CHECK_EQ(res, expected[result_count], $sformatf(
                     "result %0d ch %0d", result_count, res_item.channel));
        actual[result_count] = res;
      end
      result_count++;
    end
    if (rst_n && ev_valid && ev_ready) begin
      if (seen_events >= event_count) begin
        `YF_CHECK(0, "unexpected event");
      end else begin
        `YF_CHECK_EQ(ev, expected_event[seen_events], $sformatf("event %0d", seen_events));
      end
      seen_events++;
    end
  end

  always @(negedge clk) begin
    res_ready = ($urandom_range(99) >= stall_percent);
    ev_ready  = ($urandom_range(99) >= stall_percent);
  end

  // COVER POINTS
  logic [15:0] two_t_written[128];

  always @(posedge clk) begin
    if (prm_valid && prm.addr == {PRM_UNIT_LOOP, 8'(yf_loop_pkg::W_FALSE_CFG)}) begin
      two_t_written[prm.channel] <= prm.data[15:0];
    end
  end

  // 2T = 40 ms is 2621 in units of 2^-16 s, and 25 Hz is then the first false-lock multiple
  c_loop_false_lock_25hz_20ms :
  cover property (@(posedge clk) rst_n && res_valid && res_ready &&
                  two_t_written[res_item.channel] == 16'd2621 &&
                  (res.false_k == 8'sd1 || res.false_k == -8'sd1));

  // FLOAT CHECKS
  function automatic longint field_value(loop_result_t r, int field);
    case (field)
      0: return longint'(signed'(r.phase_err));
      1: return longint'(signed'(r.freq_err));
      2: return longint'(signed'(r.code_err));
      3: return longint'(r.cn0);
      4: return longint'(signed'(r.car_corr));
      5: return longint'(signed'(r.code_corr));
      default: return longint'(r.false_atten);
    endcase
  endfunction

  task automatic float_checks();
    for (int j = 0; j < float_index.size(); j++) begin
      longint value = field_value(actual[float_index[j]], float_field[j]);
      longint error = value - float_value[j];
      if (error < 0) error = -error;
      `YF_CHECK(error <= float_tolerance[j], $sformatf(
                "float check %0d: result %0d field %0d is %0d, expected %0d within %0d",
                j,
                float_index[j],
                float_field[j],
                value,
                float_value[j],
                float_tolerance[j]
                ));
    end
  endtask

  // REGISTERS
  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    @(negedge clk);
    reg_req.req  = 1'b1;
    reg_req.wr   = 1'b0;
    reg_req.addr = addr;
    @(negedge clk);
    reg_req.req = 1'b0;
    data = reg_rdata;
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    @(negedge clk);
    reg_req.req   = 1'b1;
    reg_req.wr    = 1'b1;
    reg_req.addr  = addr;
    reg_req.wdata = data;
    @(negedge clk);
    reg_req = '0;
  endtask

  // MAIN
  initial begin
    logic [31:0] value;
    void'(yf_tb_pkg::seed_from_plusargs());
    void'($value$plusargs("test_dir=%s", test_dir));
    void'($value$plusargs("stall=%d", stall_percent));
    check_spacing = stall_percent == 0;
    reg_req       = '0;
    prm_valid     = 1'b0;
    prm           = '0;
    req_valid     = 1'b0;
    req           = '0;
    reload_loop   = '0;
    load_expected();
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    run_stimulus();
    for (int wait_cycles = 0; wait_cycles < 100000; wait_cycles++) begin
      if (result_count >= expected_count && seen_events >= event_count) break;
      @(posedge clk);
    end
    repeat (200) @(posedge clk);
    `YF_CHECK_EQ(result_count, expected_count, "result count");
    `YF_CHECK_EQ(seen_events, event_count, "event count");
    float_checks();
    if (next_cycle_expected >= 0) begin
      `YF_CHECK_EQ(next_cycle_requests, next_cycle_expected,
                   "requests taken in the cycle after a parameter write");
    end
    if (!registers_written) begin
      reg_read(12'h004, value);
      `YF_CHECK_EQ(value, requests - requests_at_reset, "LOOP_REQUESTS");
      reg_read(12'h008, value);
      `YF_CHECK_EQ(value, event_count - events_at_reset, "LOOP_LOCK_EVENTS");
    end
    $display("loop unit: %0d requests, %0d results, %0d events, %0d float checks", requests,
             result_count, seen_events, float_index.size());
    if (next_cycle_expected >= 0) begin
      $display("%0d requests taken in the cycle after a parameter write", next_cycle_requests);
    end
    `YF_FINISH
  end

endmodule
