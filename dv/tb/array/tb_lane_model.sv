// Testbench lane model with the lane's ports, driven by the script in tb_array_pkg.
module yf_corr_lane
  import yf_pkg::*;
#(
    parameter int unsigned ACC_WIDTH = 24
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_window_start,
    input  band_samples_t         i_samples,
    input  rx_time_t              i_window_time,
    input  logic                  i_prm_valid,
    input  prm_write_t            i_prm,
    input  logic                  i_commit_valid,
    input  commit_req_t           i_commit,
    input  logic                  i_pend_valid,
    input  pending_t              i_pend,
    output logic [           7:0] o_cm_req,
    output logic [      7:0][14:0] o_cm_addr,
    input  logic                  i_cm_gnt_valid,
    input  logic [           2:0] i_cm_gnt_slot,
    input  logic                  i_cm_rsp_valid,
    input  logic [           2:0] i_cm_rsp_slot,
    input  logic [          31:0] i_cm_rsp_data,
    output logic                  o_dump_valid,
    output dump_t                 o_dump,
    input  logic                  i_dump_ready,
    input  logic [           3:0] i_lane_index,
    output logic [           7:0] o_running,
    output logic [           7:0] o_gen,
    output logic [      7:0][15:0] o_late_count,
    output logic [      7:0][15:0] o_drop_count,
    // The model has no hand-over and takes no snapshots, so it never drives the bus, never starts
    // a target and never latches.
    /* verilator lint_off UNUSEDSIGNAL */
    input  yf_corr_pkg::ho_watch_t i_ho_watch,
    output logic                  o_ho_bus_valid,
    output yf_corr_pkg::ho_bus_t  o_ho_bus,
    input  logic                  i_ho_start_valid,
    input  yf_corr_pkg::ho_start_t i_ho_start,
    output logic                  o_ho_started,
    input  logic                  i_ho_release_valid,
    input  logic [           2:0] i_ho_release_slot,
    input  logic                  i_latch,
    output logic                  o_snap_valid,
    output yf_corr_pkg::snapshot_t o_snap,
    input  logic                  i_snap_ready,
    output logic                  o_snap_done
    /* verilator lint_on UNUSEDSIGNAL */
);

  assign o_ho_bus_valid = 1'b0;
  assign o_ho_bus = '0;
  assign o_ho_started = 1'b0;

  assign o_snap_valid = 1'b0;
  assign o_snap = '0;
  assign o_snap_done = 1'b0;

  // One copy of the model's code serves every lane, to keep the build short.
  /* verilator no_inline_module */

  longint cycle = 0;

  // DUMP BUFFERS
  dump_t       buffer_r   [8];
  logic  [7:0] full_r;
  logic  [7:0] dropped_r;
  seq_t        seq_r      [8];
  logic        offer_r;
  logic  [2:0] offer_slot_r;
  logic  [2:0] next_slot_r;
  logic  [7:0][15:0] drop_r;

  // CODE MEMORY REQUESTS
  logic  [7:0]      req_r;
  logic  [7:0][14:0] addr_r;
  longint           req_cycle_r [8];
  longint           gnt_cycle_r [8];
  logic  [7:0]      wait_rsp_r;
  tb_array_pkg::cm_record_t pending_r[8];

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
  end

  always @(posedge i_clk) begin
    automatic logic [7:0] full = full_r;
    automatic logic [7:0] dropped = dropped_r;
    automatic logic offer = offer_r;
    automatic logic [2:0] offer_slot = offer_slot_r;
    automatic logic [2:0] next_slot = next_slot_r;

    if (!i_rst_n) begin
      full_r <= '0;
      dropped_r <= '0;
      offer_r <= 1'b0;
      offer_slot_r <= '0;
      next_slot_r <= '0;
      drop_r <= '0;
      for (int slot = 0; slot < 8; slot++) begin
        seq_r[slot] <= '0;
      end
    end else begin
      // transfer
      if (offer && i_dump_ready) begin
        tb_array_pkg::handed[{i_lane_index, offer_slot}].push_back(buffer_r[offer_slot]);
        full[offer_slot] = 1'b0;
        offer = 1'b0;
      end

      // epochs
      if (i_window_start) begin
        for (int slot = 0; slot < 8; slot++) begin
          automatic int unsigned channel = {i_lane_index, 3'(slot)};
          automatic int unsigned period = tb_array_pkg::epoch_period[channel];
          if (period != 0 && (i_window_time % period) == tb_array_pkg::epoch_phase[channel]) begin
            automatic seq_t seq = seq_r[slot] + 1'b1;
            seq_r[slot] <= seq;
            if (full[slot]) begin
              dropped[slot] = 1'b1;
              drop_r[slot] <= drop_r[slot] + 1'b1;
              tb_array_pkg::drops[channel]++;
            end else begin
              buffer_r[slot] <= tb_array_pkg::make_dump(channel, tb_array_pkg::gen_value[i_lane_index][slot],
                                                        seq, i_window_time, dropped[slot]);
              dropped[slot] = 1'b0;
              full[slot] = 1'b1;
            end
          end
        end
      end

      // next offer, round robin over full buffers that were filled before this edge
      if (!offer) begin
        for (int step = 0; step < 8; step++) begin
          automatic logic [2:0] slot = next_slot + 3'(step);
          if (!offer && full[slot] && full_r[slot] && !(offer_r && offer_slot_r == slot)) begin
            offer = 1'b1;
            offer_slot = slot;
            next_slot = slot + 1'b1;
          end
        end
      end

      full_r <= full;
      dropped_r <= dropped;
      offer_r <= offer;
      offer_slot_r <= offer_slot;
      next_slot_r <= next_slot;
    end
  end

  assign o_dump_valid = offer_r;
  assign o_dump = buffer_r[offer_slot_r];

  // REFILL REQUESTS
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r <= '0;
      wait_rsp_r <= '0;
    end else begin
      for (int slot = 0; slot < 8; slot++) begin
        automatic int unsigned channel = {i_lane_index, 3'(slot)};
        if (i_cm_gnt_valid && i_cm_gnt_slot == 3'(slot)) begin
          if (!req_r[slot]) begin
            tb_array_pkg::cm_stray_responses++;
          end
          req_r[slot] <= 1'b0;
          wait_rsp_r[slot] <= 1'b1;
          pending_r[slot].lane <= i_lane_index;
          pending_r[slot].slot <= slot;
          pending_r[slot].addr <= addr_r[slot];
          pending_r[slot].req_cycle <= req_cycle_r[slot];
          pending_r[slot].gnt_cycle <= cycle;
        end else if (!req_r[slot] && !wait_rsp_r[slot] &&
                     tb_array_pkg::cm_script[channel].size() != 0 &&
                     tb_array_pkg::cm_script[channel][0].not_before <= cycle) begin
          automatic tb_array_pkg::cm_ask_t ask = tb_array_pkg::cm_script[channel].pop_front();
          req_r[slot] <= 1'b1;
          addr_r[slot] <= ask.addr;
          req_cycle_r[slot] <= cycle + 1;
        end
        if (i_cm_rsp_valid && i_cm_rsp_slot == 3'(slot)) begin
          automatic tb_array_pkg::cm_record_t record = pending_r[slot];
          if (!wait_rsp_r[slot]) begin
            tb_array_pkg::cm_stray_responses++;
          end
          record.rsp_cycle = cycle;
          record.data = i_cm_rsp_data;
          tb_array_pkg::cm_done.push_back(record);
          wait_rsp_r[slot] <= 1'b0;
        end
      end
    end
  end

  assign o_cm_req = req_r;
  assign o_cm_addr = addr_r;

  // CONFIGURATION
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (i_prm_valid) begin
        tb_array_pkg::prm_seen.push_back('{lane: i_lane_index, prm: i_prm});
      end
      if (i_commit_valid) begin
        tb_array_pkg::commit_seen.push_back('{lane: i_lane_index, commit: i_commit});
      end
      if (i_pend_valid) begin
        tb_array_pkg::pend_seen.push_back('{lane: i_lane_index, pend: i_pend});
      end
    end
  end

  // STATUS
  always_comb begin
    for (int slot = 0; slot < 8; slot++) begin
      o_late_count[slot] = tb_array_pkg::late_value[{i_lane_index, 3'(slot)}];
    end
    o_running = tb_array_pkg::running_value[i_lane_index];
    o_gen = tb_array_pkg::gen_value[i_lane_index];
  end

  assign o_drop_count = drop_r;

endmodule
