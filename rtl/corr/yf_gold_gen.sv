// Two Fibonacci code generators, stepped one chip per pass of a slot.
module yf_gold_gen
  import yf_pkg::*;
  import yf_corr_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  gold_state_t i_state,       // generators at the next chip
    input  lfsr_cfg_t   i_g1,          // code that the state belongs to
    input  lfsr_cfg_t   i_g2,
    input  logic        i_load,        // load both with the initial states of i_load_g1/g2
    input  logic        i_advance,     // step past the current chip
    input  logic        i_period_end,  // the current chip is the last of its period
    /* verilator lint_off UNUSEDSIGNAL */
    input  lfsr_cfg_t   i_load_g1,     // code of the next period
    input  lfsr_cfg_t   i_load_g2,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        o_chip,        // chip of i_state
    output gold_state_t o_state_r      // state after this pass, one cycle later
);

  gold_state_t state_nxt;

  function automatic logic [13:0] length_mask(input logic [3:0] length);
    return 14'((15'd1 << length) - 15'd1);
  endfunction

  // A length of 15 reads a zero stage above the register.
  function automatic logic out_bit(input logic [13:0] state, input logic [3:0] length);
    logic [15:0] stages;
    stages = {2'b00, state};
    return (length == 4'd0) ? 1'b0 : stages[length-4'd1];
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [13:0] step(input logic [13:0] state, input lfsr_cfg_t cfg);
    return {state[12:0], ^(state & cfg.mask)} & length_mask(cfg.length);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign o_chip = out_bit(i_state.g1, i_g1.length) ^ out_bit(i_state.g2, i_g2.length);

  // NEXT CHIP
  always_comb begin
    state_nxt = i_state;
    if (i_load || (i_advance && i_period_end)) begin
      state_nxt.g1 = i_load_g1.init & length_mask(i_load_g1.length);
      state_nxt.g2 = i_load_g2.init & length_mask(i_load_g2.length);
      state_nxt.g1_count = '0;
      state_nxt.g2_count = '0;
    end else if (i_advance) begin
      state_nxt.g1_count = i_state.g1_count + 14'd1;
      state_nxt.g2_count = i_state.g2_count + 14'd1;
      if (i_g1.reload != '0 && state_nxt.g1_count == i_g1.reload) begin
        state_nxt.g1 = i_g1.init & length_mask(i_g1.length);
        state_nxt.g1_count = '0;
      end else begin
        state_nxt.g1 = step(i_state.g1, i_g1);
      end
      if (i_g2.reload != '0 && state_nxt.g2_count == i_g2.reload) begin
        state_nxt.g2 = i_g2.init & length_mask(i_g2.length);
        state_nxt.g2_count = '0;
      end else begin
        state_nxt.g2 = step(i_state.g2, i_g2);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_state_r <= state_nxt;
  end

  // i_rst_n is unused: the generator state is datapath and is loaded before use.
  logic unused_rst;
  assign unused_rst = i_rst_n;

endmodule
