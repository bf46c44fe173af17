// Random ratios of magnitude at most one through yf_loop_div against integer division.
`include "yf_tb_pkg.svh"

module tb_yf_loop_div #(
    parameter int unsigned FRAC  = 15,
    parameter int unsigned ITEMS = 20000
);

  localparam int unsigned W = 31;
  localparam logic [31:0] DEN_LIMIT = 32'd1 << (W - 1);

  typedef struct {
    logic [FRAC:0] quotient;
    logic          negative;
  } result_t;

  logic               clk = 1'b0;
  logic               rst_n;
  logic               in_valid;
  logic signed [31:0] num;
  logic        [31:0] den;
  logic               out_valid;
  logic        [FRAC:0] quotient;
  logic               negative;

  result_t            expected[$];
  int unsigned        results = 0;

  always #1 clk = !clk;

  yf_loop_div #(
      .FRAC(FRAC),
      .W   (W)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .i_num(num),
      .i_den(den),
      .o_valid(out_valid),
      .o_quotient(quotient),
      .o_negative(negative)
  );

  `YF_WATCHDOG(clk, 4 * ITEMS + 1000)

  // REFERENCE
  function automatic result_t divide(logic signed [31:0] value, logic [31:0] divisor);
    result_t result;
    longint magnitude;
    magnitude = value < 0 ? -longint'(value) : longint'(value);
    result.negative = value < 0;
    result.quotient = divisor == 0 ? '0 : (FRAC + 1)'((magnitude << FRAC) / longint'(divisor));
    return result;
  endfunction

  // STIMULUS
  // Edge cases first (zero, one, the largest divisor, a ratio of exactly one), then random
  // divisors over every magnitude.
  function automatic logic [31:0] pick_den(int unsigned index);
    int unsigned bits;
    case (index)
      0: return '0;
      1, 2: return 32'd1;
      3, 4: return DEN_LIMIT - 1;
      default: begin
        bits = $urandom_range(W - 1, 1);
        return $urandom & ((32'd1 << bits) - 1);
      end
    endcase
  endfunction

  function automatic logic signed [31:0] pick_num(int unsigned index, logic [31:0] divisor);
    logic signed [31:0] magnitude;
    case (index)
      0: magnitude = 0;
      1, 3: magnitude = $signed(divisor);
      2, 4: magnitude = -$signed(divisor);
      default: begin
        case ($urandom_range(3))
          0: magnitude = $signed(divisor);
          1: magnitude = 0;
          default: magnitude = $signed(32'(({32'b0, $urandom} * (64'(divisor) + 1)) >> 32));
        endcase
        if ($urandom_range(1) == 1) magnitude = -magnitude;
      end
    endcase
    return magnitude;
  endfunction

  // SCOREBOARD
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      `YF_CHECK(expected.size() != 0, "result without an item");
      if (expected.size() != 0) begin
        `YF_CHECK_EQ(quotient, expected[0].quotient, "quotient");
        `YF_CHECK_EQ(negative, expected[0].negative, "sign");
        void'(expected.pop_front());
      end
      results++;
    end
  end

  initial begin
    void'(yf_tb_pkg::seed_from_plusargs());
    rst_n    = 1'b0;
    in_valid = 1'b0;
    num      = '0;
    den      = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned item = 0; item < ITEMS; item++) begin
      while ($urandom_range(3) == 0) begin
        @(negedge clk);
        in_valid = 1'b0;
        num      = $urandom;
        den      = $urandom;
      end
      @(negedge clk);
      in_valid = 1'b1;
      den      = pick_den(item);
      num      = pick_num(item, den);
      expected.push_back(divide(num, den));
    end
    @(negedge clk);
    in_valid = 1'b0;

    repeat (FRAC + 8) @(negedge clk);
    `YF_CHECK_EQ(results, ITEMS, "results");
    `YF_CHECK_EQ(expected.size(), 0, "items left");
    `YF_FINISH
  end

endmodule
