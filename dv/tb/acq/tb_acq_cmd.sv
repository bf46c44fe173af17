// ACQ_START checks of yf_acq_cmd on random and boundary commands against the specification's rules.
`include "yf_tb_pkg.svh"

module tb_acq_cmd;

  import yf_pkg::*;
  import yf_acq_pkg::*;

  logic       clk = 1'b0;
  logic       rst_n;
  logic       cmd_valid;
  cmd_words_t cmd_words;
  logic       busy;
  logic       l1_enable;
  logic       rsp_valid;
  logic       rsp_ok;
  logic [7:0] rsp_reason;
  logic       accept;
  acq_cmd_t   cmd;

  always #1 clk = !clk;

  yf_acq_cmd u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_cmd_valid (cmd_valid),
      .i_cmd_words (cmd_words),
      .i_busy      (busy),
      .i_l1_enable (l1_enable),
      .o_rsp_valid (rsp_valid),
      .o_rsp_ok    (rsp_ok),
      .o_rsp_reason(rsp_reason),
      .o_accept    (accept),
      .o_cmd       (cmd)
  );

  `YF_WATCHDOG(clk, 200_000)

  int unsigned accepted = 0;
  int unsigned range_rejects = 0;
  int unsigned busy_rejects = 0;
  int unsigned band_rejects = 0;

  function automatic int pick(int low, int high, int edge_low, int edge_high);
    case ($urandom_range(0, 5))
      0: return edge_low;
      1: return edge_high;
      2: return edge_low - 1;
      3: return edge_high + 1;
      default: return low + int'($urandom_range(0, high - low));
    endcase
  endfunction

  task automatic one_command(bit other_opcode);
    longint first;
    longint step;
    longint count;
    longint blocks;
    longint last;
    bit bad;
    bit engine_busy = ($urandom_range(0, 3) == 0);
    bit band_off = ($urandom_range(0, 4) == 0);
    int latency = 0;
    bit ok;
    logic [7:0] reason;

    cmd_words = '0;
    for (int word = 1; word < 8; word++) cmd_words[word] = $urandom();
    cmd_words[0][7:0] = other_opcode ? OP_AIDING : OP_ACQ_START;
    cmd_words[0][31:8] = 24'($urandom());
    first = pick(-2_100_000, 2_100_000, -2_048_000, 2_047_999);
    step = pick(0, 70_000, 0, 65_535);
    count = pick(-2, 300, 1, 255);
    blocks = pick(-1, 12, 1, 10);
    if ($urandom_range(0, 3) == 0) begin
      // a window that ends near the top limit
      count = $urandom_range(1, 255);
      step = $urandom_range(0, 65_535);
      first = 2_047_999 - (count - 1) * step + $urandom_range(0, 2) - 1;
    end
    if ($urandom_range(0, 7) == 0) step = step + (longint'($urandom_range(1, 255)) << 16);
    cmd_words[2] = 32'(first);
    cmd_words[3] = 32'(step);
    cmd_words[4] = 32'(count);
    cmd_words[5] = 32'(blocks);
    if ($urandom_range(0, 7) == 0) cmd_words[4][31] = 1'b1;

    // reference
    count = longint'(cmd_words[4]);
    blocks = longint'(cmd_words[5]);
    step = longint'(cmd_words[3]);
    first = longint'($signed(cmd_words[2]));
    last = first + (count - 1) * step;
    bad = count < 1 || count > 255 || blocks < 1 || blocks > 10 || step > 65535 ||
          first < -2_048_000 || last > 2_047_999;

    // the band enable counts in the cycle of the answer, and is random before it
    busy <= engine_busy;
    l1_enable <= 1'($urandom_range(0, 1));
    cmd_valid <= 1'b1;
    @(posedge clk);
    cmd_valid <= 1'b0;
    do begin
      @(negedge clk);
      latency++;
      l1_enable <= (latency == 2) ? !band_off : 1'($urandom_range(0, 1));
      `YF_CHECK(latency <= 3, "answer within three cycles");
    end while (!rsp_valid && latency < 4 && !other_opcode);

    if (other_opcode) begin
      repeat (4) begin
        `YF_CHECK(!rsp_valid, "no answer to another opcode");
        @(negedge clk);
      end
      return;
    end

    ok = !bad && !band_off && !engine_busy;
    reason = bad ? REJ_RANGE : band_off ? REJ_NOT_RUNNING : engine_busy ? REJ_ACQ_BUSY : 8'h00;
    `YF_CHECK_EQ(latency, 3, "answer latency");
    `YF_CHECK_EQ(rsp_ok, ok, "ok");
    `YF_CHECK_EQ(accept, ok, "accept");
    `YF_CHECK_EQ(rsp_reason, reason, "reason");
    if (ok) begin
      accepted++;
      `YF_CHECK_EQ(cmd.code_num, cmd_words[1][5:0], "code number");
      `YF_CHECK_EQ(cmd.mem_src, cmd_words[1][6], "source");
      `YF_CHECK_EQ(cmd.four_ms, cmd_words[1][7], "4 ms code");
      `YF_CHECK_EQ(cmd.quarter, cmd_words[1][9:8], "quarter");
      `YF_CHECK_EQ(longint'(cmd.first_hz), first, "first bin");
      `YF_CHECK_EQ(longint'(cmd.step_hz), step, "step");
      `YF_CHECK_EQ(longint'(cmd.bin_count), count, "bin count");
      `YF_CHECK_EQ(longint'(cmd.block_count), blocks, "block count");
    end else if (bad) begin
      range_rejects++;
    end else if (band_off) begin
      band_rejects++;
    end else begin
      busy_rejects++;
    end
    @(negedge clk);
    `YF_CHECK(!rsp_valid, "one answer cycle");
  endtask

  initial begin
    int unsigned seed;
    seed = yf_tb_pkg::seed_from_plusargs();
    rst_n = 1'b0;
    cmd_valid = 1'b0;
    cmd_words = '0;
    busy = 1'b0;
    l1_enable = 1'b1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int run = 0; run < 5000; run++) begin
      one_command($urandom_range(0, 19) == 0);
      repeat ($urandom_range(0, 3)) @(posedge clk);
    end
    $display("accepted %0d, range %0d, band %0d, busy %0d", accepted, range_rejects,
             band_rejects, busy_rejects);
    `YF_CHECK(accepted > 100 && range_rejects > 100 && band_rejects > 50 && busy_rejects > 50,
              "outcome mix");
    `YF_FINISH
  end

endmodule
