// Aiding and NCO composer: words for every epoch, commit completion and tracking records.
module yf_composer
  import yf_pkg::*;
  import yf_composer_pkg::*;
#(
    parameter int unsigned NUM_LANES    = 16,
    parameter int unsigned NUM_CHANNELS = SLOTS_PER_LANE * NUM_LANES
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  reg_req_t            i_reg,
    output logic         [31:0] o_reg_rdata,
    input  logic                i_prm_valid,
    input  prm_write_t          i_prm,
    input  logic                i_upd_valid,
    input  item_t               i_upd_item,
    input  loop_result_t        i_upd_res,
    input  filter_result_t      i_upd_filter,
    output logic                o_upd_ready,
    input  logic                i_epoch_valid,
    input  item_t               i_epoch_item,
    output logic                o_epoch_ready,
    output logic                o_pend_valid,
    output pending_t            o_pend,
    output logic                o_done_valid,
    output ch_t                 o_done_channel,
    output logic                o_commit_done_valid,
    output commit_done_t        o_commit_done,
    output logic                o_rec_valid,
    output rec_beat_t           o_rec,
    input  logic                i_rec_ready
);

  localparam int unsigned CHAN_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int unsigned CREDITS = 3;  // items between acceptance and the output stage
  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1);
  localparam int unsigned STAGES = 13;
  localparam int unsigned REC_BEATS = 8;

  localparam logic [11:0] REG_ITEMS = 12'h000;
  localparam logic [11:0] REG_RECORDS = 12'h004;
  localparam logic [11:0] REG_SATURATED = 12'h008;
  localparam logic [11:0] REG_REC_WAIT = 12'h00C;

  typedef struct packed {
    item_t          item;
    loop_result_t   res;
    filter_result_t filter;
    logic           update;
  } work_t;

  // Aiding Doppler, 2^-48 cycle per sample. There is no aiding store yet.
  localparam logic signed [BASE_W-1:0] AID_DOPPLER = '0;

  // INPUT ARBITER
  logic              credit_ok;
  logic              pick_update;
  logic              last_update_r;  // the previous accepted item was an update
  logic              in_fire;
  work_t             in_work;
  logic [CREDIT_W-1:0] credit_r;
  logic              out_load;

  assign credit_ok = i_rst_n && (credit_r < CREDIT_W'(CREDITS));
  assign pick_update = i_upd_valid && (!i_epoch_valid || !last_update_r);
  assign o_upd_ready = credit_ok && pick_update;
  assign o_epoch_ready = credit_ok && !pick_update;
  assign in_fire = credit_ok && (i_upd_valid || i_epoch_valid);

  always_comb begin
    in_work.update = pick_update;
    in_work.item   = pick_update ? i_upd_item : i_epoch_item;
    in_work.res    = pick_update ? i_upd_res : '0;
    in_work.filter = pick_update ? i_upd_filter : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r      <= '0;
      last_update_r <= 1'b0;
    end else begin
      credit_r <= credit_r + CREDIT_W'(in_fire) - CREDIT_W'(out_load);
      if (in_fire) begin
        last_update_r <= pick_update;
      end
    end
  end

  // WORK QUEUE
  // The whole item waits here while its words are composed.
  work_t                 work_head;
  logic                  work_valid;
  logic                  work_in_ready;
  logic [CREDIT_W-1:0]   work_count;

  yf_fifo #(
      .DEPTH(CREDITS),
      .WIDTH($bits(work_t))
  ) u_work (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_in_valid(in_fire),
      .o_in_ready(work_in_ready),
      .i_in_data(in_work),
      .o_out_valid(work_valid),
      .i_out_ready(out_load),
      .o_out_data(work_head),
      .o_count(work_count)
  );

  // PARAMETER BANKS
  logic                     prm_write;
  logic [CHAN_W:0]          prm_wr_addr;
  logic [CHAN_W:0]          prm_rd_addr;
  logic [PRM_WORDS-1:0][31:0] prm;

  assign prm_write = i_prm_valid && i_prm.addr[15:8] == PRM_UNIT_COMPOSER;
  assign prm_wr_addr = {CHAN_W'(i_prm.channel), i_prm.bank};
  assign prm_rd_addr = {CHAN_W'(in_work.item.channel), in_work.item.gen};

  for (genvar w = 0; w < PRM_WORDS; w++) begin : g_prm
    yf_ram_1r1w #(
        .DEPTH(2 * NUM_CHANNELS),
        .WIDTH(32)
    ) u_bank (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_rd_en(in_fire),
        .i_rd_addr(prm_rd_addr),
        .o_rd_data(prm[w]),
        .i_wr_en(prm_write && i_prm.addr[7:0] == 8'(w)),
        .i_wr_addr(prm_wr_addr),
        .i_wr_data(i_prm.data)
    );
  end

  // CHANNEL STATE
  logic [NUM_CHANNELS-1:0] active_r;
  chan_state_t             state_rd;
  logic                    state_write;
  logic [CHAN_W-1:0]       state_wr_addr;
  chan_state_t             state_wr_data;
  logic [STAGES-1:0]       valid_r;

  yf_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH($bits(chan_state_t))
  ) u_state (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(in_fire),
      .i_rd_addr(CHAN_W'(in_work.item.channel)),
      .o_rd_data(state_rd),
      .i_wr_en(state_write),
      .i_wr_addr(state_wr_addr),
      .i_wr_data(state_wr_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], in_fire};
    end
  end

  // STAGE 0: INPUT FIELDS
  logic [CHAN_W-1:0]  s0_channel;
  logic               s0_gen;
  logic               s0_start;
  logic               s0_update;
  logic               s0_kalman;
  logic signed [31:0] s0_car_freq;
  logic signed [31:0] s0_code_rate;
  logic signed [31:0] s0_car_corr;
  logic signed [31:0] s0_code_corr;
  logic signed [31:0] s0_freq_step;

  always_ff @(posedge i_clk) begin
    if (in_fire) begin
      s0_channel   <= CHAN_W'(in_work.item.channel);
      s0_gen       <= in_work.item.gen;
      s0_start     <= in_work.item.dflags.start;
      s0_update    <= in_work.update;
      s0_kalman    <= in_work.update && in_work.filter.kalman;
      s0_car_freq  <= in_work.item.car_freq;
      s0_code_rate <= in_work.item.code_rate;
      s0_car_corr  <= in_work.res.car_corr;
      s0_code_corr <= in_work.res.code_corr;
      s0_freq_step <= in_work.filter.freq_step;
    end
  end

  // ARITHMETIC PIPELINE
  // Every stage passes the whole record on, so items can overlap. Fields that
  // no later stage reads are removed by synthesis.
  typedef struct packed {
    logic                        capture;
    logic                        starts;
    logic                        reconfigures;
    logic                        gen;
    logic                        aided;
    logic                        kalman;
    logic signed [31:0]          car_loop;
    logic signed [31:0]          code_loop;
    logic [RES_W-1:0]            car_residue_in;
    logic [RES_W-1:0]            code_residue_in;
    logic signed [BASE_W-1:0]    filter_in;  // Fk before this item
    logic signed [BASE_W-1:0]    filter_step;  // added to Fk by this item
    logic [32:0]                 filter_low;  // low 32 bits of Fk with their carry
    logic signed [BASE_W-1:0]    filter_freq;  // Fk after this item
    logic signed [32:0]          car_sum;  // CAR_IF + car loop
    logic signed [32:0]          code_sum;  // CODE_NOM + code loop
    logic signed [32:0]          car_delta;  // car_freq - CAR_IF
    logic signed [32:0]          code_delta;  // code_rate - CODE_NOM
    logic signed [SCALED_W-1:0]  scaled;  // S / 2^8
    logic signed [31:0]          doppler_in;  // S / 2^8, saturated
    logic [31:0]                 ratio;
    logic signed [BASE_W-1:0]    car_base;
    logic signed [BASE_W-1:0]    code_base;
    logic signed [31:0]          car_min;
    logic signed [31:0]          car_max;
    logic signed [31:0]          code_min;
    logic signed [31:0]          code_max;
    logic [31:0]                 car_rate;
    logic [31:0]                 pp_ll;
    logic [31:0]                 pp_lh;
    logic signed [32:0]          pp_hl;
    logic signed [32:0]          pp_hh;
    logic signed [33:0]          mid;
    logic [17:0]                 car_low;
    logic signed [35:0]          car_high;
    logic [32:0]                 low;
    logic signed [17:0]          mid_high;
    logic signed [35:0]          car_total;  // Tc / 2^16
    logic [15:0]                 car_fraction;
    logic signed [DOPPLER_W-1:0] doppler;  // K
    logic [31:0]                 car_word;
    logic [RES_W-1:0]            car_residue;
    logic                        car_sat;
    logic [17:0]                 code_low;
    logic signed [35:0]          code_high;
    logic signed [35:0]          code_total;  // Tk / 2^16
    logic [15:0]                 code_fraction;
  } pipe_t;

  pipe_t pipe_r  [1:STAGES-1];
  pipe_t pipe_nxt[1:STAGES-1];

  for (genvar k = 1; k < STAGES; k++) begin : g_pipe
    always_ff @(posedge i_clk) begin
      if (valid_r[k-1]) begin
        pipe_r[k] <= pipe_nxt[k];
      end
    end
  end

  function automatic logic signed [31:0] sat32(logic signed [SCALED_W-1:0] value);
    if (value > SCALED_W'(64'sd2147483647)) begin
      return 32'sh7fffffff;
    end else if (value < SCALED_W'(-64'sd2147483648)) begin
      return 32'sh80000000;
    end
    return value[31:0];
  endfunction

  // STAGE 1: CAPTURE DECISION AND LOOP OUTPUTS
  logic               p0_active;
  logic               p0_starts;
  logic               p0_reconfigures;
  logic               p0_capture;
  logic               p0_scalar;
  logic               p0_kalman_before;
  logic signed [31:0] p0_car_before;
  logic signed [31:0] p0_code_before;
  logic signed [32:0] p0_rebase;

  assign p0_active        = active_r[s0_channel];
  assign p0_starts        = s0_start || !p0_active;
  assign p0_reconfigures  = p0_active && !s0_start && state_rd.gen != s0_gen;
  assign p0_capture       = p0_starts || (p0_reconfigures && prm[PRM_CTRL][CTRL_RECAPTURE]);
  assign p0_scalar        = s0_update && !s0_kalman;
  assign p0_kalman_before = p0_capture ? 1'b0 : state_rd.kalman;
  assign p0_car_before    = p0_capture ? '0 : state_rd.car_loop;
  assign p0_code_before   = p0_capture ? '0 : state_rd.code_loop;
  assign p0_rebase        = 33'(p0_car_before) - 33'(s0_car_corr);

  always_comb begin
    pipe_nxt[1]                 = '0;
    pipe_nxt[1].starts          = p0_starts;
    pipe_nxt[1].reconfigures    = p0_reconfigures;
    pipe_nxt[1].capture         = p0_capture;
    pipe_nxt[1].gen             = s0_gen;
    pipe_nxt[1].aided           = prm[PRM_CTRL][CTRL_CARRIER_AIDED];
    pipe_nxt[1].kalman          = s0_update ? s0_kalman : p0_kalman_before;
    pipe_nxt[1].car_loop        = p0_scalar ? s0_car_corr : p0_car_before;
    pipe_nxt[1].code_loop       = p0_scalar ? s0_code_corr : p0_code_before;
    pipe_nxt[1].car_residue_in  = p0_capture ? '0 : state_rd.car_residue;
    pipe_nxt[1].code_residue_in = p0_capture ? '0 : state_rd.code_residue;
    pipe_nxt[1].filter_in       = p0_capture ? '0 : state_rd.filter_freq;
    pipe_nxt[1].car_sum         = 33'(signed'(prm[PRM_CAR_IF])) + 33'(pipe_nxt[1].car_loop);
    pipe_nxt[1].code_sum        = 33'(signed'(prm[PRM_CODE_NOM])) + 33'(pipe_nxt[1].code_loop);
    pipe_nxt[1].car_delta       = 33'(s0_car_freq) - 33'(signed'(prm[PRM_CAR_IF]));
    pipe_nxt[1].code_delta      = 33'(s0_code_rate) - 33'(signed'(prm[PRM_CODE_NOM]));
    pipe_nxt[1].ratio           = prm[PRM_RATIO];
    pipe_nxt[1].car_base        = state_rd.car_base;
    pipe_nxt[1].code_base       = state_rd.code_base;
    pipe_nxt[1].car_min         = prm[PRM_CAR_MIN];
    pipe_nxt[1].car_max         = prm[PRM_CAR_MAX];
    pipe_nxt[1].code_min        = prm[PRM_CODE_MIN];
    pipe_nxt[1].code_max        = prm[PRM_CODE_MAX];
    pipe_nxt[1].car_rate        = prm[PRM_CAR_RATE];

    // A scalar item after a Kalman item moves the old carrier loop output into Fk.
    if (s0_kalman) begin
      pipe_nxt[1].filter_step = BASE_W'(s0_freq_step);
    end else if (p0_scalar && p0_kalman_before) begin
      pipe_nxt[1].filter_step = BASE_W'(p0_rebase) <<< 16;
    end
  end

  // STAGE 2: FILTER SUM LOW HALF AND CARRIER BASE
  always_comb begin
    pipe_nxt[2]            = pipe_r[1];
    pipe_nxt[2].filter_low = 33'(pipe_r[1].filter_in[31:0]) + 33'(pipe_r[1].filter_step[31:0]);
    if (pipe_r[1].capture) begin
      pipe_nxt[2].car_base = (BASE_W'(pipe_r[1].car_delta) <<< 16) - AID_DOPPLER;
    end
  end

  // STAGE 3: FILTER SUM HIGH HALF AND CARRIER HIGH SUM
  always_comb begin
    pipe_nxt[3]                          = pipe_r[2];
    pipe_nxt[3].filter_freq[31:0]        = pipe_r[2].filter_low[31:0];
    pipe_nxt[3].filter_freq[BASE_W-1:32] = pipe_r[2].filter_in[BASE_W-1:32] +
                                           pipe_r[2].filter_step[BASE_W-1:32] +
                                           (BASE_W - 32)'(pipe_r[2].filter_low[32]);
    pipe_nxt[3].car_high                 = 36'(pipe_r[2].car_base >>> 16) + 36'(AID_DOPPLER >>> 16) +
                                           36'(pipe_r[2].car_sum);
  end

  // STAGE 4: CODE DOPPLER SUM AND CARRIER LOW SUM
  always_comb begin
    pipe_nxt[4]          = pipe_r[3];
    pipe_nxt[4].scaled   = SCALED_W'(AID_DOPPLER >>> 8);
    if (pipe_r[3].aided) begin
      pipe_nxt[4].scaled = SCALED_W'(AID_DOPPLER >>> 8) + (SCALED_W'(pipe_r[3].car_loop) <<< 8) +
                           SCALED_W'(pipe_r[3].filter_freq >>> 8);
    end
    pipe_nxt[4].car_low  = 18'(pipe_r[3].car_base[15:0]) + 18'(pipe_r[3].filter_freq[15:0]) +
                           18'(AID_DOPPLER[15:0]) + 18'(pipe_r[3].car_residue_in);
    pipe_nxt[4].car_high = pipe_r[3].car_high + 36'(pipe_r[3].filter_freq >>> 16);
  end

  // STAGE 5: CODE DOPPLER SATURATION AND CARRIER TOTAL
  always_comb begin
    pipe_nxt[5]              = pipe_r[4];
    pipe_nxt[5].doppler_in   = sat32(pipe_r[4].scaled);
    pipe_nxt[5].car_total    = pipe_r[4].car_high + 36'(pipe_r[4].car_low[17:16]);
    pipe_nxt[5].car_fraction = pipe_r[4].car_low[15:0];
  end

  // STAGE 6: PARTIAL PRODUCTS AND CARRIER SATURATION
  always_comb begin
    pipe_nxt[6]       = pipe_r[5];
    pipe_nxt[6].pp_ll = 32'(pipe_r[5].doppler_in[15:0]) * 32'(pipe_r[5].ratio[15:0]);
    pipe_nxt[6].pp_lh = 32'(pipe_r[5].doppler_in[15:0]) * 32'(pipe_r[5].ratio[31:16]);
    pipe_nxt[6].pp_hl = 33'(signed'(pipe_r[5].doppler_in[31:16])) * 33'(signed'({1'b0, pipe_r[5].ratio[15:0]}));
    pipe_nxt[6].pp_hh = 33'(signed'(pipe_r[5].doppler_in[31:16])) * 33'(signed'({1'b0, pipe_r[5].ratio[31:16]}));
    if (pipe_r[5].car_total < 36'(pipe_r[5].car_min)) begin
      pipe_nxt[6].car_word    = pipe_r[5].car_min;
      pipe_nxt[6].car_residue = '0;
      pipe_nxt[6].car_sat     = 1'b1;
    end else if (pipe_r[5].car_total > 36'(pipe_r[5].car_max)) begin
      pipe_nxt[6].car_word    = pipe_r[5].car_max;
      pipe_nxt[6].car_residue = '0;
      pipe_nxt[6].car_sat     = 1'b1;
    end else begin
      pipe_nxt[6].car_word    = pipe_r[5].car_total[31:0];
      pipe_nxt[6].car_residue = pipe_r[5].car_fraction;
      pipe_nxt[6].car_sat     = 1'b0;
    end
  end

  // STAGE 7: MIDDLE PRODUCTS
  always_comb begin
    pipe_nxt[7]     = pipe_r[6];
    pipe_nxt[7].mid = 34'(signed'({1'b0, pipe_r[6].pp_lh})) + 34'(pipe_r[6].pp_hl);
  end

  // STAGE 8: PRODUCT LOW HALF
  always_comb begin
    pipe_nxt[8]          = pipe_r[7];
    pipe_nxt[8].low      = 33'(pipe_r[7].pp_ll) + {1'b0, pipe_r[7].mid[15:0], 16'd0};
    pipe_nxt[8].mid_high = 18'(pipe_r[7].mid >>> 16);
  end

  // STAGE 9: PRODUCT HIGH HALF
  logic signed [33:0] p8_high;

  assign p8_high = 34'(pipe_r[8].pp_hh) + 34'(pipe_r[8].mid_high) + 34'(pipe_r[8].low[32]);

  always_comb begin
    pipe_nxt[9]         = pipe_r[8];
    pipe_nxt[9].doppler = {p8_high[DOPPLER_W-9:0], pipe_r[8].low[31:24]};
  end

  // STAGE 10: CODE BASE
  always_comb begin
    pipe_nxt[10] = pipe_r[9];
    if (pipe_r[9].capture) begin
      pipe_nxt[10].code_base = (BASE_W'(pipe_r[9].code_delta) <<< 16) - BASE_W'(pipe_r[9].doppler);
    end
  end

  // STAGE 11: CODE SUMS
  always_comb begin
    pipe_nxt[11]           = pipe_r[10];
    pipe_nxt[11].code_low  = 18'(pipe_r[10].code_base[15:0]) + 18'(pipe_r[10].doppler[15:0]) +
                             18'(pipe_r[10].code_residue_in);
    pipe_nxt[11].code_high = 36'(pipe_r[10].code_base >>> 16) + 36'(pipe_r[10].doppler >>> 16);
  end

  // STAGE 12: CODE TOTAL
  always_comb begin
    pipe_nxt[12]               = pipe_r[11];
    pipe_nxt[12].code_total    = pipe_r[11].code_high + 36'(pipe_r[11].code_sum) +
                                 36'(pipe_r[11].code_low[17:16]);
    pipe_nxt[12].code_fraction = pipe_r[11].code_low[15:0];
  end

  // CODE SATURATION
  composed_t last_result;
  pipe_t     last;

  assign last = pipe_r[STAGES-1];

  always_comb begin
    last_result.state.car_base    = last.car_base;
    last_result.state.code_base   = last.code_base;
    last_result.state.car_loop    = last.car_loop;
    last_result.state.code_loop   = last.code_loop;
    last_result.state.car_residue = last.car_residue;
    last_result.state.filter_freq = last.filter_freq;
    last_result.state.kalman      = last.kalman;
    last_result.state.gen         = last.gen;
    last_result.car_word          = last.car_word;
    last_result.car_rate          = last.car_rate;
    last_result.car_sat           = last.car_sat;
    last_result.starts            = last.starts;
    last_result.reconfigures      = last.reconfigures;
    if (last.code_total < 36'(last.code_min)) begin
      last_result.code_word          = last.code_min;
      last_result.state.code_residue = '0;
      last_result.code_sat           = 1'b1;
    end else if (last.code_total > 36'(last.code_max)) begin
      last_result.code_word          = last.code_max;
      last_result.state.code_residue = '0;
      last_result.code_sat           = 1'b1;
    end else begin
      last_result.code_word          = last.code_total[31:0];
      last_result.state.code_residue = last.code_fraction;
      last_result.code_sat           = 1'b0;
    end
  end

  // RESULT QUEUE
  composed_t           result_head;
  logic                result_valid;
  logic                result_in_ready;
  logic [CREDIT_W-1:0] result_count;

  yf_fifo #(
      .DEPTH(CREDITS),
      .WIDTH($bits(composed_t))
  ) u_result (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_in_valid(valid_r[STAGES-1]),
      .o_in_ready(result_in_ready),
      .i_in_data(last_result),
      .o_out_valid(result_valid),
      .i_out_ready(out_load),
      .o_out_data(result_head),
      .o_count(result_count)
  );

  // OUTPUT STAGE
  // The first cycle of an item writes its state and reports it. An update
  // item then stays until its last record beat is taken.
  logic              out_valid_r;
  logic              out_first_r;
  work_t             out_work_r;
  composed_t         out_result_r;
  logic [2:0]        beat_r;
  logic              out_final;
  logic              rec_fire;
  logic              out_leave;
  logic [CHAN_W-1:0] out_channel;

  assign out_final   = out_work_r.item.dflags.final_dump;
  assign out_channel = CHAN_W'(out_work_r.item.channel);
  assign rec_fire    = o_rec_valid && i_rec_ready;
  assign out_leave   = out_valid_r && (out_work_r.update ? rec_fire && beat_r == 3'(REC_BEATS - 1) : out_first_r);
  assign out_load    = result_valid && work_valid && (!out_valid_r || out_leave);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_first_r <= 1'b0;
      beat_r      <= '0;
      active_r    <= '0;
    end else begin
      out_first_r <= out_load;
      if (out_load) begin
        out_valid_r <= 1'b1;
        beat_r      <= '0;
      end else if (out_leave) begin
        out_valid_r <= 1'b0;
      end else if (rec_fire) begin
        beat_r <= beat_r + 1'b1;
      end
      if (out_valid_r && out_first_r) begin
        active_r[out_channel] <= !out_final;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_load) begin
      out_work_r   <= work_head;
      out_result_r <= result_head;
    end
  end

  assign state_write   = out_valid_r && out_first_r;
  assign state_wr_addr = out_channel;
  assign state_wr_data = out_result_r.state;

  // REPORTS
  always_comb begin
    o_pend_valid              = state_write && !out_final;
    o_pend                    = '0;
    o_pend.channel            = out_work_r.item.channel;
    o_pend.gen                = out_work_r.item.gen;
    o_pend.target             = out_work_r.item.seq + 1'b1;
    o_pend.set_a.car_freq     = out_result_r.car_word;
    o_pend.set_a.car_rate     = out_result_r.car_rate;
    o_pend.set_a.code_rate    = out_result_r.code_word;
    o_pend.set_a.phase_step   = out_work_r.filter.kalman ? out_work_r.filter.phase_step : '0;
    o_pend.sat                = out_result_r.car_sat || out_result_r.code_sat;

    o_done_valid              = state_write;
    o_done_channel            = out_work_r.item.channel;

    o_commit_done_valid       = state_write && (out_final || out_result_r.starts || out_result_r.reconfigures);
    o_commit_done.channel     = out_work_r.item.channel;
    o_commit_done.epoch_time  = out_work_r.item.epoch_time;
    if (out_final) begin
      o_commit_done.kind = DONE_STOP;
    end else if (out_result_r.starts) begin
      o_commit_done.kind = DONE_START;
    end else begin
      o_commit_done.kind = DONE_COMMIT;
    end
  end

  // TRACKING RECORD
  logic [REC_WORDS-1:0][31:0] words;

  yf_composer_record u_record (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(o_rec_valid),
      .i_item(out_work_r.item),
      .i_res(out_work_r.res),
      .i_filter(out_work_r.filter),
      .i_car_word(out_result_r.car_word),
      .i_code_word(out_result_r.code_word),
      .i_phase_step(o_pend.set_a.phase_step),
      .i_sat(o_pend.sat),
      .o_words(words)
  );

  assign o_rec_valid = out_valid_r && out_work_r.update;
  assign o_rec.last  = beat_r == 3'(REC_BEATS - 1);
  assign o_rec.data  = words[beat_r*4+:4];

  // REGISTERS
  logic        reg_write;
  logic [31:0] reg_value;
  logic [31:0] items_r;
  logic [31:0] records_r;
  logic [31:0] saturated_r;
  logic [31:0] rec_wait_r;

  assign reg_write = i_reg.req && i_reg.wr;

  function automatic logic [31:0] counter_next(logic [31:0] value, logic clear, logic increment);
    logic [31:0] base;
    base = clear ? '0 : value;
    return (increment && base != '1) ? base + 1'b1 : base;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      items_r     <= '0;
      records_r   <= '0;
      saturated_r <= '0;
      rec_wait_r  <= '0;
      o_reg_rdata <= '0;
    end else begin
      items_r     <= counter_next(items_r, reg_write && i_reg.addr == REG_ITEMS, state_write);
      records_r   <= counter_next(records_r, reg_write && i_reg.addr == REG_RECORDS, rec_fire && o_rec.last);
      saturated_r <= counter_next(saturated_r, reg_write && i_reg.addr == REG_SATURATED,
                                  state_write && o_pend.sat);
      rec_wait_r  <= counter_next(rec_wait_r, reg_write && i_reg.addr == REG_REC_WAIT,
                                  o_rec_valid && !i_rec_ready);
      o_reg_rdata <= i_reg.req ? reg_value : '0;
    end
  end

  always_comb begin
    case (i_reg.addr)
      REG_ITEMS:     reg_value = items_r;
      REG_RECORDS:   reg_value = records_r;
      REG_SATURATED: reg_value = saturated_r;
      REG_REC_WAIT:  reg_value = rec_wait_r;
      default:       reg_value = '0;
    endcase
  end

  logic unused;
  assign unused = ^{i_reg.wdata, work_in_ready, result_in_ready, work_count, result_count, last};

  // ASSERTIONS
`ifndef FORMAL
  a_work_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_fire |-> work_in_ready);

  a_result_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[STAGES-1] |-> result_in_ready);

  a_credit_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r == work_count);

  a_result_with_work :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) result_valid |-> work_valid);

  a_rec_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rec_valid && !i_rec_ready |=> o_rec_valid && $stable(o_rec));

  a_one_input :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_upd_ready && o_epoch_ready && i_upd_valid && i_epoch_valid));

  a_update_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_upd_valid |-> i_upd_item.kind == ITEM_UPDATE);

  a_channel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_fire |-> 32'(in_work.item.channel) < NUM_CHANNELS);

`ifndef SYNTHESIS
  // One item per channel at a time, from acceptance to its report.
  logic [NUM_CHANNELS-1:0] busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      if (state_write) begin
        busy_r[out_channel] <= 1'b0;
      end
      if (in_fire) begin
        busy_r[CHAN_W'(in_work.item.channel)] <= 1'b1;
      end
    end
  end

  a_one_item_per_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_fire |-> !busy_r[CHAN_W'(in_work.item.channel)]);
`endif
`endif

endmodule
