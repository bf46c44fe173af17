// Dump collector taking one lane dump per cycle into the dump queue.
module yf_dump_collect
  import yf_pkg::*;
#(
    parameter  int unsigned NUM_LANES = 16,
    parameter  int unsigned DEPTH     = 16,
    parameter  type         DUMP_T    = dump_t,
    localparam int unsigned LANE_W    = $clog2(NUM_LANES),
    localparam int unsigned COUNT_W   = $clog2(DEPTH + 1)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // lanes
    input  logic  [NUM_LANES-1:0] i_lane_valid,
    input  DUMP_T [NUM_LANES-1:0] i_lane_dump,
    output logic  [NUM_LANES-1:0] o_lane_ready,
    // queue output
    output logic                  o_dump_valid,
    output DUMP_T                 o_dump,
    input  logic                  i_dump_ready,
    // status
    output logic  [  COUNT_W-1:0] o_count,
    output logic  [  COUNT_W-1:0] o_high_water,
    input  logic                  i_high_water_clear
);

  // LANE PICK
  logic [LANE_W-1:0] ptr_r;
  logic [LANE_W-1:0] pick;
  logic              pick_valid;
  logic              queue_ready;
  logic              push;

  always_comb begin
    logic [LANE_W-1:0] first_any;
    logic [LANE_W-1:0] first_after;
    logic              found_after;

    first_any   = '0;
    first_after = '0;
    found_after = 1'b0;
    for (int lane = NUM_LANES - 1; lane >= 0; lane--) begin
      if (i_lane_valid[lane]) begin
        first_any = LANE_W'(lane);
        if (LANE_W'(lane) >= ptr_r) begin
          first_after = LANE_W'(lane);
          found_after = 1'b1;
        end
      end
    end
    pick_valid = |i_lane_valid;
    pick       = found_after ? first_after : first_any;
  end

  assign push = pick_valid && queue_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r <= '0;
    end else if (push) begin
      ptr_r <= (32'(pick) == NUM_LANES - 1) ? '0 : pick + 1'b1;
    end
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_ready
    assign o_lane_ready[lane] = push && pick == LANE_W'(lane);
  end

  // QUEUE
  yf_fifo #(
      .DEPTH(DEPTH),
      .WIDTH($bits(DUMP_T))
  ) u_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (pick_valid),
      .o_in_ready (queue_ready),
      .i_in_data  (i_lane_dump[pick]),
      .o_out_valid(o_dump_valid),
      .i_out_ready(i_dump_ready),
      .o_out_data (o_dump),
      .o_count    (o_count)
  );

  // HIGH-WATER MARK
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_high_water <= '0;
    end else if (i_high_water_clear) begin
      o_high_water <= o_count;
    end else if (o_count > o_high_water) begin
      o_high_water <= o_count;
    end
  end

  // ASSERTIONS
`ifndef FORMAL
`ifndef SYNTHESIS
  // Per-channel sequence check at both ends of the queue. A dump follows the
  // channel's previous one by one epoch, jumps ahead only when flagged
  // dropped, and restarts anywhere when flagged start.
  logic [MAX_CHANNELS-1:0] in_seen_r;
  seq_t [MAX_CHANNELS-1:0] in_seq_r;
  logic [MAX_CHANNELS-1:0] out_seen_r;
  seq_t [MAX_CHANNELS-1:0] out_seq_r;
  ch_t                     in_channel;
  seq_t                    in_seq;
  logic                    in_start;
  logic                    in_dropped;
  logic                    pop;
  logic                    in_order;
  logic                    out_order;

  assign in_channel = i_lane_dump[pick].channel;
  assign in_seq     = i_lane_dump[pick].seq;
  assign in_start   = i_lane_dump[pick].flags.start;
  assign in_dropped = i_lane_dump[pick].flags.dropped;
  assign pop        = o_dump_valid && i_dump_ready;

  function automatic logic seq_follows(logic seen, seq_t last, seq_t seq, logic start,
                                       logic dropped);
    seq_t step;
    step = seq - last;
    if (!seen || start) begin
      return 1'b1;
    end
    return dropped ? step > 16'd1 && step < 16'h8000 : step == 16'd1;
  endfunction

  assign in_order = seq_follows(
      in_seen_r[in_channel], in_seq_r[in_channel], in_seq, in_start, in_dropped
  );
  assign out_order = seq_follows(
      out_seen_r[o_dump.channel],
      out_seq_r[o_dump.channel],
      o_dump.seq,
      o_dump.flags.start,
      o_dump.flags.dropped
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_seen_r  <= '0;
      out_seen_r <= '0;
    end else begin
      if (push) begin
        in_seen_r[in_channel] <= 1'b1;
        in_seq_r[in_channel]  <= in_seq;
      end
      if (pop) begin
        out_seen_r[o_dump.channel] <= 1'b1;
        out_seq_r[o_dump.channel]  <= o_dump.seq;
      end
    end
  end

  a_lane_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> in_order);

  a_queue_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> out_order);

  a_lane_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push |-> 32'(in_channel[CH_W-1:SLOT_W]) == 32'(pick));

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane_held
    a_lane_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_lane_valid[lane] && !o_lane_ready[lane] |=> i_lane_valid[lane]);
  end

  // QUEUE ACCOUNTING
  a_count_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> o_count == $past(
      o_count
  ) + COUNT_W'($past(
      push
  )) - COUNT_W'($past(
      pop
  )));

  a_high_water_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> o_high_water >= $past(o_count));

  a_no_idle_refusal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    |i_lane_valid && 32'(o_count) != DEPTH |-> |o_lane_ready);
`endif

  // lane handshake
  a_one_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_lane_ready));

  a_high_water_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(o_high_water) <= DEPTH);
`endif

endmodule
