// Aiding set selection, entry Doppler, extrapolation and aiding terms of one composition.
module yf_composer_aid
  import yf_pkg::*;
  import yf_composer_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_valid,
    input  logic                          i_recompose,
    input  logic                          i_capture,
    input  logic        [AID_COUNT_W-1:0] i_count,       // 0 for an item that starts the channel
    input  logic        [AID_COUNT_W-1:0] i_noted,       // entries seen by an earlier composition
    input  aid_entry_t  [AID_ENTRIES-1:0] i_entries,     // oldest first
    input  aid_state_t                    i_state,
    input  rx_time_t                      i_epoch_time,
    input  logic        [           31:0] i_period,
    input  logic        [           31:0] i_scale,
    input  logic        [           31:0] i_acc_scale,
    output logic                          o_valid,
    output logic                          o_a_valid,
    output logic                          o_b_valid,
    output logic signed [     BASE_W-1:0] o_term_a,
    output logic signed [     BASE_W-1:0] o_term_b,
    output logic        [           31:0] o_rate_a,
    output logic        [           31:0] o_rate_b,
    output rx_time_t                      o_b_stamp,
    output logic        [AID_COUNT_W-1:0] o_noted,
    output logic        [AID_COUNT_W-1:0] o_late,
    output logic                          o_hidden,      // a visible entry arrived after E
    output aid_state_t                    o_state
);

  localparam int unsigned STAGES = AID_STAGES;
  localparam int unsigned SETS = 2;  // A in 0, B in 1

  typedef logic signed [AID_W-1:0] doppler_t;
  typedef logic signed [BASE_W-1:0] term_t;
  typedef logic signed [31:0] word_t;
  typedef logic signed [32:0] operand_t;
  typedef logic signed [65:0] product_t;

  // A time difference comes as its low word and its high part (sign and bits 63 to 32).
  function automatic logic above_lead(logic [32:0] high, logic [31:0] low);
    return !high[32] && (|high[31:0] || |low[31:7] || low[6:0] > 7'(AID_LEAD));
  endfunction

  function automatic logic [31:0] clamp_diff(logic [32:0] high, logic [31:0] low);
    if (high == {33{low[31]}}) begin
      return low;
    end
    return high[32] ? 32'h80000000 : 32'h7fffffff;
  endfunction

  function automatic logic [31:0] clamp32(logic signed [65:0] value);
    if (value > 66'sh7fffffff) begin
      return 32'h7fffffff;
    end else if (value < -66'sh80000000) begin
      return 32'h80000000;
    end
    return value[31:0];
  endfunction

  logic [STAGES-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  // TIME AND SELECTION STAGES
  typedef struct packed {
    logic                         first;
    logic signed [AID_W-1:0]      ref_in;
    logic [AID_COUNT_W-1:0]       count;
    logic [AID_COUNT_W-1:0]       noted;
    aid_entry_t [AID_ENTRIES-1:0] entries;
    logic                         recompose;
    rx_time_t                     stored_predicted;
    rx_time_t                     stored_epoch;
    rx_time_t                     epoch_time;
    logic [32:0]                  predicted_low;
    logic [31:0]                  scale;
    logic [31:0]                  acc_scale;
    rx_time_t                     predicted;
    rx_time_t                     epoch;
    logic [AID_ENTRIES-1:0][32:0] stamp_low;            // P - stamp, low half with borrow
    logic [AID_ENTRIES-1:0][32:0] arrival_low;
    logic [AID_ENTRIES-1:0][32:0] stamp_high;           // high half without the borrow
    logic [AID_ENTRIES-1:0][32:0] stamp_high_borrow;    // and with it
    logic [AID_ENTRIES-1:0][32:0] arrival_high;
    logic [AID_ENTRIES-1:0][32:0] arrival_high_borrow;
    logic [AID_ENTRIES-1:0][32:0] past_low;             // E - stamp
    logic [AID_ENTRIES-1:0][32:0] past_high;
    logic [AID_ENTRIES-1:0][32:0] past_high_borrow;
    logic [AID_ENTRIES-1:0][32:0] arrived_low;          // E - arrival
    logic [AID_ENTRIES-1:0][32:0] arrived_high;
    logic [AID_ENTRIES-1:0][32:0] arrived_high_borrow;
    logic [AID_ENTRIES-1:0]       stamp_lead;           // P - stamp > AID_LEAD
    logic [AID_ENTRIES-1:0]       arrival_lead;
    word_t [AID_ENTRIES-1:0]      stamp_dt;             // P - stamp, clamped to 32 bits
    logic [AID_ENTRIES-1:0]       past;                 // stamp at or before E
    logic [AID_ENTRIES-1:0]       arrived;              // arrival at or before E
  } select_t;

  select_t select_r  [1:4];
  select_t select_nxt[1:4];

  always_ff @(posedge i_clk) begin
    select_r <= select_nxt;
  end

  // STAGE 1: PREDICTED TIME LOW HALF AND REFERENCE
  // A first activation starts from a zero reference, so no stale Dr is kept.
  always_comb begin
    select_nxt[1]           = '0;
    select_nxt[1].recompose = i_recompose;
    select_nxt[1].first     = i_recompose ? i_state.first : i_capture || !i_state.aided;
    select_nxt[1].ref_in    = i_recompose ? i_state.ref_prev : i_state.ref_doppler;
    if (select_nxt[1].first) begin
      select_nxt[1].ref_in = '0;
    end
    select_nxt[1].count            = i_count;
    select_nxt[1].noted            = i_noted;
    select_nxt[1].entries          = i_entries;
    select_nxt[1].stored_predicted = i_state.predicted;
    select_nxt[1].stored_epoch     = i_state.epoch;
    select_nxt[1].epoch_time       = i_epoch_time;
    select_nxt[1].predicted_low    = 33'(i_epoch_time[31:0]) + 33'(i_period);
    select_nxt[1].scale            = i_scale;
    select_nxt[1].acc_scale        = i_acc_scale;
  end

  // STAGE 2: PREDICTED TIME HIGH HALF
  // A recomposition uses the times of the composition it repeats.
  always_comb begin
    select_nxt[2] = select_r[1];
    if (select_r[1].recompose) begin
      select_nxt[2].predicted = select_r[1].stored_predicted;
      select_nxt[2].epoch     = select_r[1].stored_epoch;
    end else begin
      select_nxt[2].predicted = {
        select_r[1].epoch_time[63:32] + 32'(select_r[1].predicted_low[32]),
        select_r[1].predicted_low[31:0]
      };
      select_nxt[2].epoch = select_r[1].epoch_time;
    end
  end

  // STAGE 3: TIME DIFFERENCES
  // Both high halves are formed beside the low half, and the borrow picks one in stage 4.
  always_comb begin
    select_nxt[3] = select_r[2];
    for (int index = 0; index < AID_ENTRIES; index++) begin
      select_nxt[3].stamp_low[index]           = 33'(select_r[2].predicted[31:0]) -
                                                 33'(select_r[2].entries[index].stamp[31:0]);
      select_nxt[3].arrival_low[index]         = 33'(select_r[2].predicted[31:0]) -
                                                 33'(select_r[2].entries[index].arrival[31:0]);
      select_nxt[3].stamp_high[index]          = 33'(select_r[2].predicted[63:32]) -
                                                 33'(select_r[2].entries[index].stamp[63:32]);
      select_nxt[3].stamp_high_borrow[index]   = 33'(select_r[2].predicted[63:32]) +
                                                 ~33'(select_r[2].entries[index].stamp[63:32]);
      select_nxt[3].arrival_high[index]        = 33'(select_r[2].predicted[63:32]) -
                                                 33'(select_r[2].entries[index].arrival[63:32]);
      select_nxt[3].arrival_high_borrow[index] = 33'(select_r[2].predicted[63:32]) +
                                                 ~33'(select_r[2].entries[index].arrival[63:32]);
      select_nxt[3].past_low[index]            = 33'(select_r[2].epoch[31:0]) -
                                                 33'(select_r[2].entries[index].stamp[31:0]);
      select_nxt[3].past_high[index]           = 33'(select_r[2].epoch[63:32]) -
                                                 33'(select_r[2].entries[index].stamp[63:32]);
      select_nxt[3].past_high_borrow[index]    = 33'(select_r[2].epoch[63:32]) +
                                                 ~33'(select_r[2].entries[index].stamp[63:32]);
      select_nxt[3].arrived_low[index]         = 33'(select_r[2].epoch[31:0]) -
                                                 33'(select_r[2].entries[index].arrival[31:0]);
      select_nxt[3].arrived_high[index]        = 33'(select_r[2].epoch[63:32]) -
                                                 33'(select_r[2].entries[index].arrival[63:32]);
      select_nxt[3].arrived_high_borrow[index] = 33'(select_r[2].epoch[63:32]) +
                                                 ~33'(select_r[2].entries[index].arrival[63:32]);
    end
  end

  // STAGE 4: LEAD AND CLAMP OF EACH ENTRY
  always_comb begin
    select_nxt[4] = select_r[3];
    for (int index = 0; index < AID_ENTRIES; index++) begin
      logic [32:0] stamp_high;
      logic [32:0] arrival_high;
      stamp_high = select_r[3].stamp_low[index][32] ? select_r[3].stamp_high_borrow[index] :
                                                      select_r[3].stamp_high[index];
      arrival_high = select_r[3].arrival_low[index][32] ? select_r[3].arrival_high_borrow[index] :
                                                          select_r[3].arrival_high[index];
      select_nxt[4].stamp_lead[index] = above_lead(stamp_high, select_r[3].stamp_low[index][31:0]);
      select_nxt[4].arrival_lead[index] =
          above_lead(arrival_high, select_r[3].arrival_low[index][31:0]);
      select_nxt[4].stamp_dt[index] = clamp_diff(stamp_high, select_r[3].stamp_low[index][31:0]);
      select_nxt[4].past[index] = select_r[3].past_low[index][32] ?
          !select_r[3].past_high_borrow[index][32] : !select_r[3].past_high[index][32];
      select_nxt[4].arrived[index] = select_r[3].arrived_low[index][32] ?
          !select_r[3].arrived_high_borrow[index][32] : !select_r[3].arrived_high[index][32];
    end
  end

  // DOPPLER STAGES
  typedef struct packed {
    logic                    first;
    logic signed [AID_W-1:0] ref_in;
    rx_time_t                predicted;
    rx_time_t                epoch;
    logic                    a_valid;
    logic                    b_valid;
    logic [AID_COUNT_W-1:0]  noted;
    logic [AID_COUNT_W-1:0]  late;
    logic                    hidden;
    rx_time_t                b_stamp;
    word_t [SETS-1:0]        range_rate;
    word_t [SETS-1:0]        range_acc;
    logic [31:0]             scale;
    logic [31:0]             acc_scale;
    word_t [SETS-1:0]        dt;
    doppler_t [SETS-1:0]     doppler0;     // D0
    logic [SETS-1:0][31:0]   rate;         // R
    doppler_t [SETS-1:0]     ramp;         // R * dt / 2^16
    logic [SETS-1:0][32:0]   doppler_low;
    doppler_t [SETS-1:0]     doppler;      // D at P
    logic signed [AID_W-1:0] ref_new;
    logic [SETS-1:0][32:0]   term_low;
    term_t [SETS-1:0]        term;
  } side_t;

  side_t side_r  [5:STAGES];
  side_t side_nxt[5:STAGES];

  always_ff @(posedge i_clk) begin
    side_r <= side_nxt;
  end

  for (genvar k = 6; k <= STAGES; k++) begin : g_side
    if (k != 11 && k < 16) begin : g_pass
      assign side_nxt[k] = side_r[k-1];
    end
  end

  // STAGE 5: SET SELECTION AND LATE COUNT
  // Arrivals are in queue order, so the seen entries are the first ones, and the entries that an
  // earlier composition saw are a count too. An item's own composition leaves out the entries that
  // arrived after its epoch, so its record does not depend on when the composer reached it. The
  // recomposition that follows sees them.
  logic [AID_ENTRIES-1:0] visible;
  logic [AID_ENTRIES-1:0] seen;
  logic [AID_ENTRIES-1:0] eligible;
  logic [AID_ENTRIES-1:0] late;
  logic [ AID_SLOT_W-1:0] a_index;
  logic [ AID_SLOT_W-1:0] b_index;
  logic [AID_COUNT_W-1:0] seen_count;
  logic [AID_COUNT_W-1:0] late_count;

  always_comb begin
    seen_count = '0;
    late_count = '0;
    for (int index = 0; index < AID_ENTRIES; index++) begin
      visible[index] = AID_COUNT_W'(index) < select_r[4].count && select_r[4].arrival_lead[index];
      seen[index] = visible[index] && (select_r[4].recompose || select_r[4].arrived[index]);
      eligible[index] = seen[index] && select_r[4].stamp_lead[index];
      late[index]     = seen[index] && AID_COUNT_W'(index) >= select_r[4].noted &&
                        select_r[4].past[index];
      if (seen[index]) begin
        seen_count = AID_COUNT_W'(index + 1);
      end
      late_count = late_count + AID_COUNT_W'(late[index]);
    end
    a_index = '0;
    for (int index = 0; index < AID_ENTRIES; index++) begin
      if (eligible[index]) begin
        a_index = AID_SLOT_W'(index);
      end
    end
    b_index = a_index + 1'b1;

    side_nxt[5] = '0;
    side_nxt[5].first = select_r[4].first;
    side_nxt[5].ref_in = select_r[4].ref_in;
    side_nxt[5].predicted = select_r[4].predicted;
    side_nxt[5].epoch = select_r[4].epoch;
    side_nxt[5].scale = select_r[4].scale;
    side_nxt[5].acc_scale = select_r[4].acc_scale;
    side_nxt[5].a_valid = |eligible;
    side_nxt[5].b_valid = |eligible && a_index != AID_SLOT_W'(AID_ENTRIES - 1) && seen[b_index];
    side_nxt[5].noted = (seen_count > select_r[4].noted) ? seen_count : select_r[4].noted;
    side_nxt[5].late = late_count;
    side_nxt[5].hidden = visible != seen;
    side_nxt[5].b_stamp = select_r[4].entries[b_index].stamp;
    side_nxt[5].range_rate[0] = select_r[4].entries[a_index].range_rate;
    side_nxt[5].range_rate[1] = select_r[4].entries[b_index].range_rate;
    side_nxt[5].range_acc[0] = select_r[4].entries[a_index].range_acc;
    side_nxt[5].range_acc[1] = select_r[4].entries[b_index].range_acc;
    side_nxt[5].dt[0] = select_r[4].stamp_dt[a_index];
    side_nxt[5].dt[1] = select_r[4].stamp_dt[b_index];
  end

  // STAGE 6: NEGATED RATE AND ACCELERATION
  operand_t [SETS-1:0] doppler_left_r;
  operand_t [SETS-1:0] rate_left_r;

  always_ff @(posedge i_clk) begin
    for (int set = 0; set < SETS; set++) begin
      doppler_left_r[set] <= -33'(side_r[5].range_rate[set]);
      rate_left_r[set]    <= -33'(side_r[5].range_acc[set]);
    end
  end

  // STAGES 7 TO 10: DOPPLER AND RATE PRODUCTS
  // STAGES 12 TO 15: RAMP PRODUCTS, R * dt
  product_t [SETS-1:0] doppler_product;
  product_t [SETS-1:0] rate_product;
  product_t [SETS-1:0] ramp_product;

  for (genvar set = 0; set < SETS; set++) begin : g_mul
    yf_composer_mul u_doppler (
        .i_clk    (i_clk),
        .i_left   (doppler_left_r[set]),
        .i_right  (33'(signed'({1'b0, side_r[6].scale}))),
        .o_product(doppler_product[set])
    );

    yf_composer_mul u_rate (
        .i_clk    (i_clk),
        .i_left   (rate_left_r[set]),
        .i_right  (33'(signed'({1'b0, side_r[6].acc_scale}))),
        .o_product(rate_product[set])
    );

    yf_composer_mul u_ramp (
        .i_clk    (i_clk),
        .i_left   (33'(signed'(side_r[11].rate[set]))),
        .i_right  (33'(side_r[11].dt[set])),
        .o_product(ramp_product[set])
    );
  end

  // STAGE 11: D0 AND THE RATE WORD
  always_comb begin
    side_nxt[11] = side_r[10];
    for (int set = 0; set < SETS; set++) begin
      side_nxt[11].doppler0[set] = AID_W'(doppler_product[set] >>> 17);
      side_nxt[11].rate[set]     = clamp32(rate_product[set] >>> 26);
    end
  end

  // STAGES 16 AND 17: EXTRAPOLATED DOPPLER
  always_comb begin
    side_nxt[16] = side_r[15];
    side_nxt[17] = side_r[16];
    for (int set = 0; set < SETS; set++) begin
      side_nxt[16].ramp[set] = AID_W'(ramp_product[set] >>> 16);
      side_nxt[16].doppler_low[set] = 33'(side_r[15].doppler0[set][31:0]) + 33'(side_nxt[16].ramp[set][31:0]);
      side_nxt[17].doppler[set] = {
        side_r[16].doppler0[set][AID_W-1:32] + side_r[16].ramp[set][AID_W-1:32] +
        (AID_W - 32)'(side_r[16].doppler_low[set][32]),
        side_r[16].doppler_low[set][31:0]
      };
    end
  end

  // STAGE 18: REFERENCE AND TERMS LOW HALF
  always_comb begin
    side_nxt[18] = side_r[17];
    side_nxt[18].ref_new = (side_r[17].first && side_r[17].a_valid) ? side_r[17].doppler[0] : side_r[17].ref_in;
    for (int set = 0; set < SETS; set++) begin
      side_nxt[18].term_low[set] = 33'(side_r[17].doppler[set][31:0]) - 33'(side_nxt[18].ref_new[31:0]);
    end
  end

  // STAGE 19: TERMS HIGH HALF
  always_comb begin
    side_nxt[19] = side_r[18];
    for (int set = 0; set < SETS; set++) begin
      side_nxt[19].term[set] = {
        (BASE_W - 32)'(signed'(side_r[18].doppler[set][AID_W-1:32])) -
        (BASE_W - 32)'(signed'(side_r[18].ref_new[AID_W-1:32])) -
        (BASE_W - 32)'(side_r[18].term_low[set][32]),
        side_r[18].term_low[set][31:0]
      };
    end
    if (!side_r[18].a_valid) begin
      side_nxt[19].term[0] = '0;
      side_nxt[19].rate[0] = '0;
    end
    if (!side_r[18].b_valid) begin
      side_nxt[19].term[1] = '0;
      side_nxt[19].rate[1] = '0;
      side_nxt[19].b_stamp = '0;
    end
  end

  side_t last;

  assign last      = side_r[STAGES];
  assign o_valid   = valid_r[STAGES-1];
  assign o_a_valid = last.a_valid;
  assign o_b_valid = last.b_valid;
  assign o_term_a  = last.term[0];
  assign o_term_b  = last.term[1];
  assign o_rate_a  = last.rate[0];
  assign o_rate_b  = last.rate[1];
  assign o_b_stamp = last.b_stamp;
  assign o_noted   = last.noted;
  assign o_late    = last.late;
  assign o_hidden  = last.hidden;

  always_comb begin
    o_state.predicted   = last.predicted;
    o_state.epoch       = last.epoch;
    o_state.ref_doppler = last.ref_new;
    o_state.aided       = last.a_valid;
    o_state.first       = last.first;
    o_state.ref_prev    = last.ref_in;
  end

  // Most fields of the last stage were used on the way.
  logic unused;
  assign unused = ^last;

  // ASSERTIONS
`ifndef FORMAL
  a_first_term :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && last.first |-> o_term_a == '0);

  a_queue_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[3] |-> !(eligible[1] && !eligible[0]) && !(eligible[2] && !eligible[1]) && !(eligible[3] && !eligible[2]));

  a_seen_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[3] |-> !(seen[1] && !seen[0]) && !(seen[2] && !seen[1]) && !(seen[3] && !seen[2]));

  a_set_a_arrived :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[3] && !select_r[4].recompose && |eligible |-> select_r[4].arrived[a_index]);

  a_noted_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_noted <= i_count);

`ifndef SYNTHESIS
  // Stamps more than AID_LEAD apart and arrivals in order
  logic [AID_ENTRIES-1:0] in_order;

  always_comb begin
    in_order = '1;
    for (int index = 1; index < AID_ENTRIES; index++) begin
      if (AID_COUNT_W'(index) < select_r[4].count) begin
        in_order[index] = 65'(select_r[4].entries[index].stamp) >
                          65'(select_r[4].entries[index-1].stamp) + 65'(AID_LEAD) &&
                          select_r[4].entries[index].arrival >= select_r[4].entries[index-1].arrival;
      end
    end
  end

  a_stamp_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[3] |-> &in_order);
`endif
`endif

endmodule
