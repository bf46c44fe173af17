// L5 hand-over unit: command checks, target reservation, transfer derivation and events.
module yf_corr_handover
  import yf_pkg::*;
  import yf_corr_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  rx_time_t          i_window_time,
    // UNIT COMMAND
    input  logic              i_unit_valid,
    // Words 5 to 7 carry nothing for a hand-over.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cmd_words_t        i_unit_words,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic              o_unit_rsp_valid,
    output logic              o_unit_rsp_ok,
    output logic       [ 7:0] o_unit_rsp_reason,
    // CONTEXT STORE
    output logic              o_reserve_valid,
    output ch_t               o_reserve_source,
    output ch_t               o_reserve_target,
    input  logic              i_reserve_rsp_valid,
    input  logic              i_reserve_rsp_ok,
    input  logic       [ 7:0] i_reserve_rsp_reason,
    output logic              o_release_valid,
    output ch_t               o_release_channel,
    // LANES
    output logic              o_watch_armed,
    output ch_t               o_watch_source,
    output rx_time_t          o_watch_from,
    input  logic              i_bus_valid,
    input  ho_bus_t           i_bus,
    output logic              o_start_valid,
    output ch_t               o_start_target,
    output ho_start_t         o_start,
    input  logic              i_started,
    // EVENTS
    output logic              o_ev_valid,
    output event_t            o_ev,
    input  logic              i_ev_ready,
    // REGISTERS
    input  reg_req_t          i_reg,
    output logic       [31:0] o_reg_value
);

  localparam logic [REG_ADDR_W-1:0] REG_HO_RATIO = 12'h020;
  localparam logic [REG_ADDR_W-1:0] REG_HO_IF_SOURCE = 12'h024;
  localparam logic [REG_ADDR_W-1:0] REG_HO_IF_TARGET = 12'h028;
  localparam logic [REG_ADDR_W-1:0] REG_HO_STATUS = 12'h02C;
  localparam logic [REG_ADDR_W-1:0] REG_HO_TRANSFERS = 12'h030;
  localparam logic [REG_ADDR_W-1:0] REG_HO_DISARMS = 12'h034;
  localparam logic [REG_ADDR_W-1:0] REG_HO_REJECT_RANGE = 12'h038;
  localparam logic [REG_ADDR_W-1:0] REG_HO_REJECT_SOURCE = 12'h03C;
  localparam logic [REG_ADDR_W-1:0] REG_HO_REJECT_TARGET = 12'h040;
  localparam logic [31:0] RATIO_RESET = 32'd3207280773;  // round(115/154 * 2^32)
  localparam int unsigned DERIVE_CYCLES = 5;  // after the bus cycle, so the words are out in six
  localparam logic [15:0] ARG_TRANSFERRED = 16'd0;
  localparam logic [15:0] ARG_DISARMED = 16'd1;
  localparam logic [15:0] ARG_REFUSED = 16'd2;
  // Above this code rate the target's fraction can pass its first chip.
  localparam logic [31:0] RATE_MAX = 32'd71582788;  // 2^32 / 60 rounded down

  typedef enum logic [2:0] {
    H_IDLE,
    H_ASK,  // reservation sent to the context store
    H_ARM,  // earliest transfer time being formed
    H_ARMED,
    H_DERIVE,
    H_START,  // words offered until the target takes them
    H_EVENT
  } state_e;

  state_e          state_r;
  ch_t             source_r;
  ch_t             target_r;
  logic            four_ms_r;
  logic     [15:0] offset_r;
  rx_time_t        not_before_r;
  rx_time_t        armed_at_r;
  rx_time_t        from_r;
  logic     [ 1:0] arm_step_r;
  logic            arm_carry_r;
  logic     [ 2:0] derive_count_r;
  logic     [15:0] ev_arg_r;
  rx_time_t        ev_time_r;

  logic     [31:0] ratio_r;
  logic     [31:0] if_source_r;
  logic     [31:0] if_target_r;
  logic     [31:0] transfers_r;
  logic     [31:0] disarms_r;
  logic     [31:0] reject_range_r;
  logic     [31:0] reject_source_r;
  logic     [31:0] reject_target_r;

  logic            command;
  logic            transfer;
  logic            disarm;
  logic            refuse;
  logic            rate_high;

  assign command   = i_unit_valid && i_unit_words[0][7:0] == OP_HANDOVER;
  assign rate_high = i_bus.code_rate > RATE_MAX;
  assign transfer  = state_r == H_ARMED && i_bus_valid && !i_bus.disarm && !rate_high;
  assign refuse    = state_r == H_ARMED && i_bus_valid && !i_bus.disarm && rate_high;
  assign disarm    = state_r == H_ARMED && i_bus_valid && i_bus.disarm;

  // COMMAND AND ARMING
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r           <= H_IDLE;
      o_unit_rsp_valid  <= 1'b0;
      o_unit_rsp_ok     <= 1'b0;
      o_unit_rsp_reason <= '0;
      o_reserve_valid   <= 1'b0;
      o_release_valid   <= 1'b0;
      arm_step_r        <= '0;
      derive_count_r    <= '0;
      source_r          <= '0;
      target_r          <= '0;
    end else begin
      o_unit_rsp_valid  <= 1'b0;
      o_unit_rsp_ok     <= 1'b0;
      o_unit_rsp_reason <= '0;
      o_reserve_valid   <= 1'b0;
      o_release_valid   <= 1'b0;

      if (command && state_r != H_IDLE) begin
        o_unit_rsp_valid  <= 1'b1;
        o_unit_rsp_reason <= REJ_HO_ARMED;
      end

      case (state_r)
        H_IDLE: begin
          if (command) begin
            source_r <= i_unit_words[0][8+:CH_W];
            target_r <= i_unit_words[1][CH_W-1:0];
            if (i_unit_words[4][15]) begin
              o_unit_rsp_valid  <= 1'b1;
              o_unit_rsp_reason <= REJ_RANGE;
            end else begin
              o_reserve_valid <= 1'b1;
              state_r         <= H_ASK;
            end
          end
        end
        H_ASK: begin
          if (i_reserve_rsp_valid) begin
            o_unit_rsp_valid  <= 1'b1;
            o_unit_rsp_ok     <= i_reserve_rsp_ok;
            o_unit_rsp_reason <= i_reserve_rsp_ok ? 8'h00 : i_reserve_rsp_reason;
            state_r           <= i_reserve_rsp_ok ? H_ARM : H_IDLE;
            arm_step_r        <= '0;
          end
        end
        H_ARM: begin
          arm_step_r <= arm_step_r + 2'd1;
          if (disarm) begin
            o_release_valid <= 1'b1;
            state_r         <= H_EVENT;
          end else if (arm_step_r == 2'd2) begin
            state_r <= H_ARMED;
          end
        end
        H_ARMED: begin
          if (disarm || refuse) begin
            o_release_valid <= 1'b1;
            state_r         <= H_EVENT;
          end else if (transfer) begin
            derive_count_r <= '0;
            state_r        <= H_DERIVE;
          end
        end
        H_DERIVE: begin
          derive_count_r <= derive_count_r + 3'd1;
          if (derive_count_r == 3'(DERIVE_CYCLES - 1)) begin
            state_r <= H_START;
          end
        end
        H_START: begin
          if (i_started) begin
            state_r <= H_EVENT;
          end
        end
        H_EVENT: begin
          if (i_ev_ready) begin
            state_r <= H_IDLE;
          end
        end
        default: state_r <= H_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == H_IDLE && command) begin
      four_ms_r    <= i_unit_words[1][8];
      offset_r     <= i_unit_words[4][15:0];
      not_before_r <= {i_unit_words[3], i_unit_words[2]};
    end
    if (state_r == H_ASK && i_reserve_rsp_valid) begin
      armed_at_r <= i_window_time;
    end
    if (disarm || transfer || refuse) begin
      ev_arg_r  <= disarm ? ARG_DISARMED : refuse ? ARG_REFUSED : ARG_TRANSFERRED;
      ev_time_r <= i_bus.epoch_time;
    end
  end

  // EARLIEST TRANSFER TIME
  // The later of the not-before time and A + 8, over three cycles with one 32-bit step each. The
  // watch shows all ones until then, so only a flip is seen in that time.
  always_ff @(posedge i_clk) begin
    if (state_r == H_ASK) begin
      from_r <= '1;
    end else if (state_r == H_ARM) begin
      case (arm_step_r)
        2'd0: {arm_carry_r, from_r[31:0]} <= 33'(armed_at_r[31:0]) + 33'd8;
        2'd1: from_r[63:32] <= armed_at_r[63:32] + 32'(arm_carry_r);
        default: begin
          if (not_before_r[63:32] > from_r[63:32] ||
              (not_before_r[63:32] == from_r[63:32] && not_before_r[31:0] >= from_r[31:0])) begin
            from_r <= not_before_r;
          end
        end
      endcase
    end
  end

  assign o_watch_armed  = state_r == H_ARM || state_r == H_ARMED;
  assign o_watch_source = source_r;
  assign o_watch_from   = from_r;

  // DERIVATION
  // Six stages from the bus, one 32-bit add or one set of 16x16 products in each. The first
  // stage loads only in the transfer cycle and the others follow it.
  logic        [         4:0] period1_r;
  logic        [        31:0] rate1_r;
  logic        [        31:0] time1_hi_r;
  logic        [        31:0] sum1_r;  // f + 2C
  logic        [        31:0] diff1_r;  // F - IF_S
  logic        [         6:0] blocks1_r;  // b * N_S, at most 80
  logic        [        32:0] time1_r;  // low half of W + 2 with its carry
  logic        [        31:0] scaled2_r;  // 10 * (f + 2C)
  logic signed [        32:0] prod_hh2_r;
  logic signed [        32:0] prod_hl2_r;
  logic        [        31:0] prod_lh2_r;
  logic        [        31:0] prod_ll2_r;
  logic        [         6:0] periods2_r;
  logic        [        31:0] time2_hi_r;
  logic        [        31:0] frac3_r;
  logic signed [        33:0] mid3_r;
  logic signed [        32:0] hh3_r;
  logic        [        31:0] ll3_r;
  logic        [HO_SEC_W-1:0] step3_r;
  logic signed [        31:0] high4_r;
  logic                       carry4_r;
  logic        [        31:0] quot5_r;
  logic        [        31:0] code_rate_r;
  logic        [        31:0] car_freq_r;

  always_ff @(posedge i_clk) begin
    // stage 1
    if (transfer) begin
      period1_r  <= i_bus.period;
      rate1_r    <= i_bus.code_rate;
      time1_hi_r <= i_bus.epoch_time[63:32];
      sum1_r    <= i_bus.code_frac + {i_bus.code_rate[30:0], 1'b0};
      diff1_r   <= i_bus.car_freq - if_source_r;
      blocks1_r <= 7'(i_bus.block) * 7'(i_bus.blk_len);
      time1_r   <= 33'(i_bus.epoch_time[31:0]) + 33'd2;
    end

    // stage 2
    scaled2_r <= (sum1_r << 3) + (sum1_r << 1);
    prod_hh2_r <= 33'($signed(diff1_r[31:16]) * $signed({1'b0, ratio_r[31:16]}));
    prod_hl2_r <= 33'($signed(diff1_r[31:16]) * $signed({1'b0, ratio_r[15:0]}));
    prod_lh2_r <= diff1_r[15:0] * ratio_r[31:16];
    prod_ll2_r <= diff1_r[15:0] * ratio_r[15:0];
    periods2_r <= blocks1_r + 7'(period1_r);
    time2_hi_r <= time1_hi_r + 32'(time1_r[32]);

    // stage 3
    frac3_r <= scaled2_r + {offset_r, 16'h0000};
    mid3_r <= 34'(prod_hl2_r) + 34'($signed({1'b0, prod_lh2_r}));
    hh3_r <= prod_hh2_r;
    ll3_r <= prod_ll2_r;
    step3_r <= four_ms_r ? {periods2_r, 2'b00} : HO_SEC_W'(periods2_r);

    // stage 4
    high4_r <= 32'(hh3_r + 33'(mid3_r >>> 16));
    carry4_r <= 1'((33'(ll3_r) + {1'b0, mid3_r[15:0], 16'h0000}) >> 32);

    // stage 5
    quot5_r <= high4_r + 32'(carry4_r);

    // stage 6
    car_freq_r <= if_target_r + quot5_r;
    code_rate_r <= (rate1_r << 3) + (rate1_r << 1);
  end

  assign o_start_valid = state_r == H_START;
  assign o_start_target = target_r;
  assign o_start = '{
          slot: target_r[SLOT_W-1:0],
          start_time: {time2_hi_r, time1_r[31:0]},
          code_frac: frac3_r,
          code_rate: code_rate_r,
          car_freq: car_freq_r,
          sec_step: step3_r
      };

  // EVENT AND RELEASE
  assign o_release_channel = target_r;
  assign o_reserve_source = source_r;
  assign o_reserve_target = target_r;

  assign o_ev_valid = state_r == H_EVENT;
  assign o_ev = '{
          code: EV_HANDOVER,
          channel: source_r,
          arg: ev_arg_r,
          time_stamp: ev_time_r,
          data0: 32'(source_r),
          data1: 32'(target_r)
      };

  // REGISTERS
  function automatic logic [31:0] count_step(logic [31:0] count, logic clear, logic step);
    if (clear) begin
      return {31'b0, step};
    end
    return (step && count != '1) ? count + 32'd1 : count;
  endfunction

  logic reg_write;
  logic range_reject;
  logic reserve_reject;

  assign reg_write      = i_reg.req && i_reg.wr;
  assign range_reject   = command && state_r == H_IDLE && i_unit_words[4][15];
  assign reserve_reject = state_r == H_ASK && i_reserve_rsp_valid && !i_reserve_rsp_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ratio_r         <= RATIO_RESET;
      if_source_r     <= '0;
      if_target_r     <= '0;
      transfers_r     <= '0;
      disarms_r       <= '0;
      reject_range_r  <= '0;
      reject_source_r <= '0;
      reject_target_r <= '0;
    end else begin
      if (reg_write && i_reg.addr == REG_HO_RATIO) begin
        ratio_r <= i_reg.wdata;
      end
      if (reg_write && i_reg.addr == REG_HO_IF_SOURCE) begin
        if_source_r <= i_reg.wdata;
      end
      if (reg_write && i_reg.addr == REG_HO_IF_TARGET) begin
        if_target_r <= i_reg.wdata;
      end
      transfers_r <= count_step(transfers_r, reg_write && i_reg.addr == REG_HO_TRANSFERS, transfer);
      disarms_r <= count_step(disarms_r, reg_write && i_reg.addr == REG_HO_DISARMS, disarm);
      reject_range_r <= count_step(
          reject_range_r, reg_write && i_reg.addr == REG_HO_REJECT_RANGE, range_reject || refuse
      );
      reject_source_r <= count_step(
          reject_source_r,
          reg_write && i_reg.addr == REG_HO_REJECT_SOURCE,
          reserve_reject && i_reserve_rsp_reason == REJ_HO_SOURCE
      );
      reject_target_r <= count_step(
          reject_target_r,
          reg_write && i_reg.addr == REG_HO_REJECT_TARGET,
          reserve_reject && i_reserve_rsp_reason == REJ_HO_TARGET
      );
    end
  end

  always_comb begin
    case (i_reg.addr)
      REG_HO_RATIO:         o_reg_value = ratio_r;
      REG_HO_IF_SOURCE:     o_reg_value = if_source_r;
      REG_HO_IF_TARGET:     o_reg_value = if_target_r;
      REG_HO_STATUS:        o_reg_value = {9'h0, target_r, 1'b0, source_r, 7'h0, state_r != H_IDLE};
      REG_HO_TRANSFERS:     o_reg_value = transfers_r;
      REG_HO_DISARMS:       o_reg_value = disarms_r;
      REG_HO_REJECT_RANGE:  o_reg_value = reject_range_r;
      REG_HO_REJECT_SOURCE: o_reg_value = reject_source_r;
      REG_HO_REJECT_TARGET: o_reg_value = reject_target_r;
      default:              o_reg_value = '0;
    endcase
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_reserve_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reserve_valid |=> i_reserve_rsp_valid);

  a_bus_only_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bus_valid |-> state_r == H_ARM || state_r == H_ARMED);

  a_started_only_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_started |-> state_r == H_START);

  a_one_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) command |=> o_unit_rsp_valid || state_r == H_ASK);

  a_event_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ev_valid && !i_ev_ready |=> o_ev_valid && $stable(
      o_ev
  ));
`endif

endmodule
