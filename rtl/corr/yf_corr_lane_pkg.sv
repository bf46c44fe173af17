// Pass record and helpers shared by the correlator lane's modules.
package yf_corr_lane_pkg;

  import yf_pkg::*;
  import yf_corr_pkg::*;

  localparam int unsigned NUM_ACC = NUM_CORR * 2;  // VE, E, P, L, VL, noise, I then Q

  typedef logic signed [6:0] wiped_t;  // |x * table| stays below 64
  typedef logic signed [7:0] term_t;  // wiped value, negated or 0 by the tap

  // ring word without its sums, which travel in yf_corr_lane_acc
  typedef struct packed {slot_state_t st;} ring_state_t;

  // words loaded at an epoch
  typedef struct packed {
    logic load;  // words change
    logic [31:0] freq;
    logic [31:0] rate;
    logic [31:0] code_rate;
    logic [31:0] step;
  } lane_words_t;

  // PASS RECORD
  // Every stage carries the whole record, and each reads only part of it.
  typedef struct packed {
    logic valid;
    logic [SLOT_W-1:0] slot;
    band_samples_t samples;
    rx_time_t wtime;  // window of the sample
    ring_state_t ring;
    // carrier and tap values, stage 1
    wiped_t wi;
    wiped_t wq;
    logic [NUM_CORR-1:0][1:0] tap;  // +1, 0 or -1
    logic carry_phase;
    logic carry_freq;
    logic carry_code;
    logic carry_time;
    logic [31:0] freq_used;
    // stage 2
    rx_time_t etime;  // epoch time, window after the sample
    logic advance;  // chip index steps
    logic epoch;
    // stage 3
    logic flip;
    logic stop;
    logic reload;
    logic match;
    lane_words_t words;
    logic use_b;
    logic start_wait;  // stopped with a start commit
    commit_flags_t commit_flags;
    logic commit_valid;
    logic commit_time_ok;
    logic commit_early;
    // stage 4
    logic carry_step;
    logic [31:0] step;
    logic flip_sec;  // secondary index restarts modulo the new length
    logic [HO_SEC_W-1:0] sec_rem;
    logic [6:0] sec_len;
    logic started;
    logic dropped;  // the dump of this pass did not fit
    load_report_t load_next;  // load report kept after the epoch
    logic load_end;  // interval end, which clears the report unless its dump is dropped
    // hand-over, stage 3
    logic ho_source;  // epoch of the armed source
    logic ho_time_ok;
    logic ho_due;  // the target starts in this pass
    logic ho_reset;  // the target was released since its last pass
  } lane_pass_t;

  // Synthesis builds these sums as ripple adders, which take most of a cycle at 32 bits, so every
  // 32-bit NCO sum is written as a carry-select adder of two 16-bit halves.
  function automatic logic [32:0] add_split(input logic [31:0] a, input logic [31:0] b,
                                            input logic carry);
    logic [16:0] low;
    logic [16:0] high;
    logic [16:0] high_carry;
    low = 17'(a[15:0]) + 17'(b[15:0]) + 17'(carry);
    high = 17'(a[31:16]) + 17'(b[31:16]);
    high_carry = 17'(a[31:16]) + 17'(b[31:16]) + 17'd1;
    return low[16] ? {high_carry, low[15:0]} : {high, low[15:0]};
  endfunction

endpackage
