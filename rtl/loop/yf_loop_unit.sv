// Loop unit: discriminators, loop filters, closure sequence, lock detectors, C/N0 and false lock.
module yf_loop_unit
  import yf_pkg::*;
  import yf_loop_pkg::*;
#(
    parameter int unsigned ACC_WIDTH = 24,
    parameter int unsigned NUM_LANES = 16
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  reg_req_t                         i_reg,
    output logic         [             31:0] o_reg_rdata,
    input  logic                             i_prm_valid,
    input  prm_write_t                       i_prm,
    input  logic                             i_req_valid,
    input  item_t                            i_req,
    output logic                             o_req_ready,
    output logic                             o_res_valid,
    output item_t                            o_res_item,
    output loop_result_t                     o_res,
    input  logic                             i_res_ready,
    input  logic         [2*8*NUM_LANES-1:0] i_reload_loop,  // bit 2c+g: channel c, generation g
    output logic                             o_ev_valid,
    output event_t                           o_ev,
    input  logic                             i_ev_ready
);

  localparam int unsigned NUM_CHANNELS = SLOTS_PER_LANE * NUM_LANES;
  localparam int unsigned CHAN_W = $clog2(NUM_CHANNELS);

  localparam int unsigned ITEM_DEPTH = 8;
  localparam int unsigned EVENT_DEPTH = 8;
  localparam int unsigned COUNT_W = $clog2(ITEM_DEPTH + 1);

  localparam logic [3:0] READ_ORDER[PRM_WORDS] = '{
      W_CTRL,
      W_SCALE,
      W_FALSE_CFG,
      W_FALSE_STEP,
      W_C1P,
      W_C1F,
      W_C2P,
      W_C2F,
      W_C3P,
      W_C1C,
      W_C2C,
      W_CAR_INIT,
      W_CODE_INIT,
      W_PLL_LOCK,
      W_FLL_LOCK,
      W_CN0_CFG
  };

  logic           req_fire;
  logic [A_END:0] live;
  logic [    3:0] gap_r;

  assign req_fire = i_req_valid && o_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live  <= '0;
      gap_r <= '0;
    end else begin
      live <= {live[A_END-1:0], req_fire};
      if (req_fire) begin
        gap_r <= 4'(SPACING - 1);
      end else if (gap_r != '0) begin
        gap_r <= gap_r - 1'b1;
      end
    end
  end

  // OUTPUT BUFFERS
  logic                                     item_in_ready;
  logic                                     item_out_valid;
  logic         [              COUNT_W-1:0] item_count;
  logic                                     res_push;
  loop_result_t                             res_data;
  logic                                     res_out_valid;
  logic         [              COUNT_W-1:0] res_count;
  logic                                     ev_push;
  event_t                                   ev_data;
  logic                                     ev_in_ready;
  logic         [$clog2(EVENT_DEPTH+1)-1:0] ev_count;
  logic                                     res_pop;
  logic         [                COUNT_W:0] in_flight;

  assign in_flight = (COUNT_W + 1)'(item_count) - (COUNT_W + 1)'(res_count);
  assign o_req_ready = i_rst_n && gap_r == '0 && item_in_ready &&
                       32'(ev_count) + 32'(in_flight) < EVENT_DEPTH;
  assign o_res_valid = item_out_valid && res_out_valid;
  assign res_pop = o_res_valid && i_res_ready;

  yf_fifo #(
      .DEPTH(ITEM_DEPTH),
      .WIDTH($bits(item_t))
  ) u_item_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_in_valid(req_fire),
      .o_in_ready(item_in_ready),
      .i_in_data(i_req),
      .o_out_valid(item_out_valid),
      .i_out_ready(res_pop),
      .o_out_data(o_res_item),
      .o_count(item_count)
  );

  logic res_in_ready;

  yf_fifo #(
      .DEPTH(ITEM_DEPTH),
      .WIDTH($bits(loop_result_t))
  ) u_result_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_in_valid(res_push),
      .o_in_ready(res_in_ready),
      .i_in_data(res_data),
      .o_out_valid(res_out_valid),
      .i_out_ready(res_pop),
      .o_out_data(o_res),
      .o_count(res_count)
  );

  yf_fifo #(
      .DEPTH(EVENT_DEPTH),
      .WIDTH($bits(event_t))
  ) u_event_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_in_valid(ev_push),
      .o_in_ready(ev_in_ready),
      .i_in_data(ev_data),
      .o_out_valid(o_ev_valid),
      .i_out_ready(i_ev_ready),
      .o_out_data(o_ev),
      .o_count(ev_count)
  );

  // KALMAN MODE
  // Own copy of filter CTRL[0] by channel and bank, kept like the scheduler's.
  localparam logic [PRM_ADDR_W-1:0] PRM_FILTER_CTRL = {PRM_UNIT_FILTER, 8'h00};

  logic [NUM_CHANNELS-1:0][1:0] kalman_r;
  logic                         mode_write;

  assign mode_write = i_prm_valid && i_prm.addr == PRM_FILTER_CTRL && 32'(i_prm.channel) < NUM_CHANNELS;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kalman_r <= '0;
    end else if (mode_write) begin
      kalman_r[CHAN_W'(i_prm.channel)][i_prm.bank] <= i_prm.data[0];
    end
  end

  // REQUEST CONTEXT
  typedef struct packed {
    ch_t      channel;
    logic     gen;
    logic     start;
    logic     reload_loop;
    logic     kalman;       // filter CTRL[0] of the item's bank
    logic     no_pairs;     // both FLL sums zero
    rx_time_t epoch_time;
  } context_t;

  context_t ctx0_r, ctx1_r, ctx2_r;
  /* verilator lint_off UNUSEDSIGNAL */
  context_t ctx3_r;  // start and reload are used before this copy
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (req_fire) begin
      ctx0_r.channel     <= i_req.channel;
      ctx0_r.gen         <= i_req.gen;
      ctx0_r.start       <= i_req.dflags.start;
      ctx0_r.reload_loop <= i_reload_loop[{CHAN_W'(i_req.channel), i_req.gen}];
      ctx0_r.kalman      <= kalman_r[CHAN_W'(i_req.channel)][i_req.gen];
      ctx0_r.no_pairs    <= (i_req.fll_cross == '0) && (i_req.fll_dot == '0);
      ctx0_r.epoch_time  <= i_req.epoch_time;
    end
    if (live[A_CTX_1]) ctx1_r <= ctx0_r;
    if (live[A_CTX_2]) ctx2_r <= ctx1_r;
    if (live[A_CTX_3]) ctx3_r <= ctx2_r;
  end

  // PARAMETERS
  logic [31:0] prm_r                           [PRM_WORDS];
  logic [11:0] prm_rd_addr;
  logic        prm_rd_en;
  logic [31:0] prm_rd_data;
  logic [ 7:0] prm_base_r;  // bank and channel
  logic        prm_wr_en;
  logic [11:0] prm_wr_addr;

  always_comb begin
    prm_rd_en   = 1'b0;
    prm_rd_addr = '0;
    for (int o = 0; o < PRM_WORDS; o++) begin
      if (live[A_PRM_READ+o]) begin
        prm_rd_en   = 1'b1;
        prm_rd_addr = {prm_base_r, READ_ORDER[o]};
      end
    end
  end

  assign prm_wr_en   = i_prm_valid && i_prm.addr[15:8] == PRM_UNIT_LOOP && i_prm.addr[7:4] == 4'h0;
  assign prm_wr_addr = {i_prm.bank, i_prm.channel, i_prm.addr[3:0]};

  yf_loop_prm_ram #(
      .DEPTH(2 * MAX_CHANNELS * PRM_WORDS),
      .WIDTH(32)
  ) u_prm_ram (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(prm_rd_en),
      .i_rd_addr(prm_rd_addr),
      .o_rd_data(prm_rd_data),
      .i_wr_en(prm_wr_en),
      .i_wr_addr(prm_wr_addr),
      .i_wr_data(i_prm.data)
  );

  always_ff @(posedge i_clk) begin
    if (live[A_PRM_BASE]) begin
      prm_base_r <= {ctx1_r.gen, ctx1_r.channel};
    end
    for (int o = 0; o < PRM_WORDS; o++) begin
      if (live[A_PRM_READ+o+1]) begin
        prm_r[READ_ORDER[o]] <= prm_rd_data;
      end
    end
  end

  loop_ctrl_t ctrl;
  lock_cfg_t pll_cfg, fll_cfg;
  logic [15:0] fll_gain, eml_gain, two_t, false_tol;

  assign ctrl      = loop_ctrl_t'(prm_r[W_CTRL]);
  assign pll_cfg   = lock_cfg_t'(prm_r[W_PLL_LOCK]);
  assign fll_cfg   = lock_cfg_t'(prm_r[W_FLL_LOCK]);
  assign fll_gain  = prm_r[W_SCALE][15:0];
  assign eml_gain  = prm_r[W_SCALE][31:16];
  assign two_t     = prm_r[W_FALSE_CFG][15:0];
  assign false_tol = prm_r[W_FALSE_CFG][31:16];

  // DISCRIMINATORS
  logic signed [15:0] phase_err;
  logic signed [31:0] freq_err;
  logic signed [15:0] ef;
  logic signed [15:0] code_err;
  logic        [14:0] lock_quotient;
  logic               lock_negative;
  logic        [31:0] pp;
  logic        [31:0] pn;
  logic signed [ 6:0] power_shift;

  yf_loop_disc u_disc (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_live(live),
      .i_fire(req_fire),
      .i_req(i_req),
      .i_costas(ctrl.costas),
      .i_fll_gain(fll_gain),
      .i_eml_gain(eml_gain),
      .i_no_pairs(ctx2_r.no_pairs),
      .o_phase_err(phase_err),
      .o_freq_err(freq_err),
      .o_ef(ef),
      .o_code_err(code_err),
      .o_lock_quotient(lock_quotient),
      .o_lock_negative(lock_negative),
      .o_pp(pp),
      .o_pn(pn),
      .o_power_shift(power_shift)
  );

  // FALSE LOCK
  logic               false_flag_r;
  logic signed [ 7:0] false_k_r;
  logic        [15:0] false_atten_r;
  logic signed [31:0] false_step_r;

  yf_loop_false u_false (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(live[A_FALSE_PRODUCT]),
      .i_ef   (ef),
      .i_two_t(two_t),
      .i_tol  (false_tol),
      .i_step (prm_r[W_FALSE_STEP]),
      .o_flag (false_flag_r),
      .o_k    (false_k_r),
      .o_atten(false_atten_r),
      .o_step (false_step_r)
  );

  // STATE
  logic        [     STATE_W-1:0] state_rd_data;
  logic                           state_wr_en;
  loop_state_t                    state_wr_data;
  logic        [NUM_CHANNELS-1:0] seen_r;  // channel has had an item since reset

  yf_ram_1r1w #(
      .DEPTH(MAX_CHANNELS),
      .WIDTH(STATE_W)
  ) u_state_ram (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(live[A_STATE_READ]),
      .i_rd_addr(ctx2_r.channel),
      .o_rd_data(state_rd_data),
      .i_wr_en(state_wr_en),
      .i_wr_addr(ctx3_r.channel),
      .i_wr_data(state_wr_data)
  );

  // POST INPUTS
  /* verilator lint_off UNUSEDSIGNAL */
  loop_state_t post_state_r;  // the new generation comes from the context
  loop_ctrl_t  post_ctrl_r;  // only the late fields are read
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [15:0] post_ep_r, post_ef_r, post_ec_r;
  logic signed [31:0] post_step_r;
  logic signed [15:0] post_lm_r;
  logic signed [15:0] post_phase_r;
  logic signed [31:0] post_freq_r;
  logic signed [15:0] post_code_r;
  logic               post_false_r;
  logic signed [ 7:0] post_false_k_r;
  logic        [15:0] post_atten_r;
  logic               post_no_pairs_r;
  loop_state_t        stored;
  loop_state_t        start_state;
  logic               reload;

  assign stored = loop_state_t'(state_rd_data);
  assign reload = ctx2_r.start || !seen_r[CHAN_W'(ctx2_r.channel)] ||
                  (ctx2_r.reload_loop && ctx2_r.gen != stored.gen);

  always_comb begin
    start_state         = '0;
    start_state.acc2    = prm_r[W_CAR_INIT];
    start_state.accc    = prm_r[W_CODE_INIT];
    start_state.closure = closure_of(ctrl.init_closure);
    start_state.gen     = ctx2_r.gen;
  end

  // The code filter is held at zero in Kalman mode, so the DLL restarts from
  // nothing when the channel leaves it instead of stepping the code by what it
  // integrated while the composer ignored it.
  always_ff @(posedge i_clk) begin
    if (live[A_POST]) begin
      post_state_r <= reload ? start_state : stored;
      if (ctx2_r.kalman) begin
        post_state_r.accc <= '0;
      end
      post_ep_r     <= (ctrl.pll_en && (reload ? start_state.closure : stored.closure) != CLOSURE_FLL)
                       ? phase_err : '0;
      post_ef_r     <= (ctrl.fll_en && (reload ? start_state.closure : stored.closure) != CLOSURE_PLL)
                       ? ef : '0;
      post_ec_r <= (ctrl.dll_en && !ctx2_r.kalman) ? code_err : '0;
      post_step_r <= (ctrl.false_corr && false_flag_r) ? false_step_r : '0;
      post_lm_r <= {1'b0, lock_quotient};
      post_ctrl_r <= ctrl;
      post_phase_r <= phase_err;
      post_freq_r <= freq_err;
      post_code_r <= code_err;
      post_false_r <= false_flag_r;
      post_false_k_r <= false_flag_r ? false_k_r : '0;
      post_atten_r <= false_atten_r;
      post_no_pairs_r <= ctx2_r.no_pairs;
    end
  end

  // FILTERS
  logic filter_valid;
  logic signed [31:0] filter_acc1, filter_acc2, filter_accc, filter_car, filter_code;
  logic signed [31:0] new_acc1_r, new_acc2_r, new_accc_r, car_corr_r, code_corr_r;

  yf_loop_filter u_filter (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(live[A_START]),
      .i_ep(post_ep_r),
      .i_ef(post_ef_r),
      .i_ec(post_ec_r),
      .i_c1p(prm_r[W_C1P]),
      .i_c1f(prm_r[W_C1F]),
      .i_c2p(prm_r[W_C2P]),
      .i_c2f(prm_r[W_C2F]),
      .i_c3p(prm_r[W_C3P]),
      .i_c1c(prm_r[W_C1C]),
      .i_c2c(prm_r[W_C2C]),
      .i_acc1(post_state_r.acc1),
      .i_acc2(post_state_r.acc2),
      .i_accc(post_state_r.accc),
      .i_correction(post_step_r),
      .o_valid(filter_valid),
      .o_acc1(filter_acc1),
      .o_acc2(filter_acc2),
      .o_accc(filter_accc),
      .o_car_corr(filter_car),
      .o_code_corr(filter_code)
  );

  always_ff @(posedge i_clk) begin
    if (live[A_FILTER_OUT]) begin
      new_acc1_r  <= filter_acc1;
      new_acc2_r  <= filter_acc2;
      new_accc_r  <= filter_accc;
      car_corr_r  <= filter_car;
      code_corr_r <= filter_code;
    end
  end

  // C/N0
  logic cn0_valid;
  logic [31:0] cn0_sp, cn0_sn;
  logic signed [ 7:0] cn0_se;
  logic        [15:0] cn0;

  yf_loop_cn0 u_cn0 (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(live[A_START]),
      .i_pp(pp),
      .i_pn(pn),
      .i_shift(power_shift),
      .i_sp(post_state_r.sp),
      .i_sn(post_state_r.sn),
      .i_se(post_state_r.se),
      .i_fresh(!post_state_r.pw_valid),
      .i_filter_shift(post_ctrl_r.pw_shift),
      .i_offset(prm_r[W_CN0_CFG][15:0]),
      .o_valid(cn0_valid),
      .o_sp(cn0_sp),
      .o_sn(cn0_sn),
      .o_se(cn0_se),
      .o_cn0(cn0)
  );

  // LOCK DETECTORS
  logic signed [15:0] lmf_r;
  logic pll_lock_r, fll_lock_r;
  logic [7:0] pll_count_r, fll_count_r;
  closure_e closure_r;
  logic     changed_r;

  yf_loop_lock u_lock (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(live[A_START]),
      .i_quotient(post_lm_r),
      .i_negative(lock_negative),
      .i_ef(ef),
      .i_no_pairs(post_no_pairs_r),
      .i_ctrl(post_ctrl_r),
      .i_pll_cfg(pll_cfg),
      .i_fll_cfg(fll_cfg),
      .i_state(post_state_r),
      .o_lmf(lmf_r),
      .o_pll_lock(pll_lock_r),
      .o_pll_count(pll_count_r),
      .o_fll_lock(fll_lock_r),
      .o_fll_count(fll_count_r),
      .o_closure(closure_r),
      .o_changed(changed_r)
  );

  // RESULT
  logic events_en_r;  // from LOOP_EVENTS

  always_comb begin
    res_data              = '0;
    res_data.phase_err    = post_phase_r;
    res_data.freq_err     = post_freq_r;
    res_data.code_err     = post_code_r;
    res_data.car_corr     = car_corr_r;
    res_data.code_corr    = code_corr_r;
    res_data.closure      = closure_r;
    res_data.pll_lock     = pll_lock_r;
    res_data.fll_lock     = fll_lock_r;
    res_data.cn0          = cn0;
    res_data.lock_metric  = lmf_r;
    res_data.false_k      = post_false_k_r;
    res_data.false_atten  = post_atten_r;
    res_data.lock_changed = changed_r;
  end

  assign res_push = live[A_END];

  always_comb begin
    state_wr_data           = '0;
    state_wr_data.acc1      = new_acc1_r;
    state_wr_data.acc2      = new_acc2_r;
    state_wr_data.accc      = new_accc_r;
    state_wr_data.sp        = cn0_sp;
    state_wr_data.sn        = cn0_sn;
    state_wr_data.se        = cn0_se;
    state_wr_data.pw_valid  = 1'b1;
    state_wr_data.lmf       = lmf_r;
    state_wr_data.closure   = closure_r;
    state_wr_data.pll_lock  = pll_lock_r;
    state_wr_data.fll_lock  = fll_lock_r;
    state_wr_data.pll_count = pll_count_r;
    state_wr_data.fll_count = fll_count_r;
    state_wr_data.gen       = ctx3_r.gen;
  end

  assign state_wr_en = live[A_END];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r <= '0;
    end else if (state_wr_en) begin
      seen_r[CHAN_W'(ctx3_r.channel)] <= 1'b1;
    end
  end

  // EVENTS
  assign ev_push = live[A_END] && changed_r && events_en_r;

  always_comb begin
    ev_data            = '0;
    ev_data.code       = EV_LOCK;
    ev_data.channel    = ctx3_r.channel;
    ev_data.arg        = {12'b0, fll_lock_r, pll_lock_r, closure_r};
    ev_data.time_stamp = ctx3_r.epoch_time;
    ev_data.data0      = {lmf_r, cn0};
    ev_data.data1      = post_freq_r;
  end

  // REGISTERS
  yf_loop_regs u_regs (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_reg(i_reg),
      .o_reg_rdata(o_reg_rdata),
      .i_request(req_fire),
      .i_lock_event(ev_push),
      .i_false_lock(live[A_END] && post_false_r),
      .i_reload(live[A_POST] && reload),
      .o_events_en(events_en_r)
  );

  // ASSERTIONS
  a_result_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) res_push |-> res_in_ready);

  a_event_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ev_push |-> ev_in_ready);

  a_modules_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!live[A_FILTER_OUT] || filter_valid) && (!live[A_END] || cn0_valid));

  a_sums_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_fire |-> 41'($signed(
      i_req.sums[CORR_P].i
  )) < (41'sd1 <<< (ACC_WIDTH + 7)) && 41'($signed(
      i_req.sums[CORR_P].i
  )) >= -(41'sd1 <<< (ACC_WIDTH + 7)));

  a_request_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_req_valid, i_res_ready, i_ev_ready}
  ));

  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_valid && !o_req_ready |=> i_req_valid && $stable(
      i_req
  ));

  a_result_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_res_valid && !i_res_ready |=> o_res_valid && $stable(
      o_res
  ) && $stable(
      o_res_item
  ));

  a_event_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ev_valid && !i_ev_ready |=> o_ev_valid && $stable(
      o_ev
  ));

  a_result_pairs_item :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) res_out_valid |-> item_out_valid);

  a_kalman_code_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    live[A_END] && ctx3_r.kalman |-> new_accc_r == '0 && code_corr_r == '0);

`ifndef SYNTHESIS
  yf_gap_check #(
      .CYCLES(SPACING - 1)
  ) u_spacing (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_trigger(req_fire),
      .i_event  (o_req_ready)
  );
`endif

endmodule
