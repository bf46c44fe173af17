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
  localparam int unsigned CREDITS = 2;  // items between acceptance and the output stage
  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1);
  localparam int unsigned STAGES = 9;
  localparam int unsigned REC_BEATS = 8;

  localparam logic [11:0] REG_ITEMS = 12'h000;
  localparam logic [11:0] REG_RECORDS = 12'h004;
  localparam logic [11:0] REG_SATURATED = 12'h008;
  localparam logic [11:0] REG_REC_WAIT = 12'h00C;

  typedef struct packed {
    item_t        item;
    loop_result_t res;
    logic         update;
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
  logic signed [31:0] s0_car_freq;
  logic signed [31:0] s0_code_rate;
  logic signed [31:0] s0_car_corr;
  logic signed [31:0] s0_code_corr;

  always_ff @(posedge i_clk) begin
    if (in_fire) begin
      s0_channel   <= CHAN_W'(in_work.item.channel);
      s0_gen       <= in_work.item.gen;
      s0_start     <= in_work.item.dflags.start;
      s0_update    <= in_work.update;
      s0_car_freq  <= in_work.item.car_freq;
      s0_code_rate <= in_work.item.code_rate;
      s0_car_corr  <= in_work.res.car_corr;
      s0_code_corr <= in_work.res.code_corr;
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
    logic signed [31:0]          car_loop;
    logic signed [31:0]          code_loop;
    logic [RES_W-1:0]            car_residue_in;
    logic [RES_W-1:0]            code_residue_in;
    logic signed [32:0]          car_sum;  // CAR_IF + car loop
    logic signed [32:0]          code_sum;  // CODE_NOM + code loop
    logic signed [32:0]          car_delta;  // car_freq - CAR_IF
    logic signed [32:0]          code_delta;  // code_rate - CODE_NOM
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

  function automatic logic signed [31:0] sat32(logic signed [40:0] value);
    if (value > 41'sd2147483647) begin
      return 32'sh7fffffff;
    end else if (value < -41'sd2147483648) begin
      return 32'sh80000000;
    end
    return value[31:0];
  endfunction

  // STAGE 1: CAPTURE DECISION AND LOOP OUTPUTS
  logic               p0_active;
  logic               p0_starts;
  logic               p0_reconfigures;
  logic               p0_capture;
  logic signed [31:0] p0_car_loop;
  logic signed [40:0] p0_scaled;

  assign p0_active       = active_r[s0_channel];
  assign p0_starts       = s0_start || !p0_active;
  assign p0_reconfigures = p0_active && !s0_start && state_rd.gen != s0_gen;
  assign p0_capture      = p0_starts || (p0_reconfigures && prm[PRM_CTRL][CTRL_RECAPTURE]);
  assign p0_car_loop = s0_update ? s0_car_corr : (p0_capture ? '0 : state_rd.car_loop);
  assign p0_scaled   = 41'(AID_DOPPLER >>> 8) +
                       (prm[PRM_CTRL][CTRL_CARRIER_AIDED] ? 41'(p0_car_loop) <<< 8 : 41'sd0);

  always_comb begin
    pipe_nxt[1]                 = '0;
    pipe_nxt[1].starts          = p0_starts;
    pipe_nxt[1].reconfigures    = p0_reconfigures;
    pipe_nxt[1].capture         = p0_capture;
    pipe_nxt[1].gen             = s0_gen;
    pipe_nxt[1].car_loop        = p0_car_loop;
    pipe_nxt[1].code_loop       = s0_update ? s0_code_corr : (p0_capture ? '0 : state_rd.code_loop);
    pipe_nxt[1].car_residue_in  = p0_capture ? '0 : state_rd.car_residue;
    pipe_nxt[1].code_residue_in = p0_capture ? '0 : state_rd.code_residue;
    pipe_nxt[1].car_sum         = 33'(signed'(prm[PRM_CAR_IF])) + 33'(p0_car_loop);
    pipe_nxt[1].code_sum        = 33'(signed'(prm[PRM_CODE_NOM])) + 33'(pipe_nxt[1].code_loop);
    pipe_nxt[1].car_delta       = 33'(s0_car_freq) - 33'(signed'(prm[PRM_CAR_IF]));
    pipe_nxt[1].code_delta      = 33'(s0_code_rate) - 33'(signed'(prm[PRM_CODE_NOM]));
    pipe_nxt[1].doppler_in      = sat32(p0_scaled);
    pipe_nxt[1].ratio           = prm[PRM_RATIO];
    pipe_nxt[1].car_base        = state_rd.car_base;
    pipe_nxt[1].code_base       = state_rd.code_base;
    pipe_nxt[1].car_min         = prm[PRM_CAR_MIN];
    pipe_nxt[1].car_max         = prm[PRM_CAR_MAX];
    pipe_nxt[1].code_min        = prm[PRM_CODE_MIN];
    pipe_nxt[1].code_max        = prm[PRM_CODE_MAX];
    pipe_nxt[1].car_rate        = prm[PRM_CAR_RATE];
  end

  // STAGE 2: PARTIAL PRODUCTS AND CARRIER BASE
  always_comb begin
    pipe_nxt[2]          = pipe_r[1];
    pipe_nxt[2].pp_ll    = 32'(pipe_r[1].doppler_in[15:0]) * 32'(pipe_r[1].ratio[15:0]);
    pipe_nxt[2].pp_lh    = 32'(pipe_r[1].doppler_in[15:0]) * 32'(pipe_r[1].ratio[31:16]);
    pipe_nxt[2].pp_hl    = 33'(signed'(pipe_r[1].doppler_in[31:16])) * 33'(signed'({1'b0, pipe_r[1].ratio[15:0]}));
    pipe_nxt[2].pp_hh    = 33'(signed'(pipe_r[1].doppler_in[31:16])) * 33'(signed'({1'b0, pipe_r[1].ratio[31:16]}));
    if (pipe_r[1].capture) begin
      pipe_nxt[2].car_base = (BASE_W'(pipe_r[1].car_delta) <<< 16) - AID_DOPPLER;
    end
  end

  // STAGE 3: MIDDLE PRODUCTS AND CARRIER HIGH SUM
  always_comb begin
    pipe_nxt[3]          = pipe_r[2];
    pipe_nxt[3].mid      = 34'(signed'({1'b0, pipe_r[2].pp_lh})) + 34'(pipe_r[2].pp_hl);
    pipe_nxt[3].car_low  = 18'(pipe_r[2].car_base[15:0]) + 18'(AID_DOPPLER[15:0]) + 18'(pipe_r[2].car_residue_in);
    pipe_nxt[3].car_high = 36'(pipe_r[2].car_base >>> 16) + 36'(AID_DOPPLER >>> 16) + 36'(pipe_r[2].car_sum);
  end

  // STAGE 4: PRODUCT LOW HALF AND CARRIER TOTAL
  always_comb begin
    pipe_nxt[4]              = pipe_r[3];
    pipe_nxt[4].low          = 33'(pipe_r[3].pp_ll) + {1'b0, pipe_r[3].mid[15:0], 16'd0};
    pipe_nxt[4].mid_high     = 18'(pipe_r[3].mid >>> 16);
    pipe_nxt[4].car_total    = pipe_r[3].car_high + 36'(pipe_r[3].car_low[17:16]);
    pipe_nxt[4].car_fraction = pipe_r[3].car_low[15:0];
  end

  // STAGE 5: PRODUCT HIGH HALF AND CARRIER SATURATION
  logic signed [33:0] p4_high;

  assign p4_high = 34'(pipe_r[4].pp_hh) + 34'(pipe_r[4].mid_high) + 34'(pipe_r[4].low[32]);

  always_comb begin
    pipe_nxt[5]         = pipe_r[4];
    pipe_nxt[5].doppler = {p4_high[DOPPLER_W-9:0], pipe_r[4].low[31:24]};
    if (pipe_r[4].car_total < 36'(pipe_r[4].car_min)) begin
      pipe_nxt[5].car_word    = pipe_r[4].car_min;
      pipe_nxt[5].car_residue = '0;
      pipe_nxt[5].car_sat     = 1'b1;
    end else if (pipe_r[4].car_total > 36'(pipe_r[4].car_max)) begin
      pipe_nxt[5].car_word    = pipe_r[4].car_max;
      pipe_nxt[5].car_residue = '0;
      pipe_nxt[5].car_sat     = 1'b1;
    end else begin
      pipe_nxt[5].car_word    = pipe_r[4].car_total[31:0];
      pipe_nxt[5].car_residue = pipe_r[4].car_fraction;
      pipe_nxt[5].car_sat     = 1'b0;
    end
  end

  // STAGE 6: CODE BASE
  always_comb begin
    pipe_nxt[6] = pipe_r[5];
    if (pipe_r[5].capture) begin
      pipe_nxt[6].code_base = (BASE_W'(pipe_r[5].code_delta) <<< 16) - BASE_W'(pipe_r[5].doppler);
    end
  end

  // STAGE 7: CODE SUMS
  always_comb begin
    pipe_nxt[7]           = pipe_r[6];
    pipe_nxt[7].code_low  = 18'(pipe_r[6].code_base[15:0]) + 18'(pipe_r[6].doppler[15:0]) +
                            18'(pipe_r[6].code_residue_in);
    pipe_nxt[7].code_high = 36'(pipe_r[6].code_base >>> 16) + 36'(pipe_r[6].doppler >>> 16);
  end

  // STAGE 8: CODE TOTAL
  always_comb begin
    pipe_nxt[8]               = pipe_r[7];
    pipe_nxt[8].code_total    = pipe_r[7].code_high + 36'(pipe_r[7].code_sum) + 36'(pipe_r[7].code_low[17:16]);
    pipe_nxt[8].code_fraction = pipe_r[7].code_low[15:0];
  end

  // CODE SATURATION
  composed_t p8_result;
  pipe_t     last;

  assign last = pipe_r[STAGES-1];

  always_comb begin
    p8_result.state.car_base    = last.car_base;
    p8_result.state.code_base   = last.code_base;
    p8_result.state.car_loop    = last.car_loop;
    p8_result.state.code_loop   = last.code_loop;
    p8_result.state.car_residue = last.car_residue;
    p8_result.state.gen         = last.gen;
    p8_result.car_word          = last.car_word;
    p8_result.car_rate          = last.car_rate;
    p8_result.car_sat           = last.car_sat;
    p8_result.starts            = last.starts;
    p8_result.reconfigures      = last.reconfigures;
    if (last.code_total < 36'(last.code_min)) begin
      p8_result.code_word          = last.code_min;
      p8_result.state.code_residue = '0;
      p8_result.code_sat           = 1'b1;
    end else if (last.code_total > 36'(last.code_max)) begin
      p8_result.code_word          = last.code_max;
      p8_result.state.code_residue = '0;
      p8_result.code_sat           = 1'b1;
    end else begin
      p8_result.code_word          = last.code_total[31:0];
      p8_result.state.code_residue = last.code_fraction;
      p8_result.code_sat           = 1'b0;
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
      .i_in_data(p8_result),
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
    o_pend.set_a.phase_step   = '0;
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
  logic [REC_BEATS*4-1:0][31:0] words;
  item_t                        rec_item;
  loop_result_t                 rec_res;

  function automatic logic [31:0] sum32(logic signed [BSUM_W-1:0] value);
    if (value > BSUM_W'(64'sh7fffffff)) begin
      return 32'h7fffffff;
    end else if (value < BSUM_W'(-64'sh80000000)) begin
      return 32'h80000000;
    end
    return value[31:0];
  endfunction

  assign rec_item = out_work_r.item;
  assign rec_res  = out_work_r.res;

  always_comb begin
    words = '0;

    // header
    words[0][2:0]   = CLASS_TRACKING;
    words[0][14:8]  = rec_item.channel;
    words[0][15]    = rec_item.gen;
    words[0][16]    = rec_item.dflags.start;
    words[0][17]    = rec_item.dflags.flip;
    words[0][18]    = rec_item.dflags.final_dump;
    words[0][19]    = rec_item.dflags.late;
    words[0][20]    = rec_item.dflags.dropped;
    words[0][21]    = rec_item.dflags.sat;
    words[0][22]    = rec_item.dflags.set_b;
    words[0][23]    = rec_item.dflags.block_end;
    words[0][24]    = rec_item.dflags.interval_end;
    words[0][25]    = rec_item.iflags.sum_sat;
    words[0][26]    = rec_item.iflags.sched_late;
    words[0][27]    = out_result_r.car_sat || out_result_r.code_sat;

    // epoch and words at the epoch
    words[1][15:0]  = rec_item.seq;
    words[1][20:16] = rec_item.frame.period;
    words[1][23:21] = rec_item.frame.block;
    words[1][30:24] = rec_item.frame.sec;
    words[2]        = rec_item.epoch_time[31:0];
    words[3]        = rec_item.epoch_time[63:32];
    words[4]        = rec_item.car_freq;
    words[5]        = rec_item.code_rate;
    words[6]        = rec_item.car_phase[31:0];
    words[7]        = rec_item.car_phase[63:32];
    words[8]        = rec_item.code_frac;
    words[9][23:0]  = rec_item.samples;
    words[9][30:24] = rec_item.periods;

    // interval sums
    words[10]       = sum32(rec_item.sums[CORR_E].i);
    words[11]       = sum32(rec_item.sums[CORR_E].q);
    words[12]       = sum32(rec_item.sums[CORR_P].i);
    words[13]       = sum32(rec_item.sums[CORR_P].q);
    words[14]       = sum32(rec_item.sums[CORR_L].i);
    words[15]       = sum32(rec_item.sums[CORR_L].q);

    // loop result
    words[16]       = 32'(rec_res.phase_err);
    words[17]       = rec_res.freq_err;
    words[18]       = 32'(rec_res.code_err);
    words[19][1:0]  = rec_res.closure;
    words[19][2]    = rec_res.pll_lock;
    words[19][3]    = rec_res.fll_lock;
    words[19][15:8] = rec_res.false_k;
    words[19][31:16] = rec_res.false_atten;
    words[20][15:0] = rec_res.cn0;
    words[20][31:16] = rec_res.lock_metric;
    words[21]       = rec_res.car_corr;
    words[22]       = rec_res.code_corr;

    // composed set A
    words[23]       = out_result_r.car_word;
    words[24]       = out_result_r.code_word;
    words[25]       = '0;
  end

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
  assign unused = ^{i_reg.wdata, work_in_ready, result_in_ready, work_count, result_count, last, rec_item,
                    rec_res};

  // ASSERTIONS
`ifndef FORMAL
  a_work_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_fire |-> work_in_ready);

  a_result_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[STAGES-1] |-> result_in_ready);

  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r <= CREDIT_W'(CREDITS));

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
