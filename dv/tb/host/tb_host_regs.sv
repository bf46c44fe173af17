// Host register file testbench: clearing writes and coalescing rules that meet in one cycle.
`include "yf_tb_pkg.svh"

module tb_host_regs;

  import yf_pkg::*;

  localparam int unsigned NUM_RINGS = 5;
  localparam logic [11:0] A_IRQ_STATUS = 12'h010;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h014;

  function automatic logic [11:0] ring_reg(int ring, int offset);
    return 12'(32'h100 + 32'h40 * ring + offset);
  endfunction

  localparam int R_OVERFLOW = 'h18;
  localparam int R_COAL_COUNT = 'h1c;
  localparam int R_COAL_TIMER = 'h20;

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // The inputs set at the falling edge in cycle n are taken by the rising edge that ends it.
  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  `YF_WATCHDOG(clk, 20000)

  reg_req_t req = '0;
  logic [31:0] rdata;
  logic [1:0] band_enable;
  logic [1:0] sample_overflow = '0;
  logic [1:0] overflow_episode;
  logic irq;
  logic [63:0] cmd_base;
  logic [4:0] cmd_size;
  logic cmd_enable;
  logic cmd_start;
  logic cmd_resume;
  logic [15:0] cmd_tail;
  logic [63:0] ring_base[NUM_RINGS];
  logic [4:0] ring_size[NUM_RINGS];
  logic [NUM_RINGS-1:0] ring_enable;
  logic [NUM_RINGS-1:0] ring_start;
  logic [23:0] ring_rd[NUM_RINGS];
  logic [3:0] ring_credit[NUM_RINGS];
  logic [23:0] ring_wr[NUM_RINGS];
  logic [NUM_RINGS-1:0] write_error = '0;
  logic [NUM_RINGS-1:0] advance = '0;
  logic [1:0] drops[NUM_RINGS];

  initial begin
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      drops[ring] = '0;
      ring_wr[ring] = '0;
    end
  end

  yf_host_regs u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_req(req),
      .o_rdata(rdata),
      .o_band_enable(band_enable),
      .i_sample_overflow(sample_overflow),
      .o_overflow_episode(overflow_episode),
      .o_irq(irq),
      .o_cmd_base(cmd_base),
      .o_cmd_size(cmd_size),
      .o_cmd_enable(cmd_enable),
      .o_cmd_start(cmd_start),
      .o_cmd_resume(cmd_resume),
      .o_cmd_tail(cmd_tail),
      .i_cmd_head(16'd0),
      .i_cmd_halted(1'b0),
      .i_cmd_read_error(1'b0),
      .o_ring_base(ring_base),
      .o_ring_size(ring_size),
      .o_ring_enable(ring_enable),
      .o_ring_start(ring_start),
      .o_ring_rd(ring_rd),
      .o_ring_credit(ring_credit),
      .i_ring_wr(ring_wr),
      .i_ring_write_error(write_error),
      .i_ring_advance(advance),
      .i_ring_drops(drops)
  );

  // REGISTER ACCESS
  // Every input changes at the falling edge, so a write and the hardware inputs set with it are
  // seen by the same rising edge.
  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data);
    req = '{req: 1'b1, wr: 1'b1, addr: addr, wdata: data};
    @(negedge clk);
    req = '0;
    sample_overflow = '0;
    write_error = '0;
    advance = '0;
    for (int ring = 0; ring < NUM_RINGS; ring++) drops[ring] = '0;
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] mask,
                            input logic [31:0] expected, input string what);
    req = '{req: 1'b1, wr: 1'b0, addr: addr, wdata: '0};
    @(negedge clk);
    req = '0;
    `YF_CHECK_EQ(rdata & mask, expected, what);
  endtask

  task automatic pulse_advance(int ring, int count);
    repeat (count) begin
      advance[ring] = 1'b1;
      @(negedge clk);
      advance[ring] = 1'b0;
    end
  endtask

  // One record, then a second one exactly in the cycle in which the timer of the first fires.
  // Returns that cycle.
  task automatic record_at_timer(int ring, int timer, output longint unsigned fired);
    pulse_advance(ring, 1);
    repeat (timer - 1) @(negedge clk);
    fired = cycle;
    advance[ring] = 1'b1;
    @(negedge clk);
    advance[ring] = 1'b0;
  endtask

  task automatic expect_irq_from(longint unsigned first, string what);
    while (cycle < first - 1) begin
      `YF_CHECK_EQ(irq, 1'b0, {what, ", before"});
      @(negedge clk);
    end
    `YF_CHECK_EQ(irq, 1'b0, {what, ", last cycle before"});
    @(negedge clk);
    `YF_CHECK_EQ(irq, 1'b1, {what, ", first cycle"});
  endtask

  // Coalescing with RING_COAL_TIMER 100: a record in the cycle the timer fires, once with
  // RING_COAL_COUNT 2, where it also meets the count rule, and once with 3, where it does not.
  task automatic timer_and_count_cycle();
    longint unsigned fired;
    write_reg(A_IRQ_STATUS, 32'h1f);
    write_reg(A_IRQ_ENABLE, 32'h04);
    write_reg(ring_reg(2, R_COAL_COUNT), 32'd2);
    write_reg(ring_reg(2, R_COAL_TIMER), 32'd100);
    record_at_timer(2, 100, fired);
    expect_irq_from(fired + 2, "both rules in one cycle");
    expect_reg(A_IRQ_STATUS, 32'h1f, 32'h04, "one interrupt for both rules");
    write_reg(A_IRQ_STATUS, 32'h04);
    repeat (250) @(negedge clk);
    expect_reg(A_IRQ_STATUS, 32'h1f, 32'h0, "the record met the count rule and starts no count");
    pulse_advance(2, 1);
    repeat (20) @(negedge clk);
    expect_reg(A_IRQ_STATUS, 32'h1f, 32'h0, "a later record starts the next count");
    pulse_advance(2, 1);
    expect_reg(A_IRQ_STATUS, 32'h1f, 32'h04, "its second record meets the count");
    write_reg(A_IRQ_STATUS, 32'h04);
    repeat (250) @(negedge clk);
    expect_reg(A_IRQ_STATUS, 32'h1f, 32'h0, "count cleared");

    write_reg(ring_reg(2, R_COAL_COUNT), 32'd3);
    record_at_timer(2, 100, fired);
    expect_irq_from(fired + 2, "timer with a record two of three");
    write_reg(A_IRQ_STATUS, 32'h04);
    @(negedge clk);
    expect_irq_from(fired + 102, "that record's own timer");
    write_reg(A_IRQ_STATUS, 32'h04);
    repeat (250) @(negedge clk);
    expect_reg(A_IRQ_STATUS, 32'h1f, 32'h0, "no third interrupt");
    write_reg(ring_reg(2, R_COAL_TIMER), 32'd0);
  endtask

  // TESTS
  initial begin
    void'(yf_tb_pkg::seed_from_plusargs());
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // a coalescing event in the cycle of the clearing write stays set
    write_reg(A_IRQ_ENABLE, 32'h1f);
    pulse_advance(4, 1);
    expect_reg(A_IRQ_STATUS, 32'h1f, 32'h10, "ring 4 coalescing by count");
    advance[4] = 1'b1;
    write_reg(A_IRQ_STATUS, 32'h10);
    expect_reg(A_IRQ_STATUS, 32'h1f, 32'h10, "coalescing set wins over W1C");
    @(negedge clk);
    `YF_CHECK_EQ(irq, 1'b1, "interrupt stays high");
    write_reg(A_IRQ_STATUS, 32'h10);
    expect_reg(A_IRQ_STATUS, 32'h1f, 32'h0, "W1C without a set clears");

    // a write error in the cycle of the clearing write stays set
    write_error[2] = 1'b1;
    write_reg(A_IRQ_STATUS, 32'h400);
    expect_reg(A_IRQ_STATUS, 32'h1f00, 32'h400, "write error set wins over W1C");
    write_reg(A_IRQ_STATUS, 32'h400);
    expect_reg(A_IRQ_STATUS, 32'h1f00, 32'h0, "write error cleared");

    // a drop in the cycle of the clearing write stays set and continues the episode
    sample_overflow[0] = 1'b1;
    #1;
    `YF_CHECK_EQ(overflow_episode, 2'b01, "first drop opens an episode");
    @(negedge clk);
    #1;
    `YF_CHECK_EQ(overflow_episode, 2'b00, "later drop continues the episode");
    write_reg(A_IRQ_STATUS, 32'h2_0000);
    expect_reg(A_IRQ_STATUS, 32'h6_0000, 32'h2_0000, "overflow set wins over W1C");
    write_reg(A_IRQ_STATUS, 32'h2_0000);
    expect_reg(A_IRQ_STATUS, 32'h6_0000, 32'h0, "overflow cleared");
    sample_overflow[1] = 1'b1;
    #1;
    `YF_CHECK_EQ(overflow_episode, 2'b10, "drop after the clear opens an episode");
    @(negedge clk);
    sample_overflow[1] = 1'b0;

    // a drop in the cycle of the RC write is counted after the clear
    drops[1] = 2'd2;
    @(negedge clk);
    drops[1] = 2'd0;
    expect_reg(ring_reg(1, R_OVERFLOW), '1, 32'd2, "two drops counted");
    drops[1] = 2'd1;
    write_reg(ring_reg(1, R_OVERFLOW), 32'd0);
    expect_reg(ring_reg(1, R_OVERFLOW), '1, 32'd1, "drop in the clearing cycle counts");
    drops[1] = 2'd2;
    write_reg(ring_reg(1, R_OVERFLOW), 32'd0);
    expect_reg(ring_reg(1, R_OVERFLOW), '1, 32'd2, "two drops in the clearing cycle count");
    write_reg(ring_reg(1, R_OVERFLOW), 32'd0);
    expect_reg(ring_reg(1, R_OVERFLOW), '1, 32'd0, "RC without a drop clears");

    // coalescing at a count at or above a lowered threshold
    write_reg(A_IRQ_STATUS, 32'h1f);
    write_reg(ring_reg(3, R_COAL_COUNT), 32'd8);
    pulse_advance(3, 5);
    expect_reg(A_IRQ_STATUS, 32'h1f, 32'h0, "five of eight records");
    write_reg(ring_reg(3, R_COAL_COUNT), 32'd3);
    repeat (4) @(negedge clk);
    expect_reg(A_IRQ_STATUS, 32'h1f, 32'h0, "lowered threshold waits for a record");
    pulse_advance(3, 1);
    expect_reg(A_IRQ_STATUS, 32'h1f, 32'h8, "sixth record fires at three");
    write_reg(A_IRQ_STATUS, 32'h8);
    pulse_advance(3, 2);
    expect_reg(A_IRQ_STATUS, 32'h1f, 32'h0, "count restarts after the event");
    pulse_advance(3, 1);
    expect_reg(A_IRQ_STATUS, 32'h1f, 32'h8, "third record fires");
    write_reg(A_IRQ_STATUS, 32'h8);

    timer_and_count_cycle();

    `YF_FINISH
  end

endmodule
