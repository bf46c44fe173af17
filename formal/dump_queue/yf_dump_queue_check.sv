// Formal harness of the dump collector and queue with two lanes, a four-entry queue and a narrow payload.
module yf_dump_queue_check
  import yf_pkg::*;
(
    input logic            i_clk,
    input logic            i_rst_n,
    input logic [1:0]      i_offer,  // a lane has a new dump to offer
    input logic [1:0]      i_slot,  // slot 0 or 5 of that lane
    input logic [1:0]      i_skip,  // the slot dropped its previous epoch
    input logic [1:0]      i_watch,  // the channel whose dumps are followed, held constant
    input logic            i_out_ready
);

  localparam int unsigned LANES = 2;
  localparam int unsigned DEPTH = 4;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  typedef logic [1:0] channel_t;  // lane, and slot 0 or 5
  typedef logic [3:0] small_seq_t;  // epoch numbers wrap at 16 here

  // The queue moves its payload without looking at it, so the proof uses the
  // dump fields it checks, in the order of dump_t, and a check word.
  typedef struct packed {
    ch_t                channel;
    struct packed {logic dropped;} flags;
    seq_t               seq;
    logic [       19:0] samples;  // index among the channel's dumps
    logic [CH_W+15:0]   epoch_time;  // check word, the channel and epoch number
  } small_dump_t;

  // RESET AT START AND THE WATCHED CHANNEL
  // Each property is checked for one channel that the solver picks, which
  // stands for every channel.
  logic     init_r = 1'b1;
  channel_t watch_r;

  always_ff @(posedge i_clk) begin
    init_r  <= 1'b0;
    watch_r <= i_watch;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_watch == watch_r);
    end
  end

  // LANE SOURCES
  // Each lane offers one dump at a time and holds it until taken. A dump of
  // the watched channel carries the next epoch number, one more than the
  // last, or two more and flagged dropped, and its index among the channel's
  // dumps. Dumps of other channels carry zeros.
  logic        [LANES-1:0] lane_valid_r;
  small_dump_t [LANES-1:0] lane_dump_r;
  logic        [LANES-1:0] lane_ready;
  logic        [LANES-1:0] lane_watched;
  small_seq_t              next_seq_r;
  logic        [      3:0] pushed_r;
  logic        [      3:0] popped_r;
  small_seq_t              last_out_r;
  logic                    seen_out_r;
  logic        [      3:0] total_in_r;
  logic        [      3:0] total_out_r;
  logic                    out_valid;
  small_dump_t             out_dump;
  logic        [COUNT_W-1:0] count;
  logic        [COUNT_W-1:0] high_water;

  yf_dump_collect #(
      .NUM_LANES(LANES),
      .DEPTH    (DEPTH),
      .DUMP_T   (small_dump_t)
  ) u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_lane_valid      (lane_valid_r),
      .i_lane_dump       (lane_dump_r),
      .o_lane_ready      (lane_ready),
      .o_dump_valid      (out_valid),
      .o_dump            (out_dump),
      .i_dump_ready      (i_out_ready),
      .o_count           (count),
      .o_high_water      (high_water),
      .i_high_water_clear(1'b0)
  );

  for (genvar lane = 0; lane < LANES; lane++) begin : g_watched
    assign lane_watched[lane] = {lane_dump_r[lane].channel[3], lane_dump_r[lane].channel[0]} == watch_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_valid_r <= '0;
      lane_dump_r  <= '0;
      next_seq_r   <= '0;
      pushed_r     <= '0;
      total_in_r   <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_ready[lane] && lane_watched[lane]) begin
          pushed_r <= pushed_r + 1'b1;
        end
        if (!lane_valid_r[lane] || lane_ready[lane]) begin
          lane_valid_r[lane] <= i_offer[lane];
          if (i_offer[lane]) begin
            channel_t   channel;
            small_seq_t seq;
            logic [3:0] index;
            channel = {1'(lane), i_slot[lane]};
            if (channel == watch_r) begin
              seq = next_seq_r + (i_skip[lane] ? 4'd2 : 4'd1);
              // earlier dumps of the channel are all taken, as only this lane holds them
              index = pushed_r + ((lane_ready[lane] && lane_watched[lane]) ? 4'd1 : 4'd0);
              next_seq_r <= seq;
            end else begin
              seq   = '0;
              index = '0;
            end
            lane_dump_r[lane].channel       <= {3'd0, 1'(lane), i_slot[lane], 1'b0, i_slot[lane]};
            lane_dump_r[lane].flags.dropped <= i_skip[lane];
            lane_dump_r[lane].seq           <= 16'(seq);
            lane_dump_r[lane].samples       <= 20'(index);
            lane_dump_r[lane].epoch_time    <= {3'd0, 1'(lane), i_slot[lane], 1'b0, i_slot[lane], 16'(seq)};
          end
        end
      end
      total_in_r <= total_in_r + 4'(lane_ready[0]) + 4'(lane_ready[1]);
    end
  end

  // OUTPUT SIDE
  logic       pop;
  logic       out_watched;
  small_seq_t step;

  assign pop         = out_valid && i_out_ready;
  assign out_watched = {out_dump.channel[3], out_dump.channel[0]} == watch_r;
  assign step        = out_dump.seq[3:0] - last_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      popped_r    <= '0;
      last_out_r  <= '0;
      seen_out_r  <= 1'b0;
      total_out_r <= '0;
    end else if (pop) begin
      total_out_r <= total_out_r + 1'b1;
      if (out_watched) begin
        popped_r   <= popped_r + 1'b1;
        last_out_r <= out_dump.seq[3:0];
        seen_out_r <= 1'b1;
      end
    end
  end

  // PROPERTIES
  // nothing lost or duplicated: the k-th dump of the channel out is its k-th in
  a_channel_index :
  assert property (@(posedge i_clk) !i_rst_n || !pop || !out_watched || out_dump.samples[3:0] == popped_r);

  // per-channel order: one epoch on, or two when flagged dropped
  a_channel_seq :
  assert property (@(posedge i_clk) !i_rst_n || !pop || !out_watched || !seen_out_r ||
                   (out_dump.flags.dropped ? step == 4'd2 : step == 4'd1));

  // every dump leaves with the content it entered with
  a_content :
  assert property (@(posedge i_clk) !i_rst_n || !pop ||
                   (out_dump.epoch_time == {out_dump.channel, out_dump.seq} &&
                    out_dump.channel[6:4] == 3'd0 && out_dump.channel[2] == out_dump.channel[0] &&
                    out_dump.channel[1] == 1'b0 && out_dump.seq[15:4] == 12'd0));

  // every dump taken from a lane is in the queue or has left it
  a_occupancy :
  assert property (@(posedge i_clk) !i_rst_n || total_in_r - total_out_r == 4'(count));

  // the mark follows the level one cycle later
  logic [COUNT_W-1:0] count_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_prev_r <= '0;
    end else begin
      count_prev_r <= count;
    end
  end

  a_high_water :
  assert property (@(posedge i_clk) !i_rst_n || (high_water >= count_prev_r && 32'(high_water) <= DEPTH));

  // a free queue slot is never refused to a waiting lane
  a_no_idle_refusal :
  assert property (@(posedge i_clk) !i_rst_n || init_r || !(|lane_valid_r) || 32'(count) == DEPTH ||
                   |lane_ready);

  // INDUCTION INVARIANTS
  // These tie the queue's pointers and stored words to the harness counters,
  // so that induction starts only from states that reset can reach. The queue
  // is walked from its head, and the watched channel's dumps in it, then in
  // its lane register, must carry consecutive indices and a valid epoch chain.
  localparam int unsigned ADDR_W = $clog2(DEPTH);

  function automatic logic content_ok(small_dump_t dump);
    return dump.epoch_time == {dump.channel, dump.seq} && dump.channel[6:4] == 3'd0 &&
           dump.channel[2] == dump.channel[0] && dump.channel[1] == 1'b0 && dump.seq[15:4] == 12'd0;
  endfunction

  function automatic logic follows(small_dump_t dump, small_seq_t last);
    small_seq_t gap;
    gap = dump.seq[3:0] - last;
    return dump.flags.dropped ? gap == 4'd2 : gap == 4'd1;
  endfunction

  function automatic logic is_watched(small_dump_t dump, channel_t watch);
    return {dump.channel[3], dump.channel[0]} == watch;
  endfunction

  logic [ADDR_W-1:0] head;
  logic [ADDR_W-1:0] tail;

  assign head = u_dut.u_queue.g_flops.rd_addr_r;
  assign tail = u_dut.u_queue.wr_addr_r;

  always_comb begin
    small_seq_t chain_seq;
    logic [3:0] chain_index;
    small_dump_t entry;

    chain_seq   = last_out_r;
    chain_index = popped_r;
    if (i_rst_n && !init_r) begin
      // queue control
      assert (32'(count) <= DEPTH);
      assert (u_dut.u_queue.not_full_r == (32'(count) != DEPTH));
      assert (u_dut.u_queue.g_flops.out_valid_r == (count != '0));
      assert (tail == ADDR_W'(head + ADDR_W'(count)));
      assert (high_water >= count_prev_r && 32'(high_water) <= DEPTH);

      // queue words, head first
      for (int unsigned j = 0; j < DEPTH; j++) begin
        entry = u_dut.u_queue.g_flops.mem_r[ADDR_W'(head+ADDR_W'(j))];
        if (j < 32'(count)) begin
          assert (content_ok(entry));
          if (is_watched(entry, watch_r)) begin
            assert (entry.samples[3:0] == chain_index);
            assert (follows(entry, chain_seq));
            chain_index = chain_index + 1'b1;
            chain_seq   = entry.seq[3:0];
          end
        end
      end
      assert (pushed_r == chain_index);

      // lane registers, behind the queue
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_valid_r[lane]) begin
          assert (content_ok(lane_dump_r[lane]));
          assert (lane_dump_r[lane].channel[3] == 1'(lane));
          if (lane_watched[lane]) begin
            assert (lane_dump_r[lane].samples[3:0] == chain_index);
            assert (follows(lane_dump_r[lane], chain_seq));
            chain_seq = lane_dump_r[lane].seq[3:0];
          end
        end
      end
      assert (next_seq_r == chain_seq);
    end
  end

  // REACHABILITY
  // A full queue behind a wrapped pointer, with both lanes waiting and a
  // dropped epoch of the watched channel leaving it.
  always_comb begin
    if (i_rst_n && !init_r) begin
      cover (32'(count) == DEPTH && head != '0 && &lane_valid_r && pop && out_watched && out_dump.flags.dropped &&
             seen_out_r);
    end
  end

endmodule
