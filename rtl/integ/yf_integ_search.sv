// Bit-transition search over the stored blocks of a data-channel interval.
module yf_integ_search
  import yf_pkg::*;
  import yf_integ_pkg::*;
#(
    parameter  int unsigned ACC_WIDTH = 24,
    parameter  int unsigned MAX_M     = 5,
    localparam int unsigned SUM_WIDTH = ACC_WIDTH + 7,
    localparam int unsigned NUM_SUMS  = 2 * NUM_CORR
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_wr_en,  // block close, stage 3
    input logic [CLOSED_W-1:0] i_wr_block,
    input ch_t i_wr_channel,
    input logic [NUM_SUMS-1:0][SUM_WIDTH-1:0] i_wr_sums,
    input logic i_start,  // search dump taken
    input ch_t i_start_channel,
    input logic i_load,  // stage 1 of the search dump
    input logic [CLOSED_W-1:0] i_blocks,
    input logic i_hand_valid,  // stage 4
    input logic signed [SUM_WIDTH-1:0] i_hand_i,
    input logic signed [SUM_WIDTH-1:0] i_hand_q,
    input logic i_head_valid,  // stage 6
    input item_t i_head,
    output logic o_busy,
    output logic o_item_valid,
    output item_t o_item,
    input logic i_item_ready
);

  localparam int unsigned RECORDS = MAX_M - 1;  // the last block stays in the interval sum
  localparam int unsigned RECORD_W = NUM_SUMS * SUM_WIDTH;
  localparam int unsigned PAIRS = 2;  // record prompt sums are added in two pairs
  localparam int unsigned SIGNED_W = SUM_WIDTH + 3;  // a signed sum of up to five blocks
  localparam int unsigned MAG_W = SUM_WIDTH + 2;
  localparam int unsigned LOW_W = SIGNED_W / 2;  // the signed sums are added in two halves
  localparam int unsigned HIGH_W = SIGNED_W - LOW_W;
  localparam int unsigned LIMB_W = 16;
  localparam int unsigned LIMBS = 3;
  localparam int unsigned CHUNK_W = 32;
  localparam int unsigned COLUMN_W = CHUNK_W + 3;  // six chunk slices
  localparam int unsigned CARRY_W = CHUNK_W + 4;
  localparam int unsigned ROW_W = 2 * LIMBS * LIMB_W;
  localparam int unsigned HYP_W = 4;
  localparam int unsigned P_I = 2 * CORR_P;
  localparam int unsigned P_Q = 2 * CORR_P + 1;

  if (MAX_M < 2 || MAX_M > 5 || MAG_W > LIMBS * LIMB_W) begin : g_size_check
    $error("yf_integ_search takes MAX_M 2 to 5 and sums of at most %0d bits", LIMBS * LIMB_W - 3);
  end

  typedef logic signed [SUM_WIDTH-1:0] sum_t;
  typedef logic signed [SIGNED_W-1:0] signed_t;
  typedef logic [LIMBS*LIMB_W-1:0] mag_t;
  typedef logic [2*LIMB_W-1:0] product_t;

  // Partial products of one square, a0 to a2 being the 16-bit limbs of the magnitude.
  typedef struct packed {
    product_t p00;
    product_t p11;
    product_t p22;
    product_t p01;
    product_t p02;
    product_t p12;
  } square_pp_t;

  function automatic sum_t sat_sum(logic signed [SUM_WIDTH:0] value);
    if (value[SUM_WIDTH] == value[SUM_WIDTH-1]) return value[SUM_WIDTH-1:0];
    return value[SUM_WIDTH] ? {1'b1, {(SUM_WIDTH - 1) {1'b0}}} : {1'b0, {(SUM_WIDTH - 1) {1'b1}}};
  endfunction

  function automatic logic clamps(logic signed [SUM_WIDTH:0] value);
    return value[SUM_WIDTH] != value[SUM_WIDTH-1];
  endfunction

  // SPLIT SUMS
  // A signed sum is held as (high + carry) * 2^LOW_W + low, so that no add is wider than a
  // half. The carry of the low half goes into the next high add.
  typedef struct packed {
    logic signed [HIGH_W-1:0] high;
    logic                     carry;
    logic [LOW_W-1:0]         low;
  } split_t;

  function automatic split_t split_of(signed_t value);
    return '{high: value[SIGNED_W-1:LOW_W], carry: 1'b0, low: value[LOW_W-1:0]};
  endfunction

  function automatic split_t split_add(split_t left, split_t right);
    logic [LOW_W:0] low;
    low = {1'b0, left.low} + {1'b0, right.low};
    return
    '{
        high: left.high + right.high + HIGH_W'(left.carry) + HIGH_W'(right.carry),
        carry: low[LOW_W],
        low: low[LOW_W-1:0]
    }
    ;
  endfunction

  // Adds or subtracts, subtracting as the complement plus one.
  function automatic split_t split_step(split_t left, signed_t step, logic add);
    signed_t operand;
    logic [LOW_W:0] low;
    operand = add ? step : ~step;
    low = {1'b0, left.low} + {1'b0, operand[LOW_W-1:0]} + (LOW_W + 1)'(!add);
    return
    '{
        high: left.high + operand[SIGNED_W-1:LOW_W] + HIGH_W'(left.carry),
        carry: low[LOW_W],
        low: low[LOW_W-1:0]
    }
    ;
  endfunction

  function automatic signed_t split_value(split_t value);
    return {value.high + HIGH_W'(value.carry), value.low};
  endfunction

  // The magnitude is the ones' complement plus the sign, added in halves. No sum of five
  // blocks reaches 2^(W+2), so the magnitude drops the sign bit.
  function automatic split_t magnitude_low(signed_t value);
    logic sign;
    logic [LOW_W:0] low;
    sign = value[SIGNED_W-1];
    low  = {1'b0, value[LOW_W-1:0] ^ {LOW_W{sign}}} + (LOW_W + 1)'(sign);
    return
    '{high: value[SIGNED_W-1:LOW_W] ^ {HIGH_W{sign}}, carry: low[LOW_W], low: low[LOW_W-1:0]}
    ;
  endfunction

  function automatic mag_t magnitude(split_t value);
    logic [MAG_W-1:0] positive;
    positive = MAG_W'(split_value(value));
    return mag_t'(positive);
  endfunction

  function automatic product_t limb_product(mag_t value, int unsigned a, int unsigned b);
    return {16'd0, value[a*LIMB_W+:LIMB_W]} * {16'd0, value[b*LIMB_W+:LIMB_W]};
  endfunction

  function automatic square_pp_t square_products(mag_t value);
    square_pp_t pp;
    pp.p00 = limb_product(value, 0, 0);
    pp.p11 = limb_product(value, 1, 1);
    pp.p22 = limb_product(value, 2, 2);
    pp.p01 = limb_product(value, 0, 1);
    pp.p02 = limb_product(value, 0, 2);
    pp.p12 = limb_product(value, 1, 2);
    return pp;
  endfunction

  // The square is {p22, p11, p00} + {p12, p01} << 17 + p02 << 33, three rows
  // whose first two are plain concatenations.
  function automatic logic [3*ROW_W-1:0] square_rows(square_pp_t pp);
    logic [ROW_W-1:0] row_a;
    logic [ROW_W-1:0] row_b;
    logic [ROW_W-1:0] row_c;
    row_a = {pp.p22, pp.p11, pp.p00};
    row_b = ROW_W'({pp.p12, pp.p01}) << (LIMB_W + 1);
    row_c = ROW_W'(pp.p02) << (2 * LIMB_W + 1);
    return {row_c, row_b, row_a};
  endfunction

  // CONTROL
  logic                 busy_r;
  ch_t                  channel_r;
  logic  [CLOSED_W-1:0] blocks_r;
  logic  [   HYP_W-1:0] last_r;  // last walk index, 2^(m-1) - 1
  item_t                head_r;
  logic                 item_push;

  assign item_push = o_item_valid && i_item_ready;
  assign o_busy    = busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else if (i_start) begin
      busy_r <= 1'b1;
    end else if (item_push) begin
      busy_r <= 1'b0;
    end
    if (i_start) begin
      channel_r <= i_start_channel;
    end
    if (i_load) begin
      blocks_r <= i_blocks;
      last_r   <= HYP_W'((1 << (i_blocks - 1'b1)) - 1);
    end
    if (i_head_valid) begin
      head_r <= i_head;
    end
  end

  // BLOCK RECORDS
  // One RAM per block slot, so that every record of a channel is read in one cycle.
  logic                combine_read[RECORDS];
  logic [RECORD_W-1:0] record_rd   [RECORDS];

  for (genvar k = 0; k < RECORDS; k++) begin : g_record
    yf_ram_1r1w #(
        .DEPTH(MAX_CHANNELS),
        .WIDTH(RECORD_W)
    ) u_ram (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_rd_en(i_start || combine_read[k]),
        .i_rd_addr(i_start ? i_start_channel : channel_r),
        .o_rd_data(record_rd[k]),
        .i_wr_en(i_wr_en && 32'(i_wr_block) == k),
        .i_wr_addr(i_wr_channel),
        .i_wr_data(i_wr_sums)
    );
  end

  function automatic sum_t record_sum(logic [RECORD_W-1:0] record, int unsigned index);
    return record[index*SUM_WIDTH+:SUM_WIDTH];
  endfunction

  // PROMPT SUMS
  // Slots from m - 1 on read as zero, and slot m - 1 takes the block in hand at stage 4.
  sum_t   prompt_i_r  [MAX_M];
  sum_t   prompt_q_r  [MAX_M];
  split_t pair_i_r    [PAIRS];
  split_t pair_q_r    [PAIRS];
  split_t records_i_r;
  split_t records_q_r;
  split_t pair_i      [PAIRS];
  split_t pair_q      [PAIRS];

  // Hypothesis 0 adds every block, the record slots in stages 2 and 3.
  always_comb begin
    for (int p = 0; p < PAIRS; p++) begin
      pair_i[p] = '0;
      pair_q[p] = '0;
      for (int k = 2 * p; k < 2 * p + 2; k++) begin
        if (k < RECORDS) begin
          pair_i[p] = split_add(pair_i[p], split_of(SIGNED_W'(prompt_i_r[k])));
          pair_q[p] = split_add(pair_q[p], split_of(SIGNED_W'(prompt_q_r[k])));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      for (int k = 0; k < MAX_M; k++) begin
        prompt_i_r[k] <= '0;
        prompt_q_r[k] <= '0;
        if (k < RECORDS && 32'(k) + 1 < 32'(i_blocks)) begin
          prompt_i_r[k] <= record_sum(record_rd[k], P_I);
          prompt_q_r[k] <= record_sum(record_rd[k], P_Q);
        end
      end
    end
    for (int k = 0; k < MAX_M; k++) begin
      if (i_hand_valid && 32'(k) + 1 == 32'(blocks_r)) begin
        prompt_i_r[k] <= i_hand_i;
        prompt_q_r[k] <= i_hand_q;
      end
    end
    pair_i_r    <= pair_i;
    pair_q_r    <= pair_q;
    records_i_r <= split_add(pair_i_r[0], pair_i_r[1]);
    records_q_r <= split_add(pair_q_r[0], pair_q_r[1]);
  end

  // HYPOTHESIS WALK
  // Hypotheses go in Gray-code order, so each step flips one block sign
  // and the sums change by twice that block's prompt sum.
  logic                walk_valid_r;
  logic    [HYP_W-1:0] walk_index_r;
  logic    [HYP_W-1:0] walk_hyp_r;
  split_t              walk_i_r;
  split_t              walk_q_r;
  logic                walk_last;
  logic    [HYP_W-1:0] next_index;
  logic    [      1:0] flip_bit;
  signed_t             step_i;
  signed_t             step_q;

  always_comb begin
    walk_last  = walk_index_r == last_r;
    next_index = walk_index_r + 1'b1;
    flip_bit   = '0;
    for (int b = HYP_W - 1; b >= 0; b--) begin
      if (next_index[b]) flip_bit = 2'(b);
    end
    step_i = '0;
    step_q = '0;
    for (int k = 1; k < MAX_M; k++) begin
      if (32'(k) == 32'(flip_bit) + 1) begin
        step_i = SIGNED_W'(prompt_i_r[k]) <<< 1;
        step_q = SIGNED_W'(prompt_q_r[k]) <<< 1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_valid_r <= 1'b0;
    end else if (i_hand_valid) begin
      walk_valid_r <= 1'b1;
    end else if (walk_valid_r && walk_last) begin
      walk_valid_r <= 1'b0;
    end
    if (i_hand_valid) begin
      walk_index_r <= '0;
      walk_hyp_r   <= '0;
      walk_i_r     <= split_add(records_i_r, split_of(SIGNED_W'(i_hand_i)));
      walk_q_r     <= split_add(records_q_r, split_of(SIGNED_W'(i_hand_q)));
    end else if (walk_valid_r && !walk_last) begin
      walk_index_r         <= next_index;
      walk_hyp_r[flip_bit] <= !walk_hyp_r[flip_bit];
      walk_i_r             <= split_step(walk_i_r, step_i, walk_hyp_r[flip_bit]);
      walk_q_r             <= split_step(walk_q_r, step_q, walk_hyp_r[flip_bit]);
    end
  end

  // POWER PIPELINE
  // Stage R resolves the walk's carries, A and M take magnitudes in halves, B forms the 16x16 partial products, C reduces
  // the six rows of the two squares in 32-bit chunks (six slices each, less
  // than one 16x16 reduction), and D and E pass the chunk carries up, so no
  // carry chain in these stages is longer than 36 bits.
  logic                r_valid_r;
  logic                r_last_r;
  logic    [HYP_W-1:0] r_hyp_r;
  signed_t             r_i_r;
  signed_t             r_q_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
    end else begin
      r_valid_r <= walk_valid_r;
    end
    r_last_r <= walk_last;
    r_hyp_r  <= walk_hyp_r;
    r_i_r    <= split_value(walk_i_r);
    r_q_r    <= split_value(walk_q_r);
  end

  logic               a_valid_r;
  logic               a_last_r;
  logic   [HYP_W-1:0] a_hyp_r;
  split_t             a_half_i_r;
  split_t             a_half_q_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
    end else begin
      a_valid_r <= r_valid_r;
    end
    a_last_r   <= r_last_r;
    a_hyp_r    <= r_hyp_r;
    a_half_i_r <= magnitude_low(r_i_r);
    a_half_q_r <= magnitude_low(r_q_r);
  end

  logic             m_valid_r;
  logic             m_last_r;
  logic [HYP_W-1:0] m_hyp_r;
  mag_t             m_mag_i_r;
  mag_t             m_mag_q_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m_valid_r <= 1'b0;
    end else begin
      m_valid_r <= a_valid_r;
    end
    m_last_r  <= a_last_r;
    m_hyp_r   <= a_hyp_r;
    m_mag_i_r <= magnitude(a_half_i_r);
    m_mag_q_r <= magnitude(a_half_q_r);
  end

  logic                   b_valid_r;
  logic                   b_last_r;
  logic       [HYP_W-1:0] b_hyp_r;
  square_pp_t             b_pp_i_r;
  square_pp_t             b_pp_q_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= m_valid_r;
    end
    b_last_r <= m_last_r;
    b_hyp_r  <= m_hyp_r;
    b_pp_i_r <= square_products(m_mag_i_r);
    b_pp_q_r <= square_products(m_mag_q_r);
  end

  logic [ 6*ROW_W-1:0] rows;
  logic [COLUMN_W-1:0] column[LIMBS];

  always_comb begin
    rows = {square_rows(b_pp_q_r), square_rows(b_pp_i_r)};
    for (int c = 0; c < LIMBS; c++) begin
      column[c] = '0;
      for (int r = 0; r < 6; r++) begin
        column[c] = column[c] + COLUMN_W'(rows[r*ROW_W+c*CHUNK_W+:CHUNK_W]);
      end
    end
  end

  logic                c_valid_r;
  logic                c_last_r;
  logic [   HYP_W-1:0] c_hyp_r;
  logic [COLUMN_W-1:0] c_column_r[LIMBS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_valid_r <= 1'b0;
    end else begin
      c_valid_r <= b_valid_r;
    end
    c_last_r   <= b_last_r;
    c_hyp_r    <= b_hyp_r;
    c_column_r <= column;
  end

  logic                d_valid_r;
  logic                d_last_r;
  logic [   HYP_W-1:0] d_hyp_r;
  logic [ CHUNK_W-1:0] d_low_r;
  logic [ CARRY_W-1:0] d_middle_r;
  logic [COLUMN_W-1:0] d_high_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r <= 1'b0;
    end else begin
      d_valid_r <= c_valid_r;
    end
    d_last_r   <= c_last_r;
    d_hyp_r    <= c_hyp_r;
    d_low_r    <= c_column_r[0][CHUNK_W-1:0];
    d_middle_r <= CARRY_W'(c_column_r[1]) + CARRY_W'(c_column_r[0][COLUMN_W-1:CHUNK_W]);
    d_high_r   <= c_column_r[2];
  end

  logic               e_valid_r;
  logic               e_last_r;
  logic [  HYP_W-1:0] e_hyp_r;
  logic [CHUNK_W-1:0] e_low_r;
  logic [CHUNK_W-1:0] e_middle_r;
  logic [CARRY_W-1:0] e_high_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e_valid_r <= 1'b0;
    end else begin
      e_valid_r <= d_valid_r;
    end
    e_last_r   <= d_last_r;
    e_hyp_r    <= d_hyp_r;
    e_low_r    <= d_low_r;
    e_middle_r <= d_middle_r[CHUNK_W-1:0];
    e_high_r   <= CARRY_W'(d_high_r) + CARRY_W'(d_middle_r[CARRY_W-1:CHUNK_W]);
  end

  // BEST HYPOTHESIS
  // The chunks are compared side by side. Gray order visits the hypotheses out
  // of order, so an equal power wins when its hypothesis is lower.
  logic               best_valid_r;
  logic [  HYP_W-1:0] best_hyp_r;
  logic [CHUNK_W-1:0] best_low_r;
  logic [CHUNK_W-1:0] best_middle_r;
  logic [CARRY_W-1:0] best_high_r;
  logic               greater;
  logic               equal;
  logic               take_best;

  always_comb begin
    greater = e_high_r > best_high_r ||
              (e_high_r == best_high_r && e_middle_r > best_middle_r) ||
              (e_high_r == best_high_r && e_middle_r == best_middle_r && e_low_r > best_low_r);
    equal = e_high_r == best_high_r && e_middle_r == best_middle_r && e_low_r == best_low_r;
    take_best = e_valid_r && (!best_valid_r || greater || (equal && e_hyp_r < best_hyp_r));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      best_valid_r <= 1'b0;
    end else if (i_start) begin
      best_valid_r <= 1'b0;
    end else if (take_best) begin
      best_valid_r <= 1'b1;
    end
    if (take_best) begin
      best_hyp_r    <= e_hyp_r;
      best_low_r    <= e_low_r;
      best_middle_r <= e_middle_r;
      best_high_r   <= e_high_r;
    end
  end

  // COMBINE
  // Block 0 keeps its sign, so it is taken while the last hypothesis is still
  // in the compare stage. Each record is read in the step before its own.
  logic                       combine_first;
  logic                       combine_valid_r;
  logic        [CLOSED_W-1:0] combine_block_r;  // block of this step, from 1
  logic                       combine_last;
  logic                       done_r;
  logic                       clamped_r;  // a signed addition of the combine clamped
  sum_t                       acc_r                                                  [NUM_SUMS];
  sum_t                       block_sums                                             [NUM_SUMS];
  logic                       block_sign;
  logic signed [ SUM_WIDTH:0] combine_sums                                           [NUM_SUMS];
  logic        [NUM_SUMS-1:0] combine_clamps;

  assign combine_first = e_valid_r && e_last_r;
  assign combine_last  = combine_block_r + 1'b1 == blocks_r;

  for (genvar k = 0; k < RECORDS; k++) begin : g_combine_read
    if (k == 0) begin : g_first
      assign combine_read[k] = d_valid_r && d_last_r;
    end else if (k == 1) begin : g_second
      assign combine_read[k] = combine_first && 32'(blocks_r) > k + 1;
    end else begin : g_next
      assign combine_read[k] = combine_valid_r && 32'(combine_block_r) + 1 == k &&
                               32'(blocks_r) > k + 1;
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SUMS; s++) begin
      block_sums[s] = (s % 2 == 0) ? head_r.sums[s/2].i[SUM_WIDTH-1:0] :
                                     head_r.sums[s/2].q[SUM_WIDTH-1:0];
    end
    for (int k = 1; k < RECORDS; k++) begin
      if (32'(combine_block_r) == k && !combine_last) begin
        for (int s = 0; s < NUM_SUMS; s++) block_sums[s] = record_sum(record_rd[k], s);
      end
    end
    block_sign = best_hyp_r[2'(combine_block_r-1'b1)];
    for (int s = 0; s < NUM_SUMS; s++) begin
      combine_sums[s] = block_sign ? (SUM_WIDTH + 1)'(acc_r[s]) - (SUM_WIDTH + 1)'(block_sums[s]) :
                                     (SUM_WIDTH + 1)'(acc_r[s]) + (SUM_WIDTH + 1)'(block_sums[s]);
      combine_clamps[s] = clamps(combine_sums[s]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      combine_valid_r <= 1'b0;
      done_r          <= 1'b0;
      clamped_r       <= 1'b0;
    end else begin
      if (combine_first) begin
        clamped_r <= 1'b0;
      end else if (combine_valid_r && |combine_clamps) begin
        clamped_r <= 1'b1;
      end
      if (combine_first) begin
        combine_valid_r <= 1'b1;
      end else if (combine_valid_r && combine_last) begin
        combine_valid_r <= 1'b0;
      end
      if (combine_valid_r && combine_last) begin
        done_r <= 1'b1;
      end else if (item_push) begin
        done_r <= 1'b0;
      end
    end
    if (combine_first) begin
      combine_block_r <= CLOSED_W'(1);
    end else if (combine_valid_r) begin
      combine_block_r <= combine_block_r + 1'b1;
    end
    for (int s = 0; s < NUM_SUMS; s++) begin
      if (combine_first) begin
        acc_r[s] <= record_sum(record_rd[0], s);
      end else if (combine_valid_r) begin
        acc_r[s] <= sat_sum(combine_sums[s]);
      end
    end
  end

  // SIGN RULE AND ITEM
  // Clamps of the combine and of the negation join the dump steps' saturation flag.
  logic negated;
  logic negate_clamped;

  assign negated = acc_r[P_I][SUM_WIDTH-1];

  always_comb begin
    o_item = head_r;
    o_item.iflags.hypothesis = best_hyp_r;
    o_item.iflags.negated = negated;
    negate_clamped = 1'b0;
    for (int s = 0; s < NUM_SUMS; s++) begin
      sum_t value;
      value = negated ? sat_sum(-(SUM_WIDTH + 1)'(acc_r[s])) : acc_r[s];
      negate_clamped |= negated && clamps(-(SUM_WIDTH + 1)'(acc_r[s]));
      if (s % 2 == 0) begin
        o_item.sums[s/2].i = BSUM_W'(value);
      end else begin
        o_item.sums[s/2].q = BSUM_W'(value);
      end
    end
    o_item.iflags.sum_sat = head_r.iflags.sum_sat || clamped_r || negate_clamped;
  end

  assign o_item_valid = done_r;

  // ASSERTIONS
`ifndef FORMAL
  // The dump steps come in their stage order, one search at a time.
  a_one_search :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);

  a_load_follows_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |=> i_load);

  a_blocks_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load |-> 32'(i_blocks) >= 2 && 32'(i_blocks) <= MAX_M);

  a_hypothesis_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_valid_r |-> 32'(walk_hyp_r) < (1 << (blocks_r - 1'b1)) &&
                     32'(walk_index_r) < (1 << (blocks_r - 1'b1)));

  a_best_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    best_valid_r |-> 32'(best_hyp_r) < (1 << (blocks_r - 1'b1)));

  a_walk_only_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_valid_r || r_valid_r || a_valid_r || m_valid_r || combine_valid_r || done_r |-> busy_r);

  a_item_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_item_valid && !i_item_ready |=> o_item_valid && $stable(
      o_item
  ));

  a_record_write_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> 32'(i_wr_block) < RECORDS);

  // A channel's records are not written while its search reads them.
  a_no_record_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy_r && i_wr_en |-> i_wr_channel != channel_r);

`ifndef SYNTHESIS
  yf_delay_check #(
      .CYCLES(3)
  ) u_hand_follows_load (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_cause (i_load),
      .i_effect(i_hand_valid)
  );

  yf_delay_check #(
      .CYCLES(2)
  ) u_head_follows_hand (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_cause (i_hand_valid),
      .i_effect(i_head_valid)
  );
`endif
`endif

endmodule
