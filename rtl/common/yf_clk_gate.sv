// Latch-based clock gate, held open during reset.
module yf_clk_gate (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_en,
    input  logic i_test_en,
    output logic o_clk
);

  logic en_latch;

  // The gate stays open while reset is asserted so that synchronous resets
  // reach the flops behind it.
  always_latch begin
    if (!i_clk) begin
      en_latch = i_en || i_test_en || !i_rst_n;
    end
  end

  assign o_clk = i_clk && en_latch;

  // ASSERTIONS
  // verilog_format: off
  a_enable_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_en, i_test_en}));
  // verilog_format: on

endmodule
