// AIDING command checks, queue drop and insertion, and the recomposition request.
module yf_composer_cmd
  import yf_pkg::*;
  import yf_composer_pkg::*;
#(
    parameter  int unsigned NUM_CHANNELS = 128,
    localparam int unsigned CHAN_W       = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1,
    localparam int unsigned ANSWER_W     = $clog2(AID_ANSWER + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_unit_valid,
    input cmd_words_t i_unit_words,
    output logic o_unit_rsp_valid,
    output logic o_unit_rsp_ok,
    output logic [7:0] o_unit_rsp_reason,
    input rx_time_t i_time,
    input logic i_drained,  // no job between its take and the end of its composition
    input logic [NUM_CHANNELS-1:0] i_running,  // lanes' flags
    input logic [NUM_CHANNELS-1:0] i_lane_gen,
    output logic o_hold,  // the composer takes no item
    output logic o_read,  // read the channel's aiding RAMs and PERIOD
    output logic [CHAN_W-1:0] o_channel,
    output logic o_bank,  // selects the PERIOD word
    input logic [31:0] i_period,  // two cycles after o_read
    input logic i_active,  // the latest composed item is of the present run
    input logic [AID_SLOT_W-1:0] i_head,
    input logic [AID_COUNT_W-1:0] i_count,
    input aid_entry_t [AID_ENTRIES-1:0] i_slots,  // two cycles after o_read
    input aid_state_t i_state,
    output logic o_decide,  // drop the oldest entries and insert
    output logic [AID_SLOT_W-1:0] o_drop,
    output logic o_insert,
    output aid_entry_t o_entry,
    output logic o_recompose,  // taken in this cycle
    output logic o_taken,
    output logic o_recomposed,
    output logic o_reject_order,
    output logic o_reject_full,
    output logic o_reject_not_running
);

  typedef enum logic [3:0] {
    C_IDLE,
    C_DRAIN,
    C_READ,
    C_ISSUE,
    C_LATCH,
    C_LOW,
    C_HIGH,
    C_AGE,
    C_DROP,
    C_DECIDE,
    C_INJECT,
    C_WAIT,
    C_RESPOND
  } cmd_state_e;

  typedef logic signed [64:0] diff_t;

  cmd_state_e                          state_r;
  logic       [    ANSWER_W-1:0]       age_r;  // cycles since the command was presented
  cmd_words_t                          words_r;
  rx_time_t                            arrival_r;
  logic       [NUM_CHANNELS-1:0]       running_all_r;  // at the command's arrival
  logic       [NUM_CHANNELS-1:0]       gen_all_r;
  logic                                running_r;  // of the command's channel
  logic                                bank_r;
  logic       [            31:0]       period_r;
  logic       [            32:0]       limit_r;  // PERIOD + AID_AGE
  logic       [ AID_ENTRIES-1:0]       old_r;
  rx_time_t                            last_stamp_r;
  rx_time_t                            predicted_r;
  logic       [            32:0]       order_low_r;  // s - s_last
  logic       [            32:0]       visible_low_r;  // P - a
  diff_t                               order_r;
  diff_t                               visible_r;
  rx_time_t   [ AID_ENTRIES-1:0]       queued_stamp_r;  // by slot
  rx_time_t   [ AID_ENTRIES-1:0]       queued_arrival_r;
  logic       [ AID_ENTRIES-1:0][32:0] stamp_age_low_r;  // a - s'
  logic       [ AID_ENTRIES-1:0][32:0] arrival_age_low_r;  // a - a'
  diff_t      [ AID_ENTRIES-1:0]       stamp_age_r;
  diff_t      [ AID_ENTRIES-1:0]       arrival_age_r;
  logic       [  AID_SLOT_W-1:0]       drop_r;

  rx_time_t                            stamp;
  logic                                accept;
  logic       [             7:0]       reason;
  logic                                above_order;
  logic                                visible;

  assign stamp = {words_r[5], words_r[4]};

  function automatic logic above_lead(diff_t value);
    return !value[64] && (|value[63:7] || value[6:0] > 7'(AID_LEAD));
  endfunction

  function automatic logic above_age(diff_t value);
    return !value[64] && (|value[63:8] || value[7:0] > 8'(AID_AGE));
  endfunction

  function automatic logic above_limit(diff_t value, logic [32:0] limit);
    return !value[64] && (|value[63:33] || value[32:0] > limit);
  endfunction

  function automatic diff_t high_half(logic [31:0] left, logic [31:0] right, logic [32:0] low);
    return {33'(left) - 33'(right) - 33'(low[32]), low[31:0]};
  endfunction

  assign above_order = above_lead(order_r);
  assign visible     = above_lead(visible_r);

  // SEQUENCE
  // The answer leaves AID_ANSWER cycles after the command whatever the composer has in flight, and
  // the items wait only until the command's own recomposition has been composed.
  logic answer;

  assign answer = state_r == C_RESPOND && age_r == ANSWER_W'(AID_ANSWER);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= C_IDLE;
      age_r   <= '0;
    end else begin
      age_r <= (state_r == C_IDLE) ? ANSWER_W'(1) : age_r + 1'b1;
      case (state_r)
        C_IDLE: begin
          if (i_unit_valid && i_unit_words[0][7:0] == OP_AIDING) begin
            state_r <= C_DRAIN;
          end
        end
        C_DRAIN: begin
          if (i_drained) begin
            state_r <= C_READ;
          end
        end
        C_READ: state_r <= C_ISSUE;
        C_ISSUE: state_r <= C_LATCH;
        C_LATCH: state_r <= C_LOW;
        C_LOW: state_r <= C_HIGH;
        C_HIGH: state_r <= C_AGE;
        C_AGE: state_r <= C_DROP;
        C_DROP: state_r <= C_DECIDE;
        C_DECIDE: begin
          if (accept && visible && i_active) begin
            state_r <= C_INJECT;
          end else begin
            state_r <= C_RESPOND;
          end
        end
        C_INJECT: state_r <= C_WAIT;
        C_WAIT: begin
          if (i_drained) begin
            state_r <= C_RESPOND;
          end
        end
        C_RESPOND: begin
          if (answer) begin
            state_r <= C_IDLE;
          end
        end
        default: state_r <= C_IDLE;
      endcase
    end
  end

  // CHECKS
  logic [AID_SLOT_W-1:0] last_slot;

  assign last_slot = i_head + AID_SLOT_W'(i_count) - 1'b1;

  // The command is taken in every idle cycle and used only after the state leaves C_IDLE. An
  // enable from i_unit_valid had missed setup through the hold buffers on the D pins. The lanes'
  // flags are taken whole for the same reason, and the channel's are picked while draining.
  always_ff @(posedge i_clk) begin
    if (state_r == C_IDLE) begin
      words_r       <= i_unit_words;
      arrival_r     <= i_time;
      running_all_r <= i_running;
      gen_all_r     <= i_lane_gen;
    end
    if (state_r == C_DRAIN) begin
      running_r <= running_all_r[o_channel];
      bank_r    <= gen_all_r[o_channel];
    end
    if (state_r == C_LATCH) begin
      period_r     <= i_period;
      last_stamp_r <= i_slots[last_slot].stamp;
      predicted_r  <= i_state.predicted;
      for (int slot = 0; slot < AID_ENTRIES; slot++) begin
        queued_stamp_r[slot]   <= i_slots[slot].stamp;
        queued_arrival_r[slot] <= i_slots[slot].arrival;
      end
    end
    if (state_r == C_LOW) begin
      limit_r       <= 33'(period_r) + 33'(AID_AGE);
      order_low_r   <= 33'(stamp[31:0]) - 33'(last_stamp_r[31:0]);
      visible_low_r <= 33'(predicted_r[31:0]) - 33'(arrival_r[31:0]);
      for (int slot = 0; slot < AID_ENTRIES; slot++) begin
        stamp_age_low_r[slot]   <= 33'(arrival_r[31:0]) - 33'(queued_stamp_r[slot][31:0]);
        arrival_age_low_r[slot] <= 33'(arrival_r[31:0]) - 33'(queued_arrival_r[slot][31:0]);
      end
    end
    if (state_r == C_HIGH) begin
      order_r   <= high_half(stamp[63:32], last_stamp_r[63:32], order_low_r);
      visible_r <= high_half(predicted_r[63:32], arrival_r[63:32], visible_low_r);
      for (int slot = 0; slot < AID_ENTRIES; slot++) begin
        stamp_age_r[slot] <= high_half(
            arrival_r[63:32], queued_stamp_r[slot][63:32], stamp_age_low_r[slot]
        );
        arrival_age_r[slot] <= high_half(
            arrival_r[63:32], queued_arrival_r[slot][63:32], arrival_age_low_r[slot]
        );
      end
    end
  end

  // DROP
  // An entry is old when its stamp is more than AID_AGE and its arrival more than PERIOD + AID_AGE
  // windows before the command's. The old entries come first in the queue, because stamps and
  // arrivals are both in queue order. Every one of them but the newest is dropped. A command to a
  // channel that is not running drops nothing, because the bank that its generation bit selects
  // can be one the host never wrote, and the final item may still have to compose from the queue.
  logic [AID_ENTRIES-1:0] old_entry;
  logic [ AID_SLOT_W-1:0] drop;

  always_ff @(posedge i_clk) begin
    if (state_r == C_AGE) begin
      for (int slot = 0; slot < AID_ENTRIES; slot++) begin
        old_r[slot] <= running_r && above_age(stamp_age_r[slot]) &&
            above_limit(arrival_age_r[slot], limit_r);
      end
    end
  end

  always_comb begin
    drop = '0;
    for (int index = 0; index < AID_ENTRIES; index++) begin
      old_entry[index] = AID_COUNT_W'(index) < i_count && old_r[i_head+AID_SLOT_W'(index)];
      if (old_entry[index]) begin
        drop = AID_SLOT_W'(index);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == C_DROP) begin
      drop_r <= drop;
    end
  end

  // The queue count is a flop that no item changes while the command holds the composer.
  always_comb begin
    accept = 1'b0;
    reason = '0;
    if (!running_r) begin
      reason = REJ_NOT_RUNNING;
    end else if (i_count != '0 && !above_order) begin
      reason = REJ_AID_ORDER;
    end else if (i_count == AID_COUNT_W'(AID_ENTRIES) && drop_r == '0) begin
      reason = REJ_AID_FULL;
    end else begin
      accept = 1'b1;
    end
  end

  logic       answer_ok_r;
  logic [7:0] answer_reason_r;

  always_ff @(posedge i_clk) begin
    if (state_r == C_DECIDE) begin
      answer_ok_r     <= accept;
      answer_reason_r <= reason;
    end
  end

  // OUTPUTS
  assign o_hold               = state_r != C_IDLE && state_r != C_RESPOND;
  assign o_read               = state_r == C_READ;
  assign o_channel            = CHAN_W'(words_r[0][15:8]);
  assign o_bank               = bank_r;
  assign o_decide             = state_r == C_DECIDE;
  assign o_drop               = drop_r;
  assign o_insert             = state_r == C_DECIDE && accept;
  assign o_entry.stamp        = stamp;
  assign o_entry.arrival      = arrival_r;
  assign o_entry.range_rate   = signed'(words_r[1]);
  assign o_entry.range_acc    = signed'(words_r[2]);
  assign o_recompose          = state_r == C_INJECT;

  // The answer is zero outside its cycle, so that the answers of the units can be ORed.
  assign o_unit_rsp_valid     = answer;
  assign o_unit_rsp_ok        = o_unit_rsp_valid && answer_ok_r;
  assign o_unit_rsp_reason    = (o_unit_rsp_valid && !answer_ok_r) ? answer_reason_r : 8'd0;

  assign o_taken              = o_insert;
  assign o_recomposed         = o_insert && visible && i_active;
  assign o_reject_order       = state_r == C_DECIDE && reason == REJ_AID_ORDER;
  assign o_reject_full        = state_r == C_DECIDE && reason == REJ_AID_FULL;
  assign o_reject_not_running = state_r == C_DECIDE && reason == REJ_NOT_RUNNING;

  logic unused;
  assign unused = ^{words_r[3], words_r[6], words_r[7], words_r[0][31:16], i_state};

  // ASSERTIONS
`ifndef FORMAL
  a_drained_insert :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_insert |-> i_drained);

  a_one_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_unit_valid |-> state_r == C_IDLE);

  a_answer_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_unit_valid && i_unit_words[0][7:0] == OP_AIDING |=>
      !o_unit_rsp_valid [* AID_ANSWER - 1] ##1 o_unit_rsp_valid);

  // The decision and any recomposition of the command are done before its answer.
  a_work_before_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r != C_IDLE && age_r == ANSWER_W'(AID_ANSWER) |-> state_r == C_RESPOND);

  a_recompose_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_recompose |-> i_active);

  a_accept_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_insert |-> running_r);

  a_drop_keeps_newest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_decide |-> AID_COUNT_W'(drop_r) < i_count || drop_r == '0);

  a_old_entries_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == C_DROP |-> ((old_entry + 1'b1) & old_entry) == '0);
`endif

endmodule
