// Squared magnitudes of the correlation and their non-coherent sums in two parity banks.
module yf_acq_accum
  import yf_acq_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic        [          3:0]       i_corr_shift,
    input  logic                              i_four_ms,
    input  logic        [  BLOCK_W-1:0]       i_last_block,
    // inverse FFT output with the tag of its frame
    input  logic                              i_valid,
    input  logic signed [INV_OUT_W-1:0]       i_re,
    input  logic signed [INV_OUT_W-1:0]       i_im,
    input  logic        [ACQ_LOG_N-1:0]       i_phase,
    input  frame_tag_t                        i_tag,
    // totals of the last block
    output logic                              o_valid,
    output logic        [    BIN_W-1:0]       o_bin,
    output logic        [ACQ_LOG_N-1:0]       o_phase,
    output logic        [         31:0]       o_total,
    output logic        [     SUMS-1:0][31:0] o_sums,
    // saturation of this beat
    output logic                              o_rq_sat,
    output logic                              o_sum_sat
);

  localparam int unsigned BANK_WORDS = ACQ_N / 2;
  localparam int unsigned WORD_W = SUMS * 32;

  typedef struct packed {
    logic [BIN_W-1:0]     bin;
    logic [BLOCK_W-1:0]   block;
    logic [ACQ_LOG_N-1:0] phase;
  } beat_t;

  // CORRELATION REQUANTIZATION
  localparam int unsigned STAGES = 8;

  beat_t                  beat_r     [1:STAGES];
  logic        [STAGES:1] valid_r;
  logic signed [RQ_W-1:0] y_re_2;
  logic signed [RQ_W-1:0] y_im_2;
  logic                   y_re_sat_2;
  logic                   y_im_sat_2;

  yf_acq_requant #(
      .IN_W   (INV_OUT_W),
      .OUT_W  (RQ_W),
      .SHIFT_W(4)
  ) u_rq_y_re (
      .i_clk  (i_clk),
      .i_value(i_re),
      .i_shift(i_corr_shift),
      .o_value(y_re_2),
      .o_sat  (y_re_sat_2)
  );

  yf_acq_requant #(
      .IN_W   (INV_OUT_W),
      .OUT_W  (RQ_W),
      .SHIFT_W(4)
  ) u_rq_y_im (
      .i_clk  (i_clk),
      .i_value(i_im),
      .i_shift(i_corr_shift),
      .o_value(y_im_2),
      .o_sat  (y_im_sat_2)
  );

  // Only beats of block frames enter the pipeline.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-1:1], i_valid && i_tag.kind == FRAME_SEARCH};
    end
    beat_r[1] <= '{bin: i_tag.bin, block: i_tag.block, phase: i_phase};
    for (int stage = 2; stage <= STAGES; stage++) begin
      beat_r[stage] <= beat_r[stage-1];
    end
  end

  assign o_rq_sat = valid_r[2] && (y_re_sat_2 || y_im_sat_2);

  // POWER
  // The sum of the squares is split over two stages at bit 16, because the
  // power is needed only at the update stage, two cycles after the read.
  localparam int unsigned HALF_W = POWER_W / 2;

  logic [POWER_W-1:0] square_re_3_r;
  logic [POWER_W-1:0] square_im_3_r;
  logic [HALF_W:0] power_low_4_r;
  logic [HALF_W-1:0] high_re_4_r;
  logic [HALF_W-1:0] high_im_4_r;
  logic [POWER_W-1:0] power_5_r;
  logic [POWER_W-1:0] power_6_r;

  always_ff @(posedge i_clk) begin
    square_re_3_r <= POWER_W'(32'(y_re_2) * 32'(y_re_2));
    square_im_3_r <= POWER_W'(32'(y_im_2) * 32'(y_im_2));
    power_low_4_r <= {1'b0, square_re_3_r[HALF_W-1:0]} + {1'b0, square_im_3_r[HALF_W-1:0]};
    high_re_4_r <= square_re_3_r[POWER_W-1:HALF_W];
    high_im_4_r <= square_im_3_r[POWER_W-1:HALF_W];
    power_5_r <= {
      high_re_4_r + high_im_4_r + HALF_W'(power_low_4_r[HALF_W]), power_low_4_r[HALF_W-1:0]
    };
    power_6_r <= power_5_r;
  end

  // SUMS
  // A code phase is read in stage 4 and written in stage 7. Consecutive code
  // phases alternate banks and the distance is odd, so in every cycle one bank
  // reads and the other writes.
  logic [       1:0][WORD_W-1:0] bank_rdata;
  logic [       1:0]             bank_read;
  logic [       1:0]             bank_write;
  logic [WORD_W-1:0]             old_6_r;
  logic [WORD_W-1:0]             new_word;
  logic [WORD_W-1:0]             new_7_r;
  logic                          lane_sat;
  logic                          lane_sat_7_r;
  logic [       1:0]             lane;
  logic                          first;
  logic [      32:0]             added;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    assign bank_read[bank]  = valid_r[4] && beat_r[4].phase[0] == 1'(bank);
    assign bank_write[bank] = valid_r[7] && beat_r[7].phase[0] == 1'(bank);

    yf_ram_sp #(
        .DEPTH(BANK_WORDS),
        .WIDTH(WORD_W)
    ) u_ram (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_req(bank_read[bank] || bank_write[bank]),
        .i_write(bank_write[bank]),
        .i_addr(bank_write[bank] ? beat_r[7].phase[ACQ_LOG_N-1:1] : beat_r[4].phase[ACQ_LOG_N-1:1]),
        .i_wdata(new_7_r),
        .o_rdata(bank_rdata[bank])
    );
  end

  always_ff @(posedge i_clk) begin
    old_6_r <= bank_rdata[beat_r[5].phase[0]];
  end

  // A 4 ms code adds block k to sum k mod 4. The first block of a sum writes it,
  // and block 0 clears the others.
  assign lane  = i_four_ms ? beat_r[6].block[1:0] : 2'd0;
  assign first = beat_r[6].block == '0 || (i_four_ms && beat_r[6].block < BLOCK_W'(SUMS));
  assign added = {1'b0, old_6_r[32*lane+:32]} + {1'b0, power_6_r};

  always_comb begin
    new_word = (beat_r[6].block == '0) ? '0 : old_6_r;
    lane_sat = 1'b0;
    if (first) begin
      new_word[32*lane+:32] = power_6_r;
    end else if (added[32]) begin
      new_word[32*lane+:32] = '1;
      lane_sat = 1'b1;
    end else begin
      new_word[32*lane+:32] = added[31:0];
    end
  end

  always_ff @(posedge i_clk) begin
    new_7_r      <= new_word;
    lane_sat_7_r <= valid_r[6] && lane_sat;
  end

  // TOTAL
  // The four sums are added in 16-bit halves, and the halves are joined in the
  // output stage, because a 33-bit pair sum followed by a 34-bit total missed
  // the clock.
  localparam int unsigned HALF_SUM_W = 16;
  localparam int unsigned HALVES_W = HALF_SUM_W + 2;  // four halves

  logic [HALVES_W-1:0] low_halves;
  logic [HALVES_W-1:0] high_halves;
  logic [HALVES_W-1:0] low_halves_8_r;
  logic [HALVES_W-1:0] high_halves_8_r;
  logic [  WORD_W-1:0] sums_8_r;
  logic                sat_8_r;
  logic [HALVES_W-1:0] total_high;
  logic [        33:0] total;

  always_comb begin
    low_halves  = '0;
    high_halves = '0;
    for (int sum = 0; sum < SUMS; sum++) begin
      low_halves += HALVES_W'(new_7_r[32*sum+:HALF_SUM_W]);
      high_halves += HALVES_W'(new_7_r[32*sum+HALF_SUM_W+:HALF_SUM_W]);
    end
  end

  always_ff @(posedge i_clk) begin
    low_halves_8_r  <= low_halves;
    high_halves_8_r <= high_halves;
    sums_8_r        <= new_7_r;
    sat_8_r         <= lane_sat_7_r;
  end

  assign total_high = high_halves_8_r + HALVES_W'(low_halves_8_r[HALVES_W-1:HALF_SUM_W]);
  assign total = {total_high, low_halves_8_r[HALF_SUM_W-1:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid   <= 1'b0;
      o_sum_sat <= 1'b0;
    end else begin
      o_valid <= valid_r[8] && beat_r[8].block == i_last_block;
      o_sum_sat <= sat_8_r || (valid_r[8] && beat_r[8].block == i_last_block && total[33:32] != '0);
    end
    o_bin   <= beat_r[8].bin;
    o_phase <= beat_r[8].phase;
    o_total <= (total[33:32] != '0) ? '1 : total[31:0];
    o_sums  <= sums_8_r;
  end

  // ASSERTIONS
  a_bank_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(|(bank_read & bank_write)));

endmodule
