// Service-bound proof harness for the update scheduler at a small size.
module yf_update_sched_formal
  import yf_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 2,
    parameter int unsigned ACCEPT       = 3,  // most cycles between two transfers of a destination
    parameter bit          PACED        = 1,  // destinations take an item exactly when allowed, else free
    parameter bit          CHECK_WAITS  = 1,  // service bound, flight and kinds
    parameter bit          CHECK_ORDER  = 1   // item accounting
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_item_valid,
    input logic [1:0] i_item_channel,
    input logic       i_item_update,
    input logic [8:0] i_item_flags,
    input logic       i_loop_ready,
    input logic       i_epoch_ready,
    input logic       i_done_valid,
    input logic [1:0] i_done_channel,
    input logic       i_prm_valid,
    input logic       i_prm_bank,
    input logic       i_prm_kalman,
    input logic       i_lres_valid,
    input logic [1:0] i_lres_channel,
    input logic       i_lres_gen,
    input logic       i_kf_ready,
    input logic       i_kf_res_valid,
    input logic       i_upd_ready
);

  localparam int unsigned BOUND = ACCEPT * NUM_CHANNELS;
  localparam int unsigned SERVICE_CYCLES = 2 * NUM_CHANNELS - 1;  // wait without stalled cycles
  localparam int unsigned WAIT_W = 8;

  item_t item;
  logic  item_ready;
  logic  loop_valid;
  item_t loop_item;
  logic  epoch_valid;
  item_t epoch_item;
  logic  loop_ready;
  logic  epoch_ready;
  logic  loop_fire;
  logic  epoch_fire;
  logic  init_r = 1'b1;
  prm_write_t prm;
  item_t      lres_item;

  logic [3:0] arrival_seq_r[NUM_CHANNELS];  // arrivals of each channel so far

  always_comb begin
    item         = '0;
    item.channel = ch_t'(i_item_channel);
    item.kind    = i_item_update ? ITEM_UPDATE : ITEM_EPOCH;
    item.dflags  = dump_flags_t'(i_item_flags);
    item.seq     = seq_t'(arrival_seq_r[i_item_channel[0]]);
  end

  // FILTER PATH
  // The loop results, the engine and the composer's update port are left
  // free, as nothing of the filter path reaches the request buffer.
  always_comb begin
    prm               = '0;
    prm.bank          = i_prm_bank;
    prm.addr          = {PRM_UNIT_FILTER, 8'h00};
    prm.data[0]       = i_prm_kalman;
    lres_item         = '0;
    lres_item.channel = ch_t'(i_lres_channel);
    lres_item.gen     = i_lres_gen;
    lres_item.kind    = ITEM_UPDATE;
  end

  yf_update_sched #(
      .NUM_LANES(1),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_reg('0),
      .o_reg_rdata(),
      .i_prm_valid(i_prm_valid),
      .i_prm(prm),
      .i_item_valid(i_item_valid),
      .i_item(item),
      .o_item_ready(item_ready),
      .o_loop_valid(loop_valid),
      .o_loop_item(loop_item),
      .i_loop_ready(loop_ready),
      .o_epoch_valid(epoch_valid),
      .o_epoch_item(epoch_item),
      .i_epoch_ready(epoch_ready),
      .i_done_valid(i_done_valid),
      .i_done_channel(ch_t'(i_done_channel)),
      .i_lres_valid(i_lres_valid),
      .i_lres_item(lres_item),
      .i_lres('0),
      .o_lres_ready(),
      .o_kf_valid(),
      .o_kf_item(),
      .i_kf_ready(i_kf_ready),
      .i_kf_res_valid(i_kf_res_valid),
      .i_kf_res_channel('0),
      .i_kf_res('0),
      .o_kf_res_ready(),
      .o_scalar_valid(),
      .o_scalar_channel(),
      .o_upd_valid(),
      .o_upd_item(),
      .o_upd_res(),
      .o_upd_filter(),
      .i_upd_ready(i_upd_ready)
  );

  assign loop_fire  = loop_valid && loop_ready;
  assign epoch_fire = epoch_valid && epoch_ready;

  // ENVIRONMENT
  // A paced destination takes an offered item ACCEPT cycles after its previous
  // transfer. The composer reports only channels in flight.
  logic [NUM_CHANNELS-1:0] flight_r;
  logic [WAIT_W-1:0] loop_since_r;
  logic [WAIT_W-1:0] epoch_since_r;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (!i_rst_n) begin
      flight_r      <= '0;
      loop_since_r  <= WAIT_W'(ACCEPT);
      epoch_since_r <= WAIT_W'(ACCEPT);
    end else begin
      loop_since_r  <= loop_fire ? WAIT_W'(1) : (loop_since_r < WAIT_W'(ACCEPT)) ? loop_since_r + 1'b1 : loop_since_r;
      epoch_since_r <= epoch_fire ? WAIT_W'(1) : (epoch_since_r < WAIT_W'(ACCEPT)) ? epoch_since_r + 1'b1 : epoch_since_r;
      if (i_done_valid) begin
        flight_r[i_done_channel] <= 1'b0;
      end
      if (loop_fire) begin
        flight_r[loop_item.channel[1:0]] <= 1'b1;
      end
      if (epoch_fire) begin
        flight_r[epoch_item.channel[1:0]] <= 1'b1;
      end
    end
  end

  assign loop_ready  = PACED ? loop_since_r >= WAIT_W'(ACCEPT) : i_loop_ready;
  assign epoch_ready = PACED ? epoch_since_r >= WAIT_W'(ACCEPT) : i_epoch_ready;

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    assume (32'(i_item_channel) < NUM_CHANNELS);
    assume (32'(i_done_channel) < NUM_CHANNELS);
    if (i_rst_n && i_done_valid) begin
      assume (flight_r[i_done_channel]);
    end
  end

  // WAITING ITEMS
  // An item waits from the cycle it is queued until its transfer.
  logic [NUM_CHANNELS-1:0] waiting_r;
  logic [NUM_CHANNELS-1:0] waiting_update_r;
  logic [WAIT_W-1:0] wait_r[NUM_CHANNELS];
  logic [WAIT_W-1:0] overtaken_r[NUM_CHANNELS];
  logic [WAIT_W-1:0] unstalled_r[NUM_CHANNELS];  // cycles of the wait in which the destination did not stall
  logic              loop_stall;
  logic              epoch_stall;

  assign loop_stall  = loop_valid && !loop_ready;
  assign epoch_stall = epoch_valid && !epoch_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r <= '0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        wait_r[c]      <= '0;
        overtaken_r[c] <= '0;
        unstalled_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (waiting_r[c]) begin
          wait_r[c] <= (wait_r[c] != '1) ? wait_r[c] + 1'b1 : wait_r[c];
          if (!(waiting_update_r[c] ? loop_stall : epoch_stall) && unstalled_r[c] != '1) begin
            unstalled_r[c] <= unstalled_r[c] + 1'b1;
          end
          if ((loop_fire && waiting_update_r[c] && loop_item.channel[1:0] != c[1:0]) ||
              (epoch_fire && !waiting_update_r[c] && epoch_item.channel[1:0] != c[1:0])) begin
            overtaken_r[c] <= overtaken_r[c] + 1'b1;
          end
        end
      end
      if (loop_fire) begin
        waiting_r[loop_item.channel[1:0]] <= 1'b0;
      end
      if (epoch_fire) begin
        waiting_r[epoch_item.channel[1:0]] <= 1'b0;
      end
      for (int k = 0; k < 2; k++) begin
        if (u_dut.push[k]) begin
          waiting_r[u_dut.push_channel[k]]        <= 1'b1;
          waiting_update_r[u_dut.push_channel[k]] <= k == 0;
          wait_r[u_dut.push_channel[k]]           <= WAIT_W'(1);
          overtaken_r[u_dut.push_channel[k]]      <= '0;
          unstalled_r[u_dut.push_channel[k]]      <= '0;
        end
      end
    end
  end

  // ITEM ACCOUNTING
  // Each channel's accepted items that are neither transferred nor merged, oldest first, with
  // the flags that they and the items merged into them carry.
  logic       item_fire;
  logic [1:0] open_count_r[NUM_CHANNELS];
  logic [1:0][3:0] open_seq_r[NUM_CHANNELS];
  logic [1:0][8:0] open_flags_r[NUM_CHANNELS];
  logic [1:0]      open_merged_r[NUM_CHANNELS];

  assign item_fire = i_rst_n && i_item_valid && item_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        arrival_seq_r[c] <= '0;
        open_count_r[c]  <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        logic [1:0] count;
        logic [1:0][3:0] seqs;
        logic [1:0][8:0] flags;
        logic [1:0]      merged;
        count  = open_count_r[c];
        seqs   = open_seq_r[c];
        flags  = open_flags_r[c];
        merged = open_merged_r[c];
        if ((loop_fire && loop_item.channel[0] == c[0]) ||
            (epoch_fire && epoch_item.channel[0] == c[0])) begin
          seqs[0]   = seqs[1];
          flags[0]  = flags[1];
          merged[0] = merged[1];
          count     = count - 1'b1;
        end
        if (item_fire && i_item_channel[0] == c[0]) begin
          arrival_seq_r[c] <= arrival_seq_r[c] + 1'b1;
          if (u_dut.in_merge) begin
            flags[count-1'b1]  = flags[count-1'b1] | i_item_flags;
            merged[count-1'b1] = 1'b1;
          end else begin
            seqs[count]   = arrival_seq_r[c];
            flags[count]  = i_item_flags;
            merged[count] = 1'b0;
            count         = count + 1'b1;
          end
        end
        open_count_r[c]  <= count;
        open_seq_r[c]    <= seqs;
        open_flags_r[c]  <= flags;
        open_merged_r[c] <= merged;
      end
    end
  end

  // PROPERTIES
  // Each group is proved on its own, so that the solver keeps only the logic that the group reads.
  always_comb begin
    if (i_rst_n && !init_r && CHECK_WAITS) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (PACED) assert (!waiting_r[c] || wait_r[c] <= WAIT_W'(BOUND));
        assert (!waiting_r[c] || unstalled_r[c] <= WAIT_W'(SERVICE_CYCLES));
        assert (!waiting_r[c] || overtaken_r[c] <= WAIT_W'(NUM_CHANNELS - 1));
      end
      assert (!(loop_fire && flight_r[loop_item.channel[1:0]]));
      assert (!(epoch_fire && flight_r[epoch_item.channel[1:0]]));
      assert (!(loop_fire && epoch_fire && loop_item.channel == epoch_item.channel));
      assert (!loop_valid || loop_item.kind == ITEM_UPDATE);
      assert (!epoch_valid || epoch_item.kind == ITEM_EPOCH);
    end
  end

  // nothing lost or duplicated, and each channel's order kept: a transfer is the oldest open
  // item of its channel, with every flag merged into it
  always_comb begin
    if (i_rst_n && !init_r && CHECK_ORDER) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        assert (open_count_r[c] <= 2'd2);
        assert (!(item_fire && i_item_channel[0] == c[0] && u_dut.in_merge) ||
                open_count_r[c] != '0);
      end
      if (loop_fire) begin
        assert (open_count_r[loop_item.channel[0]] != '0);
        assert (loop_item.seq[3:0] == open_seq_r[loop_item.channel[0]][0]);
        assert (loop_item.dflags == dump_flags_t'(open_flags_r[loop_item.channel[0]][0]));
        assert (loop_item.iflags.sched_dropped == open_merged_r[loop_item.channel[0]][0]);
      end
      if (epoch_fire) begin
        assert (open_count_r[epoch_item.channel[0]] != '0);
        assert (epoch_item.seq[3:0] == open_seq_r[epoch_item.channel[0]][0]);
        assert (epoch_item.dflags == dump_flags_t'(open_flags_r[epoch_item.channel[0]][0]));
        assert (epoch_item.iflags.sched_dropped == open_merged_r[epoch_item.channel[0]][0]);
      end
    end
  end

  // REACHABILITY
  // The longest wait found within the depth, one cycle short of the bound,
  // behind a transfer of the other channel.
  always_comb begin
    if (i_rst_n && !init_r) begin
      cover (waiting_r[0] && wait_r[0] == WAIT_W'(BOUND - 1) && overtaken_r[0] == WAIT_W'(NUM_CHANNELS - 1));
    end
  end

endmodule
