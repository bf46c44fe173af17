// Top-level testbench: plays sample files into the block and checks its records against the model.
`include "yf_tb_pkg.svh"

module tb_top #(
  parameter int NUM_LANES = 2,
  parameter int MAX_M = 5,
  parameter int ACC_WIDTH = 24,
  parameter int WATCHDOG_CYCLES = 60_000_000
);
  import tb_top_pkg::*;

  localparam int unsigned MAX_RUNS = 6;
  localparam int unsigned DRAIN_INTERVAL = 4096;
  localparam int unsigned POST_QUIET = 16;  // windows kept free of drains before a post
  localparam int unsigned SETTLE_CYCLES = 20000;
  localparam int unsigned VARIANT_CLASSES[3] = '{0, 1, 4};

  logic clk = 1'b0;
  logic rst_n;
  logic reset_drive = 1'b1;
  logic irq;
  logic pps;
  logic time_mark;

  always #(CLOCK_PERIOD / 2) clk = ~clk;

  // The run steps drive reset_drive, and rst_n follows it within the time step. Verilator
  // evaluates all logic that reads a signal written by a process with delays or waits at every
  // time step, and the design's reset reaches thousands of lines of combinational logic.
  always @(reset_drive) rst_n <= reset_drive;

  tb_stream_if l1_if (
    .clk  (clk),
    .rst_n(rst_n)
  );
  tb_stream_if l5_if (
    .clk  (clk),
    .rst_n(rst_n)
  );
  tb_axil_if s_if (
    .clk  (clk),
    .rst_n(rst_n)
  );
  tb_axi_if m_if (
    .clk  (clk),
    .rst_n(rst_n)
  );

  // DUT
  yf_top #(
    .NUM_LANES(NUM_LANES),
    .MAX_M    (MAX_M),
    .ACC_WIDTH(ACC_WIDTH)
  ) dut (
    .i_clk       (clk),
    .i_rst_n     (rst_n),
    .i_l1_tvalid (l1_if.tvalid),
    .o_l1_tready (l1_if.tready),
    .i_l1_tdata  (l1_if.tdata),
    .i_l5_tvalid (l5_if.tvalid),
    .o_l5_tready (l5_if.tready),
    .i_l5_tdata  (l5_if.tdata),
    .i_s_awaddr  (s_if.awaddr),
    .i_s_awprot  (s_if.awprot),
    .i_s_awvalid (s_if.awvalid),
    .o_s_awready (s_if.awready),
    .i_s_wdata   (s_if.wdata),
    .i_s_wstrb   (s_if.wstrb),
    .i_s_wvalid  (s_if.wvalid),
    .o_s_wready  (s_if.wready),
    .o_s_bresp   (s_if.bresp),
    .o_s_bvalid  (s_if.bvalid),
    .i_s_bready  (s_if.bready),
    .i_s_araddr  (s_if.araddr),
    .i_s_arprot  (s_if.arprot),
    .i_s_arvalid (s_if.arvalid),
    .o_s_arready (s_if.arready),
    .o_s_rdata   (s_if.rdata),
    .o_s_rresp   (s_if.rresp),
    .o_s_rvalid  (s_if.rvalid),
    .i_s_rready  (s_if.rready),
    .o_m_awid    (m_if.awid),
    .o_m_awaddr  (m_if.awaddr),
    .o_m_awlen   (m_if.awlen),
    .o_m_awsize  (m_if.awsize),
    .o_m_awburst (m_if.awburst),
    .o_m_awcache (m_if.awcache),
    .o_m_awprot  (m_if.awprot),
    .o_m_awvalid (m_if.awvalid),
    .i_m_awready (m_if.awready),
    .o_m_wdata   (m_if.wdata),
    .o_m_wstrb   (m_if.wstrb),
    .o_m_wlast   (m_if.wlast),
    .o_m_wvalid  (m_if.wvalid),
    .i_m_wready  (m_if.wready),
    .i_m_bid     (m_if.bid),
    .i_m_bresp   (m_if.bresp),
    .i_m_bvalid  (m_if.bvalid),
    .o_m_bready  (m_if.bready),
    .o_m_arid    (m_if.arid),
    .o_m_araddr  (m_if.araddr),
    .o_m_arlen   (m_if.arlen),
    .o_m_arsize  (m_if.arsize),
    .o_m_arburst (m_if.arburst),
    .o_m_arcache (m_if.arcache),
    .o_m_arprot  (m_if.arprot),
    .o_m_arvalid (m_if.arvalid),
    .i_m_arready (m_if.arready),
    .i_m_rid     (m_if.rid),
    .i_m_rdata   (m_if.rdata),
    .i_m_rresp   (m_if.rresp),
    .i_m_rlast   (m_if.rlast),
    .i_m_rvalid  (m_if.rvalid),
    .o_m_rready  (m_if.rready),
    .o_irq       (irq),
    .o_pps       (pps),
    .i_time_mark (time_mark)
  );

  `YF_WATCHDOG(clk, WATCHDOG_CYCLES)

  // COMPONENTS
  stream_player l1_player;
  stream_player l5_player;
  axil_driver axil;
  axi_memory memory;
  host_model host;
  record_checker checkers[MAX_RUNS];

  string dir;
  int unsigned seed;
  int unsigned stall_percent;
  int unsigned b_stall_percent;
  int unsigned gap_percent;
  int unsigned runs;

  // RESET RULES
  // Outputs are checked from the second edge of a reset on, because a synchronous reset
  // acts at the first edge.
  int unsigned reset_cycles;
  int unsigned reset_violations;
  int unsigned reset_checked;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      reset_cycles <= reset_cycles + 1;
      if (reset_cycles >= 1) begin
        reset_checked <= reset_checked + 1;
        if (l1_if.tready !== 1'b0 || l5_if.tready !== 1'b0 || s_if.awready !== 1'b0
            || s_if.wready !== 1'b0 || s_if.arready !== 1'b0 || s_if.bvalid !== 1'b0
            || s_if.rvalid !== 1'b0 || m_if.awvalid !== 1'b0 || m_if.wvalid !== 1'b0
            || m_if.arvalid !== 1'b0 || irq !== 1'b0 || pps !== 1'b0) begin
          reset_violations <= reset_violations + 1;
        end
      end
    end else begin
      reset_cycles <= 0;
    end
  end

  // RUN CONFIGURATION
  int unsigned windows;
  int unsigned reset_at;
  int unsigned reset_on;
  int unsigned hold_from;
  int unsigned hold_to;
  int unsigned dump_hold_lane[$];
  int unsigned dump_hold_from[$];
  int unsigned dump_hold_to[$];
  int unsigned first_cycle_access;
  int unsigned read_error_command;
  int unsigned write_error_record;
  int unsigned ring_full_class;
  int unsigned ring_full_rd;
  int unsigned expect_overflow[NUM_CLASSES];
  int unsigned touched_mask;
  int unsigned compare;
  int unsigned compare_events;  // channels whose CMD_REJECT events the pair must share
  bit steady_posts;
  int unsigned check_addr[$];
  int unsigned check_data[$];
  int unsigned range_addr[$];  // registers read at the end that may lie in a span
  int unsigned range_low[$];
  int unsigned range_high[$];
  int unsigned setup_addr[$];
  int unsigned setup_data[$];
  int unsigned acq_channel;  // channel started from the search's record, '1 for none
  int unsigned acq_modulus;
  int unsigned acq_step;
  int unsigned acq_period;
  int unsigned acq_lead;
  int unsigned acq_bin_hertz[$];
  int unsigned acq_bin_car[$];
  int unsigned acq_bin_code[$];
  logic [31:0] acq_setup[$][CMD_WORDS];
  bit acq_posting;
  int unsigned acq_posted_window;
  int unsigned timed_window[$];  // register writes made once a window has been played
  int unsigned timed_addr[$];
  int unsigned timed_data[$];
  logic [31:0] commands[$][CMD_WORDS];
  int unsigned command_windows[$];

  // MEMORY
  axi_sample_t memory_bus;
  axi_drive_t memory_drive;

  always @(posedge clk) begin
    if (memory != null) begin
      memory_bus = '{rst_n: rst_n, awid: m_if.awid, awaddr: m_if.awaddr, awlen: m_if.awlen,
                     awsize: m_if.awsize, awburst: m_if.awburst, awvalid: m_if.awvalid,
                     awready: m_if.awready, wdata: m_if.wdata, wstrb: m_if.wstrb,
                     wlast: m_if.wlast, wvalid: m_if.wvalid, wready: m_if.wready,
                     bvalid: m_if.bvalid, bready: m_if.bready, arid: m_if.arid,
                     araddr: m_if.araddr, arlen: m_if.arlen, arvalid: m_if.arvalid,
                     arready: m_if.arready, rvalid: m_if.rvalid, rready: m_if.rready};
      memory_drive = '{awready: m_if.awready, wready: m_if.wready, bvalid: m_if.bvalid,
                       bid: m_if.bid, bresp: m_if.bresp, arready: m_if.arready,
                       rvalid: m_if.rvalid, rid: m_if.rid, rdata: m_if.rdata,
                       rresp: m_if.rresp, rlast: m_if.rlast};
      memory_drive = memory.step(memory_bus, memory_drive);
      m_if.awready <= memory_drive.awready;
      m_if.wready <= memory_drive.wready;
      m_if.bvalid <= memory_drive.bvalid;
      m_if.bid <= memory_drive.bid;
      m_if.bresp <= memory_drive.bresp;
      m_if.arready <= memory_drive.arready;
      m_if.rvalid <= memory_drive.rvalid;
      m_if.rid <= memory_drive.rid;
      m_if.rdata <= memory_drive.rdata;
      m_if.rresp <= memory_drive.rresp;
      m_if.rlast <= memory_drive.rlast;
    end
  end

  `include "tb_top_rules.svh"
  `include "tb_top_load.svh"
  `include "tb_top_timing.svh"
  `include "tb_top_hold.svh"

  function automatic void read_config(int unsigned run);
    int fd;
    string key;
    int unsigned value;
    int unsigned k;
    int unsigned window;
    int unsigned lane;
    windows = 0;
    reset_at = 0;
    reset_on = RESET_ANY;
    hold_from = 0;
    hold_to = 0;
    dump_hold_lane.delete();
    dump_hold_from.delete();
    dump_hold_to.delete();
    first_cycle_access = 0;
    read_error_command = '1;
    write_error_record = '1;
    ring_full_class = '1;
    ring_full_rd = 0;
    touched_mask = 0;
    compare = 0;
    compare_events = 0;
    steady_posts = 0;
    check_addr.delete();
    check_data.delete();
    range_addr.delete();
    range_low.delete();
    range_high.delete();
    setup_addr.delete();
    setup_data.delete();
    timed_window.delete();
    acq_channel = '1;
    acq_bin_hertz.delete();
    acq_bin_car.delete();
    acq_bin_code.delete();
    acq_posting = 0;
    acq_posted_window = 0;
    timed_addr.delete();
    timed_data.delete();
    foreach (expect_overflow[i]) expect_overflow[i] = '1;
    rules_defaults();
    load_defaults();
    timing_defaults();
    hold_defaults();
    fd = $fopen($sformatf("%s/config_%0d.txt", dir, run), "r");
    `YF_CHECK(fd != 0, $sformatf("config_%0d.txt missing", run));
    if (fd == 0) return;
    while ($fscanf(fd, "%s %d", key, value) == 2) begin
      case (key)
        "windows": windows = value;
        "reset_at": reset_at = value;
        "reset_on": reset_on = value;
        "hold_update": begin
          void'($fscanf(fd, "%d", k));
          hold_from = value;
          hold_to = k;
        end
        "hold_dumps": begin
          void'($fscanf(fd, "%d %d %d", lane, k, window));
          dump_hold_lane.push_back(lane);
          dump_hold_from.push_back(k);
          dump_hold_to.push_back(window);
        end
        "first_cycle_access": first_cycle_access = value;
        "read_error_command": read_error_command = value;
        "write_error_record": write_error_record = value;
        "ring_full_class": ring_full_class = value;
        "ring_full_rd": ring_full_rd = value;
        "touched_mask": touched_mask = value;
        "compare": compare = value;
        "compare_events": compare_events = value;
        "steady_posts": steady_posts = value != 0;
        "expect_reg": begin
          void'($fscanf(fd, "%d", k));
          check_addr.push_back(value);
          check_data.push_back(k);
        end
        "expect_reg_range": begin
          void'($fscanf(fd, "%d %d", k, window));
          range_addr.push_back(value);
          range_low.push_back(k);
          range_high.push_back(window);
        end
        "expect_overflow": begin
          void'($fscanf(fd, "%d", k));
          expect_overflow[value] = k;
        end
        "acq_channel": acq_channel = value;
        "acq_rule": begin
          acq_modulus = value;
          void'($fscanf(fd, "%d %d %d", acq_step, acq_period, acq_lead));
        end
        "acq_bin": begin
          void'($fscanf(fd, "%d %d", k, window));
          acq_bin_hertz.push_back(value);
          acq_bin_car.push_back(k);
          acq_bin_code.push_back(window);
        end
        "write_at": begin
          void'($fscanf(fd, "%d %d", k, window));
          timed_window.push_back(value);
          timed_addr.push_back(k);
          timed_data.push_back(window);
        end
        "write": begin
          void'($fscanf(fd, "%d", k));
          setup_addr.push_back(value);
          setup_data.push_back(k);
        end
        default: begin
          if (!rules_config(key, value, fd) && !load_config(key, value)
              && !timing_config(key, value, fd) && !hold_config(key, value, fd)) begin
            `YF_CHECK(0, {"unknown config key ", key});
          end
        end
      endcase
    end
    `YF_CHECK($feof(fd), $sformatf("config_%0d.txt read to its end", run));
    $fclose(fd);
  endfunction

  function automatic void read_acq_setup(int unsigned run);
    int fd;
    logic [31:0] words[CMD_WORDS];
    acq_setup.delete();
    if (acq_channel == '1) return;
    fd = $fopen($sformatf("%s/acq_cmds_%0d.txt", dir, run), "r");
    `YF_CHECK(fd != 0, $sformatf("acq_cmds_%0d.txt missing", run));
    if (fd == 0) return;
    while ($fscanf(fd, "%h", words[0]) == 1) begin
      for (int i = 1; i < CMD_WORDS; i++) void'($fscanf(fd, "%h", words[i]));
      acq_setup.push_back(words);
    end
    $fclose(fd);
  endfunction

  function automatic void read_commands(int unsigned run);
    int fd;
    int unsigned window;
    logic [31:0] words[CMD_WORDS];
    commands.delete();
    command_windows.delete();
    fd = $fopen($sformatf("%s/cmds_%0d.txt", dir, run), "r");
    `YF_CHECK(fd != 0, $sformatf("cmds_%0d.txt missing", run));
    if (fd == 0) return;
    while ($fscanf(fd, "%d", window) == 1) begin
      for (int i = 0; i < CMD_WORDS; i++) void'($fscanf(fd, "%h", words[i]));
      commands.push_back(words);
      command_windows.push_back(window);
    end
    $fclose(fd);
  endfunction

  function automatic int unsigned windows_played();
    return l1_player.sent < l5_player.sent ? l1_player.sent : l5_player.sent;
  endfunction

  // WAITS
  // A compiled simulator pays for every process that waits on the clock in every cycle, so long
  // waits sleep through the edges at which nothing can happen. From just after a rising edge, a
  // delay to the falling edge before the n-th edge and a wait for that edge stand in for n waits.
  task automatic wait_edges(int unsigned n);
    if (n > 1 && clk === 1'b1 && $time % CLOCK_PERIOD == CLOCK_PERIOD / 2) begin
      // The delay is never zero here.
      /* verilator lint_off ZERODLY */
      #((n - 1) * CLOCK_PERIOD + CLOCK_PERIOD / 2);
      /* verilator lint_on ZERODLY */
      @(posedge clk);
    end else begin
      repeat (n) @(posedge clk);
    end
  endtask

  // The L1 player takes a beat at most once in eight cycles, so a count of windows cannot be
  // reached before eight cycles for each L1 beat still missing, less one. The L5 count is no
  // bound, because the overflow scenario moves it forward by many windows at once.
  task automatic wait_windows(int unsigned count);
    while (windows_played() < count) begin
      if (count > l1_player.sent + 1) wait_edges(WINDOW_EDGES * (count - l1_player.sent - 1));
      else @(posedge clk);
    end
  endtask

  // RESET UNDER TRAFFIC
  // From reset_at on, the reset waits for the transfer it is meant to cut: a record burst after
  // its first data beat, a command read after its first data beat, or a Kalman update a few
  // cycles after the engine took its item.
  localparam int unsigned RESET_ANY = 0;
  localparam int unsigned RESET_BURST = 1;
  localparam int unsigned RESET_FETCH = 2;
  localparam int unsigned RESET_FILTER = 3;

  task automatic wait_reset_point();
    wait_windows(reset_at);
    case (reset_on)
      RESET_BURST: begin
        do @(posedge clk); while (!(m_if.wvalid === 1'b1 && m_if.wready === 1'b1
                                    && m_if.wlast === 1'b0));
      end
      RESET_FETCH: begin
        do @(posedge clk); while (!(m_if.rvalid === 1'b1 && m_if.rready === 1'b1
                                    && m_if.rlast === 1'b0));
      end
      RESET_FILTER: begin
        do @(posedge clk); while (!(dut.kf_valid === 1'b1 && dut.kf_ready === 1'b1));
        repeat (12) @(posedge clk);
      end
      default: repeat ($urandom_range(7)) @(posedge clk);
    endcase
  endtask

  // RUN STEPS
  task automatic apply_reset();
    reset_drive <= 1'b0;
    l1_player.reset_state();
    l5_player.reset_state();
    axil.reset_state();
    host.reset_state();
    time_mark = 1'b0;
    repeat (16) @(posedge clk);
    reset_drive <= 1'b1;
  endtask

  // An AXI4-Lite write and a stream beat are offered in the first cycle after reset.
  task automatic first_cycle_traffic();
    logic [31:0] data;
    logic [1:0] resp;
    l1_player.hold = 1;
    l5_player.hold = 1;
    fork
      axil.write(REG_IRQ_ENABLE, 32'h0001_1F00, resp);
      l1_player.play_one();
      l5_player.play_one();
      begin
        @(posedge clk);
        `YF_CHECK(l1_if.tvalid === 1'b1 && l1_if.tready === 1'b1 && l5_if.tready === 1'b1,
                  "stream beat taken in the first cycle after reset");
      end
    join
    `YF_CHECK_EQ(resp, 2'b00, "write in the first cycle after reset");
    axil.read(REG_IRQ_ENABLE, data, resp);
    `YF_CHECK_EQ(data, 32'h0001_1F00, "IRQ_ENABLE written in the first cycle after reset");
    axil.read(REG_ID, data, resp);
    `YF_CHECK_EQ(data, 32'h5946_0001, "ID after reset");
  endtask

  // The update handshake from the scheduler to the composer is gated over a span of windows, on
  // both sides so that neither sees a transfer, and the update items that reach it in the span
  // are composed at its end. The gate stays in place after the span, open, because a released
  // port may keep its forced value until its driver changes.
  bit updates_held;

  task automatic hold_updates();
    updates_held = 0;
    force dut.u_sched.i_upd_ready = dut.u_composer.o_upd_ready && !updates_held;
    force dut.u_composer.i_upd_valid = dut.u_sched.o_upd_valid && !updates_held;
    wait_windows(hold_from);
    `YF_CHECK(dut.upd_valid !== 1'b1, "no update offered when the hold starts");
    updates_held <= 1'b1;
    wait_windows(hold_to);
    updates_held <= 1'b0;
  endtask

  // A lane's dump output to the collector is gated in the same way over spans of windows, so the
  // lane's slot buffers fill and drop dumps. The spans are far from every epoch, so each slot's
  // buffer is empty when a span starts and takes exactly the span's first dump.
  bit dump_gate;
  logic [NUM_LANES-1:0] dumps_held = '0;
  logic [NUM_LANES-1:0] lane_offers;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_dump_gate
    assign lane_offers[l] = dut.u_array.g_lane[l].u_lane.o_dump_valid;
    initial begin
      wait (dump_gate);
      force dut.u_array.g_lane[l].u_lane.i_dump_ready =
          dut.u_array.u_collect.o_lane_ready[l] && !dumps_held[l];
    end
  end

  task automatic hold_dumps();
    force dut.u_array.u_collect.i_lane_valid = lane_offers & ~dumps_held;
    dump_gate = 1;
    foreach (dump_hold_from[i]) begin
      `YF_CHECK(dump_hold_lane[i] < NUM_LANES, $sformatf(
                "dump hold of lane %0d, which is not built", dump_hold_lane[i]));
      wait_windows(dump_hold_from[i]);
      `YF_CHECK(lane_offers[dump_hold_lane[i]] !== 1'b1, $sformatf(
                "no dump of lane %0d offered when its hold starts", dump_hold_lane[i]));
      dumps_held[dump_hold_lane[i]] <= 1'b1;
      wait_windows(dump_hold_to[i]);
      dumps_held[dump_hold_lane[i]] <= 1'b0;
    end
  endtask

  task automatic post_command(int unsigned index);
    logic [31:0] data;
    logic [63:0] slot;
    int unsigned polls;
    slot = host.command_address(host.posted);
    if (commands[index][0][7:0] == 8'h05) acq_posted_window = windows_played();
    if (index == read_error_command) begin
      memory.read_error_low = slot;
      memory.read_error_high = slot + 31;
    end
    hold_posted(commands[index], host.posted % (1 << host.cmd_size_log));
    host.post(commands[index]);
    timing_doorbell();
    if (index != read_error_command) return;

    // the queue must halt at the failed command and run it again after the resume
    polls = 0;
    do begin
      repeat (16) @(posedge clk);
      host.read_reg(REG_CMD_CTRL, data);
      polls++;
    end while (!data[8] && polls < 2000);
    `YF_CHECK(data[8], "command queue halted after a read error");
    host.read_reg(REG_IRQ_STATUS, data);
    `YF_CHECK(data[16], "IRQ_STATUS[16] after a command read error");
    host.read_reg(REG_CMD_HEAD, data);
    `YF_CHECK_EQ(data[15:0], 16'(slot[63:5] % (1 << host.cmd_size_log)),
                 "CMD_HEAD stays at the failed command");
    memory.read_error_low = '1;
    memory.read_error_high = '0;
    host.write_reg(REG_IRQ_STATUS, 32'h0001_0000);
    host.write_reg(REG_CMD_CTRL, 32'h3);
    host.wait_commands_done(2000);
    host.read_reg(REG_CMD_CTRL, data);
    `YF_CHECK(!data[8], "command queue runs again after the resume");
  endtask

  // ACQUISITION AT RUN TIME
  // The first acquisition record that the host drains starts the channel: the setup words, the
  // carrier and code rate words of the record's Doppler bin, and a timed start at the next period
  // of the satellite's code that begins acq_lead windows or more after the capture. The model's
  // records of the channel for that start are then loaded into the checker.
  function automatic void load_variant(int unsigned run, int unsigned k, string path);
    int fd;
    int channel;
    int count;
    record_t record;
    record_queue_t queue;
    fd = $fopen(path, "r");
    `YF_CHECK(fd != 0, {"model records of the start missing: ", path});
    if (fd == 0) return;
    while ($fscanf(fd, "%d %d", channel, count) == 2) begin
      record = new(count);
      for (int i = 0; i < count; i++) void'($fscanf(fd, "%h", record.words[i]));
      for (int i = 0; i < count; i++) void'($fscanf(fd, "%h", record.mask[i]));
      queue.push_back(record);
    end
    $fclose(fd);
    checkers[run].expected[k][acq_channel] = queue;
    checkers[run].expected_count[k] += queue.size();
  endfunction

  task automatic acq_runtime(int unsigned run);
    logic [31:0] words[CMD_WORDS];
    logic [31:0] record[];
    longint unsigned capture;
    longint unsigned start;
    int unsigned offset;
    int found;
    acq_posting = 1;
    while (!checkers[run].received[3].exists(0)) @(posedge clk);
    record = checkers[run].received[3][0][0].words;
    capture = {record[3], record[2]};
    `YF_CHECK(acq_posted_window != 0 && capture >= acq_posted_window, $sformatf(
              "capture window %0d at or after the ACQ_START was posted (window %0d)", capture,
              acq_posted_window));
    offset = ((2 * record[5] + 1) * acq_modulus) / (2 * acq_step);
    start = capture - 1 + offset;
    while (start < capture + acq_lead) start += acq_period;
    found = -1;
    foreach (acq_bin_hertz[i]) if (acq_bin_hertz[i] == record[6]) found = i;
    `YF_CHECK(found >= 0, $sformatf("Doppler %0d of the record is a bin of the search",
                                    $signed(record[6])));
    if (found < 0) begin
      acq_posting = 0;
      return;
    end
    $display("acquisition: capture %0d, code phase %0d, Doppler %0d Hz, channel %0d starts at %0d",
             capture, record[5], $signed(record[6]), acq_channel, start);
    foreach (acq_setup[i]) host.post(acq_setup[i]);
    words = '{default: '0};
    words[0] = 32'h0001_0001 | (acq_channel << 8);
    words[1] = 32'h0000_0008;
    words[2] = acq_bin_car[found];
    host.post(words);
    words[1] = 32'h0000_000A;
    words[2] = acq_bin_code[found];
    host.post(words);
    words = '{default: '0};
    words[0] = 32'h0011_0002 | (acq_channel << 8);
    words[2] = start[31:0];
    words[3] = start[63:32];
    host.post(words);
    foreach (VARIANT_CLASSES[i]) begin
      load_variant(run, VARIANT_CLASSES[i], $sformatf(
                   "%s/expect_%0d_%0d_%0d_%0d.txt", dir, run, VARIANT_CLASSES[i], start,
                   $signed(record[6])));
    end
    acq_posting = 0;
  endtask

  task automatic traffic(int unsigned run);
    logic [31:0] data;
    int unsigned next;
    bit done;

    if (first_cycle_access != 0) first_cycle_traffic();
    host.setup_rings(1);
    if (ring_full_class < NUM_CLASSES) begin
      host.write_reg(ring_reg(ring_full_class, RING_RD), ring_full_rd);
      host.drain_class[ring_full_class] = 0;
    end
    if (write_error_record != '1) begin
      memory.write_error_low = host.ring_base[4] + 64'(32 * write_error_record);
      memory.write_error_high = memory.write_error_low + 31;
    end
    host.write_reg(REG_IRQ_ENABLE, 32'h0001_1F00);
    foreach (setup_addr[i]) host.write_reg(16'(setup_addr[i]), setup_data[i]);
    rules_setup();

    // setup commands run before any window starts
    next = 0;
    while (next < commands.size() && command_windows[next] == 0) begin
      post_command(next);
      next++;
    end
    host.wait_commands_done(20000);
    host.write_reg(REG_CTRL, 32'h3);
    l1_player.hold = 0;
    l5_player.hold = 0;

    done = 0;
    timing_start();
    fork
      l1_player.play();
      l5_player.play();
      rules_traffic(done);
      hold_traffic();
      if (hold_to != 0) hold_updates();
      if (dump_hold_from.size() != 0) hold_dumps();
      if (acq_channel != '1) acq_runtime(run);
      foreach (timed_window[i]) begin
        wait_windows(timed_window[i]);
        host.write_reg(16'(timed_addr[i]), timed_data[i]);
      end
      begin
        while (next < commands.size()) begin
          wait_windows(command_windows[next]);
          post_command(next);
          next++;
        end
      end
      begin
        while (!done) begin
          wait_edges(DRAIN_INTERVAL);
          // With steady posts no drain holds the register bus when a command is due, so each
          // doorbell falls in the same cycle of its window whatever the other channels wrote.
          while (steady_posts && next < commands.size()
                 && command_windows[next] <= windows_played() + POST_QUIET) begin
            @(posedge clk);
          end
          host.drain();
        end
      end
      begin
        wait_windows(l1_player.samples.size());
        while (l1_player.sent != l1_player.samples.size()
               || l5_player.sent != l5_player.samples.size() || next != commands.size()
               || acq_posting) begin
          @(posedge clk);
        end
        wait_edges(SETTLE_CYCLES);
        done = 1;
      end
    join
    host.drain();
  endtask

  task automatic error_checks();
    logic [31:0] data;
    logic [31:0] words[];
    int unsigned limit;
    if (ring_full_class < NUM_CLASSES) begin
      // the ring held RING_RD - one record, and the rest were counted
      host.read_reg(ring_reg(ring_full_class, RING_WR), data);
      limit = ring_full_rd - 4 * record_words(ring_full_class);
      `YF_CHECK_EQ(data, limit, "RING_WR of the full ring");
      for (int unsigned offset = 0; offset < data;
           offset += 4 * record_words(ring_full_class)) begin
        words = new[record_words(ring_full_class)];
        foreach (words[i]) begin
          words[i] = memory.read_word(host.ring_base[ring_full_class] + 64'(offset + 4 * i));
        end
        checkers[0].got(ring_full_class, words);
      end
    end
    if (write_error_record != '1) begin
      host.read_reg(ring_reg(4, RING_CTRL), data);
      `YF_CHECK_EQ(data[8], 1'b1, "RING_CTRL write error bit of the event ring");
      `YF_CHECK_EQ(data[0], 1'b0, "event ring disabled by the write error");
      host.read_reg(REG_IRQ_STATUS, data);
      `YF_CHECK(data[12], "IRQ_STATUS[12] after an event ring write error");
      `YF_CHECK_EQ(irq, 1'b1, "o_irq with an enabled write error");
    end
    foreach (check_addr[i]) begin
      host.read_reg(16'(check_addr[i]), data);
      `YF_CHECK_EQ(data, check_data[i], $sformatf("register 0x%04h at the end of the run",
                                                 check_addr[i]));
    end
    foreach (range_addr[i]) begin
      host.read_reg(16'(range_addr[i]), data);
      `YF_CHECK(data >= range_low[i] && data <= range_high[i], $sformatf(
                "register 0x%04h at the end of the run is %0d, expected %0d to %0d",
                range_addr[i], data, range_low[i], range_high[i]));
    end
    for (int k = 0; k < NUM_CLASSES; k++) begin
      if (expect_overflow[k] == '1) continue;
      host.read_reg(ring_reg(k, RING_OVERFLOW), data);
      // The expected count includes the record that failed, which the block may leave out
      // because it was never dropped for a full ring.
      if (k == 4 && write_error_record != '1) begin
        `YF_CHECK(data == expect_overflow[k] || data + 1 == expect_overflow[k], $sformatf(
                  "RING_OVERFLOW[%0d] is %0d, expected %0d or one less", k, data,
                  expect_overflow[k]));
      end else begin
        `YF_CHECK_EQ(data, expect_overflow[k], $sformatf("RING_OVERFLOW[%0d]", k));
      end
    end
    rules_checks();
    load_checks();
  endtask

  task automatic do_run(int unsigned run);
    read_config(run);
    axil.fixed_order = steady_posts ? 0 : -1;
    read_commands(run);
    read_acq_setup(run);
    checkers[run] = new();
    `YF_CHECK(checkers[run].load(dir, run), $sformatf("expected records of run %0d", run));
    timing_expect(run);
    hold_expect(run);
    checkers[run].open_logs(dir);
    host.records = checkers[run];
    `YF_CHECK(l1_player.load($sformatf("%s/l1_%0d.hex", dir, run), windows, gap_percent, seed),
              "L1 samples");
    `YF_CHECK(l5_player.load($sformatf("%s/l5_%0d.hex", dir, run), windows, gap_percent, seed),
              "L5 samples");
    apply_reset();
    if (first_cycle_access == 0) @(posedge clk);

    if (reset_at != 0) begin
      // reset in mid-traffic: the run is abandoned and nothing of it is checked
      fork
        begin
          fork
            traffic(run);
            wait_reset_point();
          join_any
          disable fork;
        end
      join
      $display("run %0d: reset after %0d windows, %0d commands posted, at cycle %0d", run,
               windows_played(), host.posted, cycle);
      checkers[run].close_logs();
      return;
    end

    traffic(run);
    error_checks();
    timing_checks(run);
    hold_checks(run);
    checkers[run].final_check();
    checkers[run].close_logs();
    `YF_CHECK_EQ(host.register_errors, 0, "register accesses answered with an error");
    `YF_CHECK_EQ(memory.protocol_errors, 0, "AXI4 bursts against the record rules");
    $display("run %0d: %0d windows, %0d commands, bursts %0d written %0d read, %0d outstanding",
             run, windows_played(), host.posted, memory.write_bursts, memory.read_bursts,
             memory.max_outstanding);
  endtask

  // ISOLATION
  // Channels that the second run of a pair leaves alone must give the first run's records
  // exactly. Runs pair up in order, and the configuration of the second run of a pair asks for
  // the comparison.
  task automatic compare_runs(int unsigned base);
    int unsigned compared;
    record_queue_t first;
    record_queue_t second;
    compared = 0;
    for (int k = 0; k < 2; k++) begin
      for (int channel = 0; channel < 8 * NUM_LANES; channel++) begin
        if (touched_mask[channel] || !checkers[base].received[k].exists(channel)) continue;
        first = checkers[base].received[k][channel];
        second.delete();
        if (checkers[base+1].received[k].exists(channel)) begin
          second = checkers[base+1].received[k][channel];
        end
        `YF_CHECK_EQ(second.size(), first.size(), $sformatf(
                     "isolation: runs %0d and %0d class %0d channel %0d record count", base,
                     base + 1, k, channel));
        for (int i = 0; i < first.size() && i < second.size(); i++) begin
          `YF_CHECK(same_words(first[i], second[i]), $sformatf(
                    "isolation: class %0d channel %0d record %0d differs between runs %0d and %0d",
                    k, channel, i, base, base + 1));
          compared++;
        end
      end
    end
    `YF_CHECK(compared > 0, "isolation: no records compared");
    $display("isolation: %0d records of untouched channels compared between runs %0d and %0d",
             compared, base, base + 1);
    if (compare_events != 0) compare_rejects(base);
  endtask

  // The CMD_REJECT events of the listed channels must be the same in both runs, time included,
  // but for the ring index, which counts every command that each run posted. A channel may have
  // none, and then it must have none in both.
  function automatic void reject_events(int unsigned run, int channel, ref record_queue_t out);
    record_queue_t queue;
    out.delete();
    if (!checkers[run].received[4].exists(channel)) return;
    queue = checkers[run].received[4][channel];
    foreach (queue[i]) if (queue[i].words[0][23:16] == 8'h01) out.push_back(queue[i]);
  endfunction

  task automatic compare_rejects(int unsigned base);
    record_queue_t first;
    record_queue_t second;
    int compared;
    compared = 0;
    for (int channel = 0; channel < 32; channel++) begin
      if (!compare_events[channel]) continue;
      reject_events(base, channel, first);
      reject_events(base + 1, channel, second);
      `YF_CHECK_EQ(second.size(), first.size(), $sformatf(
                   "rejects: channel %0d CMD_REJECT count between the runs", channel));
      for (int i = 0; i < first.size() && i < second.size(); i++) begin
        for (int w = 0; w < 8; w++) begin
          if (w == 4) continue;
          `YF_CHECK_EQ(second[i].words[w], first[i].words[w], $sformatf(
                       "rejects: channel %0d reject %0d word %0d between the runs", channel, i, w));
        end
        compared++;
      end
    end
    $display("rejects: %0d CMD_REJECT events compared between runs %0d and %0d", compared, base,
             base + 1);
  endtask

  initial begin
    int fd;
    reset_drive <= 1'b0;
    time_mark = 1'b0;
    reset_cycles = 0;
    reset_violations = 0;
    reset_checked = 0;
    seed = yf_tb_pkg::seed_from_plusargs();
    if (!$value$plusargs("test_dir=%s", dir)) dir = ".";
    stall_percent = 20;
    b_stall_percent = 20;
    gap_percent = 0;
    void'($value$plusargs("stall=%d", stall_percent));
    void'($value$plusargs("b_stall=%d", b_stall_percent));
    void'($value$plusargs("gap=%d", gap_percent));
    void'($value$plusargs("max_reported=%d", yf_tb_pkg::max_reported));
    runs = 0;
    fd = $fopen({dir, "/runs.txt"}, "r");
    `YF_CHECK(fd != 0, "runs.txt missing");
    if (fd != 0) begin
      void'($fscanf(fd, "%d", runs));
      $fclose(fd);
    end
    `YF_CHECK(runs >= 1 && runs <= MAX_RUNS, "run count");

    l1_player = new(l1_if);
    l5_player = new(l5_if);
    axil = new(s_if, seed);
    memory = new(m_if, stall_percent, b_stall_percent, seed);
    void'($value$plusargs("b_delay=%d", memory.b_delay));
    b_delay_default = memory.b_delay;
    host = new(axil, memory, null);
    memory.reset_state();

    for (int unsigned run = 0; run < runs && run < MAX_RUNS; run++) begin
      do_run(run);
      if ((touched_mask != 0 || compare != 0) && run % 2 == 1) begin
        compare_runs(run - 1);
        timing_compare(run - 1);
      end
    end
    `YF_CHECK(reset_checked > 0, "outputs checked during reset");
    `YF_CHECK_EQ(reset_violations, 0, "outputs that were not low during reset");
    `YF_FINISH
  end

endmodule
