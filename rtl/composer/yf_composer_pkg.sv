// Composer state, parameter words and pipeline types.
package yf_composer_pkg;

  import yf_pkg::*;

  // PARAMETER WORDS (unit 3)
  localparam int unsigned PRM_WORDS = 9;
  localparam int unsigned PRM_CTRL = 0;
  localparam int unsigned PRM_CAR_IF = 1;
  localparam int unsigned PRM_CODE_NOM = 2;
  localparam int unsigned PRM_RATIO = 3;
  localparam int unsigned PRM_CAR_MIN = 4;
  localparam int unsigned PRM_CAR_MAX = 5;
  localparam int unsigned PRM_CODE_MIN = 6;
  localparam int unsigned PRM_CODE_MAX = 7;
  localparam int unsigned PRM_CAR_RATE = 8;

  localparam int unsigned CTRL_CARRIER_AIDED = 0;
  localparam int unsigned CTRL_RECAPTURE = 1;

  // WIDTHS
  localparam int unsigned BASE_W = 50;  // base terms, 2^-48
  localparam int unsigned RES_W = 16;  // rounding residue
  localparam int unsigned DOPPLER_W = 42;  // scaled code Doppler K, 2^-48
  localparam int unsigned SCALED_W = 44;  // code Doppler input S / 2^8 before saturation
  localparam int unsigned REC_WORDS = 32;  // tracking record

  // CHANNEL STATE
  typedef struct packed {
    logic signed [BASE_W-1:0] car_base;
    logic signed [BASE_W-1:0] code_base;
    logic signed [31:0]       car_loop;
    logic signed [31:0]       code_loop;
    logic [RES_W-1:0]         car_residue;
    logic [RES_W-1:0]         code_residue;
    logic signed [BASE_W-1:0] filter_freq;  // Fk, sum of the filter's frequency steps, 2^-48
    logic                     kalman;  // the latest update item was in Kalman mode
    logic                     gen;
  } chan_state_t;

  // ONE COMPOSED ITEM
  typedef struct packed {
    chan_state_t state;  // written back
    logic [31:0] car_word;
    logic [31:0] code_word;
    logic [31:0] car_rate;
    logic        car_sat;
    logic        code_sat;
    logic        starts;
    logic        reconfigures;
  } composed_t;

endpackage
