// Random reads and writes on yf_ram_1r1w against an associative-array model.
`include "yf_tb_pkg.svh"

module tb_yf_ram_1r1w #(
    parameter int unsigned DEPTH  = 16,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned CYCLES = 20000
);

  localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic clk = 1'b0;
  logic rst_n;
  logic rd_en;
  logic [ADDR_WIDTH-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;
  logic wr_en;
  logic [ADDR_WIDTH-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;

  logic [WIDTH-1:0] model[int unsigned];
  bit read_pending = 1'b0;
  bit read_known;
  logic [WIDTH-1:0] read_expected;
  int unsigned read_word;
  int unsigned reads_known = 0;
  int unsigned reads_unwritten = 0;
  int unsigned same_word = 0;  // reads of the word written in that cycle
  bit four_state;

  always #1 clk = !clk;

  yf_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_rd_en(rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data),
      .i_wr_en(wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data)
  );

  `YF_WATCHDOG(clk, 2 * CYCLES + 1000)

  // SCOREBOARD
  // The expected word is taken before this cycle's write, so a read of the
  // word being written expects the old word.
  task automatic observe();
    if (read_pending) begin
      if (read_known) begin
        `YF_CHECK_EQ(rd_data, read_expected, $sformatf("read of word %0d", read_word));
        reads_known++;
      end else begin
        if (four_state) begin
          `YF_CHECK_EQ(rd_data, {WIDTH{1'bx}}, $sformatf("read of unwritten word %0d", read_word));
        end
        reads_unwritten++;
      end
    end
    read_pending = rd_en;
    read_word = 32'(rd_addr);
    read_known = model.exists(read_word);
    if (read_known) begin
      read_expected = model[read_word];
    end
    if (rd_en && wr_en && rd_addr == wr_addr) begin
      same_word++;
    end
    if (wr_en) begin
      model[32'(wr_addr)] = wr_data;
    end
  endtask

  // DRIVER
  function automatic int unsigned pick_word();
    int unsigned word;
    word = ($urandom_range(1) == 0) ? $urandom_range(3) : $urandom_range(DEPTH - 1);
    return (word >= DEPTH) ? DEPTH - 1 : word;
  endfunction

  task automatic drive(int unsigned rd_percent, int unsigned wr_percent);
    int unsigned word;
    word = pick_word();
    rd_en   <= $urandom_range(99) < rd_percent;
    rd_addr <= ADDR_WIDTH'(word);
    wr_en   <= $urandom_range(99) < wr_percent;
    wr_addr <= ADDR_WIDTH'(($urandom_range(3) == 0) ? word : pick_word());
    wr_data <= WIDTH'({$urandom(), $urandom(), $urandom(), $urandom()});
  endtask

  initial begin
    void'(yf_tb_pkg::seed_from_plusargs());
    four_state = yf_tb_pkg::four_state();
    rst_n = 1'b0;
    rd_en = 1'b0;
    rd_addr = '0;
    wr_en = 1'b0;
    wr_addr = '0;
    wr_data = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      observe();
      if (cycle < CYCLES / 20) begin
        drive(70, 10);
      end else begin
        drive(cycle % 1000 < 500 ? 100 : 60, cycle % 3000 < 1500 ? 60 : 20);
      end
    end

    // read back every written word
    wr_en <= 1'b0;
    foreach (model[word]) begin
      @(posedge clk);
      observe();
      rd_en   <= 1'b1;
      rd_addr <= ADDR_WIDTH'(word);
      wr_en   <= 1'b0;
    end
    @(posedge clk);
    observe();
    rd_en <= 1'b0;
    @(posedge clk);
    observe();

    $display("reads of written words %0d, of unwritten words %0d, of the word being written %0d",
             reads_known, reads_unwritten, same_word);
    `YF_CHECK(reads_known > CYCLES / 10, "enough reads of written words");
    `YF_CHECK(reads_unwritten > 0, "some reads of unwritten words");
    `YF_CHECK(same_word > 100, "enough reads of the word being written");
    `YF_FINISH
  end

endmodule
