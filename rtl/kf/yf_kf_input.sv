// Kalman engine input stage: thread allocation, the filter reload decision and the input words.
module yf_kf_input
  import yf_pkg::*;
  import yf_kf_pkg::*;
#(
    parameter  int unsigned NUM_CHANNELS = SLOTS_PER_LANE * 16,
    localparam int unsigned IN_WORD_W    = $clog2(IN_WORDS),
    localparam int unsigned WORD_TAG_W   = THREAD_W + IN_WORD_W
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_item_valid,
    input  item_t                      i_item,
    output logic                       o_item_ready,
    input  logic  [2*NUM_CHANNELS-1:0] i_reload_filter,    // bit 2c+g: channel c, generation g
    input  logic                       i_restart_valid,
    input  ch_t                        i_restart_channel,
    input  logic                       i_scalar_valid,     // a scalar item of the channel passed
    input  ch_t                        i_scalar_channel,
    input  logic  [       THREADS-1:0] i_free,             // threads with no item
    output logic                       o_accept,           // an item takes a thread
    output logic  [      THREAD_W-1:0] o_accept_thread,
    output logic                       o_word_valid,       // one input word as binary32
    output logic  [    WORD_TAG_W-1:0] o_word_tag,         // thread and word
    output logic  [              31:0] o_word_data
);

  localparam int unsigned CHAN_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int unsigned INPUT_WORDS = IN_LOAD_AGE + 1;

  logic                           item_fire;
  logic        [    THREAD_W-1:0] alloc_thread;
  logic                           item_reload;
  logic                           in_busy_r;
  logic        [             3:0] in_count_r;
  logic        [    THREAD_W-1:0] in_thread_r;
  logic        [     ISAMP_W-1:0] in_samples_r;
  logic        [             6:0] in_periods_r;
  logic                           in_reload_r;
  logic                           in_loaded_r;
  logic                           in_set_loaded_r;
  logic        [  LOAD_AGE_W-1:0] in_load_age_r;
  logic                           in_last;
  logic signed [      BSUM_W-1:0] in_value;
  logic                           conv_valid;
  logic        [            31:0] conv_result;
  logic        [  WORD_TAG_W-1:0] conv_tag;
  logic                           conv_inexact;  // the sums may round

  // The first sum is converted from its port register, so it has no input word.
  logic signed [      BSUM_W-1:0] in_sums_r                                                [1:5];

  // PORT REGISTERS
  logic                           fire_r;
  logic signed [      BSUM_W-1:0] item_sums_r                                              [  6];
  logic        [     ISAMP_W-1:0] item_samples_r;
  logic        [             6:0] item_periods_r;
  logic                           item_loaded_r;
  logic                           item_set_loaded_r;
  logic        [  LOAD_AGE_W-1:0] item_load_age_r;
  logic        [      CHAN_W-1:0] item_channel_r;
  logic                           item_gen_r;
  logic                           item_start_r;
  logic                           restart_valid_r;
  logic        [      CHAN_W-1:0] restart_channel_r;
  logic                           scalar_valid_r;
  logic        [      CHAN_W-1:0] scalar_channel_r;
  logic        [NUM_CHANNELS-1:0] reload_other_r;  // reload filter of the other generation

  // CHANNELS
  logic        [NUM_CHANNELS-1:0] seen_r;  // an item since reset
  logic        [NUM_CHANNELS-1:0] chan_gen_r;  // generation of the previous item
  logic        [NUM_CHANNELS-1:0] restart_r;  // RESTART or scalar item since the last item
  logic        [NUM_CHANNELS-1:0] seen_nxt;
  logic        [NUM_CHANNELS-1:0] chan_gen_nxt;
  logic        [NUM_CHANNELS-1:0] restart_nxt;

  // INPUT STAGE
  // The lowest free thread takes the item. The item's twelve input words go
  // through the converter one per cycle.
  always_comb begin
    alloc_thread = '0;
    for (int t = THREADS - 1; t >= 0; t--) begin
      if (i_free[t]) begin
        alloc_thread = THREAD_W'(t);
      end
    end
  end

  assign in_last = in_busy_r && in_count_r == 4'(INPUT_WORDS - 1);
  assign o_item_ready = i_rst_n && (!in_busy_r || in_last) && |i_free;
  assign item_fire = i_item_valid && o_item_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_busy_r  <= 1'b0;
      in_count_r <= '0;
    end else begin
      if (item_fire) begin
        in_busy_r  <= 1'b1;
        in_count_r <= '0;
      end else if (in_last) begin
        in_busy_r <= 1'b0;
      end else if (in_busy_r) begin
        in_count_r <= in_count_r + 1'b1;
      end
    end
  end

  // CHANNEL BOOKKEEPING
  // The channel tables are written from the port registers, so they run a cycle behind the ports
  // and in the cycle after an acceptance show the channels as they stood at the acceptance. A
  // RESTART or a scalar notice in the cycle of an acceptance applies to the next item. The two
  // sets are separate, so both land when they name different channels in one cycle.
  always_comb begin
    seen_nxt     = seen_r;
    chan_gen_nxt = chan_gen_r;
    restart_nxt  = restart_r;
    if (fire_r) begin
      seen_nxt[item_channel_r]     = 1'b1;
      chan_gen_nxt[item_channel_r] = item_gen_r;
      restart_nxt[item_channel_r]  = 1'b0;
    end
    if (restart_valid_r) begin
      restart_nxt[restart_channel_r] = 1'b1;
    end
    if (scalar_valid_r) begin
      restart_nxt[scalar_channel_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r          <= '0;
      chan_gen_r      <= '0;
      restart_r       <= '0;
      restart_valid_r <= 1'b0;
      scalar_valid_r  <= 1'b0;
    end else begin
      seen_r          <= seen_nxt;
      chan_gen_r      <= chan_gen_nxt;
      restart_r       <= restart_nxt;
      restart_valid_r <= i_restart_valid;
      scalar_valid_r  <= i_scalar_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    restart_channel_r <= CHAN_W'(i_restart_channel);
    scalar_channel_r  <= CHAN_W'(i_scalar_channel);
  end

  // RELOAD DECISION
  // The decision is taken a cycle after the acceptance from the registered channel and
  // generation, so the hold buffers of the port paths end at registers. A generation change
  // reloads with the flag of the item's generation, which is then the other one of the channel's
  // previous item. That flag is sampled for every channel in each cycle, selected by the
  // generation that the table holds in the next.
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      reload_other_r[c] <= chan_gen_nxt[c] ? i_reload_filter[2*c] : i_reload_filter[2*c+1];
    end
  end

  assign item_reload = item_start_r || !seen_r[item_channel_r] || restart_r[item_channel_r] ||
                       (item_gen_r != chan_gen_r[item_channel_r] && reload_other_r[item_channel_r]);

  // The item's words are registered from the ports every cycle and copied into the input words a
  // cycle after the acceptance. The hold buffers of the port paths then sit on those registers
  // alone, where they had slowed the acceptance's enable into the input words past the clock.
  // The first word is converted straight from its port register, in the cycle of the copy.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fire_r <= 1'b0;
    end else begin
      fire_r <= item_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    item_sums_r[0]    <= i_item.sums[CORR_E].i;
    item_sums_r[1]    <= i_item.sums[CORR_E].q;
    item_sums_r[2]    <= i_item.sums[CORR_P].i;
    item_sums_r[3]    <= i_item.sums[CORR_P].q;
    item_sums_r[4]    <= i_item.sums[CORR_L].i;
    item_sums_r[5]    <= i_item.sums[CORR_L].q;
    item_samples_r    <= i_item.samples;
    item_periods_r    <= i_item.periods;
    item_loaded_r     <= i_item.iflags.step_loaded;
    item_set_loaded_r <= i_item.iflags.set_loaded;
    item_load_age_r   <= i_item.load_age;
    item_channel_r    <= CHAN_W'(i_item.channel);
    item_gen_r        <= i_item.gen;
    item_start_r      <= i_item.dflags.start;
  end

  always_ff @(posedge i_clk) begin
    if (item_fire) begin
      in_thread_r <= alloc_thread;
    end
    if (fire_r) begin
      for (int s = 1; s < 6; s++) begin
        in_sums_r[s] <= item_sums_r[s];
      end
      in_samples_r    <= item_samples_r;
      in_periods_r    <= item_periods_r;
      in_reload_r     <= item_reload;
      in_loaded_r     <= item_loaded_r;
      in_set_loaded_r <= item_set_loaded_r;
      in_load_age_r   <= item_load_age_r;
    end
  end

  always_comb begin
    case (in_count_r)
      4'(IN_SUM_EI + 0): in_value = item_sums_r[0];
      4'(IN_SUM_EI + 1): in_value = in_sums_r[1];
      4'(IN_SUM_EI + 2): in_value = in_sums_r[2];
      4'(IN_SUM_EI + 3): in_value = in_sums_r[3];
      4'(IN_SUM_EI + 4): in_value = in_sums_r[4];
      4'(IN_SUM_EI + 5): in_value = in_sums_r[5];
      4'(IN_SAMPLES): in_value = BSUM_W'(in_samples_r);
      4'(IN_PERIODS): in_value = BSUM_W'(in_periods_r);
      4'(IN_RELOAD): in_value = BSUM_W'(in_reload_r);
      4'(IN_LOADED): in_value = BSUM_W'(in_loaded_r);
      4'(IN_SET_LOADED): in_value = BSUM_W'(in_set_loaded_r);
      4'(IN_LOAD_AGE): in_value = BSUM_W'(in_load_age_r);
      default: in_value = '0;
    endcase
  end

  yf_kf_i2f #(
      .WIDTH(BSUM_W),
      .TAG_W(THREAD_W + IN_WORD_W)
  ) u_input_convert (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(in_busy_r),
      .i_value(in_value),
      .i_tag({in_thread_r, IN_WORD_W'(in_count_r)}),
      .o_valid(conv_valid),
      .o_result(conv_result),
      .o_inexact(conv_inexact),
      .o_tag(conv_tag)
  );

  assign o_accept        = item_fire;
  assign o_accept_thread = alloc_thread;
  assign o_word_valid    = conv_valid;
  assign o_word_tag      = conv_tag;
  assign o_word_data     = conv_result;

  logic unused;
  assign unused = ^{i_item, i_restart_channel, i_scalar_channel, conv_inexact};

  // ASSERTIONS
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_item_ready);

  a_first_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_busy_r && in_count_r == '0 |-> fire_r);

  a_accept_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) item_fire |-> i_free[alloc_thread]);

  a_restart_marks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_restart_valid |=> ##1 restart_r[$past(
      CHAN_W'(i_restart_channel), 2
  )]);

  a_scalar_restarts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_scalar_valid |=> ##1 restart_r[$past(
      CHAN_W'(i_scalar_channel), 2
  )]);

endmodule
