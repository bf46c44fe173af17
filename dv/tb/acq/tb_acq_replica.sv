// Replica samples of yf_acq_replica for Gold and memory codes against a code model in the testbench.
`include "yf_tb_pkg.svh"

module tb_acq_replica;

  import yf_pkg::*;
  import yf_acq_pkg::*;

  localparam int unsigned CM_WORDS = 20480;

  logic                     clk = 1'b0;
  logic                     rst_n;
  logic                     start;
  logic                     mem_src;
  logic [              5:0] code_num;
  logic                     four_ms;
  logic [              1:0] quarter;
  lfsr_cfg_t                g1;
  lfsr_cfg_t                g2;
  logic                     loaded;
  logic                     code_valid;
  logic                     code_ready;
  logic [             14:0] code_addr;
  logic                     code_rvalid;
  logic [             31:0] code_rdata;
  logic                     emit;
  logic                     valid;
  logic signed [WIPE_W-1:0] value;

  always #1 clk = !clk;

  yf_acq_replica u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_start      (start),
      .i_mem_src    (mem_src),
      .i_code_num   (code_num),
      .i_four_ms    (four_ms),
      .i_quarter    (quarter),
      .i_g1         (g1),
      .i_g2         (g2),
      .o_loaded     (loaded),
      .o_code_valid (code_valid),
      .i_code_ready (code_ready),
      .o_code_addr  (code_addr),
      .i_code_rvalid(code_rvalid),
      .i_code_rdata (code_rdata),
      .i_emit       (emit),
      .o_valid      (valid),
      .o_value      (value)
  );

  `YF_WATCHDOG(clk, 200_000)

  // CODE MEMORY MODEL
  // Ready is random, and read data follows one cycle after a taken request.
  logic [31:0] code_mem[CM_WORDS];

  always @(posedge clk) begin
    code_ready <= ($urandom_range(0, 3) != 0);
    code_rvalid <= code_valid && code_ready;
    code_rdata <= (code_valid && code_ready) ? code_mem[code_addr] : 32'hxxxx_xxxx;
  end

  // CODE MODEL
  // Generators as the lane rules state them: state bit i is stage i+1, the
  // output is stage L, a step shifts up and feeds the parity of state & mask.
  function automatic bit lfsr_out(int unsigned state, lfsr_cfg_t cfg);
    if (cfg.length == 0) return 1'b0;
    return state[cfg.length-1];
  endfunction

  function automatic int unsigned lfsr_step(int unsigned state, lfsr_cfg_t cfg);
    int unsigned mask = (1 << cfg.length) - 1;
    bit feedback = ^(state & cfg.mask);
    return ((state << 1) | feedback) & mask;
  endfunction

  function automatic bit gold_chip(int unsigned chip);
    int unsigned s1 = g1.init & ((1 << g1.length) - 1);
    int unsigned s2 = g2.init & ((1 << g2.length) - 1);
    int unsigned c1 = 0;
    int unsigned c2 = 0;
    for (int unsigned step = 0; step < chip; step++) begin
      c1++;
      c2++;
      if (g1.reload != 0 && c1 == g1.reload) begin
        s1 = g1.init & ((1 << g1.length) - 1);
        c1 = 0;
      end else begin
        s1 = lfsr_step(s1, g1);
      end
      if (g2.reload != 0 && c2 == g2.reload) begin
        s2 = g2.init & ((1 << g2.length) - 1);
        c2 = 0;
      end else begin
        s2 = lfsr_step(s2, g2);
      end
    end
    return lfsr_out(s1, g1) ^ lfsr_out(s2, g2);
  endfunction

  function automatic bit code_chip(int unsigned chip);
    if (mem_src) return code_mem[320 * code_num + chip / 32][chip%32];
    return gold_chip(chip);
  endfunction

  // ONE REPLICA
  task automatic replica(string name);
    bit chips[CHIPS];
    int unsigned first = four_ms ? 1023 * quarter : 0;
    int unsigned count = 0;
    int unsigned mismatches = 0;
    for (int unsigned chip = 0; chip < CHIPS; chip++) chips[chip] = code_chip(first + chip);

    repeat ($urandom_range(1, 5)) @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    @(posedge clk);
    while (!loaded) @(posedge clk);
    repeat ($urandom_range(0, 3)) @(posedge clk);
    emit <= 1'b1;
    @(posedge clk);
    emit <= 1'b0;

    // two passes, so the chip register must come back to its start
    for (int pass = 0; pass < 2; pass++) begin
      if (pass == 1) begin
        @(posedge clk);
        emit <= 1'b1;
        @(posedge clk);
        emit <= 1'b0;
      end
      for (int unsigned n = 0; n < ACQ_N; n++) begin
        int unsigned position = 1023 * n;
        int unsigned chip = position / 4096;
        bit half = (position % 4096) >= 2048;
        bit negative = chips[chip] ^ (four_ms && half);
        int expected = negative ? -128 : 128;
        @(negedge clk);
        `YF_CHECK(valid, $sformatf("%s: valid at sample %0d", name, n));
        if (int'(value) != expected) mismatches++;
        `YF_CHECK_EQ(int'(value), expected, $sformatf("%s: sample %0d", name, n));
        count++;
        @(posedge clk);
      end
      @(negedge clk);
      `YF_CHECK(!valid, $sformatf("%s: valid after the last sample", name));
    end
    $display("%s: %0d samples, %0d mismatches", name, count, mismatches);
  endtask

  initial begin
    int unsigned seed;
    seed = yf_tb_pkg::seed_from_plusargs();
    for (int word = 0; word < CM_WORDS; word++) code_mem[word] = $urandom();
    rst_n = 1'b0;
    start = 1'b0;
    emit = 1'b0;
    mem_src = 1'b0;
    code_num = '0;
    four_ms = 1'b0;
    quarter = '0;
    g1 = '0;
    g2 = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // C/A generators
    g1 = '{mask: 14'h204, length: 4'd10, init: 14'h3FF, reload: 14'd0};
    g2 = '{mask: 14'h3A6, length: 4'd10, init: 14'h2C8, reload: 14'd0};
    replica("gold 1 ms");

    // Gold generators with a short-cycle reload, as a 4 ms code in quarter 2
    g1 = '{mask: 14'h1B00, length: 4'd13, init: 14'h1FFF, reload: 14'd700};
    g2 = '{mask: 14'h0A5, length: 4'd9, init: 14'h155, reload: 14'd0};
    four_ms = 1'b1;
    quarter = 2'd2;
    replica("gold 4 ms quarter 2");

    mem_src = 1'b1;
    for (int q = 0; q < 4; q++) begin
      code_num = 6'($urandom_range(0, 63));
      quarter = 2'(q);
      replica($sformatf("memory code %0d quarter %0d", code_num, q));
    end
    code_num = 6'd63;
    four_ms = 1'b0;
    quarter = 2'd3;
    replica("memory code 63, 1 ms");
    `YF_FINISH
  end

endmodule
