// Frame sequence into the forward FFT: the replica, the wiped blocks of every bin, then flush frames.
module yf_acq_feed
  import yf_acq_pkg::*;
  import yf_acq_tables_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // search
    input  logic                         i_start,      // capture and replica are ready
    input  logic signed [          31:0] i_first_hz,
    input  logic        [          15:0] i_step_hz,
    input  logic        [     BIN_W-1:0] i_bins,
    input  logic        [   BLOCK_W-1:0] i_blocks,
    input  logic                         i_stop,       // no more flush frames are needed
    input  logic                         i_abort,      // flush frames from the next frame on
    output logic                         o_running,
    // capture reads
    output logic                         o_cap_valid,
    output logic        [CAP_ADDR_W-1:0] o_cap_addr,
    input  logic        [          31:0] i_cap_data,
    // replica
    output logic                         o_emit,
    input  logic                         i_rep_valid,
    input  logic signed [    WIPE_W-1:0] i_rep_value,
    // forward FFT input
    output logic                         o_valid,
    output logic signed [    WIPE_W-1:0] o_re,
    output logic signed [    WIPE_W-1:0] o_im,
    // frame tags, one at the first beat of every frame
    output logic                         o_tag_valid,
    output frame_tag_t                   o_tag
);

  localparam logic [ACQ_LOG_N-1:0] LAST_BEAT = ACQ_LOG_N'(ACQ_N - 1);

  // FRAME SEQUENCE
  logic                        running_r;
  frame_kind_e                 kind_r;
  logic        [ACQ_LOG_N-1:0] beat_r;
  logic        [    BIN_W-1:0] bin_r;
  logic        [  BLOCK_W-1:0] block_r;
  logic        [    BIN_W-1:0] last_bin_r;
  logic        [  BLOCK_W-1:0] last_block_r;
  logic                        frame_end;
  logic                        last_search;

  assign frame_end   = running_r && beat_r == LAST_BEAT;
  assign last_search = bin_r == last_bin_r && block_r == last_block_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      kind_r    <= FRAME_FLUSH;
    end else if (i_start) begin
      running_r <= 1'b1;
      kind_r    <= FRAME_REPLICA;
    end else if (frame_end) begin
      case (kind_r)
        FRAME_REPLICA: kind_r <= i_abort ? FRAME_FLUSH : FRAME_SEARCH;
        FRAME_SEARCH:  kind_r <= (last_search || i_abort) ? FRAME_FLUSH : FRAME_SEARCH;
        default:       running_r <= !i_stop;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      beat_r       <= '0;
      bin_r        <= '0;
      block_r      <= '0;
      last_bin_r   <= i_bins - 1'b1;
      last_block_r <= i_blocks - 1'b1;
    end else if (running_r) begin
      beat_r <= beat_r + 1'b1;
      if (frame_end && kind_r == FRAME_SEARCH) begin
        if (block_r == last_block_r) begin
          block_r <= '0;
          bin_r   <= bin_r + 1'b1;
        end else begin
          block_r <= block_r + 1'b1;
        end
      end
    end
  end

  assign o_tag_valid = running_r && beat_r == '0;
  assign o_tag       = '{kind: kind_r, bin: bin_r, block: block_r};

  // BIN WORDS
  // The next bin's word is formed while the current bin runs.
  logic signed [31:0] next_hz_r;
  logic               freq_start;
  logic        [31:0] next_word;
  logic               next_ready;
  logic        [31:0] word_r;
  logic               bin_start;

  assign bin_start  = running_r && kind_r == FRAME_SEARCH && block_r == '0 && beat_r == '0;
  assign freq_start = i_start || (bin_start && bin_r != last_bin_r);

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      next_hz_r <= i_first_hz;
    end else if (bin_start) begin
      next_hz_r <= next_hz_r + 32'(i_step_hz);
    end
    if (bin_start) begin
      word_r <= next_word;
    end
  end

  yf_acq_freq u_freq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(freq_start),
      .i_hz   (i_start ? i_first_hz : next_hz_r + 32'(i_step_hz)),
      .o_done (next_ready),
      .o_word (next_word)
  );

  // CARRIER NCO
  logic [31:0] phase_r;
  logic [31:0] phase;

  assign phase = bin_start ? '0 : phase_r;

  always_ff @(posedge i_clk) begin
    if (running_r) begin
      phase_r <= phase + (bin_start ? next_word : word_r);
    end
  end

  // CAPTURE READ
  assign o_cap_valid = running_r && kind_r == FRAME_SEARCH && beat_r[1:0] == 2'd0;
  assign o_cap_addr  = {block_r, beat_r[ACQ_LOG_N-1:2]};
  assign o_emit      = running_r && kind_r == FRAME_REPLICA && beat_r == '0;

  // WIPE-OFF PIPELINE
  // 1: sample and table, 2: products, 3: sums into the FFT input registers
  logic               valid_1_r;
  frame_kind_e        kind_1_r;
  logic        [ 1:0] lane_1_r;
  logic        [ 5:0] index_1_r;
  logic        [31:0] word_hold_r;
  logic        [ 7:0] sample_1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_1_r <= 1'b0;
    end else begin
      valid_1_r <= running_r;
    end
    kind_1_r  <= kind_r;
    lane_1_r  <= beat_r[1:0];
    index_1_r <= phase[31:26];
    if (valid_1_r && kind_1_r == FRAME_SEARCH && lane_1_r == 2'd0) begin
      word_hold_r <= i_cap_data;
    end
  end

  assign sample_1 = (lane_1_r == 2'd0) ? i_cap_data[7:0] : word_hold_r[8*lane_1_r+:8];

  logic                     valid_2_r;
  frame_kind_e              kind_2_r;
  logic signed [       3:0] x_i_2_r;
  logic signed [       3:0] x_q_2_r;
  logic signed [       5:0] cos_2_r;
  logic signed [       5:0] sin_2_r;
  logic signed [WIPE_W-1:0] rep_2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_2_r <= 1'b0;
    end else begin
      valid_2_r <= valid_1_r;
    end
    kind_2_r <= kind_1_r;
    x_i_2_r  <= sample_1[3:0];
    x_q_2_r  <= sample_1[7:4];
    cos_2_r  <= CARRIER_COS[index_1_r];
    sin_2_r  <= CARRIER_SIN[index_1_r];
    rep_2_r  <= i_rep_valid ? i_rep_value : '0;
  end

  logic                     valid_3_r;
  frame_kind_e              kind_3_r;
  logic signed [WIPE_W-1:0] ic_3_r;
  logic signed [WIPE_W-1:0] qs_3_r;
  logic signed [WIPE_W-1:0] qc_3_r;
  logic signed [WIPE_W-1:0] is_3_r;
  logic signed [WIPE_W-1:0] rep_3_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_3_r <= 1'b0;
    end else begin
      valid_3_r <= valid_2_r;
    end
    kind_3_r <= kind_2_r;
    ic_3_r   <= WIPE_W'(x_i_2_r) * WIPE_W'(cos_2_r);
    qs_3_r   <= WIPE_W'(x_q_2_r) * WIPE_W'(sin_2_r);
    qc_3_r   <= WIPE_W'(x_q_2_r) * WIPE_W'(cos_2_r);
    is_3_r   <= WIPE_W'(x_i_2_r) * WIPE_W'(sin_2_r);
    rep_3_r  <= rep_2_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= valid_3_r;
    end
    case (kind_3_r)
      FRAME_SEARCH: begin
        o_re <= ic_3_r + qs_3_r;
        o_im <= qc_3_r - is_3_r;
      end
      FRAME_REPLICA: begin
        o_re <= rep_3_r;
        o_im <= '0;
      end
      default: begin
        o_re <= '0;
        o_im <= '0;
      end
    endcase
  end

  assign o_running = running_r;

  // ASSERTIONS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !running_r);

  a_replica_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_1_r && kind_1_r == FRAME_REPLICA |-> i_rep_valid);

  a_word_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bin_start |-> next_ready);

  a_window_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> i_bins != '0 && i_blocks != '0 && 32'(i_blocks) <= MAX_BLOCKS);

endmodule
