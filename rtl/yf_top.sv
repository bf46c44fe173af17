// Top level of the dual-band tracking block.
module yf_top
  import yf_pkg::*;
#(
    parameter int unsigned NUM_LANES = 16,
    parameter int unsigned MAX_M     = 5,
    parameter int unsigned ACC_WIDTH = 24
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // SAMPLE STREAMS
    input  logic                    i_l1_tvalid,
    output logic                    o_l1_tready,
    input  logic [             7:0] i_l1_tdata,
    input  logic                    i_l5_tvalid,
    output logic                    o_l5_tready,
    input  logic [             7:0] i_l5_tdata,
    // AXI4-LITE SLAVE
    input  logic [            15:0] i_s_awaddr,
    input  logic [             2:0] i_s_awprot,
    input  logic                    i_s_awvalid,
    output logic                    o_s_awready,
    input  logic [            31:0] i_s_wdata,
    input  logic [             3:0] i_s_wstrb,
    input  logic                    i_s_wvalid,
    output logic                    o_s_wready,
    output logic [             1:0] o_s_bresp,
    output logic                    o_s_bvalid,
    input  logic                    i_s_bready,
    input  logic [            15:0] i_s_araddr,
    input  logic [             2:0] i_s_arprot,
    input  logic                    i_s_arvalid,
    output logic                    o_s_arready,
    output logic [            31:0] o_s_rdata,
    output logic [             1:0] o_s_rresp,
    output logic                    o_s_rvalid,
    input  logic                    i_s_rready,
    // AXI4 MASTER
    output logic [    AXI_ID_W-1:0] o_m_awid,
    output logic [  AXI_ADDR_W-1:0] o_m_awaddr,
    output logic [             7:0] o_m_awlen,
    output logic [             2:0] o_m_awsize,
    output logic [             1:0] o_m_awburst,
    output logic [             3:0] o_m_awcache,
    output logic [             2:0] o_m_awprot,
    output logic                    o_m_awvalid,
    input  logic                    i_m_awready,
    output logic [  AXI_DATA_W-1:0] o_m_wdata,
    output logic [AXI_DATA_W/8-1:0] o_m_wstrb,
    output logic                    o_m_wlast,
    output logic                    o_m_wvalid,
    input  logic                    i_m_wready,
    input  logic [    AXI_ID_W-1:0] i_m_bid,
    input  logic [             1:0] i_m_bresp,
    input  logic                    i_m_bvalid,
    output logic                    o_m_bready,
    output logic [    AXI_ID_W-1:0] o_m_arid,
    output logic [  AXI_ADDR_W-1:0] o_m_araddr,
    output logic [             7:0] o_m_arlen,
    output logic [             2:0] o_m_arsize,
    output logic [             1:0] o_m_arburst,
    output logic [             3:0] o_m_arcache,
    output logic [             2:0] o_m_arprot,
    output logic                    o_m_arvalid,
    input  logic                    i_m_arready,
    input  logic [    AXI_ID_W-1:0] i_m_rid,
    input  logic [  AXI_DATA_W-1:0] i_m_rdata,
    input  logic [             1:0] i_m_rresp,
    input  logic                    i_m_rlast,
    input  logic                    i_m_rvalid,
    output logic                    o_m_rready,
    // INTERRUPT, PPS AND TIME MARK
    output logic                    o_irq,
    output logic                    o_pps,
    input  logic                    i_time_mark
);

  localparam int unsigned NUM_EVENT_SOURCES = 6;
  localparam int unsigned EV_CONTEXT = 0;
  localparam int unsigned EV_TIMEBASE = 1;
  localparam int unsigned EV_LOOP = 2;
  localparam int unsigned EV_KALMAN = 3;
  localparam int unsigned EV_HANDOVER_UNIT = 4;
  localparam int unsigned EV_ACQUISITION = 5;
  localparam int unsigned NUM_QUEUED_SOURCES = 2;  // the hand-over unit and the acquisition engine
  localparam int unsigned CM_ADDR_W = 15;

  // REGISTER BUS
  reg_req_t                               reg_req               [               16];
  logic           [                 31:0] reg_rdata             [               16];

  // SAMPLES AND WINDOWS
  logic           [                  1:0] band_enable;
  logic           [                  1:0] sample_overflow;
  logic                                   l1_valid;
  logic                                   l1_ready;
  sample_t                                l1_sample;
  logic                                   l5_valid;
  logic                                   l5_ready;
  sample_t                                l5_sample;
  logic                                   window_start;
  band_samples_t                          window_samples;
  rx_time_t                               window_time;
  // The cycle phase has no user in the block.
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [                  2:0] cycle_phase;
  /* verilator lint_on UNUSEDSIGNAL */

  // CONFIGURATION
  logic                                   prm_valid;
  prm_write_t                             prm;
  logic                                   ctx_req_valid;
  logic                                   ctx_req_commit;
  ch_t                                    ctx_req_channel;
  commit_flags_t                          ctx_req_flags;
  rx_time_t                               ctx_req_not_before;
  logic                                   ctx_rsp_valid;
  logic                                   ctx_rsp_ok;
  logic           [                  7:0] ctx_rsp_reason;
  logic                                   ctx_rsp_bank;
  logic                                   commit_valid;
  commit_req_t                            commit;
  logic           [    2*8*NUM_LANES-1:0] reload_loop;
  logic           [    2*8*NUM_LANES-1:0] reload_filter;
  logic           [    2*8*NUM_LANES-1:0] reload_nco;
  logic                                   restart_valid;
  ch_t                                    restart_channel;
  logic                                   unit_valid;
  cmd_words_t                             unit_words;
  logic                                   unit_rsp_valid;
  logic                                   unit_rsp_ok;
  logic           [                  7:0] unit_rsp_reason;
  logic                                   ho_unit_rsp_valid;
  logic                                   ho_unit_rsp_ok;
  logic           [                  7:0] ho_unit_rsp_reason;
  logic                                   ho_reserve_valid;
  ch_t                                    ho_reserve_source;
  ch_t                                    ho_reserve_target;
  logic                                   ho_reserve_rsp_valid;
  logic                                   ho_reserve_rsp_ok;
  logic           [                  7:0] ho_reserve_rsp_reason;
  logic                                   ho_release_valid;
  ch_t                                    ho_release_channel;
  logic                                   latch_rsp_valid;
  logic                                   latch_rsp_ok;
  logic           [                  7:0] latch_rsp_reason;
  // The lanes' own flags tell the composer which channels run.
  logic           [      8*NUM_LANES-1:0] slot_running;
  logic           [      8*NUM_LANES-1:0] slot_gen;
  // The context store's running flags wait for the hand-over bus.
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [      8*NUM_LANES-1:0] running;
  /* verilator lint_on UNUSEDSIGNAL */

  // CODE MEMORY LOAD
  logic                                   cm_load_valid;
  logic                                   cm_load_ready;
  logic           [        CM_ADDR_W-1:0] cm_load_addr;
  logic           [                 31:0] cm_load_data;
  logic                                   acq_code_valid;
  logic           [        CM_ADDR_W-1:0] acq_code_addr;
  logic                                   acq_ready;
  logic                                   acq_rvalid;
  logic           [                 31:0] acq_rdata;

  // UPDATE PATH
  logic                                   dump_valid;
  logic                                   dump_ready;
  dump_t                                  dump;
  logic                                   item_valid;
  logic                                   item_ready;
  item_t                                  item;
  logic                                   loop_valid;
  logic                                   loop_ready;
  item_t                                  loop_item;
  logic                                   epoch_valid;
  logic                                   epoch_ready;
  item_t                                  epoch_item;
  logic                                   lres_valid;
  logic                                   lres_ready;
  item_t                                  lres_item;
  loop_result_t                           lres;
  logic                                   kf_valid;
  logic                                   kf_ready;
  item_t                                  kf_item;
  logic                                   kf_res_valid;
  logic                                   kf_res_ready;
  ch_t                                    kf_res_channel;
  filter_result_t                         kf_res;
  logic                                   scalar_valid;
  ch_t                                    scalar_channel;
  logic                                   upd_valid;
  logic                                   upd_ready;
  item_t                                  upd_item;
  loop_result_t                           upd_res;
  filter_result_t                         upd_filter;
  logic                                   pend_valid;
  pending_t                               pend;
  logic                                   done_valid;
  ch_t                                    done_channel;
  logic                                   commit_done_valid;
  commit_done_t                           commit_done;

  // MEASUREMENT LATCH
  logic                                   latch;
  logic           [                  3:0] latch_trigger;
  logic                                   latch_busy;

  // RECORDS AND EVENTS
  logic           [      NUM_CLASSES-1:0] rec_valid;
  // Events are merged inside the host, so their ready is not used.
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [      NUM_CLASSES-1:0] rec_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  rec_beat_t                              rec                   [      NUM_CLASSES];
  logic           [NUM_EVENT_SOURCES-1:0] ev_valid;
  logic           [NUM_EVENT_SOURCES-1:0] ev_ready;
  event_t                                 ev                    [NUM_EVENT_SOURCES];

  // HOST INTERFACE
  yf_host_if #(
      .NUM_LANES         (NUM_LANES),
      .MAX_M             (MAX_M),
      .ACC_WIDTH         (ACC_WIDTH),
      .NUM_EVENT_SOURCES (NUM_EVENT_SOURCES),
      .NUM_QUEUED_SOURCES(NUM_QUEUED_SOURCES)
  ) u_host (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_s_awaddr           (i_s_awaddr),
      .i_s_awprot           (i_s_awprot),
      .i_s_awvalid          (i_s_awvalid),
      .o_s_awready          (o_s_awready),
      .i_s_wdata            (i_s_wdata),
      .i_s_wstrb            (i_s_wstrb),
      .i_s_wvalid           (i_s_wvalid),
      .o_s_wready           (o_s_wready),
      .o_s_bresp            (o_s_bresp),
      .o_s_bvalid           (o_s_bvalid),
      .i_s_bready           (i_s_bready),
      .i_s_araddr           (i_s_araddr),
      .i_s_arprot           (i_s_arprot),
      .i_s_arvalid          (i_s_arvalid),
      .o_s_arready          (o_s_arready),
      .o_s_rdata            (o_s_rdata),
      .o_s_rresp            (o_s_rresp),
      .o_s_rvalid           (o_s_rvalid),
      .i_s_rready           (i_s_rready),
      .o_m_awid             (o_m_awid),
      .o_m_awaddr           (o_m_awaddr),
      .o_m_awlen            (o_m_awlen),
      .o_m_awsize           (o_m_awsize),
      .o_m_awburst          (o_m_awburst),
      .o_m_awcache          (o_m_awcache),
      .o_m_awprot           (o_m_awprot),
      .o_m_awvalid          (o_m_awvalid),
      .i_m_awready          (i_m_awready),
      .o_m_wdata            (o_m_wdata),
      .o_m_wstrb            (o_m_wstrb),
      .o_m_wlast            (o_m_wlast),
      .o_m_wvalid           (o_m_wvalid),
      .i_m_wready           (i_m_wready),
      .i_m_bid              (i_m_bid),
      .i_m_bresp            (i_m_bresp),
      .i_m_bvalid           (i_m_bvalid),
      .o_m_bready           (o_m_bready),
      .o_m_arid             (o_m_arid),
      .o_m_araddr           (o_m_araddr),
      .o_m_arlen            (o_m_arlen),
      .o_m_arsize           (o_m_arsize),
      .o_m_arburst          (o_m_arburst),
      .o_m_arcache          (o_m_arcache),
      .o_m_arprot           (o_m_arprot),
      .o_m_arvalid          (o_m_arvalid),
      .i_m_arready          (i_m_arready),
      .i_m_rid              (i_m_rid),
      .i_m_rdata            (i_m_rdata),
      .i_m_rresp            (i_m_rresp),
      .i_m_rlast            (i_m_rlast),
      .i_m_rvalid           (i_m_rvalid),
      .o_m_rready           (o_m_rready),
      .o_irq                (o_irq),
      .i_irq_sample_overflow(sample_overflow),
      .o_band_enable        (band_enable),
      .i_time               (window_time),
      .o_reg_req            (reg_req),
      .i_reg_rdata          (reg_rdata),
      .o_ctx_req_valid      (ctx_req_valid),
      .o_ctx_req_commit     (ctx_req_commit),
      .o_ctx_req_channel    (ctx_req_channel),
      .o_ctx_req_flags      (ctx_req_flags),
      .o_ctx_req_not_before (ctx_req_not_before),
      .i_ctx_rsp_valid      (ctx_rsp_valid),
      .i_ctx_rsp_ok         (ctx_rsp_ok),
      .i_ctx_rsp_reason     (ctx_rsp_reason),
      .i_ctx_rsp_bank       (ctx_rsp_bank),
      .o_prm_valid          (prm_valid),
      .o_prm                (prm),
      .o_restart_valid      (restart_valid),
      .o_restart_channel    (restart_channel),
      .o_unit_valid         (unit_valid),
      .o_unit_words         (unit_words),
      .i_unit_rsp_valid     (unit_rsp_valid),
      .i_unit_rsp_ok        (unit_rsp_ok),
      .i_unit_rsp_reason    (unit_rsp_reason),
      .o_cm_load_valid      (cm_load_valid),
      .o_cm_load_addr       (cm_load_addr),
      .o_cm_load_data       (cm_load_data),
      .i_cm_load_ready      (cm_load_ready),
      .i_rec_valid          (rec_valid),
      .i_rec                (rec),
      .o_rec_ready          (rec_ready),
      .i_ev_valid           (ev_valid),
      .i_ev                 (ev),
      .o_ev_ready           (ev_ready)
  );

  // UNIT COMMAND RESPONSES
  // One unit command is outstanding at a time, so the responses are merged by OR.
  logic       acq_rsp_valid;
  logic       acq_rsp_ok;
  logic [7:0] acq_rsp_reason;
  logic       aid_rsp_valid;
  logic       aid_rsp_ok;
  logic [7:0] aid_rsp_reason;

  assign unit_rsp_valid = acq_rsp_valid | ho_unit_rsp_valid | latch_rsp_valid | aid_rsp_valid;
  assign unit_rsp_ok = acq_rsp_ok | ho_unit_rsp_ok | latch_rsp_ok | aid_rsp_ok;
  assign unit_rsp_reason = acq_rsp_reason | ho_unit_rsp_reason | latch_rsp_reason | aid_rsp_reason;

  // Windows with no unit behind them read zero.
  assign reg_rdata[WIN_HOST] = '0;
  for (genvar window = int'(WIN_ACQ) + 1; window < 16; window++) begin : g_empty_window
    assign reg_rdata[window] = '0;
  end

  // SAMPLE CONDITIONING
  yf_sample_cond u_cond_l1 (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tvalid      (i_l1_tvalid),
      .o_tready      (o_l1_tready),
      .i_tdata       (i_l1_tdata),
      .o_valid       (l1_valid),
      .o_sample      (l1_sample),
      .i_ready       (l1_ready),
      .i_reg         (reg_req[WIN_COND_L1]),
      .o_reg_rdata   (reg_rdata[WIN_COND_L1]),
      .o_overflow_irq(sample_overflow[0])
  );

  yf_sample_cond u_cond_l5 (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tvalid      (i_l5_tvalid),
      .o_tready      (o_l5_tready),
      .i_tdata       (i_l5_tdata),
      .o_valid       (l5_valid),
      .o_sample      (l5_sample),
      .i_ready       (l5_ready),
      .i_reg         (reg_req[WIN_COND_L5]),
      .o_reg_rdata   (reg_rdata[WIN_COND_L5]),
      .o_overflow_irq(sample_overflow[1])
  );

  // TIMEBASE
  yf_timebase u_timebase (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_band_enable    (band_enable),
      .i_l1_valid       (l1_valid),
      .o_l1_ready       (l1_ready),
      .i_l1_sample      (l1_sample),
      .i_l5_valid       (l5_valid),
      .o_l5_ready       (l5_ready),
      .i_l5_sample      (l5_sample),
      .o_window_start   (window_start),
      .o_samples        (window_samples),
      .o_window_time    (window_time),
      .o_cycle_phase    (cycle_phase),
      .o_pps            (o_pps),
      .i_time_mark      (i_time_mark),
      .o_event_valid    (ev_valid[EV_TIMEBASE]),
      .o_event          (ev[EV_TIMEBASE]),
      .i_event_ready    (ev_ready[EV_TIMEBASE]),
      .o_latch          (latch),
      .o_latch_trigger  (latch_trigger),
      .i_latch_busy     (latch_busy),
      .i_unit_valid     (unit_valid),
      .i_unit_words     (unit_words),
      .o_unit_rsp_valid (latch_rsp_valid),
      .o_unit_rsp_ok    (latch_rsp_ok),
      .o_unit_rsp_reason(latch_rsp_reason),
      .i_reg            (reg_req[WIN_TIMEBASE]),
      .o_reg_rdata      (reg_rdata[WIN_TIMEBASE])
  );

  // CORRELATOR ARRAY
  yf_corr_array #(
      .NUM_LANES(NUM_LANES),
      .ACC_WIDTH(ACC_WIDTH)
  ) u_array (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_window_start         (window_start),
      .i_samples              (window_samples),
      .i_window_time          (window_time),
      .i_prm_valid            (prm_valid),
      .i_prm                  (prm),
      .i_commit_valid         (commit_valid),
      .i_commit               (commit),
      .i_pend_valid           (pend_valid),
      .i_pend                 (pend),
      .o_dump_valid           (dump_valid),
      .o_dump                 (dump),
      .i_dump_ready           (dump_ready),
      .i_load_valid           (cm_load_valid),
      .o_load_ready           (cm_load_ready),
      .i_load_addr            (cm_load_addr),
      .i_load_data            (cm_load_data),
      .i_acq_valid            (acq_code_valid),
      .o_acq_ready            (acq_ready),
      .i_acq_addr             (acq_code_addr),
      .o_acq_rvalid           (acq_rvalid),
      .o_acq_rdata            (acq_rdata),
      .i_latch                (latch),
      .i_latch_trigger        (latch_trigger),
      .o_latch_busy           (latch_busy),
      .o_rec_valid            (rec_valid[CLASS_MEASUREMENT]),
      .o_rec                  (rec[CLASS_MEASUREMENT]),
      .i_rec_ready            (rec_ready[CLASS_MEASUREMENT]),
      .i_reg                  (reg_req[WIN_CORR]),
      .o_reg_rdata            (reg_rdata[WIN_CORR]),
      .i_unit_valid           (unit_valid),
      .i_unit_words           (unit_words),
      .o_unit_rsp_valid       (ho_unit_rsp_valid),
      .o_unit_rsp_ok          (ho_unit_rsp_ok),
      .o_unit_rsp_reason      (ho_unit_rsp_reason),
      .o_ho_reserve_valid     (ho_reserve_valid),
      .o_ho_reserve_source    (ho_reserve_source),
      .o_ho_reserve_target    (ho_reserve_target),
      .i_ho_reserve_rsp_valid (ho_reserve_rsp_valid),
      .i_ho_reserve_rsp_ok    (ho_reserve_rsp_ok),
      .i_ho_reserve_rsp_reason(ho_reserve_rsp_reason),
      .o_ho_release_valid     (ho_release_valid),
      .o_ho_release_channel   (ho_release_channel),
      .o_ev_valid             (ev_valid[EV_HANDOVER_UNIT]),
      .o_ev                   (ev[EV_HANDOVER_UNIT]),
      .i_ev_ready             (ev_ready[EV_HANDOVER_UNIT]),
      .o_running              (slot_running),
      .o_gen                  (slot_gen)
  );

  // CONTEXT STORE
  yf_context_store #(
      .NUM_LANES(NUM_LANES)
  ) u_context (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_reg               (reg_req[WIN_CONTEXT]),
      .o_reg_rdata         (reg_rdata[WIN_CONTEXT]),
      .i_prm_valid         (prm_valid),
      .i_prm               (prm),
      .i_req_valid         (ctx_req_valid),
      .i_req_commit        (ctx_req_commit),
      .i_req_channel       (ctx_req_channel),
      .i_req_flags         (ctx_req_flags),
      .i_req_not_before    (ctx_req_not_before),
      .o_rsp_valid         (ctx_rsp_valid),
      .o_rsp_ok            (ctx_rsp_ok),
      .o_rsp_reason        (ctx_rsp_reason),
      .o_rsp_bank          (ctx_rsp_bank),
      .i_ho_req_valid      (ho_reserve_valid),
      .i_ho_req_source     (ho_reserve_source),
      .i_ho_req_target     (ho_reserve_target),
      .o_ho_rsp_valid      (ho_reserve_rsp_valid),
      .o_ho_rsp_ok         (ho_reserve_rsp_ok),
      .o_ho_rsp_reason     (ho_reserve_rsp_reason),
      .i_ho_release_valid  (ho_release_valid),
      .i_ho_release_channel(ho_release_channel),
      .o_commit_valid      (commit_valid),
      .o_commit            (commit),
      .i_done_valid        (commit_done_valid),
      .i_done              (commit_done),
      .o_ev_valid          (ev_valid[EV_CONTEXT]),
      .o_ev                (ev[EV_CONTEXT]),
      .i_ev_ready          (ev_ready[EV_CONTEXT]),
      .o_reload_loop       (reload_loop),
      .o_reload_filter     (reload_filter),
      .o_reload_nco        (reload_nco),
      .o_running           (running)
  );

  // EXTENDED INTEGRATION
  yf_ext_integ #(
      .ACC_WIDTH(ACC_WIDTH),
      .MAX_M    (MAX_M)
  ) u_integ (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_reg       (reg_req[WIN_INTEG]),
      .o_reg_rdata (reg_rdata[WIN_INTEG]),
      .i_prm_valid (prm_valid),
      .i_prm       (prm),
      .i_dump_valid(dump_valid),
      .i_dump      (dump),
      .o_dump_ready(dump_ready),
      .o_item_valid(item_valid),
      .o_item      (item),
      .i_item_ready(item_ready),
      .o_rec_valid (rec_valid[CLASS_RAW_DUMP]),
      .o_rec       (rec[CLASS_RAW_DUMP]),
      .i_rec_ready (rec_ready[CLASS_RAW_DUMP])
  );

  // UPDATE SCHEDULER
  yf_update_sched #(
      .NUM_LANES(NUM_LANES)
  ) u_sched (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_reg           (reg_req[WIN_SCHED]),
      .o_reg_rdata     (reg_rdata[WIN_SCHED]),
      .i_prm_valid     (prm_valid),
      .i_prm           (prm),
      .i_item_valid    (item_valid),
      .i_item          (item),
      .o_item_ready    (item_ready),
      .o_loop_valid    (loop_valid),
      .o_loop_item     (loop_item),
      .i_loop_ready    (loop_ready),
      .o_epoch_valid   (epoch_valid),
      .o_epoch_item    (epoch_item),
      .i_epoch_ready   (epoch_ready),
      .i_done_valid    (done_valid),
      .i_done_channel  (done_channel),
      .i_lres_valid    (lres_valid),
      .i_lres_item     (lres_item),
      .i_lres          (lres),
      .o_lres_ready    (lres_ready),
      .o_kf_valid      (kf_valid),
      .o_kf_item       (kf_item),
      .i_kf_ready      (kf_ready),
      .i_kf_res_valid  (kf_res_valid),
      .i_kf_res_channel(kf_res_channel),
      .i_kf_res        (kf_res),
      .o_kf_res_ready  (kf_res_ready),
      .o_scalar_valid  (scalar_valid),
      .o_scalar_channel(scalar_channel),
      .o_upd_valid     (upd_valid),
      .o_upd_item      (upd_item),
      .o_upd_res       (upd_res),
      .o_upd_filter    (upd_filter),
      .i_upd_ready     (upd_ready)
  );

  // LOOP UNIT
  yf_loop_unit #(
      .ACC_WIDTH(ACC_WIDTH),
      .NUM_LANES(NUM_LANES)
  ) u_loop (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_reg        (reg_req[WIN_LOOP]),
      .o_reg_rdata  (reg_rdata[WIN_LOOP]),
      .i_prm_valid  (prm_valid),
      .i_prm        (prm),
      .i_req_valid  (loop_valid),
      .i_req        (loop_item),
      .o_req_ready  (loop_ready),
      .o_res_valid  (lres_valid),
      .o_res_item   (lres_item),
      .o_res        (lres),
      .i_res_ready  (lres_ready),
      .i_reload_loop(reload_loop),
      .o_ev_valid   (ev_valid[EV_LOOP]),
      .o_ev         (ev[EV_LOOP]),
      .i_ev_ready   (ev_ready[EV_LOOP])
  );

  // KALMAN ENGINE
  yf_kf_engine #(
      .NUM_LANES(NUM_LANES)
  ) u_kalman (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_reg            (reg_req[WIN_KALMAN]),
      .o_reg_rdata      (reg_rdata[WIN_KALMAN]),
      .i_prm_valid      (prm_valid),
      .i_prm            (prm),
      .i_reload_filter  (reload_filter),
      .i_restart_valid  (restart_valid),
      .i_restart_channel(restart_channel),
      .i_scalar_valid   (scalar_valid),
      .i_scalar_channel (scalar_channel),
      .i_item_valid     (kf_valid),
      .i_item           (kf_item),
      .o_item_ready     (kf_ready),
      .o_res_valid      (kf_res_valid),
      .o_res_channel    (kf_res_channel),
      .o_res            (kf_res),
      .i_res_ready      (kf_res_ready),
      .o_ev_valid       (ev_valid[EV_KALMAN]),
      .o_ev             (ev[EV_KALMAN]),
      .i_ev_ready       (ev_ready[EV_KALMAN])
  );

  // COMPOSER
  yf_composer #(
      .NUM_LANES(NUM_LANES)
  ) u_composer (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_reg              (reg_req[WIN_COMPOSER]),
      .o_reg_rdata        (reg_rdata[WIN_COMPOSER]),
      .i_window_time      (window_time),
      .i_prm_valid        (prm_valid),
      .i_prm              (prm),
      .i_recapture        (reload_nco | reload_loop),
      .i_running          (slot_running),
      .i_lane_gen         (slot_gen),
      .i_unit_valid       (unit_valid),
      .i_unit_words       (unit_words),
      .o_unit_rsp_valid   (aid_rsp_valid),
      .o_unit_rsp_ok      (aid_rsp_ok),
      .o_unit_rsp_reason  (aid_rsp_reason),
      .i_upd_valid        (upd_valid),
      .i_upd_item         (upd_item),
      .i_upd_res          (upd_res),
      .i_upd_filter       (upd_filter),
      .o_upd_ready        (upd_ready),
      .i_epoch_valid      (epoch_valid),
      .i_epoch_item       (epoch_item),
      .o_epoch_ready      (epoch_ready),
      .o_pend_valid       (pend_valid),
      .o_pend             (pend),
      .o_done_valid       (done_valid),
      .o_done_channel     (done_channel),
      .o_commit_done_valid(commit_done_valid),
      .o_commit_done      (commit_done),
      .o_rec_valid        (rec_valid[CLASS_TRACKING]),
      .o_rec              (rec[CLASS_TRACKING]),
      .i_rec_ready        (rec_ready[CLASS_TRACKING])
  );

  // ACQUISITION ENGINE
  yf_acq_engine u_acq (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_window_start  (window_start),
      .i_sample        (window_samples.l1),
      .i_window_time   (window_time),
      .i_l1_enable     (band_enable[0]),
      .i_cmd_valid     (unit_valid),
      .i_cmd_words     (unit_words),
      .o_cmd_rsp_valid (acq_rsp_valid),
      .o_cmd_rsp_ok    (acq_rsp_ok),
      .o_cmd_rsp_reason(acq_rsp_reason),
      .o_code_valid    (acq_code_valid),
      .i_code_ready    (acq_ready),
      .o_code_addr     (acq_code_addr),
      .i_code_rvalid   (acq_rvalid),
      .i_code_rdata    (acq_rdata),
      .o_rec_valid     (rec_valid[CLASS_ACQUISITION]),
      .o_rec           (rec[CLASS_ACQUISITION]),
      .i_rec_ready     (rec_ready[CLASS_ACQUISITION]),
      .o_ev_valid      (ev_valid[EV_ACQUISITION]),
      .o_ev            (ev[EV_ACQUISITION]),
      .i_ev_ready      (ev_ready[EV_ACQUISITION]),
      .i_reg           (reg_req[WIN_ACQ]),
      .o_reg_rdata     (reg_rdata[WIN_ACQ])
  );
  assign rec_valid[CLASS_EVENT] = 1'b0;
  assign rec[CLASS_EVENT] = '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_m_awvalid && !o_m_wvalid && !o_m_arvalid)
  else $error("master valid during reset");

  a_reset_ready :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !o_l1_tready && !o_l5_tready && !o_s_awready && !o_s_wready && !o_s_arready)
  else $error("slave ready during reset");

  // An earlier Kalman item of the channel would take the restart meant for the next one.
  a_scalar_notice_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scalar_valid |-> !(kf_valid && kf_item.channel == scalar_channel))
  else $error("scalar notice while a Kalman item of the channel waits");

  yf_gap_check #(
      .CYCLES(WINDOW_CYCLES - 1)
  ) u_window_spacing (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_trigger(window_start),
      .i_event  (window_start)
  );
`endif

endmodule
