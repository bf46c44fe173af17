// Round-robin merge of event streams into 32-byte event records.
module yf_host_ev_merge
  import yf_pkg::*;
  import yf_host_pkg::*;
#(
    parameter int unsigned NUM_SOURCES = 4  // event streams, not counting sample overflow
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  rx_time_t                    i_time,
    input  logic      [NUM_SOURCES-1:0] i_ev_valid,
    output logic      [NUM_SOURCES-1:0] o_ev_ready,
    input  event_t                      i_ev             [NUM_SOURCES],
    input  logic      [            1:0] i_sample_overflow,               // first drop of an episode
    output logic                        o_rec_valid,
    input  logic                        i_rec_ready,
    output rec_beat_t                   o_rec
);

  localparam int unsigned NUM_INPUTS = NUM_SOURCES + 2;
  localparam int unsigned SEL_W = $clog2(NUM_INPUTS);

  // SAMPLE OVERFLOW EVENTS
  // One event per overflow episode, held until the merge takes it. An episode that opens while
  // the band's event still waits is folded into it, which keeps the time of the first drop.
  logic     [1:0] overflow_pending_r;
  rx_time_t       overflow_time_r    [2];
  logic     [1:0] overflow_taken;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overflow_pending_r <= '0;
    end else begin
      for (int band = 0; band < 2; band++) begin
        if (i_sample_overflow[band] && (!overflow_pending_r[band] || overflow_taken[band])) begin
          overflow_pending_r[band] <= 1'b1;
        end else if (overflow_taken[band]) begin
          overflow_pending_r[band] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int band = 0; band < 2; band++) begin
      if (i_sample_overflow[band] && (!overflow_pending_r[band] || overflow_taken[band])) begin
        overflow_time_r[band] <= i_time;
      end
    end
  end

  // INPUT SET
  logic   [NUM_INPUTS-1:0] in_valid;
  event_t                  in_ev    [NUM_INPUTS];

  always_comb begin
    for (int source = 0; source < NUM_SOURCES; source++) begin
      in_valid[source] = i_ev_valid[source];
      in_ev[source]    = i_ev[source];
    end
    for (int band = 0; band < 2; band++) begin
      in_valid[NUM_SOURCES+band] = overflow_pending_r[band];
      in_ev[NUM_SOURCES+band] = '{
          code: EV_ERROR,
          channel: '0,
          arg: 16'(band + 1),
          time_stamp: overflow_time_r[band],
          data0: '0,
          data1: '0
      };
    end
  end

  // ROUND ROBIN
  logic   [   SEL_W-1:0] next_r;  // first input to look at
  logic                  found;
  logic   [   SEL_W-1:0] pick;
  logic                  hold_valid_r;
  logic                  second_r;  // second beat is on the output
  event_t                hold_r;
  logic                  take;
  logic   [2**SEL_W-1:0] valid_wide;  // padded to the index range of the pick

  assign valid_wide = (2 ** SEL_W)'(in_valid);

  always_comb begin
    found = 1'b0;
    pick  = '0;
    for (int step = 0; step < NUM_INPUTS; step++) begin
      int unsigned candidate;
      candidate = 32'(next_r) + 32'(step);
      if (candidate >= NUM_INPUTS) begin
        candidate = candidate - NUM_INPUTS;
      end
      if (!found && valid_wide[SEL_W'(candidate)]) begin
        found = 1'b1;
        pick  = SEL_W'(candidate);
      end
    end
  end

  assign take = found && (!hold_valid_r || (second_r && i_rec_ready));

  always_comb begin
    for (int input_index = 0; input_index < NUM_SOURCES; input_index++) begin
      o_ev_ready[input_index] = i_rst_n && take && pick == SEL_W'(input_index);
    end
    for (int band = 0; band < 2; band++) begin
      overflow_taken[band] = take && pick == SEL_W'(NUM_SOURCES + band);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_r       <= '0;
      hold_valid_r <= 1'b0;
      second_r     <= 1'b0;
    end else begin
      if (take) begin
        hold_valid_r <= 1'b1;
        second_r     <= 1'b0;
        next_r       <= (32'(pick) == NUM_INPUTS - 1) ? '0 : pick + 1'b1;
      end else if (hold_valid_r && i_rec_ready) begin
        if (second_r) begin
          hold_valid_r <= 1'b0;
        end
        second_r <= !second_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int input_index = 0; input_index < NUM_INPUTS; input_index++) begin
      if (take && pick == SEL_W'(input_index)) begin
        hold_r <= in_ev[input_index];
      end
    end
  end

  // RECORD BEATS
  logic [31:0] header;

  assign header = {8'd0, hold_r.code, 1'b0, hold_r.channel, 5'd0, CLASS_EVENT};

  assign o_rec_valid = i_rst_n && hold_valid_r;
  assign o_rec.last = second_r;
  assign o_rec.data = second_r ? {64'd0, hold_r.data1, hold_r.data0} :
      {hold_r.time_stamp[63:32], hold_r.time_stamp[31:0], 16'd0, hold_r.arg, header};

  // ASSERTIONS
  a_rec_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rec_valid && !i_rec_ready |=> o_rec_valid && $stable(
      o_rec
  ));

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({o_ev_ready, overflow_taken}));

endmodule
