// Saturating accumulators of a lane's pass, from the ring read to the ring write.
module yf_corr_lane_acc
  import yf_pkg::*;
  import yf_corr_lane_pkg::*;
#(
    parameter int unsigned ACC_WIDTH = 24
) (
    input  logic                                   i_clk,
    input  logic      [NUM_ACC*ACC_WIDTH-1:0]      i_rd_acc,   // ring read data, stage 1
    input  logic                                   i_rd_init,  // the ring word was written
    input  wiped_t                                 i_wi,       // stage 2
    input  wiped_t                                 i_wq,
    input  logic      [         NUM_CORR-1:0][1:0] i_tap,
    input  logic                                   i_running,
    input  logic                                   i_clear,    // stage 4
    output logic                                   o_sat,
    output cplx_sum_t [         NUM_CORR-1:0]      o_sums,
    output logic      [NUM_ACC*ACC_WIDTH-1:0]      o_wr_acc    // stage 7
);

  localparam logic signed [ACC_WIDTH:0] ACC_MAX = (ACC_WIDTH + 1)'((64'd1 << (ACC_WIDTH - 1)) - 1);
  localparam logic signed [ACC_WIDTH:0] ACC_MIN = -(ACC_WIDTH + 1)'(64'd1 << (ACC_WIDTH - 1));
  localparam int unsigned ACC_LOW = ACC_WIDTH / 2;

  typedef logic signed [ACC_WIDTH-1:0] acc_t;
  typedef logic signed [ACC_WIDTH:0] sum_t;  // before the clamp

  acc_t  [NUM_ACC-1:0] acc2_r;
  acc_t  [NUM_ACC-1:0] acc3_r;
  term_t [NUM_ACC-1:0] term3_r;
  sum_t  [NUM_ACC-1:0] sum4_r;
  acc_t  [NUM_ACC-1:0] acc4;
  acc_t  [NUM_ACC-1:0] acc5_r;
  acc_t  [NUM_ACC-1:0] acc6_r;
  acc_t  [NUM_ACC-1:0] acc7_r;

  // carry-select sum of an accumulator and its term, split at ACC_LOW
  function automatic sum_t add_term(input acc_t acc, input term_t term);
    sum_t wide_acc;
    sum_t wide_term;
    logic [ACC_LOW:0] low;
    logic [ACC_WIDTH-ACC_LOW:0] high;
    logic [ACC_WIDTH-ACC_LOW:0] high_carry;
    wide_acc = sum_t'(acc);
    wide_term = sum_t'(term);
    low = (ACC_LOW + 1)'(wide_acc[ACC_LOW-1:0]) + (ACC_LOW + 1)'(wide_term[ACC_LOW-1:0]);
    high = wide_acc[ACC_WIDTH:ACC_LOW] + wide_term[ACC_WIDTH:ACC_LOW];
    high_carry = wide_acc[ACC_WIDTH:ACC_LOW] + wide_term[ACC_WIDTH:ACC_LOW] +
        (ACC_WIDTH - ACC_LOW + 1)'(1);
    return low[ACC_LOW] ? {high_carry, low[ACC_LOW-1:0]} : {high, low[ACC_LOW-1:0]};
  endfunction

  // STAGE 1
  // A slot whose ring word was never written starts from zero sums.
  always_ff @(posedge i_clk) begin
    acc2_r <= i_rd_init ? i_rd_acc : '0;
  end

  // STAGE 2, TERMS
  function automatic term_t tap_term(input wiped_t value, input logic [1:0] tap);
    unique case (tap)
      2'b01:   return term_t'(value);
      2'b11:   return -term_t'(value);
      default: return '0;
    endcase
  endfunction

  always_ff @(posedge i_clk) begin
    acc3_r <= acc2_r;
    for (int a = 0; a < NUM_ACC; a++) begin
      term3_r[a] <= i_running ? tap_term((a % 2 == 0) ? i_wi : i_wq, i_tap[a/2]) : '0;
    end
  end

  // STAGE 3, ADD
  // The sums are clamped in stage 4, because the clamp after the add was the longest path of the
  // block.
  always_ff @(posedge i_clk) begin
    for (int a = 0; a < NUM_ACC; a++) begin
      sum4_r[a] <= add_term(acc3_r[a], term3_r[a]);
    end
  end

  // STAGE 4, CLAMP
  // A sum is out of range when its two top bits differ, because a term is far smaller than the
  // accumulator's range.
  always_comb begin
    o_sat = 1'b0;
    for (int a = 0; a < NUM_ACC; a++) begin
      acc4[a] = acc_t'(sum4_r[a]);
      if (sum4_r[a][ACC_WIDTH] != sum4_r[a][ACC_WIDTH-1]) begin
        acc4[a] = sum4_r[a][ACC_WIDTH] ? acc_t'(ACC_MIN) : acc_t'(ACC_MAX);
        o_sat   = 1'b1;
      end
    end
    for (int t = 0; t < NUM_CORR; t++) begin
      o_sums[t].i = SUM_W'(acc4[2*t]);
      o_sums[t].q = SUM_W'(acc4[2*t+1]);
    end
  end

  // STAGES 5 TO 7
  always_ff @(posedge i_clk) begin
    acc5_r <= i_clear ? '0 : acc4;
    acc6_r <= acc5_r;
    acc7_r <= acc6_r;
  end

  assign o_wr_acc = acc7_r;

endmodule
