// Whole acquisition searches on the engine, against the float64 model's records.
`include "yf_tb_pkg.svh"

module tb_acq_search;

  import yf_pkg::*;

  localparam int unsigned REC_BEATS = 4;
  localparam logic [11:0] REG_STATUS = 12'h000;
  localparam logic [11:0] REG_SEARCHES = 12'h004;
  localparam logic [11:0] REG_SEARCH_CYCLES = 12'h008;
  localparam logic [11:0] REG_SCALE = 12'h010;
  localparam logic [11:0] REG_G1_CTRL = 12'h020;
  localparam logic [11:0] REG_G1_STATE = 12'h024;
  localparam logic [11:0] REG_G2_CTRL = 12'h028;
  localparam logic [11:0] REG_G2_STATE = 12'h02C;
  localparam logic [11:0] REG_CAPTURE_INDEX = 12'h030;
  localparam logic [11:0] REG_CAPTURE_DATA = 12'h034;
  localparam int unsigned CAPTURE_WORDS = 10240;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        window_start = 1'b0;
  sample_t     window_sample = '0;
  rx_time_t    window_time = '0;
  logic        cmd_valid = 1'b0;
  cmd_words_t  cmd_words = '0;
  logic        cmd_rsp_valid;
  logic        cmd_rsp_ok;
  logic [ 7:0] cmd_rsp_reason;
  logic        code_valid;
  logic        code_ready = 1'b0;
  logic [14:0] code_addr;
  logic        code_rvalid = 1'b0;
  logic [31:0] code_rdata = '0;
  logic        rec_valid;
  rec_beat_t   rec;
  logic        rec_ready = 1'b0;
  reg_req_t    reg_req = '0;
  logic [31:0] reg_rdata;

  string       dir;
  int unsigned ready_percent = 70;
  bit          idle_check = 1'b0;  // busy must clear by its bound after the record
  bit          back_to_back = 1'b0;  // read each capture word right after its index write

  always #1 clk = !clk;

  yf_acq_engine u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_window_start  (window_start),
      .i_sample        (window_sample),
      .i_window_time   (window_time),
      .i_l1_enable     (1'b1),
      .i_cmd_valid     (cmd_valid),
      .i_cmd_words     (cmd_words),
      .o_cmd_rsp_valid (cmd_rsp_valid),
      .o_cmd_rsp_ok    (cmd_rsp_ok),
      .o_cmd_rsp_reason(cmd_rsp_reason),
      .o_code_valid    (code_valid),
      .i_code_ready    (code_ready),
      .o_code_addr     (code_addr),
      .i_code_rvalid   (code_rvalid),
      .i_code_rdata    (code_rdata),
      .o_rec_valid     (rec_valid),
      .o_rec           (rec),
      .i_rec_ready     (rec_ready),
      .o_ev_valid      (),
      .o_ev            (),
      .i_ev_ready      (1'b1),
      .i_reg           (reg_req),
      .o_reg_rdata     (reg_rdata)
  );

  `YF_WATCHDOG(clk, 60000000)

  // CODE MEMORY PORT
  // The grant is random, and data follows one cycle after a request is taken.
  logic [31:0] code_memory[int unsigned];

  always @(posedge clk) begin
    code_rvalid <= 1'b0;
    if (rst_n && code_valid && code_ready) begin
      code_rvalid <= 1'b1;
      code_rdata  <= code_memory.exists(int'(code_addr)) ? code_memory[int'(code_addr)] : 32'h0;
    end
  end

  always @(negedge clk) code_ready <= $urandom_range(99) < 60;

  // RECORD PORT
  logic [31:0] record_words[$];
  int unsigned record_beats = 0;
  bit          record_last_ok = 1'b1;

  always @(negedge clk) rec_ready <= $urandom_range(99) < ready_percent;

  // cycle counts of the record's first offered beat and of its last taken beat
  longint      cycle = 0;
  longint      first_offered = -1;
  longint      last_taken = -1;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && rec_valid && first_offered < 0) first_offered <= cycle;
    if (rst_n && rec_valid && rec_ready) begin
      for (int word = 0; word < 4; word++) record_words.push_back(rec.data[32*word+:32]);
      record_beats++;
      if (rec.last != (record_beats % REC_BEATS == 0)) record_last_ok = 1'b0;
      if (rec.last) last_taken <= cycle;
    end
  end

  // WINDOWS
  // A window every eight cycles, as from the timebase. Samples come from the trial's stream
  // while it lasts and are random afterwards.
  logic [7:0]  stream[$];
  bit          windows_on = 1'b0;
  rx_time_t    next_time = '0;

  initial begin
    forever begin
      @(negedge clk);
      window_start = 1'b0;
      if (windows_on) begin
        logic [7:0] beat;
        beat = stream.size() != 0 ? stream.pop_front() : 8'($urandom);
        window_start = 1'b1;
        window_sample = sample_t'({beat[3:0], beat[7:4]});
        window_time = next_time;
        next_time++;
        @(negedge clk);
        window_start = 1'b0;
        repeat (WINDOW_CYCLES - 2) @(negedge clk);
      end
    end
  end

  // REGISTERS
  task automatic reg_access(bit write, logic [11:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata);
    @(negedge clk);
    reg_req = '{req: 1'b1, wr: write, addr: addr, wdata: wdata};
    @(negedge clk);
    reg_req = '0;
    rdata = reg_rdata;
  endtask

  task automatic reg_write(logic [11:0] addr, logic [31:0] wdata);
    logic [31:0] unused;
    reg_access(1'b1, addr, wdata, unused);
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] rdata);
    reg_access(1'b0, addr, '0, rdata);
  endtask

  // an index write and a capture data read in consecutive cycles
  task automatic capture_read_next(logic [31:0] index, output logic [31:0] rdata);
    @(negedge clk);
    reg_req = '{req: 1'b1, wr: 1'b1, addr: REG_CAPTURE_INDEX, wdata: index};
    @(negedge clk);
    reg_req = '{req: 1'b1, wr: 1'b0, addr: REG_CAPTURE_DATA, wdata: '0};
    @(negedge clk);
    reg_req = '0;
    rdata = reg_rdata;
  endtask

  // FILES
  function automatic bit load_stream(string path);
    int fd;
    logic [127:0] line;
    stream.delete();
    fd = $fopen(path, "r");
    `YF_CHECK(fd != 0, {path, " missing"});
    if (fd == 0) return 0;
    while ($fscanf(fd, "%h", line) == 1) begin
      for (int index = 0; index < 16; index++) stream.push_back(line[8*index+:8]);
    end
    $fclose(fd);
    return 1;
  endfunction

  function automatic void load_memory(string path);
    int fd;
    int unsigned addr;
    logic [31:0] data;
    fd = $fopen(path, "r");
    if (fd == 0) return;
    while ($fscanf(fd, "%d %h", addr, data) == 2) code_memory[addr] = data;
    $fclose(fd);
  endfunction

  // COMMANDS
  task automatic command(cmd_words_t words, output logic ok, output logic [7:0] reason);
    int unsigned waited;
    @(negedge clk);
    cmd_valid = 1'b1;
    cmd_words = words;
    @(negedge clk);
    cmd_valid = 1'b0;
    waited = 0;
    while (!cmd_rsp_valid && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    `YF_CHECK(cmd_rsp_valid, "answer to ACQ_START");
    ok = cmd_rsp_ok;
    reason = cmd_rsp_reason;
  endtask

  // TRIALS
  // trials.txt, one trial a line: name, the stream's window count, first window time (low,
  // high), ACQ_SCALE, the four generator words, command words 1 to 5, the capture word count,
  // then the model's 16 record words and the runner-up total.
  int unsigned trials = 0;
  int unsigned matched = 0;
  int unsigned searches = 0;
  real         worst_peak = 0.0;

  task automatic run_trial(int fd, int unsigned index);
    string name;
    int unsigned windows;
    logic [31:0] time_low;
    logic [31:0] time_high;
    logic [31:0] scale;
    logic [31:0] generator[4];
    logic [31:0] words[5];
    int unsigned capture_count;
    logic [31:0] expect_words[16];
    logic [31:0] runner_up;
    logic [31:0] value;
    logic ok;
    logic [7:0] reason;
    cmd_words_t cmd;
    int unsigned waited;
    int capture_fd;
    logic [31:0] capture_word;
    logic [31:0] capture_words[$];
    int unsigned capture_errors;
    int unsigned probe;
    bit same_phase;
    bit same_bin;

    void'($fscanf(fd, "%s %d %h %h %h", name, windows, time_low, time_high, scale));
    foreach (generator[i]) void'($fscanf(fd, "%h", generator[i]));
    foreach (words[i]) void'($fscanf(fd, "%h", words[i]));
    void'($fscanf(fd, "%d", capture_count));
    foreach (expect_words[i]) void'($fscanf(fd, "%h", expect_words[i]));
    void'($fscanf(fd, "%h", runner_up));

    reg_write(REG_SCALE, scale);
    reg_write(REG_G1_CTRL, generator[0]);
    reg_write(REG_G1_STATE, generator[1]);
    reg_write(REG_G2_CTRL, generator[2]);
    reg_write(REG_G2_STATE, generator[3]);
    reg_read(REG_SCALE, value);
    `YF_CHECK_EQ(value, scale, "ACQ_SCALE");
    void'(load_stream($sformatf("%s/windows_%0d.hex", dir, index)));
    `YF_CHECK(stream.size() >= windows, $sformatf("%s: stream of %0d windows", name, windows));

    // no window runs while the command is taken, so the capture starts at the stream's first
    cmd = '0;
    cmd[0] = {16'd0, 8'd0, OP_ACQ_START};
    foreach (words[i]) cmd[i+1] = words[i];
    command(cmd, ok, reason);
    `YF_CHECK(ok, $sformatf("%s: ACQ_START accepted (reason %0h)", name, reason));
    if (!ok) return;
    searches++;
    reg_read(REG_STATUS, value);
    `YF_CHECK_EQ(value[0], 1'b1, "busy after the command");
    probe = 0;
    if (back_to_back && capture_count != 0) begin
      probe = $urandom_range(capture_count - 1);
      capture_read_next(probe, value);
      `YF_CHECK_EQ(value, 32'd0, $sformatf("%s: capture word %0d read while busy", name, probe));
    end
    if (index == 0) begin
      // a second search while the first is busy
      command(cmd, ok, reason);
      `YF_CHECK(!ok && reason == 8'h0D, $sformatf("ACQ_START while busy: ok %0d reason %0h", ok,
                                                 reason));
    end
    next_time = {time_high, time_low};
    record_words.delete();
    first_offered = -1;
    last_taken = -1;
    windows_on = 1'b1;

    waited = 0;
    while (record_words.size() < 4 * REC_BEATS && waited < 40000000) begin
      @(posedge clk);
      waited++;
    end
    windows_on = 1'b0;
    `YF_CHECK_EQ(record_words.size(), 4 * REC_BEATS, $sformatf("%s: one record", name));
    if (record_words.size() != 4 * REC_BEATS) return;
    // Busy ends once the record has been taken and the last flush frame fed, 4,019 cycles after
    // the record's first beat unless the record is held longer. A read sees the status of the
    // cycle before it, and reads come every two cycles, so the bound allows four cycles more.
    reg_read(REG_STATUS, value);
    waited = 0;
    while (value[0] && waited < 100000) begin
      reg_read(REG_STATUS, value);
      waited++;
    end
    `YF_CHECK_EQ(value[0], 1'b0, $sformatf("%s: idle after the record", name));
    begin
      automatic longint limit = last_taken > first_offered + 4019 ? last_taken
                                                                   : first_offered + 4019;
      $display("%s: idle %0d cycles after the record's first beat, %0d after its last", name,
               cycle - first_offered, cycle - last_taken);
      if (idle_check) begin
        `YF_CHECK(cycle <= limit + 4, $sformatf(
                  "%s: busy until cycle %0d, the bound is %0d (first beat %0d, last %0d)", name,
                  cycle, limit + 4, first_offered, last_taken));
      end
    end
    reg_read(REG_SEARCHES, value);
    `YF_CHECK_EQ(value, searches, "ACQ_SEARCHES");

    // the capture is bit-exact
    capture_fd = $fopen($sformatf("%s/capture_%0d.hex", dir, index), "r");
    `YF_CHECK(capture_fd != 0, "capture file");
    for (int unsigned word = 0; word < capture_count && capture_fd != 0; word++) begin
      void'($fscanf(capture_fd, "%h", capture_word));
      capture_words.push_back(capture_word);
    end
    if (capture_fd != 0) $fclose(capture_fd);
    `YF_CHECK_EQ(capture_words.size(), capture_count, $sformatf("%s: capture file words", name));
    capture_errors = 0;

    // The index written during the search holds, so the first read needs no index write.
    if (back_to_back && probe < capture_words.size()) begin
      reg_read(REG_CAPTURE_DATA, value);
      `YF_CHECK_EQ(value, capture_words[probe], $sformatf(
                   "%s: capture word %0d, indexed while busy, read once idle", name, probe));
    end

    foreach (capture_words[word]) begin
      if (back_to_back) begin
        capture_read_next(word, value);
        if (value !== capture_words[word]) begin
          capture_errors++;
          `YF_CHECK_EQ(value, capture_words[word], $sformatf(
                       "%s: capture word %0d after its index", name, word));
        end
      end else begin
        reg_write(REG_CAPTURE_INDEX, word);
      end
      reg_read(REG_CAPTURE_DATA, value);
      if (value !== capture_words[word]) begin
        capture_errors++;
        `YF_CHECK_EQ(value, capture_words[word], $sformatf("%s: capture word %0d", name, word));
      end
    end
    `YF_CHECK_EQ(capture_errors, 0, $sformatf("%s: capture words that differ", name));

    if (back_to_back) begin
      capture_read_next(CAPTURE_WORDS, value);
      `YF_CHECK_EQ(value, 32'd0, $sformatf("%s: capture word %0d past the end", name,
                                           CAPTURE_WORDS));
    end

    // header, search number and capture time are exact
    `YF_CHECK_EQ(record_words[0] & 32'h0003_FFFF, expect_words[0] & 32'h0003_FFFF,
                 $sformatf("%s: header class, channel and flags 16 and 17", name));
    `YF_CHECK_EQ(record_words[1], expect_words[1], $sformatf("%s: search number", name));
    `YF_CHECK_EQ(record_words[2], expect_words[2], $sformatf("%s: capture time low", name));
    `YF_CHECK_EQ(record_words[3], expect_words[3], $sformatf("%s: capture time high", name));
    for (int word = 13; word < 16; word++) begin
      `YF_CHECK_EQ(record_words[word], 32'd0, $sformatf("%s: word %0d", name, word));
    end
    if (!expect_words[0][16]) begin
      for (int word = 9; word < 13; word++) begin
        `YF_CHECK_EQ(record_words[word], 32'd0, $sformatf("%s: word %0d of a 1 ms code", name,
                                                          word));
      end
    end
    `YF_CHECK(record_last_ok, "last flag on the fourth beat only");

    same_phase = record_words[5] == expect_words[5];
    same_bin = record_words[6] == expect_words[6];
    trials++;
    if (same_phase && same_bin) matched++;
    if (expect_words[4] != 0) begin
      automatic real ratio = real'(record_words[4]) / real'(expect_words[4]);
      if ((ratio > 1.0 ? ratio - 1.0 : 1.0 - ratio) > worst_peak) begin
        worst_peak = ratio > 1.0 ? ratio - 1.0 : 1.0 - ratio;
      end
    end
    $display("%s: code phase %0d (model %0d), Doppler %0d Hz (model %0d), peak %0d (model %0d, runner-up %0d), second %0d (%0d), noise %0d (%0d), flags %h (%h)%s",
             name, record_words[5], expect_words[5], $signed(record_words[6]),
             $signed(expect_words[6]), record_words[4], expect_words[4], runner_up,
             record_words[7], expect_words[7], record_words[8], expect_words[8],
             record_words[0][19:16], expect_words[0][19:16],
             same_phase && same_bin ? "" : "  MISMATCH");
    if (expect_words[0][16]) check_quarters(name, expect_words);
  endtask

  // E1 QUARTER SUMS
  // The float64 model stands in for the pipelines' integers, so each sum may differ by their
  // rounding. The bound is 1% of the value plus 32 times its square root plus 1,024. The
  // generator fails unless a fixed-point emulation of the pipelines stays within half of it.
  task automatic check_quarters(string name, logic [31:0] expect_words[16]);
    int unsigned best_rtl;
    int unsigned best_model;
    best_rtl = 0;
    best_model = 0;
    for (int k = 0; k < 4; k++) begin
      automatic real got = real'(record_words[9+k]);
      automatic real want = real'(expect_words[9+k]);
      automatic real bound = 0.01 * want + 32.0 * $sqrt(want) + 1024.0;
      `YF_CHECK((got > want ? got - want : want - got) <= bound, $sformatf(
                "%s: quarter sum %0d is %0d, model %0d (bound %0.0f)", name, k, record_words[9+k],
                expect_words[9+k], bound));
      if (record_words[9+k] > record_words[9+best_rtl]) best_rtl = k;
      if (expect_words[9+k] > expect_words[9+best_model]) best_model = k;
    end
    `YF_CHECK_EQ(best_rtl, best_model, $sformatf("%s: quarter with the largest sum", name));
    $display("%s: quarter sums %0d %0d %0d %0d (model %0d %0d %0d %0d)", name, record_words[9],
             record_words[10], record_words[11], record_words[12], expect_words[9],
             expect_words[10], expect_words[11], expect_words[12]);
  endtask

  // COMMAND CHECKS
  // checks.txt, one command a line: the five command words and the expected reason (0 ok).
  task automatic run_checks();
    int fd;
    logic [31:0] words[5];
    logic [7:0] want;
    logic ok;
    logic [7:0] reason;
    cmd_words_t cmd;
    fd = $fopen({dir, "/checks.txt"}, "r");
    if (fd == 0) return;
    while ($fscanf(fd, "%h %h %h %h %h %h", words[0], words[1], words[2], words[3], words[4],
                   want) == 6) begin
      cmd = '0;
      cmd[0] = {16'd0, 8'd0, OP_ACQ_START};
      foreach (words[i]) cmd[i+1] = words[i];
      command(cmd, ok, reason);
      `YF_CHECK_EQ(ok, want == 0, $sformatf("command %h %h %h %h %h accepted", words[0],
                                            words[1], words[2], words[3], words[4]));
      if (want != 0) `YF_CHECK_EQ(reason, want, "reject reason");
    end
    $fclose(fd);
  endtask

  initial begin
    int fd;
    int unsigned count;
    int unsigned target;
    logic [31:0] value;
    void'(yf_tb_pkg::seed_from_plusargs());
    if (!$value$plusargs("test_dir=%s", dir)) dir = ".";
    target = 95;
    void'($value$plusargs("target=%d", target));
    void'($value$plusargs("idle_check=%d", idle_check));
    void'($value$plusargs("back_to_back=%d", back_to_back));
    load_memory({dir, "/memory.txt"});
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    reg_read(REG_SCALE, value);
    `YF_CHECK_EQ(value, 32'h070B_0002, "ACQ_SCALE reset value");
    run_checks();

    fd = $fopen({dir, "/trials.txt"}, "r");
    `YF_CHECK(fd != 0, "trials.txt missing");
    count = 0;
    if (fd != 0) begin
      void'($fscanf(fd, "%d", count));
      for (int unsigned index = 0; index < count; index++) run_trial(fd, index);
      $fclose(fd);
    end
    `YF_CHECK_EQ(trials, count, "every trial gave a record");
    `YF_CHECK(trials > 0, "trials run");
    if (trials > 0) begin
      $display("peak code phase and Doppler bin match the float64 numpy.fft model in %0d of %0d trials (%0.1f%%, target %0d%%), largest peak difference %0.3f%%",
               matched, trials, 100.0 * matched / trials, target, 100.0 * worst_peak);
      `YF_CHECK(100 * matched >= target * trials, "share of trials matching the model");
    end
    `YF_FINISH
  end

endmodule
