// Per-class record staging and the credit arbiter in front of the ring writer.
module yf_host_rec_arb
  import yf_pkg::*;
  import yf_host_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // PRODUCERS
    input  logic      [NUM_CLASSES-1:0] i_rec_valid,
    output logic      [NUM_CLASSES-1:0] o_rec_ready,
    input  rec_beat_t                   i_rec        [NUM_CLASSES],
    // CREDITS
    input  logic      [            3:0] i_credit     [NUM_CLASSES],
    // WRITER
    output logic                        o_grant_valid,
    output logic      [            2:0] o_grant_class,
    input  logic                        i_grant_take,
    output logic      [NUM_CLASSES-1:0] o_beat_valid,
    output rec_beat_t                   o_beat       [NUM_CLASSES],
    input  logic      [NUM_CLASSES-1:0] i_beat_pop
);

  localparam int unsigned AVAIL_W = 3;

  // STAGING
  // Each FIFO holds two records of its class.
  logic [NUM_CLASSES-1:0] push;
  logic [AVAIL_W-1:0] avail_r[NUM_CLASSES];  // whole records staged and not yet granted
  logic [NUM_CLASSES-1:0] has_record;

  for (genvar rec_class = 0; rec_class < NUM_CLASSES; rec_class++) begin : g_stage

    localparam int unsigned DEPTH = 2 * record_beats(rec_class);
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

    logic [COUNT_W-1:0] count;
    logic               granted;
    logic               staged;

    yf_fifo #(
        .DEPTH(DEPTH),
        .WIDTH($bits(rec_beat_t))
    ) u_fifo (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_in_valid(i_rec_valid[rec_class]),
        .o_in_ready(o_rec_ready[rec_class]),
        .i_in_data(i_rec[rec_class]),
        .o_out_valid(o_beat_valid[rec_class]),
        .i_out_ready(i_beat_pop[rec_class]),
        .o_out_data(o_beat[rec_class]),
        .o_count(count)
    );

    assign push[rec_class] = i_rec_valid[rec_class] && o_rec_ready[rec_class];
    assign staged = push[rec_class] && i_rec[rec_class].last;
    assign granted = i_grant_take && o_grant_class == 3'(rec_class);
    assign has_record[rec_class] = avail_r[rec_class] != '0;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        avail_r[rec_class] <= '0;
      end else begin
        avail_r[rec_class] <= avail_r[rec_class] + AVAIL_W'(staged) - AVAIL_W'(granted);
      end
    end

    a_pop_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_pop[rec_class] |-> o_beat_valid[rec_class]);

    a_avail_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) avail_r[rec_class] <= 3'd2);

    a_record_length :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count) <= DEPTH);

  end

  // CREDIT ARBITER
  // The class in turn keeps the writer while it has records and credit. Otherwise
  // the turn passes to the next class in order that has a record, and the class in
  // turn starts a fresh turn only when no other class has one.
  logic [2:0] turn_r;
  logic [3:0] used_r;  // records sent in this turn
  logic       turn_keeps;
  logic       other_found;
  logic [2:0] other_class;

  // Eight-entry copies keep every 3-bit class index inside its array.
  logic [7:0] has_pad;
  logic [3:0] credit_pad                           [8];

  always_comb begin
    has_pad = '0;
    for (int slot = 0; slot < 8; slot++) begin
      credit_pad[slot] = '0;
    end
    for (int rec_class = 0; rec_class < NUM_CLASSES; rec_class++) begin
      has_pad[rec_class] = has_record[rec_class];
      credit_pad[rec_class] = i_credit[rec_class];
    end
  end

  assign turn_keeps = has_pad[turn_r] && used_r < credit_pad[turn_r];

  always_comb begin
    other_found = 1'b0;
    other_class = turn_r;
    for (int step = 1; step < NUM_CLASSES; step++) begin
      logic [3:0] candidate;
      candidate = 4'(turn_r) + 4'(step);
      if (candidate >= 4'(NUM_CLASSES)) begin
        candidate = candidate - 4'(NUM_CLASSES);
      end
      if (!other_found && has_pad[candidate[2:0]]) begin
        other_found = 1'b1;
        other_class = candidate[2:0];
      end
    end
  end

  assign o_grant_valid = turn_keeps || other_found || has_pad[turn_r];
  assign o_grant_class = (turn_keeps || !other_found) ? turn_r : other_class;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_r <= '0;
      used_r <= '0;
    end else if (i_grant_take) begin
      if (turn_keeps) begin
        used_r <= used_r + 4'd1;
      end else begin
        turn_r <= o_grant_class;
        used_r <= 4'd1;
      end
    end
  end

  // ASSERTIONS
  a_grant_has_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_grant_valid |-> has_pad[o_grant_class]);

  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant_take |-> o_grant_valid);

  a_used_within_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_grant_take && turn_keeps |-> used_r < credit_pad[turn_r]);

endmodule
