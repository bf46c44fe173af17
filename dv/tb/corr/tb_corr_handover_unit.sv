// Hand-over unit testbench: random commands, answers and bus words against the derivation rules.
`include "yf_tb_pkg.svh"

module tb_corr_handover_unit;

  import yf_pkg::*;
  import yf_corr_pkg::*;

  localparam logic [11:0] HO_RATIO = 12'h020;
  localparam logic [11:0] HO_IF_SOURCE = 12'h024;
  localparam logic [11:0] HO_IF_TARGET = 12'h028;
  localparam logic [11:0] HO_STATUS = 12'h02C;
  localparam logic [11:0] HO_TRANSFERS = 12'h030;
  localparam logic [11:0] HO_DISARMS = 12'h034;
  localparam logic [11:0] HO_REJECT_RANGE = 12'h038;
  localparam logic [11:0] HO_REJECT_SOURCE = 12'h03C;
  localparam logic [11:0] HO_REJECT_TARGET = 12'h040;
  localparam int DERIVE_LATENCY = 6;  // cycles from the bus to the words

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  rx_time_t window_time = 64'h0000_0001_FFFF_FFF0;
  logic unit_valid = 1'b0;
  cmd_words_t unit_words = '0;
  logic unit_rsp_valid;
  logic unit_rsp_ok;
  logic [7:0] unit_rsp_reason;
  logic reserve_valid;
  ch_t reserve_source;
  ch_t reserve_target;
  logic reserve_rsp_valid = 1'b0;
  logic reserve_rsp_ok = 1'b0;
  logic [7:0] reserve_rsp_reason = '0;
  logic release_valid;
  ch_t release_channel;
  logic watch_armed;
  ch_t watch_source;
  rx_time_t watch_from;
  logic bus_valid = 1'b0;
  ho_bus_t bus = '0;
  logic start_valid;
  ch_t start_target;
  ho_start_t start;
  logic started = 1'b0;
  logic ev_valid;
  event_t ev;
  logic ev_ready = 1'b0;
  reg_req_t reg_req = '0;
  logic [31:0] reg_value;

  always #1 clk = !clk;

  yf_corr_handover u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_window_time       (window_time),
      .i_unit_valid        (unit_valid),
      .i_unit_words        (unit_words),
      .o_unit_rsp_valid    (unit_rsp_valid),
      .o_unit_rsp_ok       (unit_rsp_ok),
      .o_unit_rsp_reason   (unit_rsp_reason),
      .o_reserve_valid     (reserve_valid),
      .o_reserve_source    (reserve_source),
      .o_reserve_target    (reserve_target),
      .i_reserve_rsp_valid (reserve_rsp_valid),
      .i_reserve_rsp_ok    (reserve_rsp_ok),
      .i_reserve_rsp_reason(reserve_rsp_reason),
      .o_release_valid     (release_valid),
      .o_release_channel   (release_channel),
      .o_watch_armed       (watch_armed),
      .o_watch_source      (watch_source),
      .o_watch_from        (watch_from),
      .i_bus_valid         (bus_valid),
      .i_bus               (bus),
      .o_start_valid       (start_valid),
      .o_start_target      (start_target),
      .o_start             (start),
      .i_started           (started),
      .o_ev_valid          (ev_valid),
      .o_ev                (ev),
      .i_ev_ready          (ev_ready),
      .i_reg               (reg_req),
      .o_reg_value         (reg_value)
  );

  `YF_WATCHDOG(clk, 400000)

  // STATE OF THE TESTBENCH
  bit [31:0] ratio = 32'd3207280773;
  bit [31:0] if_source = '0;
  bit [31:0] if_target = '0;
  int transfers = 0;
  int disarms = 0;
  int carries = 0;  // transfers whose low product sum carried into the quotient

  task automatic reg_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata);
    @(negedge clk);
    reg_req = '{req: 1'b1, wr: write, addr: addr, wdata: wdata};
    @(posedge clk);
    rdata = reg_value;
    @(negedge clk);
    reg_req = '0;
  endtask

  // A value from a list of edges, or random.
  localparam bit [31:0] RATE_MAX = 32'd71582788;  // floor(2^32 / 60)
  int refusals = 0;
  int range_count = 1;  // the RANGE reject of the rejects task
  int transfer_count = 0;  // register values, from the last clearing write
  int disarm_count = 0;
  int same_cycle_clears = 0;

  function automatic bit [31:0] pick32();
    case ($urandom_range(7))
      0: return 32'h8000_0000;
      1: return 32'h7FFF_FFFF;
      2: return 32'hFFFF_FFFF;
      3: return 32'h0000_0000;
      default: return $urandom;
    endcase
  endfunction

  // COMMAND
  task automatic command(input int source, input int target, input bit four_ms,
                         input bit [15:0] offset, input bit [63:0] not_before,
                         input bit reserve_ok, input bit [7:0] reserve_reason,
                         output bit ok, output bit [7:0] reason, output bit [63:0] accepted_at);
    @(negedge clk);
    unit_valid = 1'b1;
    unit_words = '0;
    unit_words[0] = {16'd0, 1'b0, 7'(source), OP_HANDOVER};
    unit_words[1] = {23'd0, four_ms, 1'b0, 7'(target)};
    unit_words[2] = not_before[31:0];
    unit_words[3] = not_before[63:32];
    unit_words[4] = {16'($urandom), offset};
    @(negedge clk);
    unit_valid = 1'b0;
    accepted_at = '0;
    if (reserve_valid) begin
      `YF_CHECK_EQ(reserve_source, 7'(source), "reservation source");
      `YF_CHECK_EQ(reserve_target, 7'(target), "reservation target");
      @(negedge clk);
      reserve_rsp_valid = 1'b1;
      reserve_rsp_ok = reserve_ok;
      reserve_rsp_reason = reserve_ok ? 8'h00 : reserve_reason;
      accepted_at = window_time;
      @(negedge clk);
      reserve_rsp_valid = 1'b0;
      reserve_rsp_ok = 1'b0;
      reserve_rsp_reason = '0;
    end
    `YF_CHECK(unit_rsp_valid, "answer to the command");
    ok = unit_rsp_ok;
    reason = unit_rsp_reason;
    @(negedge clk);
    `YF_CHECK(!unit_rsp_valid, "one answer");
  endtask

  task automatic check_event(input int source, input int target, input int outcome,
                             input bit [63:0] epoch_time);
    int guard;
    guard = 0;
    while (!(ev_valid && ev_ready) && guard < 100) begin
      @(negedge clk);
      ev_ready = ($urandom_range(2) == 0);
      guard++;
    end
    `YF_CHECK(ev_valid, "event offered");
    `YF_CHECK_EQ(ev.code, EV_HANDOVER, "event code");
    `YF_CHECK_EQ(ev.channel, 7'(source), "event channel");
    `YF_CHECK_EQ(ev.arg, 16'(outcome), "event argument");
    `YF_CHECK_EQ(ev.time_stamp, epoch_time, "event time");
    `YF_CHECK_EQ(ev.data0, 32'(source), "event source");
    `YF_CHECK_EQ(ev.data1, 32'(target), "event target");
    @(negedge clk);
    ev_ready = 1'b0;
  endtask

  // One accepted hand-over that ends in a transfer or a disarm.
  task automatic one_handover(input bit disarm);
    int source;
    int target;
    bit four_ms;
    bit [15:0] offset;
    bit [63:0] not_before;
    bit [63:0] accepted_at;
    bit [63:0] from;
    bit ok;
    bit [7:0] reason;
    ho_bus_t words;
    logic [31:0] value;
    bit refused;
    bit clear_same;

    source = $urandom_range(127);
    target = $urandom_range(127);
    four_ms = 1'($urandom_range(1));
    offset = 16'($urandom_range(16'h7FFF));
    not_before = window_time + 64'($urandom_range(40)) - 64'd20;
    command(source, target, four_ms, offset, not_before, 1, 0, ok, reason, accepted_at);
    `YF_CHECK(ok, "hand-over accepted");
    `YF_CHECK_EQ(reason, 8'h00, "no reason");

    // earliest transfer time
    repeat (4) @(negedge clk);
    from = (not_before > accepted_at + 8) ? not_before : accepted_at + 8;
    `YF_CHECK(watch_armed, "watching");
    `YF_CHECK_EQ(watch_source, 7'(source), "watched source");
    `YF_CHECK_EQ(watch_from, from, "earliest transfer time");
    reg_access(0, HO_STATUS, '0, value);
    `YF_CHECK_EQ(value, {9'd0, 7'(target), 1'b0, 7'(source), 8'd1}, "status while armed");

    // a second command while armed
    begin
      bit ok2;
      bit [7:0] reason2;
      bit [63:0] unused;
      command($urandom_range(127), $urandom_range(127), 0, 16'h8000, '0, 1, 0, ok2, reason2, unused);
      `YF_CHECK(!ok2, "second hand-over rejected");
      `YF_CHECK_EQ(reason2, REJ_HO_ARMED, "second hand-over reason");
    end

    // the source's epoch
    repeat ($urandom_range(5)) @(negedge clk);
    words.disarm = disarm;
    words.epoch_time = {pick32(), pick32()};
    words.code_frac = pick32();
    // rates up to the limit of 2^32/60 transfer, and faster sources are refused
    case ($urandom_range(9))
      0: words.code_rate = RATE_MAX;
      1: words.code_rate = RATE_MAX + 32'd1;
      2: words.code_rate = pick32();
      default: words.code_rate = $urandom_range(RATE_MAX);
    endcase
    refused = !disarm && words.code_rate > RATE_MAX;
    words.car_freq = pick32();
    words.blk_len = 5'($urandom_range(1, 20));
    words.period = 5'($urandom_range(int'(words.blk_len) - 1));
    words.block = 3'($urandom_range(4));
    bus_valid = 1'b1;
    bus = words;

    // Now and then the counter of this outcome is cleared in the same cycle, and keeps the count.
    clear_same = $urandom_range(5) == 0;
    if (clear_same) begin
      reg_req = '{req: 1'b1, wr: 1'b1, wdata: $urandom,
                  addr: disarm ? HO_DISARMS : refused ? HO_REJECT_RANGE : HO_TRANSFERS};
      if (disarm) disarm_count = 0;
      else if (refused) range_count = 0;
      else transfer_count = 0;
      same_cycle_clears++;
    end
    @(negedge clk);
    reg_req = '0;
    bus_valid = 1'b0;
    bus = ho_bus_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});

    if (disarm || refused) begin
      `YF_CHECK(release_valid, "release with the disarm or refusal");
      `YF_CHECK_EQ(release_channel, 7'(target), "released target");
      @(negedge clk);
      `YF_CHECK(!release_valid, "one release");
      `YF_CHECK(!start_valid, "no start after a disarm or refusal");
      if (disarm) begin
        disarms++;
        disarm_count++;
      end else begin
        refusals++;
        range_count++;
      end
    end else begin
      bit [31:0] frac;
      bit [31:0] rate;
      bit [31:0] freq;
      int step;
      longint d;
      longint q;
      bit [32:0] low;
      int waited;

      d = longint'($signed(words.car_freq - if_source));
      q = (d * longint'({32'd0, ratio})) >>> 32;
      // coverage only: does the low half of the product carry into bit 32
      begin
        longint low_product;
        longint mid_product;
        low_product = longint'(d[15:0]) * longint'(ratio[15:0]);
        mid_product = longint'($signed(d[31:16])) * longint'(ratio[15:0]) +
            longint'(d[15:0]) * longint'(ratio[31:16]);
        low = 33'(low_product) + 33'((mid_product & 64'hFFFF) << 16);
        if (low[32]) carries++;
      end
      frac = 32'(64'd10 * (64'(words.code_frac) + 64'd2 * 64'(words.code_rate)) + (64'(offset) << 16));
      rate = 32'(64'd10 * 64'(words.code_rate));
      freq = 32'(64'(if_target) + 64'(q));
      step = (int'(words.block) * int'(words.blk_len) + int'(words.period)) * (four_ms ? 4 : 1);

      waited = 1;
      while (!start_valid && waited < 20) begin
        @(negedge clk);
        waited++;
      end
      `YF_CHECK(waited <= DERIVE_LATENCY, $sformatf("words within six cycles (%0d)", waited));
      `YF_CHECK_EQ(start_target, 7'(target), "start target");
      `YF_CHECK_EQ(start.slot, 3'(target), "start slot");
      `YF_CHECK_EQ(start.start_time, words.epoch_time + 64'd2, "start time");
      `YF_CHECK_EQ(start.code_frac, frac, "target chip fraction");
      `YF_CHECK_EQ(start.code_rate, rate, "target code rate");
      `YF_CHECK_EQ(start.car_freq, freq, "target carrier word");
      `YF_CHECK_EQ(start.sec_step, 9'(step), "secondary step");
      repeat ($urandom_range(8)) begin
        @(negedge clk);
        `YF_CHECK(start_valid, "words held until the start");
      end
      started = 1'b1;
      @(negedge clk);
      started = 1'b0;
      `YF_CHECK(!start_valid, "words dropped after the start");
      transfers++;
      transfer_count++;
    end
    check_event(source, target, disarm ? 1 : refused ? 2 : 0, words.epoch_time);
    @(negedge clk);
    reg_access(0, HO_STATUS, '0, value);
    `YF_CHECK_EQ(value[0], 1'b0, "idle after the event");
  endtask

  task automatic rejects();
    bit ok;
    bit [7:0] reason;
    bit [63:0] unused;
    logic [31:0] value;
    command(3, 4, 0, 16'h8000, '0, 1, 0, ok, reason, unused);
    `YF_CHECK(!ok && reason == REJ_RANGE, "half a chip of offset rejected with RANGE");
    `YF_CHECK(!reserve_valid, "no reservation after RANGE");
    command(5, 6, 0, 16'h0001, '0, 0, REJ_HO_SOURCE, ok, reason, unused);
    `YF_CHECK(!ok && reason == REJ_HO_SOURCE, "HO_SOURCE passed on");
    command(5, 6, 0, 16'h0001, '0, 0, REJ_HO_TARGET, ok, reason, unused);
    `YF_CHECK(!ok && reason == REJ_HO_TARGET, "HO_TARGET passed on");
    command(5, 6, 0, 16'h0001, '0, 0, REJ_BUSY, ok, reason, unused);
    `YF_CHECK(!ok && reason == REJ_BUSY, "BUSY passed on");
    reg_access(0, HO_STATUS, '0, value);
    `YF_CHECK_EQ(value, {9'd0, 7'd6, 1'b0, 7'd5, 8'd0}, "status after rejects");
  endtask

  initial begin
    logic [31:0] value;
    void'(yf_tb_pkg::seed_from_plusargs());
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    reg_access(0, HO_RATIO, '0, value);
    `YF_CHECK_EQ(value, 32'd3207280773, "HO_RATIO reset");
    reg_access(0, HO_STATUS, '0, value);
    `YF_CHECK_EQ(value, 32'd0, "HO_STATUS reset");
    rejects();

    for (int round = 0; round < 400; round++) begin
      if (round % 4 == 1) begin
        ratio = pick32();
        if_source = pick32();
        if_target = pick32();
        reg_access(1, HO_RATIO, ratio, value);
        reg_access(1, HO_IF_SOURCE, if_source, value);
        reg_access(1, HO_IF_TARGET, if_target, value);
        reg_access(0, HO_IF_TARGET, '0, value);
        `YF_CHECK_EQ(value, if_target, "IF_T read back");
      end
      // the window time crosses a 32-bit boundary early on
      window_time = window_time + 64'($urandom_range(3));
      one_handover($urandom_range(4) == 0);
    end

    reg_access(0, HO_TRANSFERS, '0, value);
    `YF_CHECK_EQ(value, 32'(transfer_count), "transfer count");
    reg_access(0, HO_DISARMS, '0, value);
    `YF_CHECK_EQ(value, 32'(disarm_count), "disarm count");
    reg_access(0, HO_REJECT_RANGE, '0, value);
    `YF_CHECK_EQ(value, 32'(range_count), "range count, commands and refusals");
    reg_access(0, HO_REJECT_SOURCE, '0, value);
    `YF_CHECK_EQ(value, 32'd1, "source reject count");
    reg_access(0, HO_REJECT_TARGET, '0, value);
    `YF_CHECK_EQ(value, 32'd1, "target reject count");
    `YF_CHECK(refusals >= 20, "refusals seen");
    `YF_CHECK(same_cycle_clears >= 30, "clearing writes in the counting cycle");
    reg_access(1, HO_TRANSFERS, '0, value);
    reg_access(0, HO_TRANSFERS, '0, value);
    `YF_CHECK_EQ(value, 32'd0, "transfer count cleared by a write");
    $display("%0d transfers, %0d with a carry into the quotient, %0d disarms, %0d refusals",
             transfers, carries, disarms, refusals);
    `YF_CHECK(carries >= 20 && transfers - carries >= 20, "both carry outcomes seen");
    `YF_FINISH
  end

endmodule
