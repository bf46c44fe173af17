// Constants and types of the acquisition engine.
package yf_acq_pkg;

  // SEARCH GRID
  localparam int unsigned ACQ_N = 4096;  // samples per block and FFT points
  localparam int unsigned ACQ_LOG_N = 12;
  localparam int unsigned MAX_BLOCKS = 10;
  localparam int unsigned MAX_BINS = 255;
  localparam int unsigned BIN_W = 8;
  localparam int unsigned BLOCK_W = 4;
  localparam int unsigned EXCLUSION = 5;  // second peak at least this many samples away

  // CAPTURE
  localparam int unsigned CAP_WORDS = 10240;  // four samples per word
  localparam int unsigned CAP_ADDR_W = 14;
  localparam int unsigned DEC_MODULUS = 9375;  // 75 MS/s over 4.096 MS/s is 9375/512
  localparam int unsigned DEC_STEP = 512;
  localparam int unsigned DEC_PHASE_W = 14;
  localparam int unsigned DEC_SUM_W = 9;  // 19 samples of -8 to +7

  // REPLICA
  localparam int unsigned CHIPS = 1023;  // chips per millisecond
  localparam int unsigned CHIP_STEP = 1023;  // code NCO step, 1/4096 chip per sample
  localparam int unsigned REPLICA_AMP = 128;
  localparam int unsigned REPLICA_SHIFT = 4;
  localparam int unsigned CODE_WORDS_PER_SLOT = 320;

  // CARRIER
  localparam int unsigned FREQ_K = 68719477;  // 2^48 / 4096000, rounded
  localparam int unsigned FREQ_K_W = 27;
  localparam int signed BIN_MIN_HZ = -2048000;
  localparam int signed BIN_MAX_HZ = 2047999;
  localparam int unsigned TABLE_AMP = 31;

  // DATAPATH WIDTHS
  localparam int unsigned WIPE_W = 10;  // forward FFT input rails
  localparam int unsigned FWD_OUT_W = WIPE_W + 13;
  localparam int unsigned RQ_W = 16;  // requantized spectrum, product and correlation
  localparam int unsigned INV_OUT_W = RQ_W + 13;
  localparam int unsigned PROD_W = 32;
  localparam int unsigned POWER_W = 32;
  localparam int unsigned SUMS = 4;  // sums per code phase for 4 ms codes

  // REGISTER OFFSETS
  localparam logic [11:0] REG_STATUS = 12'h000;
  localparam logic [11:0] REG_SEARCHES = 12'h004;
  localparam logic [11:0] REG_SEARCH_CYCLES = 12'h008;
  localparam logic [11:0] REG_TOTAL_CYCLES = 12'h00C;
  localparam logic [11:0] REG_SCALE = 12'h010;
  localparam logic [11:0] REG_CTRL = 12'h014;
  localparam logic [11:0] REG_G1_CTRL = 12'h020;
  localparam logic [11:0] REG_G1_STATE = 12'h024;
  localparam logic [11:0] REG_G2_CTRL = 12'h028;
  localparam logic [11:0] REG_G2_STATE = 12'h02C;
  localparam logic [11:0] REG_CAPTURE_INDEX = 12'h030;
  localparam logic [11:0] REG_CAPTURE_DATA = 12'h034;
  localparam logic [31:0] SCALE_RESET = 32'h070B0002;

  // RECORD
  localparam int unsigned REC_BEATS = 4;
  localparam int unsigned REC_WORDS = 16;

  typedef enum logic [1:0] {
    PHASE_IDLE    = 2'd0,
    PHASE_CAPTURE = 2'd1,
    PHASE_SEARCH  = 2'd2,
    PHASE_RECORD  = 2'd3
  } acq_phase_e;

  typedef struct packed {
    logic [2:0] capture;
    logic [3:0] spectrum;
    logic [4:0] product;
    logic [3:0] correlation;
  } acq_scale_t;

  // FRAMES THROUGH THE FFT PIPELINES
  typedef enum logic [1:0] {
    FRAME_FLUSH   = 2'd0,
    FRAME_REPLICA = 2'd1,
    FRAME_SEARCH  = 2'd2
  } frame_kind_e;

  typedef struct packed {
    frame_kind_e kind;
    logic [BIN_W-1:0] bin;
    logic [BLOCK_W-1:0] block;
  } frame_tag_t;

  // ACQ_START fields after the checks
  typedef struct packed {
    logic [5:0] code_num;
    logic mem_src;
    logic four_ms;  // 4 ms E1 code with BOC(1,1)
    logic [1:0] quarter;
    logic signed [31:0] first_hz;
    logic [15:0] step_hz;
    logic [BIN_W-1:0] bin_count;
    logic [BLOCK_W-1:0] block_count;
  } acq_cmd_t;

  // peak of a bin or of the search
  typedef struct packed {
    logic [31:0] value;
    logic [ACQ_LOG_N-1:0] phase;
    logic [BIN_W-1:0] bin;
    logic [31:0] second;
    logic [31:0] noise;
    logic [SUMS-1:0][31:0] sums;
  } acq_peak_t;

endpackage
