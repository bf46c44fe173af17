// Types and constants of the loop unit.
package yf_loop_pkg;

  import yf_pkg::*;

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
