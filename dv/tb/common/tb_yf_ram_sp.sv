// Random reads and writes on yf_ram_sp against an associative-array model.
`include "yf_tb_pkg.svh"

module tb_yf_ram_sp #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned WIDTH = 24,
    parameter int unsigned ACCESSES = 20000
);

  localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic                         clk = 1'b0;
  logic                         rst_n;
  logic                         req;
  logic                         write;
  logic        [ADDR_WIDTH-1:0] addr;
  logic        [     WIDTH-1:0] wdata;
  logic        [     WIDTH-1:0] rdata;

  logic        [     WIDTH-1:0] model               [int unsigned];
  bit                           read_pending = 1'b0;
  int unsigned                  read_addr;
  int unsigned                  reads_known = 0;
  int unsigned                  reads_unwritten = 0;
  bit                           four_state;

  always #1 clk = !clk;

  yf_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_req  (req),
      .i_write(write),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  `YF_WATCHDOG(clk, 2 * ACCESSES + 1000)

  // SCOREBOARD
  task automatic observe();
    if (read_pending) begin
      if (model.exists(read_addr)) begin
        `YF_CHECK_EQ(rdata, model[read_addr], $sformatf("read of word %0d", read_addr));
        reads_known++;
      end else begin
        // only a four-state simulator can tell an unwritten word
        if (four_state) begin
          `YF_CHECK_EQ(rdata, {WIDTH{1'bx}}, $sformatf("read of unwritten word %0d", read_addr));
        end
        reads_unwritten++;
      end
    end
    read_pending = req && !write;
    read_addr = 32'(addr);
    if (req && write) begin
      model[32'(addr)] = wdata;
    end
  endtask

  // DRIVER
  // Half the accesses go to a few hot words, the rest anywhere.
  task automatic drive(int unsigned req_percent, int unsigned write_percent);
    int unsigned word;
    word = ($urandom_range(1) == 0) ? $urandom_range(3) : $urandom_range(DEPTH - 1);
    if (word >= DEPTH) word = DEPTH - 1;
    req   <= $urandom_range(99) < req_percent;
    write <= $urandom_range(99) < write_percent;
    addr  <= ADDR_WIDTH'(word);
    wdata <= WIDTH'({$urandom(), $urandom(), $urandom(), $urandom()});
  endtask

  initial begin
    void'(yf_tb_pkg::seed_from_plusargs());
    four_state = yf_tb_pkg::four_state();
    rst_n = 1'b0;
    req = 1'b0;
    write = 1'b0;
    addr = '0;
    wdata = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // sparse reads of unwritten words, then writes and reads in phases
    for (int unsigned access = 0; access < ACCESSES; access ++) begin
      @(posedge clk);
      observe();
      if (access < ACCESSES / 20) begin
        drive(70, 10);
      end else begin
        drive(access % 1000 < 500 ? 100 : 60, access % 3000 < 1500 ? 50 : 20);
      end
    end

    // read back every written word
    foreach (model[word]) begin
      @(posedge clk);
      observe();
      req   <= 1'b1;
      write <= 1'b0;
      addr  <= ADDR_WIDTH'(word);
    end
    @(posedge clk);
    observe();
    req <= 1'b0;
    @(posedge clk);
    observe();

    $display("reads of written words %0d, of unwritten words %0d", reads_known, reads_unwritten);
    `YF_CHECK(reads_known > ACCESSES / 10, "enough reads of written words");
    `YF_CHECK(reads_unwritten > 0, "some reads of unwritten words");
    `YF_FINISH
  end

endmodule
