// Streams binary32 fused multiply-add vectors through yf_kf_fma and compares results and flags.
`include "yf_tb_pkg.svh"

module tb_yf_kf_fma;
  import yf_kf_pkg::*;

  typedef struct {
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] c;
    logic [31:0] result;
    bit          nan;
    logic [4:0]  flags;
    longint      issue_cycle;
  } operation_t;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        valid = 1'b0;
  logic [31:0] a;
  logic [31:0] b;
  logic [31:0] c;
  logic        result_valid;
  logic [31:0] result;
  fp_flags_t   flags;

  always #1 clk = ~clk;

  `YF_WATCHDOG(clk, 2000000)

  yf_kf_fma u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(valid),
      .i_a(a),
      .i_b(b),
      .i_c(c),
      .o_valid(result_valid),
      .o_result(result),
      .o_flags(flags)
  );

  operation_t  operations[];
  operation_t  in_flight[$];
  longint      cycle = 0;
  int unsigned checked = 0;
  int unsigned idle_percent = 20;
  bit          done = 0;

  // VECTORS
  task automatic load(string path);
    int fd;
    int count;
    logic [31:0] word_a;
    logic [31:0] word_b;
    logic [31:0] word_c;
    logic [31:0] word_result;
    int nan;
    logic [4:0] word_flags;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    if ($fscanf(fd, "%d", count) != 1) $fatal(1, "no count in %s", path);
    operations = new[count];
    for (int i = 0; i < count; i++) begin
      if ($fscanf(fd, "%h %h %h %h %d %h", word_a, word_b, word_c, word_result, nan, word_flags)
          != 6) begin
        $fatal(1, "unreadable line %0d of %s", i + 2, path);
      end
      operations[i].a      = word_a;
      operations[i].b      = word_b;
      operations[i].c      = word_c;
      operations[i].result = word_result;
      operations[i].nan    = nan != 0;
      operations[i].flags  = word_flags;
    end
    $fclose(fd);
    $display("%0d operations from %s", count, path);
  endtask

  // CYCLE COUNT
  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // RESULT CHECK
  always @(posedge clk) begin
    if (rst_n && result_valid) begin
      if (in_flight.size() == 0) begin
        `YF_CHECK(0, "result without an operation");
      end else begin
        operation_t expected;
        logic [31:0] expected_result;
        string operands;
        expected = in_flight.pop_front();
        expected_result = expected.nan ? CANONICAL_NAN : expected.result;
        operands = $sformatf("%08h * %08h + %08h", expected.a, expected.b, expected.c);
        `YF_CHECK_EQ(cycle - expected.issue_cycle, longint'(FMA_LATENCY),
                     {"latency of ", operands});
        `YF_CHECK_EQ(result, expected_result, {"result of ", operands});
        `YF_CHECK_EQ({flags.invalid, flags.overflow, flags.underflow, flags.inexact},
                     {expected.flags[4], expected.flags[2:0]}, {"flags of ", operands});
        `YF_CHECK_EQ(flags.div_zero, 1'b0, {"divide by zero flag of ", operands});
        checked++;
      end
    end
  end

  // STIMULUS
  initial begin
    automatic string test_dir = ".";
    automatic int unsigned index = 0;
    void'(yf_tb_pkg::seed_from_plusargs());
    void'($value$plusargs("test_dir=%s", test_dir));
    void'($value$plusargs("idle=%d", idle_percent));
    load({test_dir, "/fma_vectors.txt"});

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    while (index < operations.size()) begin
      @(posedge clk);
      if ($urandom_range(99) < idle_percent) begin
        valid <= 1'b0;
        a     <= 'x;
        b     <= 'x;
        c     <= 'x;
      end else begin
        valid <= 1'b1;
        a     <= operations[index].a;
        b     <= operations[index].b;
        c     <= operations[index].c;
        operations[index].issue_cycle = cycle + 1;
        in_flight.push_back(operations[index]);
        index++;
      end
    end
    @(posedge clk);
    valid <= 1'b0;
    a     <= 'x;
    b     <= 'x;
    c     <= 'x;

    repeat (FMA_LATENCY + 4) @(posedge clk);
    `YF_CHECK_EQ(in_flight.size(), 0, "operations without a result");
    `YF_CHECK_EQ(checked, operations.size(), "operations checked");
    $display("%0d operations checked", checked);
    `YF_FINISH
  end

endmodule
