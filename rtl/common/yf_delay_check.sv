// Checks that an effect holds a fixed number of cycles after each cause.
module yf_delay_check #(
    parameter int unsigned CYCLES = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_cause,
    input logic i_effect
);

  // ASSERTIONS
`ifdef VERILATOR
  // A delay costs a state machine and several calls every cycle in this simulator, so the check
  // reads a shift register of the causes instead. The register takes the reset as sampled at the
  // clock edge, as the simulator's own sequences do.
  logic [CYCLES-1:0] history_r;  // causes of the last CYCLES cycles, newest in bit 0

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      history_r <= '0;
    end else begin
      history_r <= (history_r << 1) | CYCLES'(i_cause);
    end
  end

  a_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && history_r[CYCLES-1] |-> i_effect);
`else
  a_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cause |-> ##CYCLES i_effect);
`endif

endmodule
