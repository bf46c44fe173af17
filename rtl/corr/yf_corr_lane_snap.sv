// Measurement-latch snapshots of a lane's slots and their C/N0 registers.
module yf_corr_lane_snap
  import yf_pkg::*;
  import yf_corr_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_window_start,
    input  logic                     i_latch,           // with i_window_start
    input  logic                     i_s0_valid,
    // stage 1, straight from the ring RAM
    input  logic                     i_valid1,
    input  logic        [SLOT_W-1:0] i_slot1,
    input  logic                     i_ring_init1,
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_state_t              i_state1,
    /* verilator lint_on UNUSEDSIGNAL */
    // C/N0 loads in stage 3 and clears in stage 4
    input  logic                     i_cn0_load,
    input  logic        [SLOT_W-1:0] i_cn0_load_slot,
    input  logic        [      15:0] i_cn0,
    input  logic                     i_cn0_clear,
    input  logic        [SLOT_W-1:0] i_cn0_clear_slot,
    output logic                     o_snap_valid,
    output snapshot_t                o_snap,
    input  logic                     i_snap_ready,
    output logic                     o_snap_done
);

  // A latched window copies every running slot's ring word as it leaves the RAM, before stage 1
  // adds the window's sample. The snapshots wait here, lowest slot first, until they are drained.
  logic window_latch_r;
  logic latch1_r;  // the pass in stage 1 belongs to a latched window
  logic [SLOTS_PER_LANE-1:0][15:0] cn0_r;
  logic [SLOTS_PER_LANE-1:0] snap_valid_r;
  snapshot_t [SLOTS_PER_LANE-1:0] snap_r;
  logic snap_take;
  logic [SLOT_W-1:0] snap_head;

  assign snap_take = latch1_r && i_ring_init1 && i_state1.running;

  // LATCHED WINDOW
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_latch_r <= 1'b0;
      latch1_r <= 1'b0;
    end else begin
      if (i_window_start) begin
        window_latch_r <= i_latch;
      end
      latch1_r <= i_s0_valid && (i_window_start ? i_latch : window_latch_r);
    end
  end

  // C/N0 follows the loaded pending update and is cleared by a start.
  // The reset keeps synthesis from guessing a power-up value in builds where the field is always 0.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cn0_r <= '0;
    end else begin
      if (i_cn0_load) begin
        cn0_r[i_cn0_load_slot] <= i_cn0;
      end
      if (i_cn0_clear) begin
        cn0_r[i_cn0_clear_slot] <= '0;
      end
    end
  end

  // SNAPSHOT ENTRIES
  always_comb begin
    snap_head = '0;
    for (int s = SLOTS_PER_LANE - 1; s >= 0; s--) begin
      if (snap_valid_r[s]) begin
        snap_head = SLOT_W'(s);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_valid_r <= '0;
      o_snap_done  <= 1'b0;
    end else begin
      o_snap_done <= latch1_r && i_slot1 == SLOT_W'(SLOTS_PER_LANE - 1);
      if (o_snap_valid && i_snap_ready) begin
        snap_valid_r[snap_head] <= 1'b0;
      end
      if (snap_take) begin
        snap_valid_r[i_slot1] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (snap_take) begin
      snap_r[i_slot1] <= '{
          slot: i_slot1,
          gen: i_state1.gen,
          chip: i_state1.chip,
          code_frac: i_state1.code_frac,
          phase: i_state1.phase,
          freq: i_state1.freq,
          cn0: cn0_r[i_slot1]
      };
    end
  end

  assign o_snap_valid = |snap_valid_r;
  assign o_snap = snap_r[snap_head];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_snap_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) snap_take |-> !snap_valid_r[i_slot1]);

  a_latch_whole_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) latch1_r |-> i_valid1);
`endif

endmodule
