// Composer state, parameter words and pipeline types.
package yf_composer_pkg;

  import yf_pkg::*;

  // PARAMETER WORDS (unit 3)
  localparam int unsigned PRM_WORDS = 12;
  localparam int unsigned PRM_CTRL = 0;
  localparam int unsigned PRM_CAR_IF = 1;
  localparam int unsigned PRM_CODE_NOM = 2;
  localparam int unsigned PRM_RATIO = 3;
  localparam int unsigned PRM_CAR_MIN = 4;
  localparam int unsigned PRM_CAR_MAX = 5;
  localparam int unsigned PRM_CODE_MIN = 6;
  localparam int unsigned PRM_CODE_MAX = 7;
  localparam int unsigned PRM_CAR_RATE = 8;
  localparam int unsigned PRM_AID_SCALE = 9;
  localparam int unsigned PRM_AID_ACC_SCALE = 10;
  localparam int unsigned PRM_PERIOD = 11;

  localparam int unsigned CTRL_CARRIER_AIDED = 0;

  // WIDTHS
  localparam int unsigned BASE_W = 50;  // base terms, 2^-48
  localparam int unsigned RES_W = 16;  // rounding residue
  localparam int unsigned DOPPLER_W = 42;  // scaled code Doppler K, 2^-48
  localparam int unsigned SCALED_W = 44;  // code Doppler input S / 2^8 before saturation
  localparam int unsigned REC_WORDS = 32;  // tracking record
  localparam int unsigned AID_W = 48;  // aiding Doppler and reference, 2^-48
  localparam int unsigned AID_ENTRIES = 4;  // aiding queue per channel
  localparam int unsigned AID_SLOT_W = 2;
  localparam int unsigned AID_COUNT_W = 3;
  localparam int unsigned AID_LEAD = 64;  // windows between the cut-off and the predicted epoch
  localparam int unsigned AID_AGE = 128;  // windows after which a command drops older entries
  localparam int unsigned AID_STAGES = 19;  // latency of the aiding front
  localparam int unsigned WORD_STAGES = 13;  // latency of the word arithmetic
  localparam int unsigned AID_ANSWER = 128;  // cycles from an AIDING command to its answer

  // CHANNEL STATE
  typedef struct packed {
    logic signed [BASE_W-1:0] car_base;
    logic signed [BASE_W-1:0] code_base;
    logic signed [31:0]       car_loop;
    logic signed [31:0]       code_loop;
    logic [RES_W-1:0]         car_residue;
    logic [RES_W-1:0]         code_residue;
    logic signed [BASE_W-1:0] filter_freq;        // Fk, sum of the filter's frequency steps, 2^-48
    logic                     filter_sat;         // the latest item clamped Fk
    logic                     kalman;             // the latest update item was in Kalman mode
    logic                     gen;
    logic [RES_W-1:0]         car_residue_prev;   // residues the latest item found
    logic [RES_W-1:0]         code_residue_prev;
    logic [31:0]              phase_step;         // of the latest pending update
    seq_t                     target;
    logic [15:0]              cn0;
  } chan_state_t;

  // AIDING QUEUE ENTRY, one slot RAM each
  typedef struct packed {
    rx_time_t           stamp;
    rx_time_t           arrival;
    logic signed [31:0] range_rate;  // 2^-10 m/s
    logic signed [31:0] range_acc;   // 2^-16 m/s^2
  } aid_entry_t;

  // AIDING STATE, written with every composition
  typedef struct packed {
    rx_time_t                predicted;    // P of the latest composition
    rx_time_t                epoch;        // E, epoch time of the latest item
    logic signed [AID_W-1:0] ref_doppler;  // Dr after the latest composition
    logic                    aided;
    logic                    first;        // the latest composition was a first activation
    logic signed [AID_W-1:0] ref_prev;     // Dr that the latest item found
  } aid_state_t;

  // WHAT THE WORD PIPELINE NEEDS OF A JOB
  typedef struct packed {
    ch_t                channel;
    logic               gen;
    logic               update;
    logic               recompose;
    logic               final_dump;
    logic               kalman;
    logic               kalman_bank;   // filter CTRL[0] of the item's bank
    logic               starts;
    logic               reconfigures;
    logic               capture;
    logic               aided_code;    // CTRL[0]
    logic [31:0]        car_freq;
    logic [31:0]        code_rate;
    logic signed [31:0] car_corr;
    logic signed [31:0] code_corr;
    logic signed [31:0] freq_step;
    logic [31:0]        phase_step;
    logic [15:0]        cn0;
    seq_t               seq;
  } job_t;

  // AIDING RESULTS OF ONE COMPOSITION
  typedef struct packed {
    logic                          a_valid;
    logic                          b_valid;
    logic signed [1:0][BASE_W-1:0] term;     // G of sets A and B
    logic [31:0]                   rate_a;
    logic [31:0]                   rate_b;
    rx_time_t                      b_stamp;
    logic [AID_COUNT_W-1:0]        noted;    // entries seen by a composition
    logic [AID_COUNT_W-1:0]        late;     // entries counted as late
    logic                          hidden;   // a visible entry arrived after the epoch
  } aid_result_t;

  // RECORDED FIELDS OF AN ITEM
  typedef struct packed {
    logic start;
    logic flip;
    logic final_dump;
    logic late;
    logic dropped;
    logic sat;
    logic set_b;
    logic block_end;
    logic interval_end;
  } work_dflags_t;

  typedef struct packed {
    logic       sum_sat;
    logic       sched_late;
    logic       sched_dropped;
    logic [3:0] hypothesis;
    logic       negated;
  } work_iflags_t;

  typedef struct packed {
    logic signed [15:0] phase_err;
    logic signed [31:0] freq_err;
    logic signed [15:0] code_err;
    logic signed [31:0] car_corr;
    logic signed [31:0] code_corr;
    closure_e           closure;
    logic               pll_lock;
    logic               fll_lock;
    logic [15:0]        cn0;
    logic [15:0]        lock_metric;
    logic signed [7:0]  false_k;
    logic [15:0]        false_atten;
  } work_res_t;

  typedef struct packed {
    logic               kalman;
    logic               isolated;
    logic [5:0]         fail;
    logic [7:0]         fail_run;
    logic signed [31:0] freq_step;
    logic [4:0][31:0]   state;
  } work_filter_t;

  // A JOB IN THE WORK QUEUE
  // The queue holds only what the output stage reads, because synthesis removes the queue's
  // macros whose data is never read, and the equivalence check then finds no partner for them.
  typedef struct packed {
    ch_t                channel;
    logic               gen;
    logic               update;
    work_dflags_t       dflags;
    work_iflags_t       iflags;
    seq_t               seq;
    rx_time_t           epoch_time;
    frame_t             frame;
    logic [31:0]        car_freq;
    logic [31:0]        code_rate;
    logic [63:0]        car_phase;
    logic [31:0]        code_frac;
    logic [ISAMP_W-1:0] samples;
    logic [6:0]         periods;
    cplx_bsum_t [3:1]   sums;        // E, P and L
    work_res_t          res;
    work_filter_t       filter;
  } work_t;

  // The fields that no stage after the queue reads are left out.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic work_t work_of(item_t item, loop_result_t res, filter_result_t filter,
                                    logic update);
    work_t work;
    work.channel              = item.channel;
    work.gen                  = item.gen;
    work.update               = update;
    work.dflags.start         = item.dflags.start;
    work.dflags.flip          = item.dflags.flip;
    work.dflags.final_dump    = item.dflags.final_dump;
    work.dflags.late          = item.dflags.late;
    work.dflags.dropped       = item.dflags.dropped;
    work.dflags.sat           = item.dflags.sat;
    work.dflags.set_b         = item.dflags.set_b;
    work.dflags.block_end     = item.dflags.block_end;
    work.dflags.interval_end  = item.dflags.interval_end;
    work.iflags.sum_sat       = item.iflags.sum_sat;
    work.iflags.sched_late    = item.iflags.sched_late;
    work.iflags.sched_dropped = item.iflags.sched_dropped;
    work.iflags.hypothesis    = item.iflags.hypothesis;
    work.iflags.negated       = item.iflags.negated;
    work.seq                  = item.seq;
    work.epoch_time           = item.epoch_time;
    work.frame                = item.frame;
    work.car_freq             = item.car_freq;
    work.code_rate            = item.code_rate;
    work.car_phase            = item.car_phase;
    work.code_frac            = item.code_frac;
    work.samples              = item.samples;
    work.periods              = item.periods;
    work.sums                 = item.sums[3:1];
    work.res.phase_err        = res.phase_err;
    work.res.freq_err         = res.freq_err;
    work.res.code_err         = res.code_err;
    work.res.car_corr         = res.car_corr;
    work.res.code_corr        = res.code_corr;
    work.res.closure          = res.closure;
    work.res.pll_lock         = res.pll_lock;
    work.res.fll_lock         = res.fll_lock;
    work.res.cn0              = res.cn0;
    work.res.lock_metric      = res.lock_metric;
    work.res.false_k          = res.false_k;
    work.res.false_atten      = res.false_atten;
    work.filter.kalman        = filter.kalman;
    work.filter.isolated      = filter.isolated;
    work.filter.fail          = filter.fail;
    work.filter.fail_run      = filter.fail_run;
    work.filter.freq_step     = filter.freq_step;
    work.filter.state         = filter.state;
    return work;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ONE COMPOSED ITEM
  typedef struct packed {
    chan_state_t            state;         // written back
    logic [AID_COUNT_W-1:0] noted;         // aiding entries seen by a composition
    logic [AID_COUNT_W-1:0] late;          // aiding entries counted as late
    logic                   hidden;        // recompose for entries that arrived after the epoch
    logic [31:0]            car_word;
    logic [31:0]            code_word;
    logic [31:0]            car_rate;
    logic                   car_sat;
    logic                   code_sat;
    logic                   b_valid;
    rx_time_t               b_stamp;
    logic [31:0]            car_word_b;
    logic [31:0]            code_word_b;
    logic [31:0]            car_rate_b;
    logic                   car_sat_b;
    logic                   code_sat_b;
    logic                   filter_sat;    // Fk clamped
    logic                   starts;
    logic                   reconfigures;
  } composed_t;

  // WHAT THE OUTPUT STAGE REPORTS OF A COMPOSED ITEM
  typedef struct packed {
    logic [31:0] car_word;      // set A
    logic [31:0] code_word;
    logic [31:0] phase_step;
    logic        sat;           // the pending update's
    logic        starts;
    logic        reconfigures;
  } report_t;

endpackage
