// PLL and FLL lock detectors and the closure sequence.
module yf_loop_lock
  import yf_pkg::*;
  import yf_loop_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    input  logic signed [15:0] i_quotient,   // |cos 2phi|, Q1.14
    input  logic               i_negative,
    input  logic signed [15:0] i_ef,         // 2^-6 Hz
    input  logic               i_no_pairs,   // both FLL sums zero
    /* verilator lint_off UNUSEDSIGNAL */
    input  loop_ctrl_t         i_ctrl,       // the closure and filter fields
    input  lock_cfg_t          i_pll_cfg,
    input  lock_cfg_t          i_fll_cfg,
    input  loop_state_t        i_state,      // the lock and closure fields
    /* verilator lint_on UNUSEDSIGNAL */
    output logic signed [15:0] o_lmf,
    output logic               o_pll_lock,
    output logic        [ 7:0] o_pll_count,
    output logic               o_fll_lock,
    output logic        [ 7:0] o_fll_count,
    output closure_e           o_closure,
    output logic               o_changed
);

  // The state, control and lock configuration are read over the six cycles
  // after i_valid, so the caller holds them that long.
  logic [5:0] stage_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
    end else begin
      stage_r <= {stage_r[4:0], i_valid};
    end
  end

  logic signed [15:0] lm_r;
  logic signed [16:0] lm_diff_r;
  logic               pll_above_r;
  logic        [15:0] ef_abs_r;
  logic               fll_good_r;

  function automatic logic [8:0] lock_step(logic locked, logic [7:0] count, logic condition,
                                           logic [7:0] lock_count, logic [7:0] loss_count);
    logic [7:0] next;
    logic       met;
    met  = locked ? !condition : condition;
    next = (count == 8'hFF) ? count : count + 1'b1;
    if (!met) return {locked, 8'h00};
    if (next >= (locked ? loss_count : lock_count)) return {!locked, 8'h00};
    return {locked, next};
  endfunction

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      lm_r     <= i_negative ? -i_quotient : i_quotient;
      ef_abs_r <= (i_ef < 0) ? 16'(-32'(i_ef)) : 16'(i_ef);
    end
    if (stage_r[0]) begin
      lm_diff_r  <= 17'(lm_r) - 17'($signed(i_state.lmf));
      fll_good_r <= ef_abs_r <= i_fll_cfg.threshold;
    end
    if (stage_r[1]) begin
      o_lmf <= 16'(17'($signed(i_state.lmf)) + (lm_diff_r >>> i_ctrl.lm_shift));
    end
    if (stage_r[2]) begin
      pll_above_r <= o_lmf > $signed(i_pll_cfg.threshold);
    end
    if (stage_r[3]) begin
      {o_pll_lock, o_pll_count} <= lock_step(
          i_state.pll_lock,
          i_state.pll_count,
          pll_above_r,
          i_pll_cfg.lock_count,
          i_pll_cfg.loss_count
      );
      // An interval without an FLL pair measured no frequency, so it leaves the detector alone.
      if (i_no_pairs) begin
        {o_fll_lock, o_fll_count} <= {i_state.fll_lock, i_state.fll_count};
      end else begin
        {o_fll_lock, o_fll_count} <= lock_step(
            i_state.fll_lock,
            i_state.fll_count,
            fll_good_r,
            i_fll_cfg.lock_count,
            i_fll_cfg.loss_count
        );
      end
    end
    if (stage_r[4]) begin
      o_closure <= i_state.closure;
      if (!i_ctrl.sequence_en) begin
        o_closure <= closure_of(i_ctrl.init_closure);
      end else begin
        case (i_state.closure)
          CLOSURE_FLL: if (o_fll_lock) o_closure <= CLOSURE_FLLPLL;
          CLOSURE_FLLPLL: begin
            if (o_pll_lock) o_closure <= CLOSURE_PLL;
            else if (!o_fll_lock) o_closure <= CLOSURE_FLL;
          end
          default: if (!o_pll_lock) o_closure <= CLOSURE_FLLPLL;
        endcase
      end
    end
    if (stage_r[5]) begin
      o_changed <= o_closure != i_state.closure || o_pll_lock != i_state.pll_lock ||
                   o_fll_lock != i_state.fll_lock;
    end
  end

  // ASSERTIONS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid));

`ifndef SYNTHESIS
  yf_gap_check #(
      .CYCLES(6)
  ) u_spacing (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_trigger(i_valid),
      .i_event  (i_valid)
  );
`endif

endmodule
