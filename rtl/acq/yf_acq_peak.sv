// Peak, second peak and noise mean over the totals of the last block of every bin.
module yf_acq_peak
  import yf_acq_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_search_start,  // forget the previous search
    // totals in code-phase order, 0 to 4,095 for every bin
    input  logic                            i_valid,
    input  logic      [    BIN_W-1:0]       i_bin,
    input  logic      [ACQ_LOG_N-1:0]       i_phase,
    input  logic      [         31:0]       i_total,
    input  logic      [     SUMS-1:0][31:0] i_sums,
    // result of the bins merged so far
    output logic                            o_bin_done,      // one cycle per merged bin
    output acq_peak_t                       o_result
);

  localparam int unsigned HEAD = EXCLUSION;  // cells 0 to 4 can fall in a wrapped exclusion
  localparam int unsigned NOISE_HI_W = 12;
  localparam logic [ACQ_LOG_N-1:0] LAST_PHASE = ACQ_LOG_N'(ACQ_N - 1);

  // BIN STATE
  logic [          31:0]       best_r;
  logic [ ACQ_LOG_N-1:0]       best_phase_r;
  logic [      SUMS-1:0][31:0] best_sums_r;
  logic [          31:0]       second_r;
  logic [      HEAD-1:0][31:0] prefix_r;  // prefix_r[j]: largest of cells j to phase - 5
  logic [           3:0][31:0] delay_r;  // cells phase - 1 to phase - 4
  logic [          31:0]       noise_lo_r;
  logic                        noise_carry_r;
  logic [NOISE_HI_W-1:0]       noise_hi_r;

  logic                        first_cell;
  logic                        new_best;
  logic [ ACQ_LOG_N-1:0]       distance;
  logic                        eligible;
  logic [           2:0]       low_cell;  // first cell outside a wrapped exclusion
  logic [          31:0]       best_nxt;
  logic [ ACQ_LOG_N-1:0]       best_phase_nxt;
  logic [      SUMS-1:0][31:0] best_sums_nxt;
  logic [          31:0]       second_nxt;
  logic [          31:0]       prefix_low;
  logic [          32:0]       noise_add;

  assign first_cell = i_phase == '0;
  assign new_best = first_cell || i_total > best_r;
  assign distance = i_phase - best_phase_r;
  assign eligible = distance >= ACQ_LOG_N'(EXCLUSION) && distance <= ACQ_LOG_N'(ACQ_N - EXCLUSION);
  assign low_cell   = (i_phase >= ACQ_LOG_N'(ACQ_N - EXCLUSION + 1)) ?
                      3'(i_phase - ACQ_LOG_N'(ACQ_N - EXCLUSION)) : 3'd0;

  always_comb begin
    prefix_low = '0;
    for (int index = 0; index < HEAD; index++) begin
      if (low_cell == 3'(index)) begin
        prefix_low = prefix_r[index];
      end
    end
  end

  always_comb begin
    best_nxt       = best_r;
    best_phase_nxt = best_phase_r;
    best_sums_nxt  = best_sums_r;
    second_nxt     = second_r;
    if (new_best) begin
      best_nxt       = i_total;
      best_phase_nxt = i_phase;
      best_sums_nxt  = i_sums;
      second_nxt     = first_cell ? '0 : prefix_low;
    end else if (eligible && i_total > second_r) begin
      second_nxt = i_total;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      best_r       <= best_nxt;
      best_phase_r <= best_phase_nxt;
      best_sums_r  <= best_sums_nxt;
      second_r     <= second_nxt;
      delay_r      <= {delay_r[2:0], i_total};
      for (int index = 0; index < HEAD; index++) begin
        if (first_cell) begin
          prefix_r[index] <= '0;
        end else if (i_phase >= ACQ_LOG_N'(4 + index) && delay_r[3] > prefix_r[index]) begin
          prefix_r[index] <= delay_r[3];
        end
      end
    end
  end

  // NOISE SUM
  // The sum runs one cycle behind the peak search on its own copy of the total,
  // so its 33-bit add does not start from the shared input.
  logic        noise_valid_r;
  logic        noise_first_r;
  logic        noise_last_r;
  logic [31:0] noise_total_r;

  assign noise_add = noise_first_r ? {1'b0, noise_total_r} :
                                     {1'b0, noise_lo_r} + {1'b0, noise_total_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      noise_valid_r <= 1'b0;
    end else begin
      noise_valid_r <= i_valid;
    end
    noise_first_r <= first_cell;
    noise_last_r  <= i_phase == LAST_PHASE;
    noise_total_r <= i_total;
    if (noise_valid_r) begin
      noise_lo_r    <= noise_add[31:0];
      noise_carry_r <= noise_add[32];
      noise_hi_r    <= noise_first_r ? '0 : noise_hi_r + NOISE_HI_W'(noise_carry_r);
    end
  end

  // BIN END
  logic                       closing_r;
  logic                       merging_r;
  logic      [ 31:NOISE_HI_W] bin_noise_lo_r;
  acq_peak_t                  bin_r;
  logic                       bin_carry_r;
  logic      [NOISE_HI_W-1:0] bin_hi_r;
  logic                       have_result_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      closing_r <= 1'b0;
      merging_r <= 1'b0;
    end else begin
      closing_r <= i_valid && i_phase == LAST_PHASE;
      merging_r <= closing_r;
    end
    if (i_valid && i_phase == LAST_PHASE) begin
      bin_r.value  <= best_nxt;
      bin_r.phase  <= best_phase_nxt;
      bin_r.bin    <= i_bin;
      bin_r.second <= second_nxt;
      bin_r.sums   <= best_sums_nxt;
      bin_r.noise  <= '0;  // formed at the merge
    end
    if (noise_valid_r && noise_last_r) begin
      bin_noise_lo_r <= noise_add[31:NOISE_HI_W];
      bin_carry_r    <= noise_add[32];
      bin_hi_r       <= noise_hi_r + NOISE_HI_W'(noise_carry_r);
    end
  end

  // MERGE
  // The earlier bin keeps the peak on equal values.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      have_result_r <= 1'b0;
      o_bin_done    <= 1'b0;
      o_result      <= '0;
    end else begin
      o_bin_done <= merging_r;
      if (i_search_start) begin
        have_result_r <= 1'b0;
        o_result      <= '0;
      end else if (merging_r && (!have_result_r || bin_r.value > o_result.value)) begin
        have_result_r  <= 1'b1;
        o_result       <= bin_r;
        o_result.noise <= {bin_hi_r + NOISE_HI_W'(bin_carry_r), bin_noise_lo_r};
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [ACQ_LOG_N-1:0] expected_phase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_search_start) begin
      expected_phase_r <= '0;
    end else if (i_valid) begin
      expected_phase_r <= i_phase + 1'b1;
    end
  end

  a_phase_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_phase == expected_phase_r)
  else $error("code phases out of order");

  a_start_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_search_start |-> !i_valid && !closing_r && !merging_r);
`endif

endmodule
