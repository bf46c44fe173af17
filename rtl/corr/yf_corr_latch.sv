// Measurement collector: drains the lanes' latch snapshots into measurement records.
module yf_corr_latch
  import yf_pkg::*;
  import yf_corr_pkg::*;
#(
    parameter int unsigned NUM_LANES = 16
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // latch strobe, with the window-start strobe and time of the latched window
    input  logic                      i_latch,
    input  logic      [          3:0] i_latch_trigger,
    input  rx_time_t                  i_window_time,
    output logic                      o_busy,
    // lane snapshots
    input  logic      [NUM_LANES-1:0] i_snap_valid,
    input  snapshot_t [NUM_LANES-1:0] i_snap,
    output logic      [NUM_LANES-1:0] o_snap_ready,
    input  logic      [NUM_LANES-1:0] i_snap_done,
    // measurement records
    output logic                      o_rec_valid,
    output rec_beat_t                 o_rec,
    input  logic                      i_rec_ready
);

  localparam int unsigned LANE_W = CH_W - SLOT_W;
  localparam int unsigned BEATS = 4;
  localparam logic [1:0] LAST_BEAT = 2'(BEATS - 1);

  typedef enum logic [1:0] {
    L_IDLE,
    L_CAPTURE,  // the lanes copy the latched window's slots
    L_DRAIN
  } state_e;

  state_e                    state_r;
  rx_time_t                  time_r;
  logic      [          3:0] trigger_r;
  logic                      rec_valid_r;
  logic      [          1:0] beat_r;
  snapshot_t                 rec_snap_r;
  logic      [   LANE_W-1:0] rec_lane_r;
  logic      [   LANE_W-1:0] pick;
  logic      [   LANE_W-1:0] pick_r;
  logic                      any_snap;
  logic                      any_snap_r;
  logic                      last_taken;
  logic                      take;
  logic      [NUM_LANES-1:0] pick_onehot_r;
  snapshot_t                 picked;

  // LANE PICK
  // Records leave by lane and then by slot. Every lane has finished its copies before the drain
  // starts, so the lowest lane with a snapshot is always next. The pick is registered, which is
  // safe because a record takes four cycles and a lane's valid follows a take in one.
  always_comb begin
    pick = '0;
    for (int lane = NUM_LANES - 1; lane >= 0; lane--) begin
      if (i_snap_valid[lane]) begin
        pick = LANE_W'(lane);
      end
    end
  end

  assign any_snap = |i_snap_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      any_snap_r <= 1'b0;
    end else begin
      any_snap_r <= any_snap;
    end
  end

  always_ff @(posedge i_clk) begin
    pick_r <= pick;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      pick_onehot_r[lane] <= pick == LANE_W'(lane);
    end
  end

  always_comb begin
    picked = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (pick_onehot_r[lane]) begin
        picked = picked | i_snap[lane];
      end
    end
  end

  assign last_taken = rec_valid_r && i_rec_ready && beat_r == LAST_BEAT;
  assign take = state_r == L_DRAIN && any_snap_r && (!rec_valid_r || last_taken);

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_ready
    assign o_snap_ready[lane] = take && pick_onehot_r[lane];
  end

  // SEQUENCE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= L_IDLE;
    end else begin
      case (state_r)
        L_IDLE: begin
          if (i_latch) begin
            state_r <= L_CAPTURE;
          end
        end
        L_CAPTURE: begin
          if (&i_snap_done) begin
            state_r <= L_DRAIN;
          end
        end
        L_DRAIN: begin
          if (!any_snap_r && (!rec_valid_r || last_taken)) begin
            state_r <= L_IDLE;
          end
        end
        default: state_r <= L_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == L_IDLE && i_latch) begin
      time_r    <= i_window_time;
      trigger_r <= i_latch_trigger;
    end
  end

  assign o_busy = state_r != L_IDLE;

  // RECORD BEATS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_valid_r <= 1'b0;
      beat_r      <= '0;
    end else if (take) begin
      rec_valid_r <= 1'b1;
      beat_r      <= '0;
    end else if (last_taken) begin
      rec_valid_r <= 1'b0;
    end else if (rec_valid_r && i_rec_ready) begin
      beat_r <= beat_r + 2'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      rec_snap_r <= picked;
      rec_lane_r <= pick_r;
    end
  end

  logic [15:0][31:0] words;

  always_comb begin
    words = '0;
    words[0] = {
      12'd0, trigger_r, rec_snap_r.gen, rec_lane_r, rec_snap_r.slot, 5'd0, CLASS_MEASUREMENT
    };
    words[1] = 32'(rec_snap_r.chip);
    words[2] = time_r[31:0];
    words[3] = time_r[63:32];
    words[4] = rec_snap_r.code_frac;
    words[5] = rec_snap_r.phase[31:0];
    words[6] = rec_snap_r.phase[63:32];
    words[7] = rec_snap_r.freq;
    words[8] = 32'(rec_snap_r.cn0);
  end

  assign o_rec_valid = rec_valid_r;
  assign o_rec.last  = beat_r == LAST_BEAT;
  assign o_rec.data  = {words[4*beat_r+3], words[4*beat_r+2], words[4*beat_r+1], words[4*beat_r]};

  // ASSERTIONS
  a_lanes_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_snap_done == '0 || &i_snap_done);

  a_latch_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_latch |-> state_r == L_IDLE);

  a_pick_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> (i_snap_valid & pick_onehot_r) != '0);

  a_no_snapshot_outside_latch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == L_IDLE |-> !any_snap);

  a_record_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rec_valid && !i_rec_ready |=> o_rec_valid && $stable(
      o_rec
  ));

  a_lane_count :
  assert property (@(posedge i_clk) NUM_LANES <= 2 ** LANE_W);

endmodule
