// Types and constants of the loop unit.
package yf_loop_pkg;

  import yf_pkg::*;

  // SCHEDULE
  // live[k] is set k + 1 cycles after a request is taken. Requests are at
  // least 16 cycles apart, so a register written under live[k] holds its value
  // up to and including live[k + 16], and one written at the handshake up to
  // live[15]. Every read stays inside the window of what it reads.
  localparam int unsigned SPACING = 16;
  localparam int unsigned A_NORM = 1;
  localparam int unsigned A_ISSUE_E = 3;
  localparam int unsigned A_ISSUE_L = 4;
  localparam int unsigned A_ISSUE_P = 5;
  localparam int unsigned A_ISSUE_F = 6;
  localparam int unsigned A_LOCK_SQUARES = 16;
  localparam int unsigned A_CTX_1 = 15;
  localparam int unsigned A_LOCK_TERMS = 17;
  localparam int unsigned A_POWER_SQUARES = 17;
  localparam int unsigned A_LOCK_DIV = 18;
  localparam int unsigned A_EML = 24;
  localparam int unsigned A_EML_DIV = 25;
  localparam int unsigned A_PRM_BASE = 28;
  localparam int unsigned A_PRM_READ = 29;
  localparam int unsigned A_POWERS = 31;
  localparam int unsigned A_ANGLES = 32;
  localparam int unsigned A_CTX_2 = 31;
  localparam int unsigned A_FREQ_PRODUCT = 33;
  localparam int unsigned A_FREQ = 34;
  localparam int unsigned A_EF = 35;
  localparam int unsigned A_FALSE_PRODUCT = 36;
  localparam int unsigned A_EML_DIV_OUT = A_EML_DIV + 17;
  localparam int unsigned A_CODE_PRODUCT = A_EML_DIV_OUT;
  localparam int unsigned A_CODE = A_CODE_PRODUCT + 1;
  localparam int unsigned A_STATE_READ = 45;
  localparam int unsigned A_POST = 46;
  localparam int unsigned A_START = A_POST + 1;
  localparam int unsigned A_CTX_3 = 47;
  localparam int unsigned A_FILTER_OUT = A_START + 9;
  localparam int unsigned A_END = A_START + 13;
  localparam int unsigned LIVE_W = A_END + 1;

  // PARAMETER WORDS
  localparam int unsigned PRM_WORDS = 16;

  localparam logic [3:0] W_CTRL = 4'h0;
  localparam logic [3:0] W_C1P = 4'h1;
  localparam logic [3:0] W_C1F = 4'h2;
  localparam logic [3:0] W_C2P = 4'h3;
  localparam logic [3:0] W_C2F = 4'h4;
  localparam logic [3:0] W_C3P = 4'h5;
  localparam logic [3:0] W_C1C = 4'h6;
  localparam logic [3:0] W_C2C = 4'h7;
  localparam logic [3:0] W_CAR_INIT = 4'h8;
  localparam logic [3:0] W_CODE_INIT = 4'h9;
  localparam logic [3:0] W_SCALE = 4'hA;
  localparam logic [3:0] W_FALSE_CFG = 4'hB;
  localparam logic [3:0] W_FALSE_STEP = 4'hC;
  localparam logic [3:0] W_PLL_LOCK = 4'hD;
  localparam logic [3:0] W_FLL_LOCK = 4'hE;
  localparam logic [3:0] W_CN0_CFG = 4'hF;

  typedef struct packed {
    logic [15:0] unused;
    logic [3:0] pw_shift;
    logic [3:0] lm_shift;
    logic false_corr;
    logic [1:0] init_closure;
    logic sequence_en;
    logic dll_en;
    logic fll_en;
    logic pll_en;
    logic costas;
  } loop_ctrl_t;

  typedef struct packed {
    logic [7:0]  loss_count;
    logic [7:0]  lock_count;
    logic [15:0] threshold;
  } lock_cfg_t;

  // CHANNEL STATE
  typedef struct packed {
    logic signed [31:0] acc1;  // 2^-42 cycle per sample
    logic signed [31:0] acc2;
    logic signed [31:0] accc;  // 2^-48 chip per sample
    logic [31:0] sp;  // filtered prompt power
    logic [31:0] sn;  // filtered noise power
    logic signed [7:0] se;  // normalization shift of sp and sn
    logic pw_valid;
    logic signed [15:0] lmf;  // Q1.14
    closure_e closure;
    logic pll_lock;
    logic fll_lock;
    logic [7:0] pll_count;
    logic [7:0] fll_count;
    logic gen;
  } loop_state_t;

  localparam int unsigned STATE_W = $bits(loop_state_t);

  // CLOSURE FROM A PARAMETER FIELD
  function automatic closure_e closure_of(logic [1:0] field);
    return (field == 2'd3) ? CLOSURE_PLL : closure_e'(field);
  endfunction

endpackage
