// Checks that no event follows a trigger within a number of cycles.
module yf_gap_check #(
    parameter int unsigned CYCLES = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_trigger,
    input logic i_event
);

  // ASSERTIONS
`ifdef VERILATOR
  // A repetition costs a state machine and several calls every cycle in this simulator, so the
  // check reads a count of the cycles since the trigger instead. The count takes the reset as
  // sampled at the clock edge, as the simulator's own sequences do.
  localparam int unsigned COUNT_W = $clog2(CYCLES + 2);

  logic [COUNT_W-1:0] since_r;  // cycles since a trigger, CYCLES + 1 for none in reach

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_r <= COUNT_W'(CYCLES + 1);
    end else if (i_trigger) begin
      since_r <= COUNT_W'(1);
    end else if (since_r != COUNT_W'(CYCLES + 1)) begin
      since_r <= since_r + COUNT_W'(1);
    end
  end

  a_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && since_r <= COUNT_W'(CYCLES) |-> !i_event);
`else
  a_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_trigger |=> !i_event [* CYCLES]);
`endif

endmodule
