// Types and parameter words of extended integration.
package yf_integ_pkg;

  import yf_pkg::*;

  // PARAMETER WORDS (unit 1)
  localparam logic [7:0] INTEG_CTRL = 8'h00;
  localparam logic [7:0] INTEG_SEC_CODE_0 = 8'h01;
  localparam logic [7:0] INTEG_SEC_CODE_1 = 8'h02;
  localparam logic [7:0] INTEG_SEC_CODE_2 = 8'h03;
  localparam logic [7:0] INTEG_SEC_CODE_3 = 8'h04;
  localparam int unsigned INTEG_WORDS = 5;

  localparam int unsigned SEC_MAX = 100;  // secondary chips
  localparam int unsigned SEC_INDEX_W = 7;
  localparam int unsigned PROMPT_W = 16;  // scaled prompt for the FLL products
  localparam int unsigned COUNT_PERIODS_W = 7;
  localparam int unsigned CLOSED_W = 3;  // blocks closed in a data-channel interval

  // INTEG_CTRL FIELDS
  localparam int unsigned CTRL_DATA_BIT = 0;
  localparam int unsigned CTRL_RAW_BIT = 1;

  // REGISTER OFFSETS
  localparam logic [11:0] REG_DUMPS = 12'h000;
  localparam logic [11:0] REG_UPDATES = 12'h004;
  localparam logic [11:0] REG_RAW_RECORDS = 12'h008;
  localparam logic [11:0] REG_SUM_SAT = 12'h00C;
  localparam logic [11:0] REG_DUMP_WAITS = 12'h010;
  localparam logic [11:0] REG_RECORD_WAITS = 12'h014;

  // RAW DUMP RECORD
  localparam int unsigned RAW_BEATS = 4;

  // A dump without its sums, as it travels down the pipeline.
  typedef struct packed {
    ch_t                channel;
    logic               gen;
    dump_flags_t        flags;
    load_report_t       load;
    seq_t               seq;
    rx_time_t           epoch_time;
    logic [NSAMP_W-1:0] samples;
    frame_t             frame;
    logic [31:0]        car_freq;
    logic [31:0]        code_rate;
    logic [63:0]        car_phase;
    logic [31:0]        code_frac;
  } dump_head_t;

  // Bank parameters as the datapath sees them.
  typedef struct packed {
    logic               data;
    logic               raw;
    logic [SEC_MAX-1:0] sec_code;
  } integ_prm_t;

endpackage
