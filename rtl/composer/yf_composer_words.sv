// Word arithmetic of one composition: loop terms, bases, code Doppler, sums and saturation of sets A and B.
module yf_composer_words
  import yf_pkg::*;
  import yf_composer_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_fire,   // the state and parameter reads are issued
    input  job_t                              i_job,
    input  aid_result_t                       i_aid,
    input  chan_state_t                       i_state,  // the cycle after i_fire
    input  logic        [PRM_WORDS-1:0][31:0] i_prm,
    output logic                              o_valid,
    output composed_t                         o_result
);

  localparam int unsigned STAGES = WORD_STAGES;
  localparam int unsigned SETS = 2;  // A in 0, B in 1

  typedef logic signed [BASE_W-1:0] term_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;
  typedef logic signed [DOPPLER_W-1:0] doppler_t;
  typedef logic signed [31:0] word_t;
  typedef logic signed [32:0] pp_t;
  typedef logic signed [33:0] mid_t;
  typedef logic signed [17:0] mid_high_t;
  typedef logic signed [35:0] total_t;

  logic [STAGES-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_fire};
    end
  end

  // STAGE 0: JOB FIELDS AND AIDING RESULTS
  job_t                       s0_job;
  logic                       s0_a_valid;
  logic                       s0_b_valid;
  term_t    [       SETS-1:0] s0_term;
  logic     [           31:0] s0_rate_a;
  logic     [           31:0] s0_rate_b;
  rx_time_t                   s0_b_stamp;
  logic     [AID_COUNT_W-1:0] s0_noted;
  logic     [AID_COUNT_W-1:0] s0_late;
  logic                       s0_hidden;

  always_ff @(posedge i_clk) begin
    if (i_fire) begin
      s0_job     <= i_job;
      s0_a_valid <= i_aid.a_valid;
      s0_b_valid <= i_aid.b_valid;
      s0_term[0] <= signed'(i_aid.term[0]);
      s0_term[1] <= signed'(i_aid.term[1]);
      s0_rate_a  <= i_aid.rate_a;
      s0_rate_b  <= i_aid.rate_b;
      s0_b_stamp <= i_aid.b_stamp;
      s0_noted   <= i_aid.noted;
      s0_late    <= i_aid.late;
      s0_hidden  <= i_aid.hidden;
    end
  end

  // ARITHMETIC PIPELINE
  // Every stage passes the whole record on, so items can overlap. Fields that
  // no later stage reads are removed by synthesis. Sets A and B share the
  // loop terms and differ in the aiding term.
  typedef struct packed {
    logic                       recompose;
    logic                       capture;
    logic                       starts;
    logic                       reconfigures;
    logic                       gen;
    logic                       aided;
    logic                       kalman;
    logic signed [31:0]         car_loop;
    logic signed [31:0]         code_loop;
    logic [RES_W-1:0]           car_residue_in;
    logic [RES_W-1:0]           code_residue_in;
    logic signed [BASE_W-1:0]   filter_in;        // Fk before this item
    logic signed [BASE_W-1:0]   filter_step;      // added to Fk by this item
    logic [32:0]                filter_low;       // low 32 bits of Fk with their carry
    logic signed [BASE_W-1:0]   filter_freq;      // Fk after this item
    logic                       filter_sat;       // Fk was clamped
    logic signed [32:0]         car_sum;          // CAR_IF + car loop
    logic signed [32:0]         code_sum;         // CODE_NOM + code loop
    logic signed [32:0]         car_delta;        // car_freq - CAR_IF
    logic signed [32:0]         code_delta;       // code_rate - CODE_NOM
    logic [31:0]                ratio;
    logic signed [BASE_W-1:0]   car_base;
    logic signed [BASE_W-1:0]   code_base;
    logic signed [31:0]         car_min;
    logic signed [31:0]         car_max;
    logic signed [31:0]         code_min;
    logic signed [31:0]         code_max;
    logic [31:0]                car_rate;
    logic [31:0]                phase_step;
    seq_t                       target;
    logic [15:0]                cn0;
    logic                       a_valid;
    logic                       b_valid;
    term_t [SETS-1:0]           term;             // G
    scaled_t [SETS-1:0]         scaled;           // S / 2^8
    word_t [SETS-1:0]           doppler_in;       // S / 2^8, saturated
    logic [SETS-1:0][31:0]      pp_ll;
    logic [SETS-1:0][31:0]      pp_lh;
    pp_t [SETS-1:0]             pp_hl;
    pp_t [SETS-1:0]             pp_hh;
    mid_t [SETS-1:0]            mid;
    logic [SETS-1:0][17:0]      car_low;
    total_t [SETS-1:0]          car_high;
    logic [SETS-1:0][32:0]      low;
    mid_high_t [SETS-1:0]       mid_high;
    total_t [SETS-1:0]          car_total;        // Tc / 2^16
    logic [SETS-1:0][15:0]      car_fraction;
    doppler_t [SETS-1:0]        doppler;          // K
    logic [SETS-1:0][31:0]      car_word;
    logic [SETS-1:0][RES_W-1:0] car_residue;
    logic [SETS-1:0]            car_sat;
    logic [SETS-1:0][17:0]      code_low;
    total_t [SETS-1:0]          code_high;
    total_t [SETS-1:0]          code_total;       // Tk / 2^16
    logic [SETS-1:0][15:0]      code_fraction;
  } pipe_t;

  pipe_t pipe_r  [1:STAGES-1];
  pipe_t pipe_nxt[1:STAGES-1];

  // Aiding results that no stage changes pass beside the pipeline.
  typedef struct packed {
    logic [31:0]            rate_a;
    logic [31:0]            rate_b;
    rx_time_t               b_stamp;
    logic [AID_COUNT_W-1:0] noted;
    logic [AID_COUNT_W-1:0] late;
    logic                   hidden;
  } aside_t;

  aside_t aside_r[1:STAGES-1];

  for (genvar k = 1; k < STAGES; k++) begin : g_pipe
    always_ff @(posedge i_clk) begin
      if (valid_r[k-1]) begin
        pipe_r[k] <= pipe_nxt[k];
        if (k == 1) begin
          aside_r[k] <= '{
              rate_a: s0_rate_a,
              rate_b: s0_rate_b,
              b_stamp: s0_b_stamp,
              noted: s0_noted,
              late: s0_late,
              hidden: s0_hidden
          };
        end else begin
          aside_r[k] <= aside_r[k-1];
        end
      end
    end
  end

  function automatic logic signed [31:0] sat32(logic signed [SCALED_W-1:0] value);
    if (value > SCALED_W'(64'sd2147483647)) begin
      return 32'sh7fffffff;
    end else if (value < SCALED_W'(-64'sd2147483648)) begin
      return 32'sh80000000;
    end
    return value[31:0];
  endfunction

  // STAGE 1: LOOP OUTPUTS
  // A recomposition acts as an epoch item that keeps everything, starting from
  // the residues that the latest item found. Every item of a Kalman bank clears Lk,
  // because no loop steers the code in Kalman mode and the filter does not see the term.
  logic               p0_scalar;
  logic               p0_kalman_before;
  logic signed [31:0] p0_car_before;
  logic signed [31:0] p0_code_before;
  logic signed [32:0] p0_rebase;

  assign p0_scalar        = s0_job.update && !s0_job.kalman;
  assign p0_kalman_before = s0_job.capture ? 1'b0 : i_state.kalman;
  assign p0_car_before    = s0_job.capture ? '0 : i_state.car_loop;
  assign p0_code_before   = s0_job.capture ? '0 : i_state.code_loop;
  assign p0_rebase        = 33'(p0_car_before) - 33'(s0_job.car_corr);

  always_comb begin
    pipe_nxt[1] = '0;
    pipe_nxt[1].recompose = s0_job.recompose;
    pipe_nxt[1].starts = s0_job.starts;
    pipe_nxt[1].reconfigures = s0_job.reconfigures;
    pipe_nxt[1].capture = s0_job.capture;
    pipe_nxt[1].gen = s0_job.gen;
    pipe_nxt[1].aided = s0_job.aided_code;
    pipe_nxt[1].kalman = s0_job.update ? s0_job.kalman : p0_kalman_before;
    pipe_nxt[1].car_loop = p0_scalar ? s0_job.car_corr : p0_car_before;
    pipe_nxt[1].code_loop = s0_job.kalman || s0_job.kalman_bank ? '0 :
        p0_scalar ? s0_job.code_corr : p0_code_before;
    pipe_nxt[1].car_residue_in = s0_job.capture ? '0 : i_state.car_residue;
    pipe_nxt[1].code_residue_in = s0_job.capture ? '0 : i_state.code_residue;
    pipe_nxt[1].filter_in = s0_job.capture ? '0 : i_state.filter_freq;
    pipe_nxt[1].filter_sat = 1'b0;
    pipe_nxt[1].car_sum = 33'(signed'(i_prm[PRM_CAR_IF])) + 33'(pipe_nxt[1].car_loop);
    pipe_nxt[1].code_sum = 33'(signed'(i_prm[PRM_CODE_NOM])) + 33'(pipe_nxt[1].code_loop);
    pipe_nxt[1].car_delta = 33'(signed'(s0_job.car_freq)) - 33'(signed'(i_prm[PRM_CAR_IF]));
    pipe_nxt[1].code_delta = 33'(signed'(s0_job.code_rate)) - 33'(signed'(i_prm[PRM_CODE_NOM]));
    pipe_nxt[1].ratio = i_prm[PRM_RATIO];
    pipe_nxt[1].car_base = i_state.car_base;
    pipe_nxt[1].code_base = i_state.code_base;
    pipe_nxt[1].car_min = i_prm[PRM_CAR_MIN];
    pipe_nxt[1].car_max = i_prm[PRM_CAR_MAX];
    pipe_nxt[1].code_min = i_prm[PRM_CODE_MIN];
    pipe_nxt[1].code_max = i_prm[PRM_CODE_MAX];
    pipe_nxt[1].car_rate = i_prm[PRM_CAR_RATE];
    pipe_nxt[1].phase_step = s0_job.kalman ? s0_job.phase_step : '0;
    pipe_nxt[1].target = s0_job.seq + 1'b1;
    pipe_nxt[1].cn0 = s0_job.update ? s0_job.cn0 : s0_job.starts ? '0 : i_state.cn0;
    pipe_nxt[1].a_valid = s0_a_valid;
    pipe_nxt[1].b_valid = s0_b_valid;
    pipe_nxt[1].term = s0_term;

    if (s0_job.recompose) begin
      pipe_nxt[1].car_residue_in  = i_state.car_residue_prev;
      pipe_nxt[1].code_residue_in = i_state.code_residue_prev;
      pipe_nxt[1].phase_step      = i_state.phase_step;
      pipe_nxt[1].target          = i_state.target;
      pipe_nxt[1].cn0             = i_state.cn0;
      pipe_nxt[1].filter_sat      = i_state.filter_sat;
    end

    // A scalar item after a Kalman item moves the old carrier loop output into Fk.
    if (s0_job.kalman) begin
      pipe_nxt[1].filter_step = BASE_W'(s0_job.freq_step);
    end else if (p0_scalar && p0_kalman_before) begin
      pipe_nxt[1].filter_step = BASE_W'(p0_rebase) <<< 16;
    end
  end

  // STAGE 2: FILTER SUM LOW HALF AND CARRIER BASE
  // The aiding term of set A is 0 at a capture, so the base needs no term.
  always_comb begin
    pipe_nxt[2]            = pipe_r[1];
    pipe_nxt[2].filter_low = 33'(pipe_r[1].filter_in[31:0]) + 33'(pipe_r[1].filter_step[31:0]);
    if (pipe_r[1].capture) begin
      pipe_nxt[2].car_base = BASE_W'(pipe_r[1].car_delta) <<< 16;
    end
  end

  // STAGE 3: FILTER SUM HIGH HALF AND CARRIER HIGH SUMS
  // Fk saturates at 50 bits, and the clamp marks the pending update.
  logic signed [BASE_W-32:0] p2_filter_high;

  always_comb begin
    pipe_nxt[3] = pipe_r[2];
    p2_filter_high = (BASE_W - 31)'(signed'(pipe_r[2].filter_in[BASE_W-1:32])) +
                     (BASE_W - 31)'(signed'(pipe_r[2].filter_step[BASE_W-1:32])) +
                     (BASE_W - 31)'(pipe_r[2].filter_low[32]);
    pipe_nxt[3].filter_freq[31:0] = pipe_r[2].filter_low[31:0];
    pipe_nxt[3].filter_freq[BASE_W-1:32] = p2_filter_high[BASE_W-33:0];
    if (p2_filter_high[BASE_W-32] != p2_filter_high[BASE_W-33]) begin
      pipe_nxt[3].filter_freq = {
        p2_filter_high[BASE_W-32], {(BASE_W - 1) {!p2_filter_high[BASE_W-32]}}
      };
      pipe_nxt[3].filter_sat = 1'b1;
    end
    for (int set = 0; set < SETS; set++) begin
      pipe_nxt[3].car_high[set] = 36'(pipe_r[2].car_base >>> 16) + 36'(pipe_r[2].term[set] >>> 16) +
                                  36'(pipe_r[2].car_sum);
    end
  end

  // STAGE 4: CODE DOPPLER SUMS AND CARRIER LOW SUMS
  // The low bytes of G and Fk give the carry that makes the sum of the
  // shifted terms the floor of S / 2^8.
  logic [SETS-1:0][8:0] p3_low_bytes;

  always_comb begin
    pipe_nxt[4] = pipe_r[3];
    for (int set = 0; set < SETS; set++) begin
      p3_low_bytes[set]       = 9'(pipe_r[3].term[set][7:0]) + 9'(pipe_r[3].filter_freq[7:0]);
      pipe_nxt[4].scaled[set] = SCALED_W'(pipe_r[3].term[set] >>> 8);
      if (pipe_r[3].aided) begin
        pipe_nxt[4].scaled[set] = SCALED_W'(pipe_r[3].term[set] >>> 8) + (SCALED_W'(pipe_r[3].car_loop) <<< 8) +
                                  SCALED_W'(pipe_r[3].filter_freq >>> 8) + SCALED_W'(p3_low_bytes[set][8]);
      end
      pipe_nxt[4].car_low[set]  = 18'(pipe_r[3].car_base[15:0]) + 18'(pipe_r[3].filter_freq[15:0]) +
                                  18'(pipe_r[3].term[set][15:0]) + 18'(pipe_r[3].car_residue_in);
      pipe_nxt[4].car_high[set] = pipe_r[3].car_high[set] + 36'(pipe_r[3].filter_freq >>> 16);
    end
  end

  // STAGE 5: CODE DOPPLER SATURATION AND CARRIER TOTALS
  always_comb begin
    pipe_nxt[5] = pipe_r[4];
    for (int set = 0; set < SETS; set++) begin
      pipe_nxt[5].doppler_in[set]   = sat32(pipe_r[4].scaled[set]);
      pipe_nxt[5].car_total[set]    = pipe_r[4].car_high[set] + 36'(pipe_r[4].car_low[set][17:16]);
      pipe_nxt[5].car_fraction[set] = pipe_r[4].car_low[set][15:0];
    end
  end

  // STAGE 6: PARTIAL PRODUCTS AND CARRIER SATURATION
  always_comb begin
    pipe_nxt[6] = pipe_r[5];
    for (int set = 0; set < SETS; set++) begin
      pipe_nxt[6].pp_ll[set] = 32'(pipe_r[5].doppler_in[set][15:0]) * 32'(pipe_r[5].ratio[15:0]);
      pipe_nxt[6].pp_lh[set] = 32'(pipe_r[5].doppler_in[set][15:0]) * 32'(pipe_r[5].ratio[31:16]);
      pipe_nxt[6].pp_hl[set] = 33'(signed'(pipe_r[5].doppler_in[set][31:16])) *
                               33'(signed'({1'b0, pipe_r[5].ratio[15:0]}));
      pipe_nxt[6].pp_hh[set] = 33'(signed'(pipe_r[5].doppler_in[set][31:16])) *
                               33'(signed'({1'b0, pipe_r[5].ratio[31:16]}));
      if (pipe_r[5].car_total[set] < 36'(pipe_r[5].car_min)) begin
        pipe_nxt[6].car_word[set]    = pipe_r[5].car_min;
        pipe_nxt[6].car_residue[set] = '0;
        pipe_nxt[6].car_sat[set]     = 1'b1;
      end else if (pipe_r[5].car_total[set] > 36'(pipe_r[5].car_max)) begin
        pipe_nxt[6].car_word[set]    = pipe_r[5].car_max;
        pipe_nxt[6].car_residue[set] = '0;
        pipe_nxt[6].car_sat[set]     = 1'b1;
      end else begin
        pipe_nxt[6].car_word[set]    = pipe_r[5].car_total[set][31:0];
        pipe_nxt[6].car_residue[set] = pipe_r[5].car_fraction[set];
        pipe_nxt[6].car_sat[set]     = 1'b0;
      end
    end
  end

  // STAGE 7: MIDDLE PRODUCTS
  always_comb begin
    pipe_nxt[7] = pipe_r[6];
    for (int set = 0; set < SETS; set++) begin
      pipe_nxt[7].mid[set] = 34'(signed'({1'b0, pipe_r[6].pp_lh[set]})) + 34'(pipe_r[6].pp_hl[set]);
    end
  end

  // STAGE 8: PRODUCT LOW HALVES
  always_comb begin
    pipe_nxt[8] = pipe_r[7];
    for (int set = 0; set < SETS; set++) begin
      pipe_nxt[8].low[set] = 33'(pipe_r[7].pp_ll[set]) + {1'b0, pipe_r[7].mid[set][15:0], 16'd0};
      pipe_nxt[8].mid_high[set] = 18'(pipe_r[7].mid[set] >>> 16);
    end
  end

  // STAGE 9: PRODUCT HIGH HALVES
  logic signed [SETS-1:0][33:0] p8_high;

  always_comb begin
    pipe_nxt[9] = pipe_r[8];
    for (int set = 0; set < SETS; set++) begin
      p8_high[set] = 34'(pipe_r[8].pp_hh[set]) + 34'(pipe_r[8].mid_high[set]) + 34'(pipe_r[8].low[set][32]);
      pipe_nxt[9].doppler[set] = {p8_high[set][DOPPLER_W-9:0], pipe_r[8].low[set][31:24]};
    end
  end

  // STAGE 10: CODE BASE
  // The base is the captured rate alone. Taking the item's code Doppler out of
  // it would hide the code share of the first correction from the code word.
  always_comb begin
    pipe_nxt[10] = pipe_r[9];
    if (pipe_r[9].capture) begin
      pipe_nxt[10].code_base = BASE_W'(pipe_r[9].code_delta) <<< 16;
    end
  end

  // STAGE 11: CODE SUMS
  always_comb begin
    pipe_nxt[11] = pipe_r[10];
    for (int set = 0; set < SETS; set++) begin
      pipe_nxt[11].code_low[set]  = 18'(pipe_r[10].code_base[15:0]) + 18'(pipe_r[10].doppler[set][15:0]) +
                                    18'(pipe_r[10].code_residue_in);
      pipe_nxt[11].code_high[set] = 36'(pipe_r[10].code_base >>> 16) + 36'(pipe_r[10].doppler[set] >>> 16);
    end
  end

  // STAGE 12: CODE TOTALS
  always_comb begin
    pipe_nxt[12] = pipe_r[11];
    for (int set = 0; set < SETS; set++) begin
      pipe_nxt[12].code_total[set]    = pipe_r[11].code_high[set] + 36'(pipe_r[11].code_sum) +
                                        36'(pipe_r[11].code_low[set][17:16]);
      pipe_nxt[12].code_fraction[set] = pipe_r[11].code_low[set][15:0];
    end
  end

  // CODE SATURATION
  pipe_t                  last;
  logic  [SETS-1:0][31:0] code_word;
  logic  [SETS-1:0][15:0] code_residue;
  logic  [SETS-1:0]       code_sat;

  assign last = pipe_r[STAGES-1];

  always_comb begin
    for (int set = 0; set < SETS; set++) begin
      if (last.code_total[set] < 36'(last.code_min)) begin
        code_word[set]    = last.code_min;
        code_residue[set] = '0;
        code_sat[set]     = 1'b1;
      end else if (last.code_total[set] > 36'(last.code_max)) begin
        code_word[set]    = last.code_max;
        code_residue[set] = '0;
        code_sat[set]     = 1'b1;
      end else begin
        code_word[set]    = last.code_total[set][31:0];
        code_residue[set] = last.code_fraction[set];
        code_sat[set]     = 1'b0;
      end
    end

    o_result.state.car_base          = last.car_base;
    o_result.state.code_base         = last.code_base;
    o_result.state.car_loop          = last.car_loop;
    o_result.state.code_loop         = last.code_loop;
    o_result.state.car_residue       = last.car_residue[0];
    o_result.state.code_residue      = code_residue[0];
    o_result.state.filter_freq       = last.filter_freq;
    o_result.state.filter_sat        = last.filter_sat;
    o_result.filter_sat              = last.filter_sat;
    o_result.state.kalman            = last.kalman;
    o_result.state.gen               = last.gen;
    o_result.state.car_residue_prev  = last.car_residue_in;
    o_result.state.code_residue_prev = last.code_residue_in;
    o_result.state.phase_step        = last.phase_step;
    o_result.state.target            = last.target;
    o_result.state.cn0               = last.cn0;
    o_result.noted                   = aside_r[STAGES-1].noted;
    o_result.late                    = aside_r[STAGES-1].late;
    o_result.hidden                  = aside_r[STAGES-1].hidden;
    o_result.car_word                = last.car_word[0];
    o_result.code_word               = code_word[0];
    o_result.car_rate                = last.a_valid ? aside_r[STAGES-1].rate_a : last.car_rate;
    o_result.car_sat                 = last.car_sat[0];
    o_result.code_sat                = code_sat[0];
    o_result.b_valid                 = last.b_valid;
    o_result.b_stamp                 = aside_r[STAGES-1].b_stamp;
    o_result.car_word_b              = last.b_valid ? last.car_word[1] : '0;
    o_result.code_word_b             = last.b_valid ? code_word[1] : '0;
    o_result.car_rate_b              = aside_r[STAGES-1].rate_b;
    o_result.car_sat_b               = last.b_valid && last.car_sat[1];
    o_result.code_sat_b              = last.b_valid && code_sat[1];
    o_result.starts                  = last.starts;
    o_result.reconfigures            = last.reconfigures;
  end

  assign o_valid = valid_r[STAGES-1];

  // The generation comes with the job, and the channel is the composer's.
  logic unused;
  assign unused = ^{i_state.gen, s0_job.channel, s0_job.final_dump, code_residue[1], last, i_prm[PRM_AID_SCALE], i_prm[PRM_AID_ACC_SCALE],
                    i_prm[PRM_PERIOD], i_prm[PRM_CTRL]};

  // ASSERTIONS
`ifndef FORMAL
  a_capture_term :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[0] && s0_job.capture |-> s0_term[0] == '0);

  a_kalman_code_loop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && last.kalman |-> last.code_loop == '0);
`endif

endmodule
