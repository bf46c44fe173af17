// Acquisition engine: capture, replica, FFT search over Doppler bins and the acquisition record.
module yf_acq_engine
  import yf_pkg::*;
  import yf_acq_pkg::*;
#(
    localparam int unsigned CM_ADDR_W = 15
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // window samples
    input  logic                       i_window_start,
    input  sample_t                    i_sample,
    input  rx_time_t                   i_window_time,
    input  logic                       i_l1_enable,
    // unit commands
    input  logic                       i_cmd_valid,
    input  cmd_words_t                 i_cmd_words,
    output logic                       o_cmd_rsp_valid,
    output logic                       o_cmd_rsp_ok,
    output logic       [          7:0] o_cmd_rsp_reason,
    // code memory reads
    output logic                       o_code_valid,
    input  logic                       i_code_ready,
    output logic       [CM_ADDR_W-1:0] o_code_addr,
    input  logic                       i_code_rvalid,
    input  logic       [         31:0] i_code_rdata,
    // acquisition records
    output logic                       o_rec_valid,
    output rec_beat_t                  o_rec,
    input  logic                       i_rec_ready,
    // abort events
    output logic                       o_ev_valid,
    output event_t                     o_ev,
    input  logic                       i_ev_ready,
    // registers
    input  reg_req_t                   i_reg,
    output logic       [         31:0] o_reg_rdata
);

  localparam int unsigned TAG_W = $bits(frame_tag_t);
  localparam int unsigned TAG_DEPTH = 4;
  localparam logic [ACQ_LOG_N-1:0] LAST_INDEX = ACQ_LOG_N'(ACQ_N - 1);

  // REGISTERS
  acq_scale_t                  scale_r;
  lfsr_cfg_t                   g1_r;
  lfsr_cfg_t                   g2_r;
  logic       [CAP_ADDR_W-1:0] capture_index_r;
  logic                        reg_write;

  assign reg_write = i_reg.req && i_reg.wr;

  function automatic lfsr_cfg_t ctrl_write(lfsr_cfg_t cfg, logic [17:0] data);
    lfsr_cfg_t result = cfg;
    result.mask   = data[13:0];
    result.length = (data[17:14] > 4'd14) ? 4'd14 : data[17:14];
    return result;
  endfunction

  function automatic lfsr_cfg_t state_write(lfsr_cfg_t cfg, logic [27:0] data);
    lfsr_cfg_t result = cfg;
    result.init   = data[13:0];
    result.reload = data[27:14];
    return result;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scale_r <= '{
          capture: SCALE_RESET[2:0],
          spectrum: SCALE_RESET[11:8],
          product: SCALE_RESET[20:16],
          correlation: SCALE_RESET[27:24]
      };
      g1_r <= '0;
      g2_r <= '0;
      capture_index_r <= '0;
    end else if (reg_write) begin
      case (i_reg.addr)
        REG_SCALE: begin
          scale_r <= '{
              capture: i_reg.wdata[2:0],
              spectrum: i_reg.wdata[11:8],
              product: i_reg.wdata[20:16],
              correlation: i_reg.wdata[27:24]
          };
        end
        REG_G1_CTRL:       g1_r <= ctrl_write(g1_r, i_reg.wdata[17:0]);
        REG_G1_STATE:      g1_r <= state_write(g1_r, i_reg.wdata[27:0]);
        REG_G2_CTRL:       g2_r <= ctrl_write(g2_r, i_reg.wdata[17:0]);
        REG_G2_STATE:      g2_r <= state_write(g2_r, i_reg.wdata[27:0]);
        REG_CAPTURE_INDEX: capture_index_r <= i_reg.wdata[CAP_ADDR_W-1:0];
        default:           ;
      endcase
    end
  end

  // SEARCH STATE
  acq_phase_e        phase_r;
  logic              busy;
  logic              accept;
  acq_cmd_t          accepted_cmd;
  acq_cmd_t          cmd_r;
  acq_scale_t        search_scale_r;
  logic       [15:0] search_number_r;

  // ABORT
  // An abort in the capture or search phase ends the search without a record. The engine drains
  // in the record phase and stays busy until the host interface takes the event.
  logic              abort_r;  // draining after an abort
  logic              abort_request;
  logic              drained;
  logic              ev_pending_r;
  logic       [15:0] ev_search_r;
  rx_time_t          ev_time_r;
  acq_phase_e        ev_phase_r;

  assign abort_request = reg_write && i_reg.addr == REG_CTRL && i_reg.wdata[0] &&
      (phase_r == PHASE_CAPTURE || phase_r == PHASE_SEARCH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_pending_r <= 1'b0;
    end else if (abort_r && drained) begin
      ev_pending_r <= 1'b1;
    end else if (i_ev_ready) begin
      ev_pending_r <= 1'b0;
    end
    if (abort_request) begin
      ev_search_r <= search_number_r;
      ev_time_r   <= i_window_time;
      ev_phase_r  <= phase_r;
    end
  end

  assign o_ev_valid = ev_pending_r;
  assign o_ev = '{
          code: EV_ACQ_ABORTED,
          channel: '0,
          arg: ev_search_r,
          time_stamp: ev_time_r,
          data0: 32'(ev_phase_r),
          data1: '0
      };

  assign busy = phase_r != PHASE_IDLE || ev_pending_r;

  yf_acq_cmd u_cmd (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cmd_valid (i_cmd_valid),
      .i_cmd_words (i_cmd_words),
      .i_busy      (busy),
      .i_l1_enable (i_l1_enable),
      .o_rsp_valid (o_cmd_rsp_valid),
      .o_rsp_ok    (o_cmd_rsp_ok),
      .o_rsp_reason(o_cmd_rsp_reason),
      .o_accept    (accept),
      .o_cmd       (accepted_cmd)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      search_number_r <= '0;
    end else if (accept) begin
      search_number_r <= search_number_r + 1'b1;
    end
    if (accept) begin
      cmd_r          <= accepted_cmd;
      search_scale_r <= scale_r;
    end
  end

  // CAPTURE
  logic                      capture_busy;
  logic                      capture_done;
  rx_time_t                  first_time;
  logic                      capture_sat;
  logic                      cap_rd_valid;
  logic     [CAP_ADDR_W-1:0] cap_rd_addr;
  logic     [          31:0] cap_rd_data;
  logic                      feed_cap_valid;
  logic     [CAP_ADDR_W-1:0] feed_cap_addr;
  logic                      reg_cap_read;
  logic                      feed_running;

  yf_acq_capture u_capture (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (accept),
      .i_abort       (abort_r),
      .i_blocks      (accepted_cmd.block_count),
      .i_shift       (scale_r.capture),
      .o_busy        (capture_busy),
      .o_done        (capture_done),
      .o_first_time  (first_time),
      .o_sat         (capture_sat),
      .i_window_start(i_window_start),
      .i_sample      (i_sample),
      .i_window_time (i_window_time),
      .i_rd_valid    (cap_rd_valid),
      .i_rd_addr     (cap_rd_addr),
      .o_rd_data     (cap_rd_data)
  );

  // CAPTURE READ-AHEAD
  // The word at ACQ_CAPTURE_INDEX is read from the RAM as soon as the index is written or the RAM
  // is free again, and held, so that a register read never waits on the RAM's output. A read
  // straight from the RAM to o_reg_rdata missed setup behind the RAM's clock insertion.
  logic                  index_write;
  logic [CAP_ADDR_W-1:0] fetch_index;
  logic                  fetch;
  logic                  fetch_r;  // the RAM shows the word at the index
  logic                  fetch_due_r;  // the held word may be stale
  logic [          31:0] capture_word_r;
  logic [          31:0] capture_word;

  assign index_write = reg_write && i_reg.addr == REG_CAPTURE_INDEX;
  assign fetch_index = index_write ? i_reg.wdata[CAP_ADDR_W-1:0] : capture_index_r;
  assign fetch = (index_write || fetch_due_r) && !capture_busy && !feed_running &&
                 32'(fetch_index) < CAP_WORDS;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_r     <= 1'b0;
      fetch_due_r <= 1'b1;
    end else begin
      fetch_r <= fetch;
      if (capture_busy || feed_running) begin
        fetch_due_r <= 1'b1;
      end else if (fetch) begin
        fetch_due_r <= 1'b0;
      end
    end
    if (fetch_r) begin
      capture_word_r <= cap_rd_data;
    end
  end

  assign capture_word = fetch_r ? cap_rd_data : capture_word_r;

  // Register reads of the capture happen only while the engine is idle.
  assign reg_cap_read = i_reg.req && !i_reg.wr && i_reg.addr == REG_CAPTURE_DATA && !busy &&
                        32'(capture_index_r) < CAP_WORDS;
  assign cap_rd_valid = feed_cap_valid || fetch;
  assign cap_rd_addr = feed_cap_valid ? feed_cap_addr : fetch_index;

  // REPLICA
  logic                     replica_loaded;
  logic                     emit;
  logic                     rep_valid;
  logic signed [WIPE_W-1:0] rep_value;

  yf_acq_replica u_replica (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (accept),
      .i_mem_src    (accepted_cmd.mem_src),
      .i_code_num   (accepted_cmd.code_num),
      .i_four_ms    (accepted_cmd.four_ms),
      .i_quarter    (accepted_cmd.quarter),
      .i_g1         (g1_r),
      .i_g2         (g2_r),
      .o_loaded     (replica_loaded),
      .o_code_valid (o_code_valid),
      .i_code_ready (i_code_ready),
      .o_code_addr  (o_code_addr),
      .i_code_rvalid(i_code_rvalid),
      .i_code_rdata (i_code_rdata),
      .i_emit       (emit),
      .o_valid      (rep_valid),
      .o_value      (rep_value)
  );

  // FEED
  logic                     captured_r;
  logic                     feed_start;
  logic                     feed_stop_r;
  logic                     fwd_in_valid;
  logic signed [WIPE_W-1:0] fwd_in_re;
  logic signed [WIPE_W-1:0] fwd_in_im;
  logic                     tag_push;
  frame_tag_t               tag_in;

  // An abort in the cycle the feed would start keeps the feed stopped, so that a capture-phase
  // abort never has to wait for flush frames.
  assign feed_start = phase_r == PHASE_CAPTURE && captured_r && replica_loaded && !feed_running &&
                      !abort_request;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || accept) begin
      captured_r <= 1'b0;
    end else if (capture_done) begin
      captured_r <= 1'b1;
    end
  end

  yf_acq_feed u_feed (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (feed_start),
      .i_first_hz (cmd_r.first_hz),
      .i_step_hz  (cmd_r.step_hz),
      .i_bins     (cmd_r.bin_count),
      .i_blocks   (cmd_r.block_count),
      .i_stop     (feed_stop_r),
      .i_abort    (abort_r),
      .o_running  (feed_running),
      .o_cap_valid(feed_cap_valid),
      .o_cap_addr (feed_cap_addr),
      .i_cap_data (cap_rd_data),
      .o_emit     (emit),
      .i_rep_valid(rep_valid),
      .i_rep_value(rep_value),
      .o_valid    (fwd_in_valid),
      .o_re       (fwd_in_re),
      .o_im       (fwd_in_im),
      .o_tag_valid(tag_push),
      .o_tag      (tag_in)
  );

  // FORWARD FFT AND ITS FRAME TAGS
  logic                        fwd_valid;
  logic signed [FWD_OUT_W-1:0] fwd_re;
  logic signed [FWD_OUT_W-1:0] fwd_im;
  logic        [ACQ_LOG_N-1:0] fwd_index;
  logic                        fwd_tag_ready;
  logic                        fwd_tag_valid;
  logic        [    TAG_W-1:0] fwd_tag_bits;
  frame_tag_t                  fwd_tag;
  logic                        fwd_frame_end;
  logic        [          2:0] fwd_tag_count;

  yf_acq_fft_fwd #(
      .IN_W (WIPE_W),
      .OUT_W(FWD_OUT_W)
  ) u_fwd (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fwd_in_valid),
      .i_re   (fwd_in_re),
      .i_im   (fwd_in_im),
      .o_valid(fwd_valid),
      .o_re   (fwd_re),
      .o_im   (fwd_im),
      .o_index(fwd_index)
  );

  // The last beat of a forward frame is index 4,095 in either order.
  assign fwd_frame_end = fwd_valid && fwd_index == LAST_INDEX;
  assign fwd_tag       = frame_tag_t'(fwd_tag_bits);

  yf_fifo #(
      .DEPTH(TAG_DEPTH),
      .WIDTH(TAG_W)
  ) u_fwd_tags (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (tag_push),
      .o_in_ready (fwd_tag_ready),
      .i_in_data  (TAG_W'(tag_in)),
      .o_out_valid(fwd_tag_valid),
      .i_out_ready(fwd_frame_end),
      .o_out_data (fwd_tag_bits),
      .o_count    (fwd_tag_count)
  );

  // SPECTRUM PRODUCT
  logic                   inv_in_valid;
  logic signed [RQ_W-1:0] inv_in_re;
  logic signed [RQ_W-1:0] inv_in_im;
  logic                   xmul_sat;

  yf_acq_xmul u_xmul (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_spectrum_shift(search_scale_r.spectrum),
      .i_product_shift (search_scale_r.product),
      .i_valid         (fwd_valid),
      .i_re            (fwd_re),
      .i_im            (fwd_im),
      .i_index         (fwd_index),
      .i_kind          (fwd_tag.kind),
      .o_valid         (inv_in_valid),
      .o_re            (inv_in_re),
      .o_im            (inv_in_im),
      .o_sat           (xmul_sat)
  );

  // INVERSE FFT AND ITS FRAME TAGS
  logic                        inv_valid;
  logic signed [INV_OUT_W-1:0] inv_re;
  logic signed [INV_OUT_W-1:0] inv_im;
  logic        [ACQ_LOG_N-1:0] inv_index;
  logic                        inv_tag_ready;
  logic                        inv_tag_valid;
  logic        [    TAG_W-1:0] inv_tag_bits;
  frame_tag_t                  inv_tag;
  logic                        inv_frame_end;
  logic        [          2:0] inv_tag_count;

  yf_acq_fft_inv #(
      .IN_W (RQ_W),
      .OUT_W(INV_OUT_W)
  ) u_inv (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(inv_in_valid),
      .i_re   (inv_in_re),
      .i_im   (inv_in_im),
      .o_valid(inv_valid),
      .o_re   (inv_re),
      .o_im   (inv_im),
      .o_index(inv_index)
  );

  assign inv_frame_end = inv_valid && inv_index == LAST_INDEX;
  assign inv_tag       = frame_tag_t'(inv_tag_bits);

  yf_fifo #(
      .DEPTH(TAG_DEPTH),
      .WIDTH(TAG_W)
  ) u_inv_tags (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (fwd_frame_end),
      .o_in_ready (inv_tag_ready),
      .i_in_data  (fwd_tag_bits),
      .o_out_valid(inv_tag_valid),
      .i_out_ready(inv_frame_end),
      .o_out_data (inv_tag_bits),
      .o_count    (inv_tag_count)
  );

  // The feed may stop once the last block frame has left the inverse FFT. After an abort the last
  // frame is the one the feed was sending, whose tag is kept here.
  frame_tag_t last_fed_r;

  always_ff @(posedge i_clk) begin
    if (tag_push && tag_in.kind != FRAME_FLUSH) begin
      last_fed_r <= tag_in;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || feed_start) begin
      feed_stop_r <= 1'b0;
    end else if (inv_frame_end && inv_tag.kind == FRAME_SEARCH &&
                 inv_tag.bin == cmd_r.bin_count - 1'b1 &&
                 inv_tag.block == cmd_r.block_count - 1'b1) begin
      feed_stop_r <= 1'b1;
    end else if (abort_r && inv_frame_end && inv_tag.kind != FRAME_FLUSH && inv_tag == last_fed_r) begin
      feed_stop_r <= 1'b1;
    end
  end

  // SUMS AND PEAK
  logic                            total_valid;
  logic      [    BIN_W-1:0]       total_bin;
  logic      [ACQ_LOG_N-1:0]       total_phase;
  logic      [         31:0]       total;
  logic      [     SUMS-1:0][31:0] total_sums;
  logic                            accum_rq_sat;
  logic                            accum_sum_sat;
  logic                            bin_done;
  acq_peak_t                       result;

  yf_acq_accum u_accum (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_corr_shift(search_scale_r.correlation),
      .i_four_ms   (cmd_r.four_ms),
      .i_last_block(cmd_r.block_count - 1'b1),
      .i_valid     (inv_valid),
      .i_re        (inv_re),
      .i_im        (inv_im),
      .i_phase     (inv_index),
      .i_tag       (inv_tag),
      .o_valid     (total_valid),
      .o_bin       (total_bin),
      .o_phase     (total_phase),
      .o_total     (total),
      .o_sums      (total_sums),
      .o_rq_sat    (accum_rq_sat),
      .o_sum_sat   (accum_sum_sat)
  );

  yf_acq_peak u_peak (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_search_start(feed_start),
      .i_valid       (total_valid),
      .i_bin         (total_bin),
      .i_phase       (total_phase),
      .i_total       (total),
      .i_sums        (total_sums),
      .o_bin_done    (bin_done),
      .o_result      (result)
  );

  // SEQUENCE
  logic [BIN_W-1:0] bins_merged_r;
  logic             rq_sat_r;
  logic             sum_sat_r;
  logic             results_ready;

  assign results_ready = phase_r == PHASE_SEARCH && bins_merged_r == cmd_r.bin_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || feed_start) begin
      bins_merged_r <= '0;
    end else if (bin_done) begin
      bins_merged_r <= bins_merged_r + 1'b1;
    end
    if (!i_rst_n || accept) begin
      rq_sat_r  <= 1'b0;
      sum_sat_r <= 1'b0;
    end else begin
      rq_sat_r  <= rq_sat_r || xmul_sat || accum_rq_sat;
      sum_sat_r <= sum_sat_r || accum_sum_sat;
    end
  end

  // RECORD
  // The peak's bin frequency takes a multiply and an add, one cycle each.
  localparam int unsigned REC_PREP = 2;

  logic [          1:0]       prep_r;
  logic [         23:0]       bin_offset_r;
  logic [         31:0]       peak_hz_r;
  logic [          1:0]       beat_r;
  logic                       sending_r;
  logic                       record_done;
  logic                       record_start;
  logic [REC_WORDS-1:0][31:0] words;

  assign record_done = sending_r && i_rec_ready && beat_r == 2'(REC_BEATS - 1);

  assign drained = !feed_running && replica_loaded && !capture_busy;

  // The record phase begins with the first beat. An abort up to the cycle before it still ends the
  // search, because no beat has been offered that would have to be held.
  assign record_start = phase_r == PHASE_SEARCH && results_ready && prep_r == 2'(REC_PREP) &&
                        !abort_request;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r   <= PHASE_IDLE;
      prep_r    <= '0;
      sending_r <= 1'b0;
      beat_r    <= '0;
      abort_r   <= 1'b0;
    end else begin
      case (phase_r)
        PHASE_IDLE: begin
          if (accept) begin
            phase_r <= PHASE_CAPTURE;
          end
        end
        PHASE_CAPTURE: begin
          if (abort_request) begin
            phase_r <= PHASE_RECORD;
            abort_r <= 1'b1;
          end else if (feed_start) begin
            phase_r <= PHASE_SEARCH;
            prep_r  <= '0;
          end
        end
        PHASE_SEARCH: begin
          if (abort_request) begin
            phase_r <= PHASE_RECORD;
            abort_r <= 1'b1;
          end else if (record_start) begin
            phase_r   <= PHASE_RECORD;
            sending_r <= 1'b1;
          end else if (results_ready) begin
            prep_r <= prep_r + 1'b1;
          end
        end
        default: begin
          if (abort_r) begin
            if (drained) begin
              phase_r <= PHASE_IDLE;
              abort_r <= 1'b0;
            end
          end else begin
            if (record_done) begin
              sending_r <= 1'b0;
              beat_r    <= '0;
            end else if (sending_r && i_rec_ready) begin
              beat_r <= beat_r + 1'b1;
            end
            if (!sending_r && !feed_running) begin
              phase_r <= PHASE_IDLE;
            end
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    bin_offset_r <= 24'(result.bin) * 24'(cmd_r.step_hz);
    peak_hz_r    <= cmd_r.first_hz + 32'(bin_offset_r);
  end

  always_comb begin
    words         = '0;
    words[0][2:0] = CLASS_ACQUISITION;
    words[0][16]  = cmd_r.four_ms;
    words[0][17]  = capture_sat;
    words[0][18]  = rq_sat_r;
    words[0][19]  = sum_sat_r;
    words[1]      = 32'(search_number_r);
    words[2]      = first_time[31:0];
    words[3]      = first_time[63:32];
    words[4]      = result.value;
    words[5]      = 32'(result.phase);
    words[6]      = peak_hz_r;
    words[7]      = result.second;
    words[8]      = result.noise;
    if (cmd_r.four_ms) begin
      for (int index = 0; index < SUMS; index++) begin
        words[9+index] = result.sums[index];
      end
    end
  end

  assign o_rec_valid = sending_r;
  assign o_rec.last  = beat_r == 2'(REC_BEATS - 1);
  assign o_rec.data  = words[4*beat_r+:4];

  // CYCLE COUNTS
  logic [31:0] total_count_r;
  logic [31:0] search_count_r;
  logic [31:0] last_total_r;
  logic [31:0] last_search_r;
  logic [31:0] searches_r;
  logic        first_beat;

  assign first_beat = record_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_total_r  <= '0;
      last_search_r <= '0;
      searches_r    <= '0;
    end else begin
      if (first_beat) begin
        last_total_r  <= total_count_r + 1'b1;
        last_search_r <= search_count_r + 1'b1;
      end
      if (record_done) begin
        searches_r <= searches_r + 1'b1;
      end
    end
    total_count_r  <= accept ? '0 : total_count_r + 1'b1;
    search_count_r <= feed_start ? '0 : search_count_r + 1'b1;
  end

  // REGISTER READS
  logic [31:0] read_value;
  logic [31:0] read_value_r;

  always_comb begin
    case (i_reg.addr)
      REG_STATUS:        read_value = {29'd0, phase_r, busy};
      REG_SEARCHES:      read_value = searches_r;
      REG_SEARCH_CYCLES: read_value = last_search_r;
      REG_TOTAL_CYCLES:  read_value = last_total_r;
      REG_SCALE: begin
        read_value = '0;
        read_value[2:0] = scale_r.capture;
        read_value[11:8] = scale_r.spectrum;
        read_value[20:16] = scale_r.product;
        read_value[27:24] = scale_r.correlation;
      end
      REG_G1_CTRL:       read_value = {14'd0, g1_r.length, g1_r.mask};
      REG_G1_STATE:      read_value = {4'd0, g1_r.reload, g1_r.init};
      REG_G2_CTRL:       read_value = {14'd0, g2_r.length, g2_r.mask};
      REG_G2_STATE:      read_value = {4'd0, g2_r.reload, g2_r.init};
      REG_CAPTURE_INDEX: read_value = 32'(capture_index_r);
      REG_CAPTURE_DATA:  read_value = reg_cap_read ? capture_word : '0;
      default:           read_value = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_value_r <= '0;
    end else begin
      read_value_r <= i_reg.req ? read_value : '0;
    end
  end

  assign o_reg_rdata = read_value_r;

  // The code fields and the capture shift are taken at the acceptance, and the
  // product stage needs only the kind of a forward frame.
  logic unused;
  assign unused = ^{fwd_tag_count, inv_tag_count, cmd_r.code_num, cmd_r.mem_src, cmd_r.quarter,
                    search_scale_r.capture, fwd_tag.bin, fwd_tag.block};

  // ASSERTIONS
  a_tags_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(tag_push && !fwd_tag_ready) && !(fwd_frame_end && !inv_tag_ready));

  a_forward_tagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fwd_valid |-> fwd_tag_valid);

  a_inverse_tagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_valid |-> inv_tag_valid);

  a_capture_word_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reg_cap_read |-> fetch_r || !fetch_due_r);

  a_fetch_apart_from_feed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(fetch && feed_cap_valid));

  a_capture_before_feed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) feed_start |-> !capture_busy);

  a_capture_abort_without_feed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      abort_r && ev_phase_r == PHASE_CAPTURE |-> !feed_running);

  a_abort_no_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abort_r |-> !o_rec_valid);

  a_abort_before_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abort_request |-> !o_rec_valid);

  a_record_in_record_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec_valid |-> phase_r == PHASE_RECORD && !abort_r);

  a_event_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ev_valid && !i_ev_ready |=> o_ev_valid && $stable(
      o_ev
  ));

  a_record_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec_valid && !i_rec_ready |=> o_rec_valid && $stable(
      o_rec
  ));

endmodule
