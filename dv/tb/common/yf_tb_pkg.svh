// Check counters, result line, seeding and watchdog shared by every testbench.
`ifndef YF_TB_PKG_SVH
`define YF_TB_PKG_SVH

package yf_tb_pkg;

  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned max_reported = 20;  // failed checks printed in full

  // SEEDING
  function automatic int unsigned seed_from_plusargs();
    int unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("seed %0d", seed);
    return seed;
  endfunction

  // A four-state simulator keeps an x, a two-state one turns it into a value.
  function automatic bit four_state();
    logic probe;
    probe = 1'bx;
    return $isunknown(probe);
  endfunction

  // CHECKS
  function automatic void check(bit pass, string what, string file, int line);
    checks++;
    if (!pass) begin
      errors++;
      if (errors <= max_reported) begin
        $display("ERROR %s:%0d at %0t: %s", file, line, $time, what);
      end
    end
  endfunction

  // RESULT LINE
  // A run passes only with some checks made and none failed.
  function automatic void finish();
    if (errors == 0 && checks > 0) begin
      $display("YF_TB PASS checks=%0d", checks);
    end else begin
      $display("YF_TB FAIL errors=%0d checks=%0d", errors, checks);
      $fatal(1, "test failed");
    end
  endfunction

endpackage

`define YF_CHECK(COND, MSG) \
  yf_tb_pkg::check((COND), (MSG), `__FILE__, `__LINE__)

// The arguments are evaluated more than once, so they must have no side effects.
`define YF_CHECK_EQ(ACTUAL, EXPECTED, MSG) \
  yf_tb_pkg::check((ACTUAL) === (EXPECTED), \
                   $sformatf("%s: got 'h%0h, expected 'h%0h", (MSG), (ACTUAL), (EXPECTED)), \
                   `__FILE__, `__LINE__)

`define YF_FINISH \
  begin \
    yf_tb_pkg::finish(); \
    $finish; \
  end

// The watchdog counts clock cycles, not time, and a plusarg can raise its limit. It counts in an
// always block, which costs a compiled simulator far less than a process resumed every cycle.
`define YF_WATCHDOG(CLK, CYCLES) \
  int unsigned yf_watchdog_limit = (CYCLES); \
  int unsigned yf_watchdog_count = 0; \
  initial void'($value$plusargs("watchdog=%d", yf_watchdog_limit)); \
  always @(posedge CLK) begin : yf_watchdog \
    yf_watchdog_count <= yf_watchdog_count + 1; \
    if (yf_watchdog_count + 1 >= yf_watchdog_limit) begin \
      $fatal(1, "WATCHDOG: no end after %0d cycles", yf_watchdog_limit); \
    end \
  end

`endif
