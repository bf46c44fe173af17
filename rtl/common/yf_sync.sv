// Two-flop synchronizer for signals from outside the clock domain.
module yf_sync #(
    parameter int unsigned             WIDTH       = 1,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_async,
    output logic [WIDTH-1:0] o_sync
);

  logic [WIDTH-1:0] meta_r;
  logic [WIDTH-1:0] sync_r;

  // Each bit is synchronized alone, so a multi-bit input must be a set of
  // independent levels or Gray coded.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_r <= RESET_VALUE;
      sync_r <= RESET_VALUE;
    end else begin
      meta_r <= i_async;
      sync_r <= meta_r;
    end
  end

  assign o_sync = sync_r;

  // ASSERTIONS
  // verilog_format: off
  a_two_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && $past(i_rst_n, 2) |-> o_sync == $past(i_async, 2));

  a_reset_value :
  assert property (@(posedge i_clk) !$past(i_rst_n) |-> o_sync == RESET_VALUE);
  // verilog_format: on

endmodule
