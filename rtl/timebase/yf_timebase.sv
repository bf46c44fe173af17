// Timebase: sample windows, receiver time, PPS, time-mark capture and latch windows.
module yf_timebase
  import yf_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    // conditioned samples
    input  logic          [ 1:0] i_band_enable,      // [0] L1, [1] L5
    input  logic                 i_l1_valid,
    output logic                 o_l1_ready,
    input  sample_t              i_l1_sample,
    input  logic                 i_l5_valid,
    output logic                 o_l5_ready,
    input  sample_t              i_l5_sample,
    // window and time
    output logic                 o_window_start,
    output band_samples_t        o_samples,
    output rx_time_t             o_window_time,
    output logic          [ 2:0] o_cycle_phase,
    // pulse per second and time mark
    output logic                 o_pps,
    input  logic                 i_time_mark,
    output logic                 o_event_valid,
    output event_t               o_event,
    input  logic                 i_event_ready,
    // measurement latch
    output logic                 o_latch,            // with o_window_start
    output logic          [ 3:0] o_latch_trigger,    // command, LATCH_NOW, PPS, time mark
    input  logic                 i_latch_busy,
    input  logic                 i_unit_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  cmd_words_t           i_unit_words,       // LATCH uses words 0, 2, 3 and 4
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                 o_unit_rsp_valid,
    output logic                 o_unit_rsp_ok,
    output logic          [ 7:0] o_unit_rsp_reason,
    // registers
    input  reg_req_t             i_reg,
    output logic          [31:0] o_reg_rdata
);

  localparam logic [2:0] LAST_PHASE = 3'd7;

  // REGISTER OFFSETS
  localparam logic [REG_ADDR_W-1:0] REG_TIME_LO = 12'h000;
  localparam logic [REG_ADDR_W-1:0] REG_TIME_HI = 12'h004;
  localparam logic [REG_ADDR_W-1:0] REG_TIME_PHASE = 12'h008;
  localparam logic [REG_ADDR_W-1:0] REG_PPS_CTRL = 12'h010;
  localparam logic [REG_ADDR_W-1:0] REG_PPS_CMP_LO = 12'h014;
  localparam logic [REG_ADDR_W-1:0] REG_PPS_CMP_HI = 12'h018;
  localparam logic [REG_ADDR_W-1:0] REG_PPS_WIDTH = 12'h01C;
  localparam logic [REG_ADDR_W-1:0] REG_PPS_PERIOD = 12'h020;
  localparam logic [REG_ADDR_W-1:0] REG_MARK_CTRL = 12'h030;
  localparam logic [REG_ADDR_W-1:0] REG_MARK_COUNT = 12'h034;
  localparam logic [REG_ADDR_W-1:0] REG_MARK_MISSED = 12'h038;
  localparam logic [REG_ADDR_W-1:0] REG_LATCH_CTRL = 12'h040;
  localparam logic [REG_ADDR_W-1:0] REG_LATCH_NOW = 12'h044;
  localparam logic [REG_ADDR_W-1:0] REG_LATCH_COUNT = 12'h048;
  localparam logic [REG_ADDR_W-1:0] REG_LATCH_OVERRUN = 12'h04C;
  localparam logic [REG_ADDR_W-1:0] REG_LATCH_TIME_LO = 12'h050;
  localparam logic [REG_ADDR_W-1:0] REG_LATCH_TIME_HI = 12'h054;

  localparam logic [31:0] PPS_WIDTH_RESET = 32'd7_500_000;  // 100 ms at 75 MS/s
  localparam logic [31:0] PPS_PERIOD_RESET = 32'd75_000_000;

  logic reg_write;

  assign reg_write = i_reg.req && i_reg.wr;

  // WINDOW START
  // A window starts in the cycle after the last phase of the previous one
  // when every enabled band offers a sample. A disabled band is drained.
  logic     [ 2:0] phase_r;
  rx_time_t        time_r;
  logic     [31:0] next_lo_r;
  logic     [31:0] next_hi_r;
  logic            next_carry_r;
  rx_time_t        time_next;
  logic            start;

  assign start = phase_r == LAST_PHASE && i_band_enable != 2'b00 &&
      (!i_band_enable[0] || i_l1_valid) && (!i_band_enable[1] || i_l5_valid);

  assign o_l1_ready = i_rst_n && (start || !i_band_enable[0]);
  assign o_l5_ready = i_rst_n && (start || !i_band_enable[1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r        <= LAST_PHASE;
      time_r         <= '0;
      o_window_start <= 1'b0;
      o_samples      <= '0;
    end else begin
      o_window_start <= start;
      if (start) begin
        phase_r      <= '0;
        time_r       <= time_next;
        o_samples.l1 <= i_band_enable[0] ? i_l1_sample : '0;
        o_samples.l5 <= i_band_enable[1] ? i_l5_sample : '0;
      end else if (phase_r != LAST_PHASE) begin
        phase_r <= phase_r + 1'b1;
      end
    end
  end

  // The next window count is formed in two 32-bit steps after each start,
  // well before the earliest next start eight cycles later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_lo_r    <= 32'd1;
      next_carry_r <= 1'b0;
      next_hi_r    <= '0;
    end else begin
      {next_carry_r, next_lo_r} <= 33'(time_r[31:0]) + 33'd1;
      next_hi_r <= time_r[63:32] + 32'(next_carry_r);
    end
  end

  assign time_next     = {next_hi_r, next_lo_r};
  assign o_window_time = time_r;
  assign o_cycle_phase = phase_r;

  // PPS
  // The compare value is written low word first. Writing the high word
  // commits both and arms the next rise.
  logic            pps_enable_r;
  logic     [31:0] pps_cmp_lo_stage_r;
  logic     [31:0] pps_cmp_hi_r;
  rx_time_t        pps_next_r;
  logic            pps_armed_r;
  logic     [31:0] pps_width_r;
  logic     [31:0] pps_period_r;
  logic     [31:0] pps_left_r;  // windows still high after the current one
  logic            pps_hit;
  logic            pps_commit;
  logic     [ 2:0] pps_step_r;  // three-step advance by the period
  logic            pps_step_carry_r;

  assign pps_commit = reg_write && i_reg.addr == REG_PPS_CMP_HI;
  assign pps_hit = start && pps_enable_r && pps_armed_r && time_next == pps_next_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pps_enable_r       <= 1'b0;
      pps_cmp_lo_stage_r <= '0;
      pps_cmp_hi_r       <= '0;
      pps_width_r        <= PPS_WIDTH_RESET;
      pps_period_r       <= PPS_PERIOD_RESET;
    end else if (reg_write) begin
      case (i_reg.addr)
        REG_PPS_CTRL:   pps_enable_r <= i_reg.wdata[0];
        REG_PPS_CMP_LO: pps_cmp_lo_stage_r <= i_reg.wdata;
        REG_PPS_CMP_HI: pps_cmp_hi_r <= i_reg.wdata;
        REG_PPS_WIDTH:  pps_width_r <= i_reg.wdata;
        REG_PPS_PERIOD: pps_period_r <= i_reg.wdata;
        default:        ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pps_next_r       <= '0;
      pps_armed_r      <= 1'b0;
      pps_step_r       <= '0;
      pps_step_carry_r <= 1'b0;
    end else if (pps_commit) begin
      pps_next_r  <= {i_reg.wdata, pps_cmp_lo_stage_r};
      pps_armed_r <= 1'b1;
      pps_step_r  <= '0;
    end else if (pps_hit) begin
      pps_armed_r <= pps_period_r != '0;
      pps_step_r  <= {2'b00, pps_period_r != '0};
    end else if (pps_step_r[0]) begin
      {pps_step_carry_r, pps_next_r[15:0]} <= 17'(pps_next_r[15:0]) + 17'(pps_period_r[15:0]);
      pps_step_r <= 3'b010;
    end else if (pps_step_r[1]) begin
      {pps_step_carry_r, pps_next_r[31:16]} <= 17'(pps_next_r[31:16]) + 17'(pps_period_r[31:16])
          + 17'(pps_step_carry_r);
      pps_step_r <= 3'b100;
    end else if (pps_step_r[2]) begin
      pps_next_r[63:32] <= pps_next_r[63:32] + 32'(pps_step_carry_r);
      pps_step_r <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_pps      <= 1'b0;
      pps_left_r <= '0;
    end else if (!pps_enable_r) begin
      o_pps      <= 1'b0;
      pps_left_r <= '0;
    end else if (pps_hit && pps_width_r != '0) begin
      o_pps      <= 1'b1;
      pps_left_r <= pps_width_r - 1'b1;
    end else if (start && o_pps) begin
      if (pps_left_r == '0) begin
        o_pps <= 1'b0;
      end else begin
        pps_left_r <= pps_left_r - 1'b1;
      end
    end
  end

  // TIME MARK
  // The synchronizer shows the pin two edges after the edge that first
  // sampled it high, and the rise is seen one cycle before the event is
  // registered, so the time of that edge is kept one cycle back.
  logic            mark_sync;
  logic            mark_prev_r;
  logic            mark_rise;
  logic            mark_enable_r;
  rx_time_t        time_prev_r;
  logic     [ 2:0] phase_prev_r;
  logic     [31:0] mark_count_r;
  logic     [31:0] mark_missed_r;
  logic            event_free;

  yf_sync #(
      .WIDTH(1)
  ) u_mark_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_time_mark),
      .o_sync (mark_sync)
  );

  assign mark_rise  = mark_sync && !mark_prev_r && mark_enable_r;
  assign event_free = !o_event_valid || i_event_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_prev_r  <= 1'b0;
      time_prev_r  <= '0;
      phase_prev_r <= LAST_PHASE;
    end else begin
      mark_prev_r  <= mark_sync;
      time_prev_r  <= time_r;
      phase_prev_r <= phase_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_event_valid <= 1'b0;
    end else if (mark_rise && event_free) begin
      o_event_valid <= 1'b1;
    end else if (i_event_ready) begin
      o_event_valid <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (mark_rise && event_free) begin
      o_event            <= '0;
      o_event.code       <= EV_TIME_MARK;
      o_event.arg        <= 16'(phase_prev_r);
      o_event.time_stamp <= time_prev_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_enable_r <= 1'b0;
      mark_count_r  <= '0;
      mark_missed_r <= '0;
    end else begin
      if (reg_write && i_reg.addr == REG_MARK_CTRL) begin
        mark_enable_r <= i_reg.wdata[0];
      end

      // A count in the cycle of a clearing write is kept.
      if (reg_write && i_reg.addr == REG_MARK_COUNT) begin
        mark_count_r <= 32'(mark_rise);
      end else if (mark_rise && mark_count_r != '1) begin
        mark_count_r <= mark_count_r + 1'b1;
      end

      if (reg_write && i_reg.addr == REG_MARK_MISSED) begin
        mark_missed_r <= 32'(mark_rise && !event_free);
      end else if (mark_rise && !event_free && mark_missed_r != '1) begin
        mark_missed_r <= mark_missed_r + 1'b1;
      end
    end
  end

  // MEASUREMENT LATCH
  // Every trigger is resolved to the window that starts with the next start strobe, and the
  // triggers of one window make one latch. A latch that meets a busy array is skipped.
  localparam int unsigned TRIG_CMD = 0;
  localparam int unsigned TRIG_NOW = 1;
  localparam int unsigned TRIG_PPS = 2;
  localparam int unsigned TRIG_MARK = 3;

  logic            latch_pps_enable_r;
  logic            latch_mark_enable_r;
  logic            cmd_take;
  logic            cmd_ok;
  logic            cmd_accept;
  logic            cmd_armed_r;
  rx_time_t        cmd_next_r;
  logic     [31:0] cmd_period_r;
  logic            cmd_due_r;
  logic            cmd_hi_gt;
  logic            cmd_hi_eq;
  logic            cmd_lo_ge;
  logic     [ 1:0] cmd_step_r;  // two-step advance by the period
  logic            cmd_step_carry_r;
  logic            now_pending_r;
  logic     [ 1:0] mark_wait_r;  // starts until the mark's latch window
  logic            mark_fired_r;  // a mark latch window started with the last start
  logic     [ 3:0] trigger;
  logic            latch_any;
  logic            latch_taken;
  logic     [31:0] latch_count_r;
  logic     [31:0] latch_overrun_r;
  rx_time_t        latch_time_r;

  assign cmd_take = i_unit_valid && i_unit_words[0][7:0] == OP_LATCH;
  assign cmd_ok = i_unit_words[0][15:8] == '0 && i_unit_words[0][31:17] == '0;
  assign cmd_accept = cmd_take && cmd_ok;

  // The due compare of the command schedule is registered. The window count is ready three
  // cycles after a start and the next command time two cycles after a latch, both well before
  // the next start.
  assign cmd_hi_gt = time_next[63:32] > cmd_next_r[63:32];
  assign cmd_hi_eq = time_next[63:32] == cmd_next_r[63:32];
  assign cmd_lo_ge = time_next[31:0] >= cmd_next_r[31:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_due_r <= 1'b0;
    end else begin
      cmd_due_r <= cmd_armed_r && !cmd_accept && (cmd_hi_gt || (cmd_hi_eq && cmd_lo_ge));
    end
  end

  assign trigger[TRIG_CMD] = cmd_due_r && !cmd_accept;
  assign trigger[TRIG_NOW] = now_pending_r;
  assign trigger[TRIG_PPS] = pps_hit && pps_width_r != '0 && latch_pps_enable_r;
  assign trigger[TRIG_MARK] = mark_wait_r == 2'd1;
  assign latch_any = start && trigger != '0;
  assign latch_taken = latch_any && !i_latch_busy;

  // command schedule
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_armed_r      <= 1'b0;
      cmd_next_r       <= '0;
      cmd_period_r     <= '0;
      cmd_step_r       <= '0;
      cmd_step_carry_r <= 1'b0;
    end else if (cmd_accept) begin
      cmd_armed_r  <= i_unit_words[0][16];
      cmd_next_r   <= {i_unit_words[3], i_unit_words[2]};
      cmd_period_r <= i_unit_words[4];
      cmd_step_r   <= '0;
    end else if (start && trigger[TRIG_CMD]) begin
      {cmd_step_carry_r, cmd_next_r[31:0]} <= 33'(time_next[31:0]) + 33'(cmd_period_r);
      cmd_armed_r <= cmd_period_r != '0;
      cmd_step_r <= {cmd_period_r != '0, 1'b0};
    end else if (cmd_step_r[1]) begin
      cmd_next_r[63:32] <= time_next[63:32] + 32'(cmd_step_carry_r);
      cmd_step_r <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_unit_rsp_valid  <= 1'b0;
      o_unit_rsp_ok     <= 1'b0;
      o_unit_rsp_reason <= '0;
    end else begin
      o_unit_rsp_valid  <= cmd_take;
      o_unit_rsp_ok     <= cmd_take && cmd_ok;
      o_unit_rsp_reason <= (cmd_take && !cmd_ok) ? REJ_PARAM : '0;
    end
  end

  // register, PPS and time-mark triggers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      latch_pps_enable_r  <= 1'b0;
      latch_mark_enable_r <= 1'b0;
      now_pending_r       <= 1'b0;
      mark_wait_r         <= '0;
      mark_fired_r        <= 1'b0;
    end else begin
      mark_fired_r <= start && trigger[TRIG_MARK];

      if (reg_write && i_reg.addr == REG_LATCH_CTRL) begin
        latch_pps_enable_r  <= i_reg.wdata[0];
        latch_mark_enable_r <= i_reg.wdata[1];
      end

      if (reg_write && i_reg.addr == REG_LATCH_NOW) begin
        now_pending_r <= 1'b1;
      end else if (start) begin
        now_pending_r <= 1'b0;
      end

      // The mark's time t is the count one cycle back, so window t + 1 has started already
      // when a start was in that cycle. A mark whose time is before the waiting latch window
      // is dropped, and that window may have started in that cycle.
      if (!latch_mark_enable_r) begin
        mark_wait_r <= '0;
      end else if (mark_wait_r != '0) begin
        if (start) begin
          mark_wait_r <= mark_wait_r - 2'd1;
        end
      end else if (mark_rise && !mark_fired_r) begin
        mark_wait_r <= (start || o_window_start) ? 2'd1 : 2'd2;
      end
    end
  end

  // latch strobe and counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_latch         <= 1'b0;
      o_latch_trigger <= '0;
      latch_count_r   <= '0;
      latch_overrun_r <= '0;
      latch_time_r    <= '0;
    end else begin
      o_latch <= latch_taken;
      if (latch_taken) begin
        o_latch_trigger <= trigger;
        latch_time_r    <= time_next;
      end

      if (reg_write && i_reg.addr == REG_LATCH_COUNT) begin
        latch_count_r <= 32'(latch_taken);
      end else if (latch_taken && latch_count_r != '1) begin
        latch_count_r <= latch_count_r + 1'b1;
      end

      if (reg_write && i_reg.addr == REG_LATCH_OVERRUN) begin
        latch_overrun_r <= 32'(latch_any && i_latch_busy);
      end else if (latch_any && i_latch_busy && latch_overrun_r != '1) begin
        latch_overrun_r <= latch_overrun_r + 1'b1;
      end
    end
  end

  // REGISTER READ
  // Reading TIME_LO latches the high word and the phase of the same cycle.
  logic [31:0] time_hi_latched_r;
  logic [ 2:0] phase_latched_r;
  logic [31:0] read_value;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      time_hi_latched_r <= '0;
      phase_latched_r   <= '0;
    end else if (i_reg.req && !i_reg.wr && i_reg.addr == REG_TIME_LO) begin
      time_hi_latched_r <= time_r[63:32];
      phase_latched_r   <= phase_r;
    end
  end

  always_comb begin
    case (i_reg.addr)
      REG_TIME_LO: read_value = time_r[31:0];
      REG_TIME_HI: read_value = time_hi_latched_r;
      REG_TIME_PHASE: read_value = 32'(phase_latched_r);
      REG_PPS_CTRL: read_value = 32'(pps_enable_r);
      REG_PPS_CMP_LO: read_value = pps_cmp_lo_stage_r;
      REG_PPS_CMP_HI: read_value = pps_cmp_hi_r;
      REG_PPS_WIDTH: read_value = pps_width_r;
      REG_PPS_PERIOD: read_value = pps_period_r;
      REG_MARK_CTRL: read_value = 32'(mark_enable_r);
      REG_MARK_COUNT: read_value = mark_count_r;
      REG_MARK_MISSED: read_value = mark_missed_r;
      REG_LATCH_CTRL:
      read_value = {
        22'd0, i_latch_busy, cmd_armed_r, 6'd0, latch_mark_enable_r, latch_pps_enable_r
      };
      REG_LATCH_COUNT: read_value = latch_count_r;
      REG_LATCH_OVERRUN: read_value = latch_overrun_r;
      REG_LATCH_TIME_LO: read_value = latch_time_r[31:0];
      REG_LATCH_TIME_HI: read_value = latch_time_r[63:32];
      default: read_value = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_reg_rdata <= '0;
    end else begin
      o_reg_rdata <= i_reg.req ? read_value : '0;
    end
  end

  // ASSERTIONS
  a_next_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> time_next == time_r + 64'd1);

  a_pps_step_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> pps_step_r == '0);

  a_event_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_event_valid && !i_event_ready |=> o_event_valid && $stable(
      o_event
  ));

  a_cmd_step_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> cmd_step_r == '0);

  a_latch_with_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_latch |-> o_window_start);

  a_pps_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_pps);

`ifndef SYNTHESIS
  yf_gap_check #(
      .CYCLES(7)
  ) u_window_spacing (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_trigger(o_window_start),
      .i_event  (o_window_start)
  );
`endif

endmodule
