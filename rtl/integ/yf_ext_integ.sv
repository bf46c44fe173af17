// Extended integration: wipe-off, block and interval sums, transition search, FLL sums, raw dumps.
module yf_ext_integ
  import yf_pkg::*;
  import yf_integ_pkg::*;
#(
    parameter int unsigned ACC_WIDTH = 24,
    parameter int unsigned MAX_M     = 5
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  reg_req_t          i_reg,
    output logic       [31:0] o_reg_rdata,
    input  logic              i_prm_valid,
    input  prm_write_t        i_prm,
    input  logic              i_dump_valid,
    input  dump_t             i_dump,
    output logic              o_dump_ready,
    output logic              o_item_valid,
    output item_t             o_item,
    input  logic              i_item_ready,
    output logic              o_rec_valid,
    output rec_beat_t         o_rec,
    input  logic              i_rec_ready
);

  localparam int unsigned SUM_WIDTH = ACC_WIDTH + 7;  // block and interval sums
  localparam int unsigned WIPE_WIDTH = ACC_WIDTH + 1;  // a dump sum after the wipe-off
  localparam int unsigned LOW_WIDTH = (SUM_WIDTH + 1) / 2;  // low half of a carry-select add
  localparam int unsigned TERM_WIDTH = 2 * PROMPT_W + 1;  // one FLL pair
  localparam int unsigned NUM_SUMS = 2 * NUM_CORR;
  localparam int unsigned NUM_CH = MAX_CHANNELS;
  localparam int unsigned STAGES = 6;  // read to write-back
  localparam int unsigned ITEM_DEPTH = 4;
  localparam int unsigned REC_DEPTH = 2;  // whole records
  localparam int unsigned SAMPLES_MAX = (1 << ISAMP_W) - 1;
  localparam int unsigned PERIODS_MAX = (1 << COUNT_PERIODS_W) - 1;

  typedef logic signed [SUM_WIDTH-1:0] sum_t;
  typedef logic signed [SUM_WIDTH:0] wide_t;  // a sum ahead of its clamp
  typedef logic signed [WIPE_WIDTH-1:0] wipe_t;
  typedef logic signed [PROMPT_W-1:0] prompt_t;

  // Channel state, one RAM word per channel.
  typedef struct packed {
    sum_t [NUM_SUMS-1:0] block;
    sum_t [NUM_SUMS-1:0] interval;
    logic signed [BSUM_W-1:0] fll_cross;
    logic signed [BSUM_W-1:0] fll_dot;
    logic [ISAMP_W-1:0] samples;
    logic [COUNT_PERIODS_W-1:0] periods;
    logic [CLOSED_W-1:0] closed;  // data-channel blocks kept apart, at most MAX_M - 1
    logic sat;
    prompt_t prev_i;
    prompt_t prev_q;
    logic prev_gen;
    seq_t prev_seq;
    logic prev_edge;  // the previous dump closed a block of several periods
    logic prev_stepped;  // the previous dump's epoch loaded a phase step
  } state_t;

  localparam int unsigned STATE_W = $bits(state_t);

  // SATURATION
  function automatic sum_t sat_sum(wide_t value, output logic clamped);
    clamped = value[SUM_WIDTH] != value[SUM_WIDTH-1];
    if (!clamped) return value[SUM_WIDTH-1:0];
    return value[SUM_WIDTH] ? {1'b1, {(SUM_WIDTH - 1) {1'b0}}} : {1'b0, {(SUM_WIDTH - 1) {1'b1}}};
  endfunction

  // Carry-select add of two halves
  function automatic wide_t add_split(wide_t left, wide_t right);
    logic [LOW_WIDTH:0] low;
    logic [SUM_WIDTH-LOW_WIDTH:0] high;
    logic [SUM_WIDTH-LOW_WIDTH:0] high_carry;
    low = (LOW_WIDTH + 1)'(left[LOW_WIDTH-1:0]) + (LOW_WIDTH + 1)'(right[LOW_WIDTH-1:0]);
    high = left[SUM_WIDTH:LOW_WIDTH] + right[SUM_WIDTH:LOW_WIDTH];
    high_carry = left[SUM_WIDTH:LOW_WIDTH] + right[SUM_WIDTH:LOW_WIDTH] + 1'b1;
    return low[LOW_WIDTH] ? {high_carry, low[LOW_WIDTH-1:0]} : {high, low[LOW_WIDTH-1:0]};
  endfunction

  function automatic logic signed [BSUM_W-1:0] sat_fll(logic signed [BSUM_W:0] value,
                                                       output logic clamped);
    clamped = value[BSUM_W] != value[BSUM_W-1];
    if (!clamped) return value[BSUM_W-1:0];
    return value[BSUM_W] ? {1'b1, {(BSUM_W - 1) {1'b0}}} : {1'b0, {(BSUM_W - 1) {1'b1}}};
  endfunction

  function automatic logic signed [SUM_W-1:0] pick_sum(cplx_sum_t [NUM_CORR-1:0] sums,
                                                       int unsigned index);
    return index[0] ? sums[index/2].q : sums[index/2].i;
  endfunction

  // ACCEPTANCE
  // A dump is taken when its channel has no read-modify-write in flight and
  // both output FIFOs have room for everything already in the pipeline.
  logic dump_take;
  logic hazard;
  logic item_room;
  logic rec_room;
  logic [STAGES:1] stage_valid;
  ch_t stage_channel[STAGES+1];
  logic [$clog2(ITEM_DEPTH+1)-1:0] item_count;
  logic [$clog2(REC_DEPTH+1)-1:0] rec_count;
  logic [NUM_CH-1:0] channel_valid_r;  // state word written since reset
  logic [NUM_CH-1:0] armed_r;  // data-channel interval with a block kept apart
  logic [NUM_CH-1:0] armed_gen_r;
  logic search_next;
  logic search_take;
  logic search_busy;

  always_comb begin
    hazard = 1'b0;
    for (int s = 1; s <= STAGES; s++) begin
      // The queue's data is unknown while it is empty, so the compare waits for valid.
      hazard |= i_dump_valid && stage_valid[s] && stage_channel[s] == i_dump.channel;
    end
  end

  assign item_room = 32'($countones(stage_valid)) + 32'(item_count) < ITEM_DEPTH;
  assign rec_room = 32'(stage_valid[1]) + 32'(rec_count) < REC_DEPTH;
  assign o_dump_ready = i_rst_n && !hazard && item_room && rec_room && !search_busy;
  assign dump_take = i_dump_valid && o_dump_ready;

  // A search is decided from flops at the take, so that the input is held from
  // the next cycle. The conditions mirror the opening of stage 1.
  assign search_next = i_dump.flags.interval_end && !i_dump.flags.start &&
                       !(i_dump.frame.period == '0 && i_dump.frame.block == '0) &&
                       armed_r[i_dump.channel] && armed_gen_r[i_dump.channel] == i_dump.gen;
  assign search_take = dump_take && search_next;

  // PARAMETER BANKS
  integ_prm_t prm;

  yf_integ_prm u_prm (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_prm_valid (i_prm_valid),
      .i_prm       (i_prm),
      .i_rd_en     (dump_take),
      .i_rd_channel(i_dump.channel),
      .i_rd_gen    (i_dump.gen),
      .o_prm       (prm)
  );

  // STATE RAM
  state_t state_rd;
  state_t state_wr;
  logic   state_wr_en;
  ch_t    state_wr_channel;

  yf_ram_1r1w #(
      .DEPTH(NUM_CH),
      .WIDTH(STATE_W)
  ) u_state (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(dump_take),
      .i_rd_addr(i_dump.channel),
      .o_rd_data(state_rd),
      .i_wr_en(state_wr_en),
      .i_wr_addr(state_wr_channel),
      .i_wr_data(state_wr)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      channel_valid_r <= '0;
      armed_r         <= '0;
    end else if (state_wr_en) begin
      channel_valid_r[state_wr_channel] <= 1'b1;
      armed_r[state_wr_channel]         <= state_wr.closed != '0;
    end
    if (state_wr_en) begin
      armed_gen_r[state_wr_channel] <= state_wr.prev_gen;
    end
  end

  // STAGE 1: WIPE-OFF AND OPENING
  logic  s1_valid_r;
  dump_t s1_dump_r;
  logic  s1_known_r;  // the state word is valid
  logic  s1_search_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r  <= 1'b0;
      s1_search_r <= 1'b0;
    end else begin
      s1_valid_r  <= dump_take;
      s1_search_r <= search_take;
    end
    if (dump_take) begin
      s1_dump_r  <= i_dump;
      s1_known_r <= channel_valid_r[i_dump.channel];
    end
  end

  logic negate;
  logic [2**SEC_INDEX_W-1:0] sec_code;  // chips past the last read as 0
  logic open_interval;
  logic open_block;
  logic pair_ok;
  state_t s1_state;
  wipe_t wiped[NUM_SUMS];

  assign sec_code = $bits(sec_code)'(prm.sec_code);

  always_comb begin
    negate = sec_code[s1_dump_r.frame.sec];

    open_interval = s1_dump_r.flags.start || !s1_known_r || state_rd.prev_gen != s1_dump_r.gen ||
                    (s1_dump_r.frame.period == '0 && s1_dump_r.frame.block == '0);
    open_block = open_interval || s1_dump_r.frame.period == '0;
    // A pair across a block edge of a data channel may straddle a bit edge, and a pair across a
    // phase step measures the step, so neither is formed.
    pair_ok = s1_known_r && state_rd.prev_gen == s1_dump_r.gen && !s1_dump_r.flags.start &&
              s1_dump_r.seq == state_rd.prev_seq + 1'b1 && !(prm.data && state_rd.prev_edge) &&
              !state_rd.prev_stepped;

    s1_state = state_rd;
    if (open_block) begin
      s1_state.block = '0;
    end
    if (open_interval) begin
      s1_state.interval  = '0;
      s1_state.closed    = '0;
      s1_state.fll_cross = '0;
      s1_state.fll_dot   = '0;
      s1_state.samples   = '0;
      s1_state.periods   = '0;
      s1_state.sat       = 1'b0;
    end

    for (int k = 0; k < NUM_SUMS; k++) begin
      wipe_t value;
      value = WIPE_WIDTH'(signed'(pick_sum(s1_dump_r.sums, k)));
      wiped[k] = negate ? -value : value;
    end
  end

  // STAGE 2: BLOCK SUM AND PROMPT SCALING
  logic s2_valid_r;
  dump_head_t s2_dump_r;
  logic s2_data_r;
  logic s2_search_r;
  logic s2_pair_r;
  state_t s2_state_r;
  wipe_t s2_wiped_r[NUM_SUMS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r  <= 1'b0;
      s2_search_r <= 1'b0;
    end else begin
      s2_valid_r  <= s1_valid_r;
      s2_search_r <= s1_search_r;
    end
    s2_data_r <= prm.data;
    s2_dump_r <= '{
        channel: s1_dump_r.channel,
        gen: s1_dump_r.gen,
        flags: s1_dump_r.flags,
        load: s1_dump_r.load,
        seq: s1_dump_r.seq,
        epoch_time: s1_dump_r.epoch_time,
        samples: s1_dump_r.samples,
        frame: s1_dump_r.frame,
        car_freq: s1_dump_r.car_freq,
        code_rate: s1_dump_r.code_rate,
        car_phase: s1_dump_r.car_phase,
        code_frac: s1_dump_r.code_frac
    };
    s2_pair_r <= pair_ok;
    s2_state_r <= s1_state;
    s2_wiped_r <= wiped;
  end

  sum_t                   block_sum     [NUM_SUMS];
  logic    [NUM_SUMS-1:0] block_clamped;
  prompt_t                prompt_i;
  prompt_t                prompt_q;

  localparam wipe_t PROMPT_MAX = wipe_t'(32767);
  localparam wipe_t PROMPT_MIN = -wipe_t'(32768);

  // Only the negated most negative sum can exceed 16 bits after the shift.
  function automatic prompt_t scale_prompt(wipe_t value);
    wipe_t shifted;
    shifted = value >>> (ACC_WIDTH - PROMPT_W);
    if (shifted > PROMPT_MAX) return 16'sh7fff;
    if (shifted < PROMPT_MIN) return 16'sh8000;
    return shifted[PROMPT_W-1:0];
  endfunction

  always_comb begin
    for (int k = 0; k < NUM_SUMS; k++) begin
      block_sum[k] = sat_sum(add_split(wide_t'(s2_state_r.block[k]), wide_t'(s2_wiped_r[k])),
                             block_clamped[k]);
    end
    prompt_i = scale_prompt(s2_wiped_r[2*CORR_P]);
    prompt_q = scale_prompt(s2_wiped_r[2*CORR_P+1]);
  end

  // STAGE 3: INTERVAL SUM, FLL PRODUCTS AND COUNTS
  logic       s3_valid_r;
  logic       s3_data_r;
  logic       s3_search_r;
  dump_head_t s3_dump_r;
  logic       s3_pair_r;
  state_t     s3_state_r;
  logic       s3_sat_r;
  prompt_t    s3_prompt_i_r;
  prompt_t    s3_prompt_q_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r  <= 1'b0;
      s3_search_r <= 1'b0;
    end else begin
      s3_valid_r  <= s2_valid_r;
      s3_search_r <= s2_search_r;
    end
    s3_data_r  <= s2_data_r;
    s3_dump_r  <= s2_dump_r;
    s3_pair_r  <= s2_pair_r;
    s3_state_r <= s2_state_r;
    for (int k = 0; k < NUM_SUMS; k++) begin
      s3_state_r.block[k] <= block_sum[k];
    end
    s3_sat_r      <= s2_state_r.sat || |block_clamped;
    s3_prompt_i_r <= prompt_i;
    s3_prompt_q_r <= prompt_q;
  end

  logic                         block_close;
  logic                         keep_block;  // a data-channel block goes to its record
  logic        [  CLOSED_W-1:0] closed_next;
  wide_t                        interval_wide                                          [NUM_SUMS];
  logic signed [2*PROMPT_W-1:0] product                                                [       4];
  logic        [     ISAMP_W:0] samples_sum;

  // A data channel keeps its first MAX_M - 1 blocks apart in the search
  // records. The block that closes the interval, and every block from slot
  // MAX_M - 1 on, goes into the interval sum, which is zero until then, so the
  // interval sum is always the last block of the search.
  always_comb begin
    block_close = s3_dump_r.flags.block_end || s3_dump_r.flags.interval_end;
    keep_block = block_close && s3_data_r && !s3_dump_r.flags.interval_end &&
                 32'(s3_state_r.closed) + 1 < MAX_M;
    closed_next = s3_state_r.closed;
    if (keep_block) begin
      closed_next = s3_state_r.closed + 1'b1;
    end
    for (int k = 0; k < NUM_SUMS; k++) begin
      interval_wide[k] = wide_t'(s3_state_r.interval[k]);
      if (block_close && !keep_block) begin
        interval_wide[k] = add_split(wide_t'(s3_state_r.interval[k]), wide_t'(s3_state_r.block[k]));
      end
    end
    product[0]  = s3_state_r.prev_i * s3_prompt_q_r;
    product[1]  = s3_state_r.prev_q * s3_prompt_i_r;
    product[2]  = s3_state_r.prev_i * s3_prompt_i_r;
    product[3]  = s3_state_r.prev_q * s3_prompt_q_r;
    samples_sum = (ISAMP_W + 1)'(s3_state_r.samples) + (ISAMP_W + 1)'(s3_dump_r.samples);
  end

  // STAGE 4: INTERVAL CLAMP AND FLL PAIR TERMS
  logic                         s4_valid_r;
  logic                         s4_search_r;
  dump_head_t                   s4_dump_r;
  logic                         s4_pair_r;
  state_t                       s4_state_r;
  logic                         s4_sat_r;
  logic signed [2*PROMPT_W-1:0] s4_product_r  [       4];
  prompt_t                      s4_prompt_i_r;
  prompt_t                      s4_prompt_q_r;
  wide_t                        s4_interval_r [NUM_SUMS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r  <= 1'b0;
      s4_search_r <= 1'b0;
    end else begin
      s4_valid_r  <= s3_valid_r;
      s4_search_r <= s3_search_r;
    end
    s4_dump_r <= s3_dump_r;
    s4_pair_r <= s3_pair_r;
    s4_state_r <= s3_state_r;
    s4_interval_r <= interval_wide;
    for (int k = 0; k < NUM_SUMS; k++) begin
      if (block_close) begin
        s4_state_r.block[k] <= '0;
      end
    end
    s4_state_r.closed <= closed_next;
    s4_state_r.samples <= samples_sum[ISAMP_W] ? ISAMP_W'(SAMPLES_MAX) : samples_sum[ISAMP_W-1:0];
    s4_state_r.periods <= (32'(s3_state_r.periods) == PERIODS_MAX) ?
        s3_state_r.periods : s3_state_r.periods + 1'b1;
    s4_sat_r <= s3_sat_r;
    s4_product_r <= product;
    s4_prompt_i_r <= s3_prompt_i_r;
    s4_prompt_q_r <= s3_prompt_q_r;
  end

  // Clamp the interval sums a stage after their add, to keep the 40-bit add (at ACC_WIDTH 32)
  // and its clamp out of one stage.
  sum_t                interval_sum     [NUM_SUMS];
  logic [NUM_SUMS-1:0] interval_clamped;

  always_comb begin
    for (int k = 0; k < NUM_SUMS; k++) begin
      interval_sum[k] = sat_sum(s4_interval_r[k], interval_clamped[k]);
    end
  end

  logic signed [TERM_WIDTH-1:0] cross_term;
  logic signed [TERM_WIDTH-1:0] dot_term;

  assign cross_term = TERM_WIDTH'(s4_product_r[0]) - TERM_WIDTH'(s4_product_r[1]);
  assign dot_term   = TERM_WIDTH'(s4_product_r[2]) + TERM_WIDTH'(s4_product_r[3]);

  // STAGE 5: FLL SUMS
  logic                         s5_valid_r;
  logic                         s5_search_r;
  dump_head_t                   s5_dump_r;
  logic                         s5_pair_r;
  state_t                       s5_state_r;
  logic                         s5_sat_r;
  logic signed [TERM_WIDTH-1:0] s5_cross_r;
  logic signed [TERM_WIDTH-1:0] s5_dot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s5_valid_r  <= 1'b0;
      s5_search_r <= 1'b0;
    end else begin
      s5_valid_r  <= s4_valid_r;
      s5_search_r <= s4_search_r;
    end
    s5_dump_r  <= s4_dump_r;
    s5_pair_r  <= s4_pair_r;
    s5_state_r <= s4_state_r;
    for (int k = 0; k < NUM_SUMS; k++) begin
      s5_state_r.interval[k] <= interval_sum[k];
    end
    s5_state_r.prev_i <= s4_prompt_i_r;
    s5_state_r.prev_q <= s4_prompt_q_r;
    s5_state_r.prev_gen <= s4_dump_r.gen;
    s5_state_r.prev_seq <= s4_dump_r.seq;
    s5_state_r.prev_edge <= (s4_dump_r.flags.block_end || s4_dump_r.flags.interval_end) &&
        s4_dump_r.frame.period != '0;
    s5_state_r.prev_stepped <= s4_dump_r.flags.stepped;
    s5_sat_r <= s4_sat_r || |interval_clamped;
    s5_cross_r <= cross_term;
    s5_dot_r <= dot_term;
  end

  logic signed [BSUM_W-1:0] cross_sum;
  logic signed [BSUM_W-1:0] dot_sum;
  logic                     cross_clamped;
  logic                     dot_clamped;

  always_comb begin
    cross_sum = s5_state_r.fll_cross;
    dot_sum = s5_state_r.fll_dot;
    cross_clamped = 1'b0;
    dot_clamped = 1'b0;
    if (s5_pair_r) begin
      cross_sum =
          sat_fll((BSUM_W + 1)'(s5_state_r.fll_cross) + (BSUM_W + 1)'(s5_cross_r), cross_clamped);
      dot_sum = sat_fll((BSUM_W + 1)'(s5_state_r.fll_dot) + (BSUM_W + 1)'(s5_dot_r), dot_clamped);
    end
  end

  // STAGE 6: WRITE-BACK AND ITEM
  logic s6_valid_r;
  logic s6_search_r;
  dump_head_t s6_dump_r;
  state_t s6_state_r;
  logic s6_sat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s6_valid_r  <= 1'b0;
      s6_search_r <= 1'b0;
    end else begin
      s6_valid_r  <= s5_valid_r;
      s6_search_r <= s5_search_r;
    end
    s6_dump_r            <= s5_dump_r;
    s6_state_r           <= s5_state_r;
    s6_state_r.fll_cross <= cross_sum;
    s6_state_r.fll_dot   <= dot_sum;
    s6_sat_r             <= s5_sat_r || cross_clamped || dot_clamped;
  end

  logic  interval_end;
  item_t item;
  logic  item_in_ready;
  logic  item_push;
  item_t item_in;
  logic  search_item_valid;
  item_t search_item;
  logic  search_item_ready;

  assign interval_end = s6_dump_r.flags.interval_end;

  // After a dropped interval end the report reaches into the lost interval, so the age can pass K.
  seq_t                  load_distance;
  logic [LOAD_AGE_W-1:0] load_age;

  assign load_distance = s6_dump_r.seq - s6_dump_r.load.seq;
  assign load_age = (load_distance > seq_t'(LOAD_AGE_MAX)) ? LOAD_AGE_W'(LOAD_AGE_MAX) :
      load_distance[LOAD_AGE_W-1:0];

  // The period's sample count has been added in stage 3.
  logic unused_samples;
  assign unused_samples = ^s6_dump_r.samples;

  always_comb begin
    state_wr = s6_state_r;
    state_wr.sat = s6_sat_r;
    if (interval_end) begin
      state_wr.interval  = '0;
      state_wr.fll_cross = '0;
      state_wr.fll_dot   = '0;
      state_wr.samples   = '0;
      state_wr.periods   = '0;
      state_wr.closed    = '0;
      state_wr.sat       = 1'b0;
    end

    item            = '0;
    item.channel    = s6_dump_r.channel;
    item.gen        = s6_dump_r.gen;
    item.kind       = interval_end ? ITEM_UPDATE : ITEM_EPOCH;
    item.dflags     = s6_dump_r.flags;
    item.seq        = s6_dump_r.seq;
    item.epoch_time = s6_dump_r.epoch_time;
    item.frame      = s6_dump_r.frame;
    item.car_freq   = s6_dump_r.car_freq;
    item.code_rate  = s6_dump_r.code_rate;
    item.car_phase  = s6_dump_r.car_phase;
    item.code_frac  = s6_dump_r.code_frac;
    if (interval_end) begin
      item.iflags.sum_sat     = s6_sat_r;
      item.iflags.step_loaded = s6_dump_r.load.valid && s6_dump_r.load.first;
      item.iflags.set_loaded  = s6_dump_r.load.valid;
      item.load_age           = s6_dump_r.load.valid ? load_age : '0;
      item.samples            = s6_state_r.samples;
      item.periods            = s6_state_r.periods;
      item.fll_cross          = s6_state_r.fll_cross;
      item.fll_dot            = s6_state_r.fll_dot;
      for (int c = 0; c < NUM_CORR; c++) begin
        item.sums[c].i = BSUM_W'(s6_state_r.interval[2*c]);
        item.sums[c].q = BSUM_W'(s6_state_r.interval[2*c+1]);
      end
    end
  end

  assign state_wr_en      = s6_valid_r;
  assign state_wr_channel = s6_dump_r.channel;

  // TRANSITION SEARCH
  // A search item waits in the search unit, and no dump is taken until it has
  // gone, so items stay in dump order.
  if (MAX_M > 1) begin : g_search
    logic [NUM_SUMS-1:0][SUM_WIDTH-1:0] record_sums;

    always_comb begin
      for (int k = 0; k < NUM_SUMS; k++) begin
        record_sums[k] = s3_state_r.block[k];
      end
    end

    yf_integ_search #(
        .ACC_WIDTH(ACC_WIDTH),
        .MAX_M    (MAX_M)
    ) u_search (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_wr_en        (s3_valid_r && keep_block),
        .i_wr_block     (s3_state_r.closed),
        .i_wr_channel   (s3_dump_r.channel),
        .i_wr_sums      (record_sums),
        .i_start        (search_take),
        .i_start_channel(i_dump.channel),
        .i_load         (s1_search_r),
        .i_blocks       (s1_state.closed + 1'b1),
        .i_hand_valid   (s4_search_r),
        .i_hand_i       (interval_sum[2*CORR_P]),
        .i_hand_q       (interval_sum[2*CORR_P+1]),
        .i_head_valid   (s6_search_r),
        .i_head         (item),
        .o_busy         (search_busy),
        .o_item_valid   (search_item_valid),
        .o_item         (search_item),
        .i_item_ready   (search_item_ready)
    );
  end else begin : g_no_search
    logic unused_search;
    assign unused_search     = ^{search_take, s4_search_r, search_item_ready};
    assign search_busy       = 1'b0;
    assign search_item_valid = 1'b0;
    assign search_item       = '0;
  end

  assign item_push         = (s6_valid_r && !s6_search_r) || search_item_valid;
  assign item_in           = search_item_valid ? search_item : item;
  assign search_item_ready = item_in_ready;

  yf_fifo #(
      .DEPTH(ITEM_DEPTH),
      .WIDTH($bits(item_t))
  ) u_items (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_in_valid(item_push),
      .o_in_ready(item_in_ready),
      .i_in_data(item_in),
      .o_out_valid(o_item_valid),
      .i_out_ready(i_item_ready),
      .o_out_data(o_item),
      .o_count(item_count)
  );

  // PIPELINE OCCUPANCY
  assign stage_valid = {s6_valid_r, s5_valid_r, s4_valid_r, s3_valid_r, s2_valid_r, s1_valid_r};
  assign stage_channel[0] = i_dump.channel;
  assign stage_channel[1] = s1_dump_r.channel;
  assign stage_channel[2] = s2_dump_r.channel;
  assign stage_channel[3] = s3_dump_r.channel;
  assign stage_channel[4] = s4_dump_r.channel;
  assign stage_channel[5] = s5_dump_r.channel;
  assign stage_channel[6] = s6_dump_r.channel;

  // RAW DUMP RECORDS
  logic rec_pop;

  yf_integ_raw #(
      .DEPTH(REC_DEPTH)
  ) u_raw (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (s1_valid_r && prm.raw),
      .i_dump     (s1_dump_r),
      .o_count    (rec_count),
      .o_rec_valid(o_rec_valid),
      .o_rec      (o_rec),
      .i_rec_ready(i_rec_ready),
      .o_pop      (rec_pop)
  );

  // REGISTERS
  yf_integ_regs u_regs (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_reg(i_reg),
      .o_reg_rdata(o_reg_rdata),
      .i_dump(dump_take),
      .i_update(s6_valid_r && interval_end),
      .i_record(rec_pop),
      .i_sum_sat    (item_push && item_in_ready && item_in.kind == ITEM_UPDATE &&
                     item_in.iflags.sum_sat),
      .i_dump_wait(i_dump_valid && !o_dump_ready),
      .i_record_wait(o_rec_valid && !i_rec_ready)
  );

  // ASSERTIONS
`ifndef FORMAL
  // Bookkeeping for the checks only: an arrival number per dump, and the
  // channels whose state word has a write still to come.
  logic [      31:0] taken_r;
  logic [      31:0] written_r;
  logic [      31:0] tag_r       [STAGES+1];
  logic [NUM_CH-1:0] in_flight_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r     <= '0;
      written_r   <= '0;
      in_flight_r <= '0;
    end else begin
      if (dump_take) taken_r <= taken_r + 1'b1;
      if (s6_valid_r) written_r <= written_r + 1'b1;
      for (int c = 0; c < NUM_CH; c++) begin
        if (dump_take && i_dump.channel == CH_W'(c)) in_flight_r[c] <= 1'b1;
        else if (s6_valid_r && s6_dump_r.channel == CH_W'(c)) in_flight_r[c] <= 1'b0;
      end
    end
    tag_r[1] <= taken_r;
    for (int s = 2; s <= STAGES; s++) tag_r[s] <= tag_r[s-1];
  end

  // One item per dump: every dump taken reaches write-back exactly once, in order.
  a_item_per_dump :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) taken_r - written_r == 32'($countones(
      stage_valid
  )));

  a_items_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s6_valid_r |-> tag_r[STAGES] == written_r);

  a_item_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s6_valid_r && !s6_search_r |-> item_in_ready);

  // The search decided at the take is the one the stored state asks for.
  a_search_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid_r |-> s1_search_r == (s1_dump_r.flags.interval_end && !open_interval &&
                                   state_rd.closed != '0));

  a_search_on_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_search_r |-> prm.data);

  a_closed_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_wr_en |-> 32'(state_wr.closed) < MAX_M);

  a_one_search :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) search_busy |-> !dump_take);

  a_search_item_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) search_item_valid |-> !s6_valid_r);

  a_search_holds_input :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) search_take |=> search_busy);

  // No read of a state word whose write is still to come.
  a_no_rmw_hazard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dump_take |-> !in_flight_r[i_dump.channel]);

  a_dump_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dump_valid && !o_dump_ready |=> i_dump_valid && $stable(
      i_dump
  ));

  a_item_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_item_valid && !i_item_ready |=> o_item_valid && $stable(
      o_item
  ));

  a_max_m :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dump_take |-> 32'(i_dump.frame.block) < MAX_M);

`ifndef SYNTHESIS
  yf_delay_check #(
      .CYCLES(STAGES)
  ) u_write_follows_read (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_cause (dump_take),
      .i_effect(state_wr_en)
  );
`endif
`endif

endmodule
