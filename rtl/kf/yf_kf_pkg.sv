// Kalman engine constants, instruction format and arithmetic unit latencies.
package yf_kf_pkg;

  // BARREL
  localparam int unsigned THREADS = 16;
  localparam int unsigned THREAD_W = 4;
  localparam int unsigned REGS = 64;  // binary32 registers per thread
  localparam int unsigned REG_W = 6;
  localparam int unsigned WB_LATENCY = 15;  // issue to register write, every unit but the divider
  localparam int unsigned DIV_TURNS = 2;  // turns a thread skips after a divide
  localparam int unsigned MAX_PROGRAM = 2048;
  localparam int unsigned PC_W = 11;

  // ARITHMETIC UNITS
  // Cycles from the operand register to the result register, exactly.
  localparam int unsigned FMA_LATENCY = 11;
  localparam int unsigned DIV_LATENCY = 30;

  localparam logic [31:0] CANONICAL_NAN = 32'h7fc00000;
  localparam logic [31:0] FLOAT_ONE = 32'h3f800000;

  typedef struct packed {
    logic invalid;
    logic div_zero;
    logic overflow;
    logic underflow;  // tiny after rounding and inexact
    logic inexact;
  } fp_flags_t;

  // MEMORY SPACES
  localparam int unsigned IN_WORDS = 16;  // item inputs of a thread
  localparam int unsigned PRM_WORDS = 32;  // filter parameter words per bank
  localparam int unsigned STATE_WORDS = 32;  // channel filter state
  localparam int unsigned OUT_WORDS = 16;  // result words of a thread

  typedef enum logic [1:0] {
    SPACE_IN    = 2'd0,
    SPACE_PRM   = 2'd1,
    SPACE_STATE = 2'd2
  } space_e;

  // INPUT WORDS
  localparam int unsigned IN_SUM_EI = 0;  // interval sums as binary32, E I, E Q, P I, P Q, L I, L Q
  localparam int unsigned IN_SAMPLES = 6;
  localparam int unsigned IN_PERIODS = 7;
  localparam int unsigned IN_RELOAD = 8;  // 1.0 when the filter starts from its bank
  localparam int unsigned IN_LOADED = 9;  // 1.0 when the interval's first load was at its first epoch
  localparam int unsigned IN_SET_LOADED = 10;  // 1.0 when a set was loaded in the interval
  localparam int unsigned IN_LOAD_AGE = 11;  // code periods from the interval's first load to its end

  // RESULT WORDS
  localparam int unsigned OUT_PHASE_STEP = 0;  // int32, 2^-32 cycle
  localparam int unsigned OUT_FREQ_STEP = 1;  // int32, 2^-48 cycle per sample
  localparam int unsigned OUT_STATE = 2;  // five binary32 words, A first
  localparam int unsigned OUT_FAIL = 7;  // int32 mask of failed scalar updates
  localparam int unsigned OUT_FAIL_RUN = 8;  // int32
  localparam int unsigned OUT_ISOLATED = 9;  // int32, 0 or 1
  localparam int unsigned OUT_DIAG = 10;  // five binary32 covariance diagonal words
  localparam int unsigned OUT_NEW_ISOLATION = 15;  // int32, 1 when this update isolated the channel

  // INSTRUCTIONS
  typedef enum logic [3:0] {
    OP_NOP = 4'd0,
    OP_FMA = 4'd1,
    OP_DIV = 4'd2,
    OP_CLE = 4'd3,
    OP_CLT = 4'd4,
    OP_SEL = 4'd5,
    OP_ABS = 4'd6,
    OP_I2F = 4'd7,
    OP_F2I = 4'd8,
    OP_LDI = 4'd9,
    OP_LD  = 4'd10,
    OP_ST  = 4'd11,
    OP_OUT = 4'd12
  } opcode_e;

  typedef struct packed {
    opcode_e op;
    logic [REG_W-1:0] dst;
    logic [REG_W-1:0] src_a;
    logic [REG_W-1:0] src_b;
    logic [REG_W-1:0] src_c;
    logic neg_product;
    logic neg_addend;
    logic [1:0] reserved;
    logic [31:0] imm;  // constant, or space in [9:8] and word in [7:0]
  } instr_t;

endpackage
