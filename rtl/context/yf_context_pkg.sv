// Types of the channel context store.
package yf_context_pkg;

  import yf_pkg::*;

  typedef enum logic [1:0] {
    PEND_NONE     = 2'd0,
    PEND_START    = 2'd1,
    PEND_RECONFIG = 2'd2,
    PEND_STOP     = 2'd3
  } pending_e;

  typedef struct packed {
    logic loop;
    logic filter;
    logic nco;
  } reload_t;

  typedef struct packed {
    logic          running;
    logic          gen;
    logic          busy;           // staging busy, a commit is pending
    pending_e      pending;
    logic          reload_loop;    // flags of the latest commit
    logic          reload_filter;
    reload_t [1:0] reload;         // per generation, of the commit that makes it
    logic [1:0]    data_flag;      // per bank, INTEG_CTRL[0]
    logic [1:0]    multi_block;    // per bank, M above 1
  } channel_state_t;

  // EVENT QUEUE
  // The store's events carry no argument or data, so an entry holds only what varies.
  localparam int unsigned EVENT_PLACES = 2;  // per channel

  typedef logic [1:0] place_count_t;

  typedef struct packed {
    done_kind_e kind;
    ch_t        channel;
    rx_time_t   time_stamp;
  } event_entry_t;

  // BANK SHADOW
  // Written-word mask bits: lane words, then extended integration, loop, composer words 0x00 to
  // 0x08 and filter words.
  localparam int unsigned REQUIRED_COMPOSER_WORDS = 9;
  localparam int unsigned COMPOSER_CAR_RATE = 8;  // also written by the lane's CAR_RATE
  localparam int unsigned MASK_INTEG = LANE_WORDS;
  localparam int unsigned MASK_LOOP = MASK_INTEG + PRM_INTEG_WORDS;
  localparam int unsigned MASK_COMPOSER = MASK_LOOP + PRM_LOOP_WORDS;
  localparam int unsigned MASK_FILTER = MASK_COMPOSER + REQUIRED_COMPOSER_WORDS;
  localparam int unsigned MASK_W = MASK_FILTER + PRM_FILTER_WORDS;
  localparam int unsigned SHORT_CODE_MIN = 8;  // chips, either bank of a running channel
  localparam int unsigned MEMORY_FLIP_MIN = 22;  // chips, active bank before a flip to a memory code

  localparam int unsigned FLOAT_FIRST = 4;  // filter words 0x04 to 0x15 are binary32
  localparam int unsigned FLOAT_WORDS = PRM_FILTER_WORDS - FLOAT_FIRST;

  // TS, R20 and P0_A to P0_RATE must also be positive and normal
  localparam logic [FLOAT_WORDS-1:0] POSITIVE_WORDS = FLOAT_WORDS'(
      (1 << (4 - FLOAT_FIRST)) | (1 << (12 - FLOAT_FIRST)) | (32'h1F << (17 - FLOAT_FIRST)));

  typedef struct packed {
    logic [FLOAT_WORDS-1:0] nonfinite;  // latest write of the word was out of its range
    logic [MASK_W-1:0]      written;
  } bank_record_t;

  typedef bank_record_t [1:0] shadow_entry_t;  // indexed by bank

  // check fields by bank, kept in flops
  typedef struct packed {
    logic [1:0] base_done;  // every word that every mode requires
    logic [1:0] filter_done;  // every filter word
    logic [1:0] kalman;
    logic [1:0] aided;  // composer CTRL[0]
    logic [1:0] costas;
    logic [1:0] single_period;  // N = 1
    logic [1:0] memory;
    logic [1:0] band;  // L5/E5a
    logic [1:0] below_short;  // code length below SHORT_CODE_MIN
    logic [1:0] below_flip;  // code length below MEMORY_FLIP_MIN
    logic [1:0] nonfinite;  // a binary32 filter word is not finite
  } bank_flags_t;

  // REGISTER OFFSETS
  localparam logic [11:0] REG_COMMITS = 12'h000;
  localparam logic [11:0] REG_CFG_WRITES = 12'h004;
  localparam logic [11:0] REG_REJECT_BUSY = 12'h008;
  localparam logic [11:0] REG_REJECT_PARAM = 12'h00C;
  localparam logic [11:0] REG_EVENTS = 12'h010;
  localparam logic [11:0] REG_REJECT_INCOMPLETE = 12'h014;
  localparam logic [11:0] REG_REJECT_SHORT_CODE = 12'h018;
  localparam logic [11:0] REG_REJECT_MODE = 12'h01C;
  localparam logic [11:0] REG_REJECT_NONFINITE = 12'h020;
  localparam logic [1:0] REG_STATUS_PAGE = 2'b01;  // 0x400 to 0x7FC

endpackage
