// Composer output stage: item reports and tracking record beats, in item order.
module yf_composer_out
  import yf_pkg::*;
  import yf_composer_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_work_valid,
    input  work_t        i_work,
    input  logic         i_report_valid,
    input  report_t      i_report,
    output logic         o_load,               // both queues pop
    output logic         o_done_valid,
    output ch_t          o_done_channel,
    output logic         o_saturated,          // with the report, the item's pending update had sat
    output logic         o_commit_done_valid,
    output commit_done_t o_commit_done,
    output logic         o_rec_valid,
    output rec_beat_t    o_rec,
    input  logic         i_rec_ready
);

  localparam int unsigned REC_BEATS = 8;

  // OUTPUT STAGE
  // The first cycle of an item reports it. An update item then stays until its
  // last record beat is taken.
  logic          valid_r;
  logic          first_r;
  work_t         work_r;
  report_t       report_r;
  logic    [2:0] beat_r;
  logic          rec_fire;
  logic          leave;

  assign rec_fire = o_rec_valid && i_rec_ready;
  assign leave = valid_r && (work_r.update ? rec_fire && beat_r == 3'(REC_BEATS - 1) : first_r);
  assign o_load = i_report_valid && i_work_valid && (!valid_r || leave);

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
      report_r <= i_report;
    end
  end

  // REPORTS
  always_comb begin
    o_done_valid = valid_r && first_r;
    o_done_channel = work_r.channel;
    o_saturated = o_done_valid && report_r.sat;

    o_commit_done_valid = o_done_valid &&
        (work_r.dflags.final_dump || report_r.starts || report_r.reconfigures);
    o_commit_done.channel = work_r.channel;
    o_commit_done.epoch_time = work_r.epoch_time;
    if (work_r.dflags.final_dump) begin
      o_commit_done.kind = DONE_STOP;
    end else if (report_r.starts) begin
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
      .i_car_word(report_r.car_word),
      .i_code_word(report_r.code_word),
      .i_phase_step(report_r.phase_step),
      .i_sat(report_r.sat),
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
`endif

endmodule
