// Composer output stage: state write-back, reports, pending updates and tracking record beats.
module yf_composer_out
  import yf_pkg::*;
  import yf_composer_pkg::*;
#(
    parameter  int unsigned NUM_CHANNELS = 128,
    localparam int unsigned CHAN_W       = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_work_valid,
    input  work_t                          i_work,
    input  logic                           i_result_valid,
    input  composed_t                      i_result,
    output logic                           o_load,               // both queues pop
    output logic                           o_busy,               // a job is in the stage
    output logic                           o_state_write,        // the job's first cycle
    output logic         [     CHAN_W-1:0] o_channel,
    output logic                           o_gen,
    output logic                           o_final,
    output logic                           o_item,               // not a recomposition
    output chan_state_t                    o_state,
    output logic         [AID_COUNT_W-1:0] o_noted,
    output logic         [AID_COUNT_W-1:0] o_late,
    output logic                           o_hidden,
    output logic                           o_pend_valid,
    output pending_t                       o_pend,
    output logic                           o_done_valid,
    output ch_t                            o_done_channel,
    output logic                           o_commit_done_valid,
    output commit_done_t                   o_commit_done,
    output logic                           o_rec_valid,
    output rec_beat_t                      o_rec,
    input  logic                           i_rec_ready
);

  localparam int unsigned REC_BEATS = 8;

  // OUTPUT STAGE
  // The first cycle of a job writes its state and reports it. An update item
  // then stays until its last record beat is taken.
  logic            valid_r;
  logic            first_r;
  work_t           work_r;
  composed_t       result_r;
  logic      [2:0] beat_r;
  logic            rec_fire;
  logic            leave;

  assign rec_fire = o_rec_valid && i_rec_ready;
  assign leave = valid_r && (work_r.update ? rec_fire && beat_r == 3'(REC_BEATS - 1) : first_r);
  assign o_load = i_result_valid && i_work_valid && (!valid_r || leave);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      first_r <= 1'b0;
      beat_r  <= '0;
    end else begin
      first_r <= o_load;
      if (o_load) begin
        valid_r <= 1'b1;
        beat_r  <= '0;
      end else if (leave) begin
        valid_r <= 1'b0;
      end else if (rec_fire) begin
        beat_r <= beat_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_load) begin
      work_r   <= i_work;
      result_r <= i_result;
    end
  end

  assign o_busy        = valid_r;
  assign o_state_write = valid_r && first_r;
  assign o_channel     = CHAN_W'(work_r.channel);
  assign o_gen         = work_r.gen;
  assign o_final       = work_r.dflags.final_dump;
  assign o_item        = !work_r.recompose;
  assign o_state       = result_r.state;
  assign o_noted       = result_r.noted;
  assign o_late        = result_r.late;
  assign o_hidden      = result_r.hidden;

  // REPORTS
  always_comb begin
    o_pend_valid = o_state_write && !o_final;
    o_pend = '0;
    o_pend.channel = work_r.channel;
    o_pend.gen = work_r.gen;
    o_pend.target = result_r.state.target;
    o_pend.set_a.car_freq = result_r.car_word;
    o_pend.set_a.car_rate = result_r.car_rate;
    o_pend.set_a.code_rate = result_r.code_word;
    o_pend.set_a.phase_step = result_r.state.phase_step;
    o_pend.cn0 = result_r.state.cn0;
    o_pend.sat = result_r.car_sat || result_r.code_sat || result_r.filter_sat;
    if (result_r.b_valid) begin
      o_pend.b_valid          = 1'b1;
      o_pend.b_stamp          = result_r.b_stamp;
      o_pend.set_b.car_freq   = result_r.car_word_b;
      o_pend.set_b.car_rate   = result_r.car_rate_b;
      o_pend.set_b.code_rate  = result_r.code_word_b;
      o_pend.set_b.phase_step = result_r.state.phase_step;
      o_pend.sat              = o_pend.sat || result_r.car_sat_b || result_r.code_sat_b;
    end

    o_done_valid = o_state_write && o_item;
    o_done_channel = work_r.channel;

    o_commit_done_valid = o_state_write && o_item &&
        (o_final || result_r.starts || result_r.reconfigures);
    o_commit_done.channel = work_r.channel;
    o_commit_done.epoch_time = work_r.epoch_time;
    if (o_final) begin
      o_commit_done.kind = DONE_STOP;
    end else if (result_r.starts) begin
      o_commit_done.kind = DONE_START;
    end else begin
      o_commit_done.kind = DONE_COMMIT;
    end
  end

  // TRACKING RECORD
  logic [REC_WORDS-1:0][31:0] words;

  yf_composer_record u_record (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(o_rec_valid),
      .i_work(work_r),
      .i_car_word(result_r.car_word),
      .i_code_word(result_r.code_word),
      .i_phase_step(o_pend.set_a.phase_step),
      .i_sat(o_pend.sat),
      .o_words(words)
  );

  assign o_rec_valid = valid_r && work_r.update;
  assign o_rec.last  = beat_r == 3'(REC_BEATS - 1);
  assign o_rec.data  = words[beat_r*4+:4];

  // ASSERTIONS
`ifndef FORMAL
  a_rec_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rec_valid && !i_rec_ready |=> o_rec_valid && $stable(
      o_rec
  ));

  a_recompose_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_state_write && !o_item |-> !o_final && !o_rec_valid && !o_commit_done_valid);
`endif

endmodule
