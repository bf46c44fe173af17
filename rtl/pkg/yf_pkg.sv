// Shared types and constants of the tracking block.
package yf_pkg;

  // SIZES
  localparam int unsigned MAX_CHANNELS = 128;
  localparam int unsigned CH_W = 7;
  localparam int unsigned SLOTS_PER_LANE = 8;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned WINDOW_CYCLES = 8;
  localparam int unsigned TIME_W = 64;
  localparam int unsigned SUM_W = 32;  // dump sums, saturated at ACC_WIDTH
  localparam int unsigned BSUM_W = 40;  // block and interval sums, saturated at ACC_WIDTH + 7
  localparam int unsigned SEQ_W = 16;  // epoch sequence number
  localparam int unsigned NSAMP_W = 20;  // samples in one code period
  localparam int unsigned ISAMP_W = 24;  // samples in one interval
  localparam int unsigned CHIP_W = 14;
  localparam int unsigned PRM_ADDR_W = 16;
  localparam int unsigned REG_ADDR_W = 12;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_ADDR_W = 64;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned NUM_CORR = 6;  // VE, E, P, L, VL, noise
  localparam int unsigned NUM_CLASSES = 5;

  typedef logic [CH_W-1:0] ch_t;
  typedef logic [TIME_W-1:0] rx_time_t;
  typedef logic [SEQ_W-1:0] seq_t;

  // SAMPLES
  // I sits in the upper nibble here, while stream tdata carries I in [3:0], so convert by field
  typedef struct packed {
    logic signed [3:0] i;
    logic signed [3:0] q;
  } sample_t;

  typedef struct packed {
    sample_t l5;
    sample_t l1;
  } band_samples_t;

  typedef enum logic {
    BAND_L1 = 1'b0,
    BAND_L5 = 1'b1
  } band_e;

  // CORRELATOR INDEX
  typedef enum logic [2:0] {
    CORR_VE = 3'd0,
    CORR_E  = 3'd1,
    CORR_P  = 3'd2,
    CORR_L  = 3'd3,
    CORR_VL = 3'd4,
    CORR_N  = 3'd5
  } corr_e;

  typedef struct packed {
    logic signed [SUM_W-1:0] i;
    logic signed [SUM_W-1:0] q;
  } cplx_sum_t;

  typedef struct packed {
    logic signed [BSUM_W-1:0] i;
    logic signed [BSUM_W-1:0] q;
  } cplx_bsum_t;

  // EPOCH FRAMING
  typedef struct packed {
    logic [4:0] period;  // code period inside the block, 0 to N-1
    logic [2:0] block;  // block inside the interval, 0 to M-1
    logic [6:0] sec;  // secondary-code chip index
  } frame_t;

  // DUMP FLAGS
  // loaded and stepped sit above the others, so the lower nine bits keep their places
  typedef struct packed {
    logic loaded;  // a set was loaded at the epoch that ends this period
    logic stepped;  // that set's phase step is not 0
    logic start;  // first dump after a start
    logic flip;  // the config bank flips after this dump
    logic final_dump;  // last dump before a stop
    logic late;  // no update for this period's opening epoch
    logic dropped;  // an earlier dump of this slot was dropped
    logic sat;  // an accumulator saturated
    logic set_b;  // the second word set was loaded at the opening epoch
    logic block_end;
    logic interval_end;
  } dump_flags_t;

  // NCO WORDS
  typedef struct packed {
    logic [31:0] car_freq;    // cycles per sample, 2^-32
    logic [31:0] car_rate;    // added to the 64-bit frequency every sample, 2^-64 cycles per sample
    logic [31:0] code_rate;   // chips per sample, 2^-32
    logic [31:0] phase_step;  // carrier phase step at the load, 2^-32 cycle
  } nco_words_t;

  // LOAD REPORT, the first load since the last delivered interval end
  typedef struct packed {
    logic valid;  // a set was loaded since the report was cleared, this dump's epoch included
    logic first;  // that load was at the first epoch after the clear
    seq_t seq;    // epoch of that load
  } load_report_t;

  // While the slot's report is not valid, first marks that no epoch has passed since the clear.
  localparam load_report_t LOAD_REPORT_CLEAR = '{valid: 1'b0, first: 1'b1, seq: '0};

  localparam int unsigned LOAD_AGE_W = 9;
  localparam int unsigned LOAD_AGE_MAX = (1 << LOAD_AGE_W) - 1;

  // DUMP (lane to extended integration)
  typedef struct packed {
    ch_t channel;
    logic gen;
    dump_flags_t flags;
    load_report_t load;
    seq_t seq;  // epoch that ends this period
    rx_time_t epoch_time;  // window of the first sample after the epoch
    logic [NSAMP_W-1:0] samples;
    frame_t frame;
    logic [31:0] car_freq;  // frequency word at the epoch
    logic [31:0] code_rate;
    logic [63:0] car_phase;  // accumulated phase at the epoch, cycles and fraction
    logic [31:0] code_frac;  // chip fraction at the epoch
    cplx_sum_t [NUM_CORR-1:0] sums;
  } dump_t;

  // SCHEDULER ITEM (extended integration to scheduler)
  typedef enum logic {
    ITEM_EPOCH  = 1'b0,
    ITEM_UPDATE = 1'b1
  } item_kind_e;

  typedef struct packed {
    logic step_loaded;  // the interval's first load was at its first epoch
    logic set_loaded;  // a set was loaded in the interval
    logic sum_sat;  // block or interval sum saturated
    logic sched_late;  // waited behind the channel's previous item
    logic sched_dropped;  // later items of this channel were merged into this one
    logic [3:0] hypothesis;  // winning bit-transition hypothesis
    logic negated;  // the combined sums were negated to make the prompt in-phase sum positive
  } item_flags_t;

  typedef struct packed {
    ch_t channel;
    logic gen;
    item_kind_e kind;
    dump_flags_t dflags;
    item_flags_t iflags;
    seq_t seq;
    rx_time_t epoch_time;
    frame_t frame;
    logic [31:0] car_freq;
    logic [31:0] code_rate;
    logic [63:0] car_phase;
    logic [31:0] code_frac;
    logic [ISAMP_W-1:0] samples;  // samples in the interval
    logic [6:0] periods;  // code periods in the interval
    logic [LOAD_AGE_W-1:0] load_age;  // code periods from the reported load to the interval end
    cplx_bsum_t [NUM_CORR-1:0] sums;  // interval sums, zero on epoch items
    logic signed [BSUM_W-1:0] fll_cross;  // FLL cross-product sum
    logic signed [BSUM_W-1:0] fll_dot;  // FLL dot-product sum
  } item_t;

  // LOOP RESULT (loop unit to composer)
  typedef enum logic [1:0] {
    CLOSURE_FLL    = 2'd0,
    CLOSURE_FLLPLL = 2'd1,
    CLOSURE_PLL    = 2'd2
  } closure_e;

  typedef struct packed {
    logic signed [15:0] phase_err;  // 2^-16 cycle
    logic signed [31:0] freq_err;  // 2^-16 Hz
    logic signed [15:0] code_err;  // 2^-14 chip
    logic signed [31:0] car_corr;  // frequency correction, 2^-32 cycles per sample
    logic signed [31:0] code_corr;  // code-rate correction, 2^-32 chips per sample
    closure_e closure;
    logic pll_lock;
    logic fll_lock;
    logic [15:0] cn0;  // 0.01 dB-Hz
    logic [15:0] lock_metric;  // narrowband cos 2phi, Q1.14
    logic signed [7:0] false_k;  // multiple of 1/(2T), zero when none
    logic [15:0] false_atten;  // attenuation, 0.01 dB
    logic lock_changed;
  } loop_result_t;

  // CHANNEL FILTER RESULT (Kalman engine to composer)
  typedef struct packed {
    logic kalman;  // the item went through the channel filter
    logic isolated;  // the channel is isolated and gets no correction
    logic new_isolation;  // this update isolated the channel
    logic [5:0] fail;  // failed innovation tests, E I in bit 0 to L Q in bit 5
    logic [7:0] fail_run;  // consecutive failed scalar updates, saturated
    logic signed [31:0] phase_step;  // 2^-32 cycle
    logic signed [31:0] freq_step;  // 2^-48 cycle per sample
    logic [4:0][31:0] state;  // binary32 A, code, phase, frequency, rate; A in [0]
  } filter_result_t;

  // PENDING UPDATE (composer to lane)
  typedef struct packed {
    ch_t channel;
    logic gen;
    seq_t target;  // epoch at which the words are loaded
    nco_words_t set_a;
    nco_words_t set_b;
    logic b_valid;
    rx_time_t b_stamp;  // set B is loaded when the epoch time is at or after this
    logic sat;  // a word was saturated
    logic [15:0] cn0;  // C/N0 of the latest update item, 0.01 dB-Hz, for the measurement latch
  } pending_t;

  // PARAMETER WRITE (decoder to every unit)
  typedef struct packed {
    ch_t channel;
    logic bank;
    logic [PRM_ADDR_W-1:0] addr;  // unit in [15:8], word in [7:0]
    logic [31:0] data;
  } prm_write_t;

  localparam logic [7:0] PRM_UNIT_LANE = 8'h00;
  localparam logic [7:0] PRM_UNIT_INTEG = 8'h01;
  localparam logic [7:0] PRM_UNIT_LOOP = 8'h02;
  localparam logic [7:0] PRM_UNIT_COMPOSER = 8'h03;
  localparam logic [7:0] PRM_UNIT_FILTER = 8'h04;

  // LANE CONFIG WORDS
  localparam logic [7:0] LANE_CODE = 8'h00;
  localparam logic [7:0] LANE_G1_CTRL = 8'h01;
  localparam logic [7:0] LANE_G1_STATE = 8'h02;
  localparam logic [7:0] LANE_G2_CTRL = 8'h03;
  localparam logic [7:0] LANE_G2_STATE = 8'h04;
  localparam logic [7:0] LANE_TAPS_A = 8'h05;
  localparam logic [7:0] LANE_TAPS_B = 8'h06;
  localparam logic [7:0] LANE_FRAME = 8'h07;
  localparam logic [7:0] LANE_CAR_FREQ = 8'h08;
  localparam logic [7:0] LANE_CAR_RATE = 8'h09;
  localparam logic [7:0] LANE_CODE_RATE = 8'h0a;
  localparam logic [7:0] LANE_CODE_FRAC = 8'h0b;
  localparam logic [7:0] LANE_CAR_PHASE = 8'h0c;
  localparam int unsigned LANE_WORDS = 13;

  // words in each unit's parameter table
  localparam int unsigned PRM_INTEG_WORDS = 5;
  localparam int unsigned PRM_LOOP_WORDS = 16;
  localparam int unsigned PRM_COMPOSER_WORDS = 12;
  localparam int unsigned PRM_FILTER_WORDS = 22;

  typedef struct packed {
    logic [13:0] mask;    // feedback taps, bit i is stage i+1
    logic [3:0]  length;  // stages, 1 to 14
    logic [13:0] init;    // state loaded at each code period and short-cycle reload
    logic [13:0] reload;  // chips between reloads inside a period, 0 for none
  } lfsr_cfg_t;

  typedef struct packed {
    band_e band;
    logic boc;
    logic mem_src;  // 1 for code memory, 0 for the Gold generator
    logic [5:0] code_num;
    logic [CHIP_W-1:0] code_len;
    lfsr_cfg_t g1;
    lfsr_cfg_t g2;
    logic signed [9:0] tap_ve;  // 1/256 chip
    logic signed [9:0] tap_e;
    logic signed [9:0] tap_p;
    logic signed [9:0] tap_l;
    logic signed [9:0] tap_vl;
    logic [4:0] blk_len;  // N, 1 to 20
    logic [2:0] int_len;  // M, 1 to MAX_M
    logic [6:0] sec_len;  // 1 to 100
    frame_t frame0;  // counters at the start
    logic [31:0] car_freq;
    logic [31:0] car_rate;
    logic [31:0] code_rate;
    logic [31:0] code_frac;
    logic [31:0] car_phase;
  } slot_cfg_t;

  // COMMIT (context store to lane, lane and composer back)
  typedef struct packed {
    logic enable;  // 0 stops the channel
    logic reload_nco;
    logic reload_loop;
    logic reload_filter;
    logic timed;  // wait for not_before
  } commit_flags_t;

  typedef struct packed {
    ch_t channel;
    commit_flags_t flags;
    rx_time_t not_before;
  } commit_req_t;

  typedef enum logic [1:0] {
    DONE_COMMIT = 2'd0,
    DONE_START  = 2'd1,
    DONE_STOP   = 2'd2
  } done_kind_e;

  typedef struct packed {
    ch_t channel;
    done_kind_e kind;
    rx_time_t epoch_time;
  } commit_done_t;

  // COMMANDS
  localparam int unsigned CMD_BYTES = 32;
  localparam logic [7:0] OP_NOP = 8'h00;
  localparam logic [7:0] OP_CFG_WRITE = 8'h01;
  localparam logic [7:0] OP_COMMIT = 8'h02;
  localparam logic [7:0] OP_HANDOVER = 8'h03;
  localparam logic [7:0] OP_AIDING = 8'h04;
  localparam logic [7:0] OP_ACQ_START = 8'h05;
  localparam logic [7:0] OP_CODE_LOAD = 8'h06;
  localparam logic [7:0] OP_LATCH = 8'h07;
  localparam logic [7:0] OP_RESTART = 8'h08;

  // EVENTS
  localparam logic [7:0] EV_CMD_REJECT = 8'h01;
  localparam logic [7:0] EV_COMMIT_DONE = 8'h02;
  localparam logic [7:0] EV_START_DONE = 8'h03;
  localparam logic [7:0] EV_STOP_DONE = 8'h04;
  localparam logic [7:0] EV_LOCK = 8'h05;
  localparam logic [7:0] EV_ISOLATED = 8'h06;
  localparam logic [7:0] EV_TIME_MARK = 8'h07;
  localparam logic [7:0] EV_CODE_LOADED = 8'h08;
  localparam logic [7:0] EV_HANDOVER = 8'h09;
  localparam logic [7:0] EV_ERROR = 8'h0a;
  localparam logic [7:0] EV_ACQ_ABORTED = 8'h0b;

  localparam logic [7:0] REJ_OPCODE = 8'h01;
  localparam logic [7:0] REJ_CHANNEL = 8'h02;
  localparam logic [7:0] REJ_BUSY = 8'h03;
  localparam logic [7:0] REJ_PARAM = 8'h04;
  localparam logic [7:0] REJ_NOT_BUILT = 8'h05;
  localparam logic [7:0] REJ_RANGE = 8'h06;
  localparam logic [7:0] REJ_AID_ORDER = 8'h07;
  localparam logic [7:0] REJ_AID_FULL = 8'h08;
  localparam logic [7:0] REJ_HO_ARMED = 8'h09;
  localparam logic [7:0] REJ_HO_SOURCE = 8'h0a;
  localparam logic [7:0] REJ_HO_TARGET = 8'h0b;
  localparam logic [7:0] REJ_NOT_RUNNING = 8'h0c;
  localparam logic [7:0] REJ_ACQ_BUSY = 8'h0d;
  localparam logic [7:0] REJ_INCOMPLETE = 8'h0e;
  localparam logic [7:0] REJ_SHORT_CODE = 8'h0f;
  localparam logic [7:0] REJ_MODE = 8'h10;
  localparam logic [7:0] REJ_NONFINITE = 8'h11;

  typedef struct packed {
    logic [7:0] code;
    ch_t channel;
    logic [15:0] arg;
    rx_time_t time_stamp;
    logic [31:0] data0;
    logic [31:0] data1;
  } event_t;

  // RECORDS
  typedef enum logic [2:0] {
    CLASS_TRACKING    = 3'd0,
    CLASS_RAW_DUMP    = 3'd1,
    CLASS_MEASUREMENT = 3'd2,
    CLASS_ACQUISITION = 3'd3,
    CLASS_EVENT       = 3'd4
  } rec_class_e;

  // one 128-bit beat of a record on its way to the ring writer
  typedef struct packed {
    logic last;
    logic [AXI_DATA_W-1:0] data;
  } rec_beat_t;

  // REGISTER BUS (host interface to every unit, read data one cycle after the request)
  typedef struct packed {
    logic req;
    logic wr;
    logic [REG_ADDR_W-1:0] addr;
    logic [31:0] wdata;
  } reg_req_t;

  // UNIT WINDOWS ON THE REGISTER SPACE, address bits [15:12]
  localparam logic [3:0] WIN_HOST = 4'h0;
  localparam logic [3:0] WIN_TIMEBASE = 4'h1;
  localparam logic [3:0] WIN_COND_L1 = 4'h2;
  localparam logic [3:0] WIN_COND_L5 = 4'h3;
  localparam logic [3:0] WIN_CORR = 4'h4;
  localparam logic [3:0] WIN_INTEG = 4'h5;
  localparam logic [3:0] WIN_SCHED = 4'h6;
  localparam logic [3:0] WIN_LOOP = 4'h7;
  localparam logic [3:0] WIN_COMPOSER = 4'h8;
  localparam logic [3:0] WIN_CONTEXT = 4'h9;
  localparam logic [3:0] WIN_KALMAN = 4'hA;
  localparam logic [3:0] WIN_ACQ = 4'hB;

  // UNIT COMMANDS (decoder to the unit that executes AIDING, HANDOVER, ACQ_START or LATCH)
  typedef logic [7:0][31:0] cmd_words_t;

endpackage
