// Binary32 divisions from a vector file, streamed through yf_kf_div and checked bit for bit.
`include "yf_tb_pkg.svh"

module tb_yf_kf_div;

  import yf_kf_pkg::*;

  typedef struct {
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] result;
    fp_flags_t   flags;
    longint      issued;  // cycle of i_valid
  } op_t;

  logic             clk = 1'b0;
  logic             rst_n;
  logic             in_valid;
  logic      [31:0] in_a;
  logic      [31:0] in_b;
  logic             out_valid;
  logic      [31:0] out_result;
  fp_flags_t        out_flags;

  always #1 clk = !clk;

  yf_kf_div u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .i_a(in_a),
      .i_b(in_b),
      .o_valid(out_valid),
      .o_result(out_result),
      .o_flags(out_flags)
  );

  `YF_WATCHDOG(clk, 2000000)

  string       test_dir = ".";
  int unsigned idle_percent = 25;
  op_t         pending           [$];
  longint      cycle = 0;
  int unsigned expected_ops = 0;
  int unsigned sent = 0;
  int unsigned checked = 0;
  int unsigned nan_results = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // RESULT CHECK
  // A NaN from the reference, with whatever payload, must come out as the canonical NaN.
  function automatic bit is_nan(logic [31:0] value);
    return value[30:23] == 8'hff && value[22:0] != '0;
  endfunction

  always @(posedge clk) begin
    if (rst_n === 1'b1 && out_valid !== 1'b0) begin
      if (pending.size() == 0) begin
        `YF_CHECK(0, $sformatf("result without an operation, o_valid %b", out_valid));
      end else begin
        op_t op;
        logic [31:0] expected;
        op = pending.pop_front();
        expected = is_nan(op.result) ? CANONICAL_NAN : op.result;
        if (is_nan(op.result)) nan_results++;
        `YF_CHECK_EQ(cycle - op.issued, longint'(DIV_LATENCY), $sformatf(
                     "latency of %h / %h", op.a, op.b));
        `YF_CHECK_EQ(out_result, expected, $sformatf("result of %h / %h", op.a, op.b));
        `YF_CHECK_EQ(out_flags, op.flags, $sformatf("flags of %h / %h", op.a, op.b));
        checked++;
      end
    end
  end

  // STIMULUS
  initial begin
    int          fd;
    int          fields;
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] result;
    logic [ 7:0] flags;

    void'($value$plusargs("test_dir=%s", test_dir));
    void'($value$plusargs("idle=%d", idle_percent));
    void'(yf_tb_pkg::seed_from_plusargs());

    fd = $fopen({test_dir, "/div_vectors.txt"}, "r");
    if (fd == 0) $fatal(1, "no div_vectors.txt in %s", test_dir);
    if ($fscanf(fd, "%d", expected_ops) != 1) $fatal(1, "no operation count in div_vectors.txt");

    // Operands that arrive in reset must never come out.
    rst_n    = 1'b0;
    in_valid = 1'b1;
    in_a     = 32'h3f800000;
    in_b     = 32'h40000000;
    repeat (8) @(posedge clk);
    #0.5;
    rst_n = 1'b1;
    in_valid = 1'b0;

    while (sent < expected_ops) begin
      @(negedge clk);
      if ($urandom_range(99) < idle_percent) begin
        in_valid = 1'b0;
        in_a     = $urandom;
        in_b     = $urandom;
      end else begin
        op_t op;
        fields = $fscanf(fd, "%h %h %h %h", a, b, result, flags);
        if (fields != 4)
          $fatal(1, "div_vectors.txt ends after %0d of %0d operations", sent, expected_ops);
        op.a      = a;
        op.b      = b;
        op.result = result;
        op.flags  = fp_flags_t'(flags[4:0]);
        op.issued = cycle;
        pending.push_back(op);
        in_valid = 1'b1;
        in_a     = a;
        in_b     = b;
        sent++;
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
    $fclose(fd);

    repeat (DIV_LATENCY + 4) @(posedge clk);
    `YF_CHECK_EQ(pending.size(), 0, "operations without a result");
    `YF_CHECK_EQ(checked, expected_ops, "operations checked");
    $display("checked %0d operations, %0d with a NaN result", checked, nan_results);
    `YF_FINISH
  end

endmodule
