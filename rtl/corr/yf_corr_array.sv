// Correlator array: lanes, configuration routing, code memory, dump queue and array registers.
module yf_corr_array
  import yf_pkg::*;
  import yf_corr_pkg::ho_watch_t;
  import yf_corr_pkg::ho_bus_t;
  import yf_corr_pkg::ho_start_t;
#(
    parameter  int unsigned NUM_LANES   = 16,
    parameter  int unsigned ACC_WIDTH   = 24,
    localparam int unsigned QUEUE_DEPTH = 16,
    localparam int unsigned CM_ADDR_W   = 15
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // window and samples
    input  logic                            i_window_start,
    input  band_samples_t                   i_samples,
    input  rx_time_t                        i_window_time,
    // configuration
    input  logic                            i_prm_valid,
    input  prm_write_t                      i_prm,
    input  logic                            i_commit_valid,
    input  commit_req_t                     i_commit,
    input  logic                            i_pend_valid,
    input  pending_t                        i_pend,
    // dump queue
    output logic                            o_dump_valid,
    output dump_t                           o_dump,
    input  logic                            i_dump_ready,
    // code memory load
    input  logic                            i_load_valid,
    output logic                            o_load_ready,
    input  logic          [  CM_ADDR_W-1:0] i_load_addr,
    input  logic          [           31:0] i_load_data,
    // acquisition replica reads
    input  logic                            i_acq_valid,
    output logic                            o_acq_ready,
    input  logic          [  CM_ADDR_W-1:0] i_acq_addr,
    output logic                            o_acq_rvalid,
    output logic          [           31:0] o_acq_rdata,
    // measurement latch and records
    input  logic                            i_latch,
    input  logic          [            3:0] i_latch_trigger,
    output logic                            o_latch_busy,
    output logic                            o_rec_valid,
    output rec_beat_t                       o_rec,
    input  logic                            i_rec_ready,
    // registers
    input  reg_req_t                        i_reg,
    output logic          [           31:0] o_reg_rdata,
    // hand-over command, reservation and events
    input  logic                            i_unit_valid,
    input  cmd_words_t                      i_unit_words,
    output logic                            o_unit_rsp_valid,
    output logic                            o_unit_rsp_ok,
    output logic          [            7:0] o_unit_rsp_reason,
    output logic                            o_ho_reserve_valid,
    output ch_t                             o_ho_reserve_source,
    output ch_t                             o_ho_reserve_target,
    input  logic                            i_ho_reserve_rsp_valid,
    input  logic                            i_ho_reserve_rsp_ok,
    input  logic          [            7:0] i_ho_reserve_rsp_reason,
    output logic                            o_ho_release_valid,
    output ch_t                             o_ho_release_channel,
    output logic                            o_ev_valid,
    output event_t                          o_ev,
    input  logic                            i_ev_ready,
    // slot flags, channel c in bit c
    output logic          [8*NUM_LANES-1:0] o_running,
    output logic          [8*NUM_LANES-1:0] o_gen
);

  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // REGISTER OFFSETS
  localparam logic [REG_ADDR_W-1:0] REG_CHANNEL_SELECT = 12'h000;
  localparam logic [REG_ADDR_W-1:0] REG_LATE_COUNT = 12'h004;
  localparam logic [REG_ADDR_W-1:0] REG_DROP_COUNT = 12'h008;
  localparam logic [REG_ADDR_W-1:0] REG_QUEUE_LEVEL = 12'h00C;
  localparam logic [REG_ADDR_W-1:0] REG_QUEUE_HIGH_WATER = 12'h010;
  localparam logic [REG_ADDR_W-1:0] REG_LANE_STATUS = 12'h100;  // one word per lane
  localparam int unsigned MAX_LANES = 16;

  // LANE SIGNALS
  logic                   [NUM_LANES-1:0]                     lane_prm_valid;
  logic                   [NUM_LANES-1:0]                     lane_commit_valid;
  logic                   [NUM_LANES-1:0]                     lane_pend_valid;
  logic                   [NUM_LANES-1:0][7:0]                cm_req;
  logic                   [NUM_LANES-1:0][7:0][CM_ADDR_W-1:0] cm_addr;
  logic                   [NUM_LANES-1:0]                     cm_gnt_valid;
  logic                   [          2:0]                     cm_gnt_slot;
  logic                   [NUM_LANES-1:0]                     cm_rsp_valid;
  logic                   [          2:0]                     cm_rsp_slot;
  logic                   [         31:0]                     cm_rsp_data;
  logic                   [NUM_LANES-1:0]                     lane_dump_valid;
  dump_t                  [NUM_LANES-1:0]                     lane_dump;
  logic                   [NUM_LANES-1:0]                     lane_dump_ready;
  logic                   [NUM_LANES-1:0][7:0]                lane_running;
  logic                   [NUM_LANES-1:0][7:0]                lane_gen;
  logic                   [NUM_LANES-1:0][7:0][         15:0] lane_late;
  logic                   [NUM_LANES-1:0][7:0][         15:0] lane_drop;
  ho_watch_t              [NUM_LANES-1:0]                     lane_ho_watch;
  logic                   [NUM_LANES-1:0]                     lane_ho_bus_valid;
  ho_bus_t                [NUM_LANES-1:0]                     lane_ho_bus;
  logic                   [NUM_LANES-1:0]                     lane_ho_start_valid;
  logic                   [NUM_LANES-1:0]                     lane_ho_started;
  logic                   [NUM_LANES-1:0]                     lane_ho_release;

  // HAND-OVER SIGNALS
  logic                                                       ho_watch_armed;
  ch_t                                                        ho_watch_source;
  rx_time_t                                                   ho_watch_from;
  logic                                                       ho_bus_valid;
  ho_bus_t                                                    ho_bus;
  logic                                                       ho_start_valid;
  ch_t                                                        ho_start_target;
  ho_start_t                                                  ho_start;
  logic                                                       ho_started;
  logic                   [         31:0]                     ho_reg_value;
  logic                   [NUM_LANES-1:0]                     snap_valid;
  yf_corr_pkg::snapshot_t [NUM_LANES-1:0]                     snap;
  logic                   [NUM_LANES-1:0]                     snap_ready;
  logic                   [NUM_LANES-1:0]                     snap_done;

  // LANES
  // Parameter writes of unit 0, commits and pending updates go to the lane
  // that holds the channel. Channels past the last lane reach no lane.
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    assign lane_prm_valid[lane] = i_prm_valid && i_prm.addr[15:8] == PRM_UNIT_LANE &&
        32'(i_prm.channel[CH_W-1:SLOT_W]) == lane;
    assign lane_commit_valid[lane] = i_commit_valid && 32'(i_commit.channel[CH_W-1:SLOT_W]) == lane;
    assign lane_pend_valid[lane] = i_pend_valid && 32'(i_pend.channel[CH_W-1:SLOT_W]) == lane;
    assign lane_ho_watch[lane] = '{
            armed: ho_watch_armed && 32'(ho_watch_source[CH_W-1:SLOT_W]) == lane,
            slot: ho_watch_source[SLOT_W-1:0],
            from : ho_watch_from
        };
    assign lane_ho_start_valid[lane] = ho_start_valid &&
        32'(ho_start_target[CH_W-1:SLOT_W]) == lane;
    assign lane_ho_release[lane] = o_ho_release_valid &&
        32'(o_ho_release_channel[CH_W-1:SLOT_W]) == lane;

    yf_corr_lane #(
        .ACC_WIDTH(ACC_WIDTH)
    ) u_lane (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_window_start    (i_window_start),
        .i_samples         (i_samples),
        .i_window_time     (i_window_time),
        .i_prm_valid       (lane_prm_valid[lane]),
        .i_prm             (i_prm),
        .i_commit_valid    (lane_commit_valid[lane]),
        .i_commit          (i_commit),
        .i_pend_valid      (lane_pend_valid[lane]),
        .i_pend            (i_pend),
        .o_cm_req          (cm_req[lane]),
        .o_cm_addr         (cm_addr[lane]),
        .i_cm_gnt_valid    (cm_gnt_valid[lane]),
        .i_cm_gnt_slot     (cm_gnt_slot),
        .i_cm_rsp_valid    (cm_rsp_valid[lane]),
        .i_cm_rsp_slot     (cm_rsp_slot),
        .i_cm_rsp_data     (cm_rsp_data),
        .o_dump_valid      (lane_dump_valid[lane]),
        .o_dump            (lane_dump[lane]),
        .i_dump_ready      (lane_dump_ready[lane]),
        .i_lane_index      (4'(lane)),
        .o_running         (lane_running[lane]),
        .o_gen             (lane_gen[lane]),
        .o_late_count      (lane_late[lane]),
        .o_drop_count      (lane_drop[lane]),
        .i_ho_watch        (lane_ho_watch[lane]),
        .o_ho_bus_valid    (lane_ho_bus_valid[lane]),
        .o_ho_bus          (lane_ho_bus[lane]),
        .i_ho_start_valid  (lane_ho_start_valid[lane]),
        .i_ho_start        (ho_start),
        .o_ho_started      (lane_ho_started[lane]),
        .i_ho_release_valid(lane_ho_release[lane]),
        .i_ho_release_slot (o_ho_release_channel[SLOT_W-1:0]),
        .i_latch           (i_latch),
        .o_snap_valid      (snap_valid[lane]),
        .o_snap            (snap[lane]),
        .i_snap_ready      (snap_ready[lane]),
        .o_snap_done       (snap_done[lane])
    );
  end

  // The flags leave straight from the lanes' slot registers.
  assign o_running = lane_running;
  assign o_gen     = lane_gen;

  // HAND-OVER
  // Only the source's lane is watching, so at most one lane drives the bus.
  always_comb begin
    ho_bus_valid = 1'b0;
    ho_bus = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      ho_bus_valid = ho_bus_valid | lane_ho_bus_valid[lane];
      ho_bus = ho_bus | (lane_ho_bus_valid[lane] ? lane_ho_bus[lane] : '0);
    end
  end

  assign ho_started = |lane_ho_started;

  yf_corr_handover u_handover (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_window_time       (i_window_time),
      .i_unit_valid        (i_unit_valid),
      .i_unit_words        (i_unit_words),
      .o_unit_rsp_valid    (o_unit_rsp_valid),
      .o_unit_rsp_ok       (o_unit_rsp_ok),
      .o_unit_rsp_reason   (o_unit_rsp_reason),
      .o_reserve_valid     (o_ho_reserve_valid),
      .o_reserve_source    (o_ho_reserve_source),
      .o_reserve_target    (o_ho_reserve_target),
      .i_reserve_rsp_valid (i_ho_reserve_rsp_valid),
      .i_reserve_rsp_ok    (i_ho_reserve_rsp_ok),
      .i_reserve_rsp_reason(i_ho_reserve_rsp_reason),
      .o_release_valid     (o_ho_release_valid),
      .o_release_channel   (o_ho_release_channel),
      .o_watch_armed       (ho_watch_armed),
      .o_watch_source      (ho_watch_source),
      .o_watch_from        (ho_watch_from),
      .i_bus_valid         (ho_bus_valid),
      .i_bus               (ho_bus),
      .o_start_valid       (ho_start_valid),
      .o_start_target      (ho_start_target),
      .o_start             (ho_start),
      .i_started           (ho_started),
      .o_ev_valid          (o_ev_valid),
      .o_ev                (o_ev),
      .i_ev_ready          (i_ev_ready),
      .i_reg               (i_reg),
      .o_reg_value         (ho_reg_value)
  );

  // CODE MEMORY
  yf_code_mem #(
      .NUM_LANES(NUM_LANES)
  ) u_code_mem (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cm_req      (cm_req),
      .i_cm_addr     (cm_addr),
      .o_cm_gnt_valid(cm_gnt_valid),
      .o_cm_gnt_slot (cm_gnt_slot),
      .o_cm_rsp_valid(cm_rsp_valid),
      .o_cm_rsp_slot (cm_rsp_slot),
      .o_cm_rsp_data (cm_rsp_data),
      .i_load_valid  (i_load_valid),
      .o_load_ready  (o_load_ready),
      .i_load_addr   (i_load_addr),
      .i_load_data   (i_load_data),
      .i_acq_valid   (i_acq_valid),
      .o_acq_ready   (o_acq_ready),
      .i_acq_addr    (i_acq_addr),
      .o_acq_rvalid  (o_acq_rvalid),
      .o_acq_rdata   (o_acq_rdata)
  );

  // DUMP COLLECTOR AND QUEUE
  logic [COUNT_W-1:0] queue_level;
  logic [COUNT_W-1:0] queue_high_water;
  logic               high_water_clear;

  yf_dump_collect #(
      .NUM_LANES(NUM_LANES),
      .DEPTH    (QUEUE_DEPTH)
  ) u_collect (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_lane_valid      (lane_dump_valid),
      .i_lane_dump       (lane_dump),
      .o_lane_ready      (lane_dump_ready),
      .o_dump_valid      (o_dump_valid),
      .o_dump            (o_dump),
      .i_dump_ready      (i_dump_ready),
      .o_count           (queue_level),
      .o_high_water      (queue_high_water),
      .i_high_water_clear(high_water_clear)
  );

  // MEASUREMENT RECORDS
  yf_corr_latch #(
      .NUM_LANES(NUM_LANES)
  ) u_latch (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_latch        (i_latch),
      .i_latch_trigger(i_latch_trigger),
      .i_window_time  (i_window_time),
      .o_busy         (o_latch_busy),
      .i_snap_valid   (snap_valid),
      .i_snap         (snap),
      .o_snap_ready   (snap_ready),
      .i_snap_done    (snap_done),
      .o_rec_valid    (o_rec_valid),
      .o_rec          (o_rec),
      .i_rec_ready    (i_rec_ready)
  );

  // REGISTERS
  logic [CH_W-1:0] channel_select_r;
  logic            reg_write;
  logic [    31:0] read_value;
  logic [    15:0] select_late;
  logic [    15:0] select_drop;
  logic [     3:0] status_lane;

  assign reg_write        = i_reg.req && i_reg.wr;
  assign high_water_clear = reg_write && i_reg.addr == REG_QUEUE_HIGH_WATER;
  assign status_lane      = i_reg.addr[5:2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      channel_select_r <= '0;
    end else if (reg_write && i_reg.addr == REG_CHANNEL_SELECT) begin
      channel_select_r <= i_reg.wdata[CH_W-1:0];
    end
  end

  always_comb begin
    select_late = '0;
    select_drop = '0;
    if (32'(channel_select_r[CH_W-1:SLOT_W]) < NUM_LANES) begin
      select_late = lane_late[channel_select_r[CH_W-1:SLOT_W]][channel_select_r[SLOT_W-1:0]];
      select_drop = lane_drop[channel_select_r[CH_W-1:SLOT_W]][channel_select_r[SLOT_W-1:0]];
    end
  end

  always_comb begin
    read_value = '0;
    if (i_reg.addr[11:6] == REG_LANE_STATUS[11:6] && i_reg.addr[1:0] == 2'b00) begin
      if (32'(status_lane) < NUM_LANES) begin
        read_value = {16'h0, lane_gen[status_lane], lane_running[status_lane]};
      end
    end else begin
      case (i_reg.addr)
        REG_CHANNEL_SELECT:   read_value = 32'(channel_select_r);
        REG_LATE_COUNT:       read_value = 32'(select_late);
        REG_DROP_COUNT:       read_value = 32'(select_drop);
        REG_QUEUE_LEVEL:      read_value = 32'(queue_level);
        REG_QUEUE_HIGH_WATER: read_value = 32'(queue_high_water);
        default:              read_value = ho_reg_value;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_reg_rdata <= '0;
    end else begin
      o_reg_rdata <= i_reg.req ? read_value : '0;
    end
  end

  // ASSERTIONS
  a_lane_count :
  assert property (@(posedge i_clk) NUM_LANES <= MAX_LANES);

  a_prm_one_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(lane_prm_valid));

  a_pend_one_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(lane_pend_valid));

  a_ho_bus_one_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(lane_ho_bus_valid));

  a_ho_start_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ho_start_valid |-> ho_start.slot == ho_start_target[SLOT_W-1:0]);

  a_commit_one_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(lane_commit_valid));

  a_rdata_idle_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(i_reg.req) |-> o_reg_rdata == '0);

endmodule
