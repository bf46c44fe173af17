// Conditioning counters: a dropped beat in the cycle of a clearing write is counted.
`include "yf_tb_pkg.svh"

module tb_cond_counters;

  import yf_pkg::*;

  localparam logic [11:0] A_STATUS = 12'h010;
  localparam logic [11:0] A_OVERFLOW_COUNT = 12'h014;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  `YF_WATCHDOG(clk, 20000)

  logic tvalid = 1'b0;
  logic tready;
  logic out_valid;
  sample_t sample;
  reg_req_t req = '0;
  logic [31:0] rdata;
  logic overflow_irq;
  int drops = 0;

  yf_sample_cond u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_tvalid(tvalid),
      .o_tready(tready),
      .i_tdata(8'h11),
      .o_valid(out_valid),
      .o_sample(sample),
      .i_ready(1'b0),
      .i_reg(req),
      .o_reg_rdata(rdata),
      .o_overflow_irq(overflow_irq)
  );

  always @(posedge clk) if (overflow_irq) drops++;

  task automatic access(input bit write, input logic [11:0] addr, input logic [31:0] data);
    req = '{req: 1'b1, wr: write, addr: addr, wdata: data};
    @(negedge clk);
    req = '0;
  endtask

  initial begin
    void'(yf_tb_pkg::seed_from_plusargs());
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // the output is never taken, so the FIFO fills and every later beat is dropped
    tvalid = 1'b1;
    while (drops < 20) @(negedge clk);

    // each clear meets a drop in its own cycle
    for (int round = 0; round < 3; round++) begin
      access(1'b1, A_OVERFLOW_COUNT, 32'd0);
      access(1'b0, A_OVERFLOW_COUNT, 32'd0);
      `YF_CHECK_EQ(rdata, 32'd1, "drop in the clearing cycle counts");
      access(1'b1, A_STATUS, 32'd1);
      access(1'b0, A_STATUS, 32'd0);
      `YF_CHECK_EQ(rdata, 32'd1, "overflow status stays set");
      repeat (5) @(negedge clk);
    end

    // without drops the clear leaves zero
    tvalid = 1'b0;
    repeat (4) @(negedge clk);
    access(1'b1, A_OVERFLOW_COUNT, 32'd0);
    access(1'b0, A_OVERFLOW_COUNT, 32'd0);
    `YF_CHECK_EQ(rdata, 32'd0, "clear without a drop");
    access(1'b1, A_STATUS, 32'd1);
    access(1'b0, A_STATUS, 32'd0);
    `YF_CHECK_EQ(rdata, 32'd0, "status cleared");

    `YF_FINISH
  end

endmodule
