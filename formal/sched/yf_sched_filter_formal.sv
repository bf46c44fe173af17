// Filter path proof harness for the update scheduler at a small size.
module yf_sched_filter_formal
  import yf_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS   = 2,
    parameter int unsigned ENGINE_THREADS = 2
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_prm_valid,
    input logic       i_prm_channel,
    input logic       i_prm_bank,
    input logic       i_prm_other,  // a write of another word, which must not count
    input logic       i_prm_kalman,
    input logic       i_lres_valid,
    input logic       i_lres_channel,
    input logic       i_lres_gen,
    input logic       i_kf_ready,
    input logic       i_kf_res_valid,
    input logic       i_upd_ready
);

  // Each loop result carries a tag in the item's sequence field, in the loop result's C/N0 and,
  // through the engine, in the filter state. The tag is the result's path and its arrival count
  // on that path. The count wraps, which is safe because a path never holds more than 7 results.
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned ENGINE_W = $clog2(ENGINE_THREADS + 1);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [COUNT_W:0] tag_t;  // path, 1 for Kalman, and count

  logic           init_r = 1'b1;
  prm_write_t     prm;
  item_t          lres_item;
  loop_result_t   lres;
  logic           lres_ready;
  logic           kf_valid;
  item_t          kf_item;
  logic           kf_ready;
  ch_t            kf_res_channel;
  filter_result_t kf_res;
  logic           kf_res_ready;
  logic           upd_valid;
  item_t          upd_item;
  loop_result_t   upd_res;
  filter_result_t upd_filter;

  logic           lres_fire;
  logic           kf_fire;
  logic           kf_res_fire;
  logic           upd_fire;
  logic           lres_route;  // path of the offered loop result
  tag_t           lres_tag;
  tag_t           upd_tag;
  tag_t           kf_tag;

  // LOOP RESULTS
  always_comb begin
    prm               = '0;
    prm.channel       = ch_t'(i_prm_channel);
    prm.bank          = i_prm_bank;
    prm.addr          = i_prm_other ? {PRM_UNIT_FILTER, 8'h01} : {PRM_UNIT_FILTER, 8'h00};
    prm.data[0]       = i_prm_kalman;
    lres_item         = '0;
    lres_item.channel = ch_t'(i_lres_channel);
    lres_item.gen     = i_lres_gen;
    lres_item.kind    = ITEM_UPDATE;
    lres_item.seq     = seq_t'(lres_tag);
    lres              = '0;
    lres.cn0          = 16'(lres_tag);
  end

  yf_update_sched #(
      .NUM_LANES(1),
      .NUM_CHANNELS(NUM_CHANNELS),
      .ENGINE_THREADS(ENGINE_THREADS)
  ) u_dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_reg('0),
      .o_reg_rdata(),
      .i_prm_valid(i_prm_valid),
      .i_prm(prm),
      .i_item_valid(1'b0),
      .i_item('0),
      .o_item_ready(),
      .o_loop_valid(),
      .o_loop_item(),
      .i_loop_ready(1'b0),
      .o_epoch_valid(),
      .o_epoch_item(),
      .i_epoch_ready(1'b0),
      .i_done_valid(1'b0),
      .i_done_channel('0),
      .i_lres_valid(i_lres_valid),
      .i_lres_item(lres_item),
      .i_lres(lres),
      .o_lres_ready(lres_ready),
      .o_kf_valid(kf_valid),
      .o_kf_item(kf_item),
      .i_kf_ready(kf_ready),
      .i_kf_res_valid(i_kf_res_valid),
      .i_kf_res_channel(kf_res_channel),
      .i_kf_res(kf_res),
      .o_kf_res_ready(kf_res_ready),
      .o_scalar_valid(),
      .o_scalar_channel(),
      .o_upd_valid(upd_valid),
      .o_upd_item(upd_item),
      .o_upd_res(upd_res),
      .o_upd_filter(upd_filter),
      .i_upd_ready(i_upd_ready)
  );

  assign lres_fire   = i_lres_valid && lres_ready;
  assign kf_fire     = kf_valid && kf_ready;
  assign kf_res_fire = i_kf_res_valid && kf_res_ready;
  assign upd_fire    = upd_valid && i_upd_ready;
  assign upd_tag     = tag_t'(upd_item.seq);
  assign kf_tag      = tag_t'(kf_item.seq);

  // ENGINE
  // The engine holds at most ENGINE_THREADS items and returns them in the
  // order it took them, each with its tag in the first state word.
  tag_t                engine_tag_r    [ENGINE_THREADS];
  ch_t                 engine_channel_r[ENGINE_THREADS];
  logic [ENGINE_W-1:0] engine_count_r;

  assign kf_ready = i_kf_ready && 32'(engine_count_r) < ENGINE_THREADS;

  always_comb begin
    kf_res          = '0;
    kf_res.state[0] = 32'(engine_tag_r[0]);
    kf_res_channel  = engine_channel_r[0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      engine_count_r <= '0;
    end else begin
      engine_count_r <= engine_count_r + ENGINE_W'(kf_fire) - ENGINE_W'(kf_res_fire);
      for (int k = 0; k < ENGINE_THREADS; k++) begin
        if (kf_res_fire) begin
          engine_tag_r[k]     <= (k + 1 < ENGINE_THREADS) ? engine_tag_r[k+1] : '0;
          engine_channel_r[k] <= (k + 1 < ENGINE_THREADS) ? engine_channel_r[k+1] : '0;
        end
        if (kf_fire && 32'(engine_count_r) - 32'(kf_res_fire) == k) begin
          engine_tag_r[k]     <= kf_tag;
          engine_channel_r[k] <= kf_item.channel;
        end
      end
    end
  end

  // SCOREBOARD
  // The harness keeps its own copy of the Kalman-mode bits and counts the
  // results of each path as they arrive, reach the engine and leave.
  logic [NUM_CHANNELS-1:0][1:0] mode_r;
  count_t              arrived_r[2];
  count_t              delivered_r[2];
  count_t              engine_taken_r;
  count_t              inside_r[2];  // arrived and not yet delivered
  logic                lres_wait_r;  // an offered loop result was not taken
  logic                kf_res_wait_r;

  assign lres_route = mode_r[i_lres_channel][i_lres_gen];
  assign lres_tag   = {lres_route, arrived_r[lres_route]};

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    lres_wait_r   <= i_rst_n && i_lres_valid && !lres_ready;
    kf_res_wait_r <= i_rst_n && i_kf_res_valid && !kf_res_ready;
    if (!i_rst_n) begin
      mode_r         <= '0;
      arrived_r      <= '{default: '0};
      delivered_r    <= '{default: '0};
      engine_taken_r <= '0;
      inside_r       <= '{default: '0};
    end else begin
      if (i_prm_valid && !i_prm_other) begin
        mode_r[i_prm_channel][i_prm_bank] <= i_prm_kalman;
      end
      if (kf_fire) begin
        engine_taken_r <= engine_taken_r + 1'b1;
      end
      for (int path = 0; path < 2; path++) begin
        logic arrive;
        logic leave;
        arrive = lres_fire && lres_route == 1'(path);
        leave  = upd_fire && upd_tag[COUNT_W] == 1'(path);
        if (arrive) arrived_r[path] <= arrived_r[path] + 1'b1;
        if (leave) delivered_r[path] <= delivered_r[path] + 1'b1;
        inside_r[path] <= inside_r[path] + count_t'(arrive) - count_t'(leave);
      end
    end
  end

  // ENVIRONMENT
  // The loop unit and the engine hold valid until the transfer.
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    assume (32'(i_prm_channel) < NUM_CHANNELS);
    assume (32'(i_lres_channel) < NUM_CHANNELS);
    if (i_kf_res_valid) begin
      assume (engine_count_r != '0);
    end
    if (lres_wait_r) begin
      assume (i_lres_valid);
    end
    if (kf_res_wait_r) begin
      assume (i_kf_res_valid);
    end
  end

  // The channel and generation of an offered loop result stay until it is
  // taken. The tag and the result follow from the harness's own state.
  logic lres_channel_r;
  logic lres_gen_r;

  always_ff @(posedge i_clk) begin
    lres_channel_r <= i_lres_channel;
    lres_gen_r     <= i_lres_gen;
  end

  always_comb begin
    if (lres_wait_r) begin
      assume (i_lres_channel == lres_channel_r && i_lres_gen == lres_gen_r);
    end
  end

  // PROPERTIES
  always_comb begin
    if (i_rst_n && !init_r) begin
      // the engine sees exactly the Kalman results, once each and in order
      if (kf_fire) begin
        assert (kf_tag == {1'b1, engine_taken_r});
        assert (count_t'(arrived_r[1] - engine_taken_r) != '0);
      end
      assert (count_t'(arrived_r[1] - engine_taken_r) <= inside_r[1]);

      // every result reaches the composer once, in order on its path, with
      // its own loop and filter results
      if (upd_valid) begin
        assert (upd_tag[COUNT_W-1:0] == delivered_r[upd_tag[COUNT_W]]);
        assert (inside_r[upd_tag[COUNT_W]] != '0);
        assert (tag_t'(upd_res.cn0) == upd_tag);
        assert (upd_filter.kalman == upd_tag[COUNT_W]);
        if (upd_tag[COUNT_W]) begin
          assert (tag_t'(upd_filter.state[0]) == upd_tag);
        end else begin
          assert (upd_filter == '0);
        end
      end
      for (int path = 0; path < 2; path++) begin
        assert (count_t'(arrived_r[path] - delivered_r[path]) == inside_r[path]);
      end

      // nothing leaves the scheduler except through the composer's port
      assert (32'(inside_r[0]) + 32'(inside_r[1]) == 32'(u_dut.in_valid_r) + 32'(u_dut.wait_count) +
              32'(upd_valid) + 32'(u_dut.skid_valid_r));
      assert (32'(u_dut.wait_count) == 32'(u_dut.filter_queue_count) + 32'(engine_count_r));
    end
  end

  // REACHABILITY
  // Kept through reset, so that the covers can ask for traffic on both sides of one.
  logic any_delivery_r = 1'b0;
  logic reset_after_delivery_r = 1'b0;
  logic last_route_r;

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r && upd_fire) begin
      any_delivery_r <= 1'b1;
      last_route_r <= upd_filter.kalman;
    end
    if (!i_rst_n && any_delivery_r) begin
      reset_after_delivery_r <= 1'b1;
    end
  end

  always_comb begin
    if (i_rst_n && !init_r) begin
      cover (32'(u_dut.wait_count) == ENGINE_THREADS + 2 && lres_fire && !mode_r[i_lres_channel][i_lres_gen]);
      cover (upd_fire && any_delivery_r && upd_filter.kalman && !last_route_r);
      cover (upd_fire && any_delivery_r && !upd_filter.kalman && last_route_r && engine_count_r != '0);
      cover (upd_fire && reset_after_delivery_r && upd_filter.kalman);
    end
  end

endmodule
