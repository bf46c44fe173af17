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

endpackage
