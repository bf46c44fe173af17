// Kalman engine registers: clears against same-cycle results, and DIAG after a DIAG_CHANNEL write.
`include "yf_tb_pkg.svh"

module tb_kf_regs;

  import yf_pkg::*;
  import yf_kf_pkg::*;

  localparam logic [11:0] A_UPDATES = 12'h000;
  localparam logic [11:0] A_DIAG_CHANNEL = 12'h00C;
  localparam logic [11:0] A_DIAG_A = 12'h010;
  localparam logic [11:0] A_FP_FLAGS = 12'h024;
  localparam logic [11:0] A_MAX_LATENCY = 12'h028;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  `YF_WATCHDOG(clk, 20000)

  reg_req_t req = '0;
  logic [31:0] rdata;
  logic done = 1'b0;
  ch_t done_channel = '0;
  logic [4:0][31:0] done_diag = '0;
  logic [31:0] done_latency = '0;
  logic flags_valid = 1'b0;
  fp_flags_t flags = '0;

  yf_kf_regs u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_reg(req),
      .o_reg_rdata(rdata),
      .i_done(done),
      .i_done_channel(done_channel),
      .i_done_fail(6'd0),
      .i_done_isolation(1'b0),
      .i_done_diag(done_diag),
      .i_done_latency(done_latency),
      .i_flags_valid(flags_valid),
      .i_flags(flags)
  );

  // A result offered at one falling edge is taken at the next rising edge and reaches the
  // counters one cycle later, so a write issued one cycle after it meets it.
  task automatic result(input int channel, input int latency);
    done = 1'b1;
    done_channel = CH_W'(channel);
    done_latency = 32'(latency);
    for (int word = 0; word < 5; word++) done_diag[word] = 32'(channel * 16 + word + 1);
    @(negedge clk);
    done = 1'b0;
  endtask

  task automatic access(input bit write, input logic [11:0] addr, input logic [31:0] data);
    req = '{req: 1'b1, wr: write, addr: addr, wdata: data};
    @(negedge clk);
    req = '0;
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] expected, input string what);
    access(1'b0, addr, '0);
    `YF_CHECK_EQ(rdata, expected, what);
  endtask

  initial begin
    void'(yf_tb_pkg::seed_from_plusargs());
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // clears meeting a result
    result(3, 500);
    result(4, 900);
    @(negedge clk);
    expect_reg(A_MAX_LATENCY, 32'd900, "largest latency");
    expect_reg(A_UPDATES, 32'd2, "two updates");
    result(5, 120);
    access(1'b1, A_MAX_LATENCY, 32'd0);
    expect_reg(A_MAX_LATENCY, 32'd120, "latency in the clearing cycle is kept");
    result(6, 80);
    access(1'b1, A_UPDATES, 32'd0);
    expect_reg(A_UPDATES, 32'd1, "update in the clearing cycle counts");
    access(1'b1, A_MAX_LATENCY, 32'd0);
    expect_reg(A_MAX_LATENCY, 32'd0, "clear without a result");
    flags_valid = 1'b1;
    flags = '{invalid: 1'b1, div_zero: 1'b0, overflow: 1'b0, underflow: 1'b0, inexact: 1'b0};
    access(1'b1, A_FP_FLAGS, 32'hf);
    flags_valid = 1'b0;
    expect_reg(A_FP_FLAGS, 32'h1, "flag raised in the clearing cycle stays");

    // DIAG keeps the earlier capture until the selected channel completes
    access(1'b1, A_DIAG_CHANNEL, 32'd9);
    result(9, 10);
    @(negedge clk);
    expect_reg(A_DIAG_A, 32'(9 * 16 + 1), "channel 9 captured");
    access(1'b1, A_DIAG_CHANNEL, 32'd12);
    expect_reg(A_DIAG_A + 12'h4, 32'(9 * 16 + 2), "after the write DIAG still holds channel 9");
    result(11, 10);
    @(negedge clk);
    expect_reg(A_DIAG_A, 32'(9 * 16 + 1), "another channel is not captured");
    result(12, 10);
    @(negedge clk);
    for (int word = 0; word < 5; word++) begin
      expect_reg(A_DIAG_A + 12'(4 * word), 32'(12 * 16 + word + 1), "channel 12 captured");
    end

    `YF_FINISH
  end

endmodule
