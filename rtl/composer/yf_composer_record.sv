// Word layout of the tracking record.
module yf_composer_record
  import yf_pkg::*;
  import yf_composer_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_valid,       // the record is offered
    input  work_t                       i_work,
    input  logic  [         31:0]       i_car_word,    // set A
    input  logic  [         31:0]       i_code_word,
    input  logic  [         31:0]       i_phase_step,
    input  logic                        i_sat,         // either word saturated
    output logic  [REC_WORDS-1:0][31:0] o_words
);

  localparam int unsigned FILTER_STATES = 5;

  function automatic logic [31:0] sum32(logic signed [BSUM_W-1:0] value);
    if (value > BSUM_W'(64'sh7fffffff)) begin
      return 32'h7fffffff;
    end else if (value < BSUM_W'(-64'sh80000000)) begin
      return 32'h80000000;
    end
    return value[31:0];
  endfunction

  always_comb begin
    o_words            = '0;

    // header
    o_words[0][2:0]    = CLASS_TRACKING;
    o_words[0][14:8]   = i_work.channel;
    o_words[0][15]     = i_work.gen;
    o_words[0][16]     = i_work.dflags.start;
    o_words[0][17]     = i_work.dflags.flip;
    o_words[0][18]     = i_work.dflags.final_dump;
    o_words[0][19]     = i_work.dflags.late;
    o_words[0][20]     = i_work.dflags.dropped;
    o_words[0][21]     = i_work.dflags.sat;
    o_words[0][22]     = i_work.dflags.set_b;
    o_words[0][23]     = i_work.dflags.block_end;
    o_words[0][24]     = i_work.dflags.interval_end;
    o_words[0][25]     = i_work.iflags.sum_sat;
    o_words[0][26]     = i_work.iflags.sched_late;
    o_words[0][27]     = i_sat;
    o_words[0][28]     = i_work.iflags.sched_dropped;

    // epoch and o_words at the epoch
    o_words[1][15:0]   = i_work.seq;
    o_words[1][20:16]  = i_work.frame.period;
    o_words[1][23:21]  = i_work.frame.block;
    o_words[1][30:24]  = i_work.frame.sec;
    o_words[2]         = i_work.epoch_time[31:0];
    o_words[3]         = i_work.epoch_time[63:32];
    o_words[4]         = i_work.car_freq;
    o_words[5]         = i_work.code_rate;
    o_words[6]         = i_work.car_phase[31:0];
    o_words[7]         = i_work.car_phase[63:32];
    o_words[8]         = i_work.code_frac;
    o_words[9][23:0]   = i_work.samples;
    o_words[9][30:24]  = i_work.periods;
    o_words[9][31]     = i_work.iflags.negated;

    // interval sums
    o_words[10]        = sum32(i_work.sums[CORR_E].i);
    o_words[11]        = sum32(i_work.sums[CORR_E].q);
    o_words[12]        = sum32(i_work.sums[CORR_P].i);
    o_words[13]        = sum32(i_work.sums[CORR_P].q);
    o_words[14]        = sum32(i_work.sums[CORR_L].i);
    o_words[15]        = sum32(i_work.sums[CORR_L].q);

    // loop result
    o_words[16]        = 32'(i_work.res.phase_err);
    o_words[17]        = i_work.res.freq_err;
    o_words[18]        = 32'(i_work.res.code_err);
    o_words[19][1:0]   = i_work.res.closure;
    o_words[19][2]     = i_work.res.pll_lock;
    o_words[19][3]     = i_work.res.fll_lock;
    o_words[19][7:4]   = i_work.iflags.hypothesis;
    o_words[19][15:8]  = i_work.res.false_k;
    o_words[19][31:16] = i_work.res.false_atten;
    o_words[20][15:0]  = i_work.res.cn0;
    o_words[20][31:16] = i_work.res.lock_metric;
    o_words[21]        = i_work.filter.kalman ? i_work.filter.freq_step : i_work.res.car_corr;
    o_words[22]        = i_work.res.code_corr;

    // composed set A
    o_words[23]        = i_car_word;
    o_words[24]        = i_code_word;
    o_words[25]        = i_phase_step;

    // channel filter
    if (i_work.filter.kalman) begin
      for (int index = 0; index < FILTER_STATES; index++) begin
        o_words[26+index] = i_work.filter.state[index];
      end
      o_words[31][5:0]  = i_work.filter.fail;
      o_words[31][6]    = i_work.filter.isolated;
      o_words[31][7]    = 1'b1;
      o_words[31][15:8] = i_work.filter.fail_run;
    end
  end

  logic unused;
  assign unused = ^{i_work.update};

  // ASSERTIONS
`ifndef FORMAL
  a_filter_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(
      i_work.filter.kalman
  ));

  a_scalar_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !i_work.filter.kalman |-> i_phase_step == '0);
`endif

endmodule
