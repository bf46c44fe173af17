// Random push and pop with backpressure on yf_fifo against a queue model.
`include "yf_tb_pkg.svh"

module tb_yf_fifo #(
    parameter int unsigned DEPTH  = 8,
    parameter int unsigned WIDTH  = 16,
    parameter int unsigned PUSHES = 4000
);

  localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam bit USE_RAM = DEPTH * WIDTH > 4096;
  localparam int unsigned MAX_LATENCY = USE_RAM ? 3 : 1;  // push to valid

  logic                          clk = 1'b0;
  logic                          rst_n;
  logic                          in_valid;
  logic                          in_ready;
  logic        [      WIDTH-1:0] in_data;
  logic                          out_valid;
  logic                          out_ready;
  logic        [      WIDTH-1:0] out_data;
  logic        [COUNT_WIDTH-1:0] count;

  logic        [      WIDTH-1:0] model                                                        [$];
  int unsigned                   pushed = 0;
  int unsigned                   popped = 0;
  int unsigned                   wait_cycles = 0;  // cycles with data stored but none offered
  int unsigned                   valid_percent = 50;
  int unsigned                   ready_percent = 50;

  always #1 clk = !clk;

  yf_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_in_valid(in_valid),
      .o_in_ready(in_ready),
      .i_in_data(in_data),
      .o_out_valid(out_valid),
      .i_out_ready(out_ready),
      .o_out_data(out_data),
      .o_count(count)
  );

  `YF_WATCHDOG(clk, 40 * PUSHES + 10000)

  // SCOREBOARD
  // Runs on the values seen just before each rising edge.
  task automatic observe();
    `YF_CHECK_EQ(count, COUNT_WIDTH'(model.size()), "count");
    `YF_CHECK_EQ(in_ready, model.size() < DEPTH, "ready while not full");
    `YF_CHECK(!out_valid || model.size() != 0, "valid while empty");
    if (!USE_RAM) begin
      `YF_CHECK_EQ(out_valid, model.size() != 0, "valid while not empty");
    end

    if (model.size() != 0 && !out_valid) begin
      wait_cycles++;
      `YF_CHECK(wait_cycles < MAX_LATENCY, "stored word not offered");
    end else begin
      wait_cycles = 0;
    end

    if (out_valid && out_ready && model.size() != 0) begin
      logic [WIDTH-1:0] expected = model.pop_front();
      `YF_CHECK_EQ(out_data, expected, $sformatf("word %0d", popped));
      popped++;
    end
    if (in_valid && in_ready) begin
      model.push_back(in_data);
      pushed++;
    end
  endtask

  // DRIVERS
  // A word offered stays offered, unchanged, until it is taken.
  task automatic drive();
    if (!in_valid || in_ready) begin
      in_valid <= ($urandom_range(99) < valid_percent);
      in_data  <= WIDTH'({$urandom(), $urandom(), $urandom(), $urandom()});
    end
    out_ready <= ($urandom_range(99) < ready_percent);
  endtask

  task automatic cycle();
    @(posedge clk);
    observe();
    drive();
  endtask

  task automatic reset_dut(int unsigned cycles);
    rst_n    <= 1'b0;
    in_valid <= 1'b1;  // offered during reset, must not be taken
    in_data  <= '1;
    repeat (cycles) begin
      @(posedge clk);
      `YF_CHECK(!in_ready, "ready during reset");
    end
    @(posedge clk);
    `YF_CHECK(!in_ready, "ready during reset");
    model.delete();
    wait_cycles = 0;
    rst_n <= 1'b1;
  endtask

  // SEQUENCE
  initial begin
    void'(yf_tb_pkg::seed_from_plusargs());
    in_valid  = 1'b0;
    in_data   = '0;
    out_ready = 1'b0;
    reset_dut(3);

    // accepted in the first cycle after reset
    in_valid <= 1'b1;
    in_data  <= WIDTH'(32'h5a5a_1234);
    cycle();
    `YF_CHECK(in_ready, "ready in the first cycle after reset");

    // fill and drain
    valid_percent = 100;
    ready_percent = 0;
    repeat (DEPTH + 4) cycle();
    `YF_CHECK_EQ(count, COUNT_WIDTH'(DEPTH), "full count");
    valid_percent = 0;
    ready_percent = 100;
    repeat (DEPTH + 2 * MAX_LATENCY + 2) cycle();
    `YF_CHECK_EQ(count, COUNT_WIDTH'(0), "empty count");

    // streaming at one word per cycle
    valid_percent = 100;
    ready_percent = 100;
    repeat (MAX_LATENCY + 2) cycle();
    if (DEPTH > MAX_LATENCY + 1) begin
      automatic int unsigned start = popped;
      repeat (64) cycle();
      `YF_CHECK_EQ(popped - start, 64, "words per 64 streaming cycles");
    end

    // random traffic in phases of different pressure
    while (pushed < PUSHES / 2) begin
      valid_percent = $urandom_range(100, 10);
      ready_percent = $urandom_range(100, 10);
      repeat ($urandom_range(200, 20)) cycle();
    end

    // reset with words inside, then traffic again
    while (model.size() < (DEPTH + 1) / 2) begin
      valid_percent = 100;
      ready_percent = 0;
      cycle();
    end
    reset_dut(2);
    cycle();
    `YF_CHECK_EQ(count, COUNT_WIDTH'(0), "count after reset");
    `YF_CHECK(!out_valid, "valid after reset");
    while (pushed < PUSHES) begin
      valid_percent = $urandom_range(100, 10);
      ready_percent = $urandom_range(100, 10);
      repeat ($urandom_range(200, 20)) cycle();
    end

    // drain
    valid_percent = 0;
    ready_percent = 100;
    repeat (DEPTH + 2 * MAX_LATENCY + 2) cycle();
    `YF_CHECK_EQ(model.size(), 0, "words left at the end");
    $display("pushed %0d popped %0d", pushed, popped);
    `YF_FINISH
  end

endmodule
