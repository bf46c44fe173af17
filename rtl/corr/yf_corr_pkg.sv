// Correlator lane types that stay inside the lane.
package yf_corr_pkg;

  import yf_pkg::*;

  localparam int unsigned WIN_CHIPS = 8;  // window holds chips k-2 to k+5
  localparam int unsigned WIN_BEHIND = 2;  // window position of chip k
  localparam int unsigned PREFILL_CHIPS = 6;  // chips 0 to 5 before a start
  localparam int unsigned NUM_TAPS = 5;
  localparam int unsigned CM_ADDR_W = 15;
  localparam int unsigned WORD_IDX_W = 9;
  localparam int unsigned MEM_ENTRIES = 3;  // code-memory words buffered per slot
  localparam int unsigned START_DELAY = 8;  // windows from taking a start to the start window
  localparam int unsigned START_DELAY_MEM = 64;  // the same for a memory code
  // Window time bits kept at a commit, one more than the longest delay needs. The passes of slots 6
  // and 7 from the window before the take can reach stage 3 after it, and their difference of -1
  // must not read as the memory-code start pass.
  localparam int unsigned TAKE_W = $clog2(START_DELAY_MEM) + 1;

  // GOLD GENERATOR STATE
  typedef struct packed {
    logic [13:0] g1;
    logic [13:0] g2;
    logic [13:0] g1_count;  // chips since the last g1 load
    logic [13:0] g2_count;
  } gold_state_t;

  // MEMORY SOURCE POINTER
  typedef struct packed {
    logic [1:0] entry;  // buffer entry that holds the next chip
    logic [4:0] bit_index;
    logic [WORD_IDX_W-1:0] word;  // word of the period that entry holds
  } mem_ptr_t;

  // CODE SOURCE, one chip ahead of the window
  typedef struct packed {
    logic gen;  // bank of the code being generated
    logic [CHIP_W-1:0] pos;  // chip index in its period of the next chip
    gold_state_t gold;
    mem_ptr_t mem;
  } code_src_t;

  // SLOT STATE, circulating through the pipeline
  typedef struct packed {
    logic running;
    logic gen;
    // start preparation
    logic prefill_on;
    logic [2:0] prefill_count;
    // commit decided for the coming epoch
    logic flip_armed;
    logic flip_stop;
    logic flip_reload;
    // per-period flags
    logic expect_none;  // first epoch after a start or flip
    logic first_dump;
    logic late;
    logic set_b;
    logic sat;
    logic drop_pending;
    load_report_t load;  // first load of the interval so far
    // carrier NCO
    logic [63:0] phase;
    logic [31:0] freq;
    logic [31:0] freq_frac;
    logic [31:0] rate;
    // code NCO
    logic [31:0] code_frac;
    logic [CHIP_W-1:0] chip;
    logic [31:0] code_rate;
    logic [WIN_CHIPS-1:0] win;
    logic [WIN_CHIPS-1:0] win_valid;
    code_src_t src;
    logic [14:0] noise;
    // counters
    logic [NSAMP_W-1:0] samples;
    frame_t frame;
    seq_t seq;
  } slot_state_t;

  // HAND-OVER
  typedef struct packed {
    logic armed;  // set only towards the source's lane
    logic [SLOT_W-1:0] slot;
    rx_time_t from;  // earliest epoch time of the transfer
  } ho_watch_t;

  // source words for its first sample after the epoch
  typedef struct packed {
    logic disarm;  // the source flips at this epoch
    rx_time_t epoch_time;
    logic [31:0] code_frac;
    logic [31:0] code_rate;
    logic [31:0] car_freq;
    logic [4:0] period;
    logic [2:0] block;
    logic [4:0] blk_len;
  } ho_bus_t;

  localparam int unsigned HO_SEC_W = 9;  // (first index + m) stays below 512

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    rx_time_t start_time;  // epoch time of the target's starting pass
    logic [31:0] code_frac;
    logic [31:0] code_rate;
    logic [31:0] car_freq;
    logic [HO_SEC_W-1:0] sec_step;  // m, added to the first secondary index
  } ho_start_t;

  // MEASUREMENT SNAPSHOT, one slot's state before the sample of a latched window
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic gen;
    logic [CHIP_W-1:0] chip;
    logic [31:0] code_frac;
    logic [63:0] phase;
    logic [31:0] freq;
    logic [15:0] cn0;
  } snapshot_t;

  // PARAMETER WORD DECODE
  function automatic slot_cfg_t decode_cfg(input logic [LANE_WORDS-1:0][31:0] words);
    slot_cfg_t cfg;
    cfg.code_len = words[LANE_CODE][13:0];
    cfg.code_num = words[LANE_CODE][19:14];
    cfg.mem_src = words[LANE_CODE][20];
    cfg.boc = words[LANE_CODE][21];
    cfg.band = band_e'(words[LANE_CODE][22]);
    cfg.g1.mask = words[LANE_G1_CTRL][13:0];
    cfg.g1.length = words[LANE_G1_CTRL][17:14];
    cfg.g1.init = words[LANE_G1_STATE][13:0];
    cfg.g1.reload = words[LANE_G1_STATE][27:14];
    cfg.g2.mask = words[LANE_G2_CTRL][13:0];
    cfg.g2.length = words[LANE_G2_CTRL][17:14];
    cfg.g2.init = words[LANE_G2_STATE][13:0];
    cfg.g2.reload = words[LANE_G2_STATE][27:14];
    cfg.tap_ve = words[LANE_TAPS_A][9:0];
    cfg.tap_e = words[LANE_TAPS_A][19:10];
    cfg.tap_p = words[LANE_TAPS_A][29:20];
    cfg.tap_l = words[LANE_TAPS_B][9:0];
    cfg.tap_vl = words[LANE_TAPS_B][19:10];
    cfg.blk_len = words[LANE_FRAME][4:0];
    cfg.int_len = words[LANE_FRAME][7:5];
    cfg.sec_len = words[LANE_FRAME][14:8];
    cfg.frame0.period = words[LANE_FRAME][19:15];
    cfg.frame0.block = words[LANE_FRAME][22:20];
    cfg.frame0.sec = words[LANE_FRAME][29:23];
    cfg.car_freq = words[LANE_CAR_FREQ];
    cfg.car_rate = words[LANE_CAR_RATE];
    cfg.code_rate = words[LANE_CODE_RATE];
    cfg.code_frac = words[LANE_CODE_FRAC];
    cfg.car_phase = words[LANE_CAR_PHASE];
    return cfg;
  endfunction

  // first code-memory word of a code number, 320 * n
  function automatic logic [CM_ADDR_W-1:0] code_base(input logic [5:0] num);
    return (CM_ADDR_W'(num) << 8) + (CM_ADDR_W'(num) << 6);
  endfunction

  // Last word index of a period (length - 1) / 32.
  function automatic logic [WORD_IDX_W-1:0] last_word(input logic [CHIP_W-1:0] len);
    logic [CHIP_W-1:0] last_chip;
    last_chip = len - CHIP_W'(1);
    return WORD_IDX_W'(last_chip >> 5);
  endfunction

  function automatic logic [1:0] next_entry(input logic [1:0] entry);
    return (entry == 2'(MEM_ENTRIES - 1)) ? 2'd0 : entry + 2'd1;
  endfunction

  // Word of the period at a count of words from chip 0, for counts up to the period's length + 1.
  function automatic logic [WORD_IDX_W-1:0] word_at(input logic [WORD_IDX_W:0] count,
                                                    input logic [WORD_IDX_W-1:0] last);
    if (count <= (WORD_IDX_W + 1)'(last)) begin
      return WORD_IDX_W'(count);
    end else if (count == (WORD_IDX_W + 1)'(last) + 1 || last == '0) begin
      return '0;
    end
    return WORD_IDX_W'(1);
  endfunction

endpackage
