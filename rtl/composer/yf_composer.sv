// Aiding and NCO composer: words for every epoch, commit completion and tracking records.
module yf_composer
  import yf_pkg::*;
  import yf_composer_pkg::*;
#(
    parameter int unsigned NUM_LANES    = 16,
    parameter int unsigned NUM_CHANNELS = SLOTS_PER_LANE * NUM_LANES
) (
    input logic i_clk,
    input logic i_rst_n,
    input reg_req_t i_reg,
    output logic [31:0] o_reg_rdata,
    input rx_time_t i_window_time,
    input logic i_prm_valid,
    input prm_write_t i_prm,
    input logic [2*NUM_CHANNELS-1:0] i_recapture,  // bit 2c+g: generation g of channel c
    input logic [NUM_CHANNELS-1:0] i_running,  // lanes' running flag of channel c in bit c
    input logic [NUM_CHANNELS-1:0] i_lane_gen,  // and its generation bit
    input logic i_unit_valid,
    input cmd_words_t i_unit_words,
    output logic o_unit_rsp_valid,
    output logic o_unit_rsp_ok,
    output logic [7:0] o_unit_rsp_reason,
    input logic i_upd_valid,
    input item_t i_upd_item,
    input loop_result_t i_upd_res,
    input filter_result_t i_upd_filter,
    output logic o_upd_ready,
    input logic i_epoch_valid,
    input item_t i_epoch_item,
    output logic o_epoch_ready,
    output logic o_pend_valid,
    output pending_t o_pend,
    output logic o_done_valid,
    output ch_t o_done_channel,
    output logic o_commit_done_valid,
    output commit_done_t o_commit_done,
    output logic o_rec_valid,
    output rec_beat_t o_rec,
    input logic i_rec_ready
);

  localparam int unsigned CHAN_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int unsigned CREDITS = 5;  // items between acceptance and the output stage
  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1);
  localparam int unsigned COMPOSE_STAGES = AID_STAGES + WORD_STAGES + 3;  // take to composition end
  localparam int unsigned FLIGHT_W = $clog2(COMPOSE_STAGES + 1);

  // AIDING COMMANDS
  logic                          cmd_hold;
  logic                          cmd_read;
  logic       [      CHAN_W-1:0] cmd_channel;
  logic                          cmd_bank;
  logic       [            31:0] cmd_period;
  logic                          cmd_decide;
  logic       [  AID_SLOT_W-1:0] cmd_drop;
  logic                          cmd_insert;
  aid_entry_t                    cmd_entry;
  logic                          cmd_recompose;
  logic                          cmd_taken;
  logic                          cmd_recomposed;
  logic                          cmd_reject_order;
  logic                          cmd_reject_full;
  logic                          cmd_reject_not_running;
  logic                          drained;
  logic                          late_valid_r;
  logic                          late_drain_r;
  logic       [NUM_CHANNELS-1:0] active_r;
  logic       [NUM_CHANNELS-1:0] gen_r;
  logic       [  AID_SLOT_W-1:0] aid_head_r             [NUM_CHANNELS];
  logic       [ AID_COUNT_W-1:0] aid_count_r            [NUM_CHANNELS];
  logic       [ AID_COUNT_W-1:0] aid_noted_r            [NUM_CHANNELS];  // seen by a composition
  aid_entry_t [ AID_ENTRIES-1:0] slot_rd;
  aid_state_t                    aid_state_rd;
  aid_state_t                    aid_state_new;

  yf_composer_cmd #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_cmd (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_unit_valid        (i_unit_valid),
      .i_unit_words        (i_unit_words),
      .o_unit_rsp_valid    (o_unit_rsp_valid),
      .o_unit_rsp_ok       (o_unit_rsp_ok),
      .o_unit_rsp_reason   (o_unit_rsp_reason),
      .i_time              (i_window_time),
      .i_drained           (drained),
      .i_running           (i_running),
      .i_lane_gen          (i_lane_gen),
      .o_hold              (cmd_hold),
      .o_read              (cmd_read),
      .o_channel           (cmd_channel),
      .o_bank              (cmd_bank),
      .i_period            (cmd_period),
      .i_active            (active_r[cmd_channel]),
      .i_head              (aid_head_r[cmd_channel]),
      .i_count             (aid_count_r[cmd_channel]),
      .i_slots             (slot_rd),
      .i_state             (aid_state_rd),
      .o_decide            (cmd_decide),
      .o_drop              (cmd_drop),
      .o_insert            (cmd_insert),
      .o_entry             (cmd_entry),
      .o_recompose         (cmd_recompose),
      .o_taken             (cmd_taken),
      .o_recomposed        (cmd_recomposed),
      .o_reject_order      (cmd_reject_order),
      .o_reject_full       (cmd_reject_full),
      .o_reject_not_running(cmd_reject_not_running)
  );

  // INPUT ARBITER
  // A command holds the items back until its own recomposition has been composed, so that no two
  // jobs of one channel are in flight. Recompositions need no credit, because they never reach
  // the output stage.
  logic                          late_hold;
  logic                          late_fire;
  logic           [  CHAN_W-1:0] late_channel_r;
  logic                          credit_ok;
  logic                          items_ok;
  logic                          item_fire;
  logic                          pick_update;
  logic                          last_update_r;  // the previous accepted item was an update
  logic                          in_fire;
  item_t                         in_item;
  loop_result_t                  in_res;
  filter_result_t                in_filter;
  logic                          in_update;
  logic                          in_recompose;
  work_t                         in_work;
  logic           [CREDIT_W-1:0] credit_r;
  logic           [FLIGHT_W-1:0] flight_r;  // jobs between their take and composition end
  logic                          end_valid_r;
  logic                          out_load;

  assign credit_ok = i_rst_n && (credit_r < CREDIT_W'(CREDITS));
  assign items_ok = credit_ok && !cmd_hold && !late_hold;
  assign pick_update = i_upd_valid && (!i_epoch_valid || !last_update_r);
  assign o_upd_ready = items_ok && pick_update;
  assign o_epoch_ready = items_ok && !pick_update;
  assign late_fire = late_valid_r;
  assign in_fire = (items_ok && (i_upd_valid || i_epoch_valid)) || cmd_recompose || late_fire;
  assign item_fire = in_fire && !in_recompose;
  assign drained = flight_r == '0 && !late_valid_r;

  // A command's read of PERIOD takes the front port as a job would, because no job is taken while
  // the command holds the composer.
  always_comb begin
    in_update    = pick_update;
    in_recompose = 1'b0;
    in_item      = pick_update ? i_upd_item : i_epoch_item;
    in_res       = pick_update ? i_upd_res : '0;
    in_filter    = pick_update ? i_upd_filter : '0;
    if (cmd_recompose || cmd_read) begin
      in_update       = 1'b0;
      in_recompose    = 1'b1;
      in_item         = '0;
      in_res          = '0;
      in_filter       = '0;
      in_item.channel = ch_t'(cmd_channel);
      in_item.gen     = cmd_read ? cmd_bank : gen_r[cmd_channel];
    end else if (late_valid_r) begin
      in_update       = 1'b0;
      in_recompose    = 1'b1;
      in_item         = '0;
      in_res          = '0;
      in_filter       = '0;
      in_item.channel = ch_t'(late_channel_r);
      in_item.gen     = gen_r[late_channel_r];
    end
  end

  assign in_work = work_of(in_item, in_res, in_filter, in_update);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r      <= '0;
      flight_r      <= '0;
      last_update_r <= 1'b0;
    end else begin
      credit_r <= credit_r + CREDIT_W'(item_fire) - CREDIT_W'(out_load);
      flight_r <= flight_r + FLIGHT_W'(in_fire) - FLIGHT_W'(end_valid_r);
      if (item_fire) begin
        last_update_r <= pick_update;
      end
    end
  end

  // WORK QUEUE
  // The item's recorded fields wait here until the output stage reports it.
  work_t                work_head;
  logic                 work_valid;
  logic                 work_in_ready;
  logic  [CREDIT_W-1:0] work_count;

  yf_fifo #(
      .DEPTH(CREDITS),
      .WIDTH($bits(work_t))
  ) u_work (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_in_valid(item_fire),
      .o_in_ready(work_in_ready),
      .i_in_data(in_work),
      .o_out_valid(work_valid),
      .i_out_ready(out_load),
      .o_out_data(work_head),
      .o_count(work_count)
  );

  // FRONT READS
  // The queue slots, the aiding state, CTRL and the aiding words are read in the cycle after the
  // take, from a registered address. Taken straight from the item ports, the address reached some
  // 50 macros through the hold buffers of the ports' paths, and one of those buffers left a slew
  // violation in layout.
  logic            read_r;
  logic [CHAN_W:0] read_addr_r;  // channel and bank

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r <= 1'b0;
    end else begin
      read_r <= in_fire || cmd_read;
    end
  end

  always_ff @(posedge i_clk) begin
    read_addr_r <= {CHAN_W'(in_item.channel), in_item.gen};
  end

  // PARAMETER BANKS
  // CTRL and the aiding words are read with the front reads, the others when the job leaves the
  // aiding front.
  logic                       prm_write;
  logic [     CHAN_W:0]       prm_front_addr;
  logic [     CHAN_W:0]       prm_main_addr;
  logic                       main_fire;
  job_t                       main_job;
  logic [PRM_WORDS-1:0][31:0] prm;

  assign prm_write = i_prm_valid && i_prm.addr[15:8] == PRM_UNIT_COMPOSER;

  // The lane's carrier rate is the composer's too, so the host writes it once.
  logic lane_rate_write;
  assign lane_rate_write = i_prm_valid && i_prm.addr == {PRM_UNIT_LANE, LANE_CAR_RATE};

  // Every data bit of the parameter port fans out to every bank macro, and on the port's own
  // timing the hold buffers in front of those pins left slew violations. The write is registered
  // first, and a read in the cycle of the delayed write takes the registered word instead.
  logic [PRM_WORDS-1:0] prm_wr_word_r;
  logic                 kalman_wr_r;
  logic [     CHAN_W:0] prm_wr_addr_r;  // channel and bank
  logic [         31:0] prm_wr_data_r;
  logic [         31:0] prm_forward_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prm_wr_word_r <= '0;
      kalman_wr_r   <= 1'b0;
    end else begin
      for (int w = 0; w < PRM_WORDS; w++) begin
        prm_wr_word_r[w] <= prm_write && i_prm.addr[7:0] == 8'(w) || w == PRM_CAR_RATE && lane_rate_write;
      end
      kalman_wr_r <= i_prm_valid && i_prm.addr == {PRM_UNIT_FILTER, 8'h00};
    end
    prm_wr_addr_r      <= {CHAN_W'(i_prm.channel), i_prm.bank};
    prm_wr_data_r      <= i_prm.data;
    prm_forward_data_r <= prm_wr_data_r;
  end

  // Kalman mode of each bank, kept from the filter's CTRL writes as the scheduler keeps it.
  logic [NUM_CHANNELS-1:0][1:0] kalman_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kalman_bank_r <= '0;
    end else if (kalman_wr_r) begin
      kalman_bank_r[prm_wr_addr_r[CHAN_W:1]][prm_wr_addr_r[0]] <= prm_wr_data_r[0];
    end
  end

  assign prm_front_addr = {CHAN_W'(in_item.channel), in_item.gen};
  assign prm_main_addr  = {CHAN_W'(main_job.channel), main_job.gen};

  for (genvar w = 0; w < PRM_WORDS; w++) begin : g_prm
    localparam bit FRONT = w == PRM_CTRL || w >= PRM_AID_SCALE;

    logic            rd_en;
    logic [CHAN_W:0] rd_addr;
    logic [    31:0] rd_data;
    logic            forward_r;

    assign rd_en   = FRONT ? read_r : main_fire;
    assign rd_addr = FRONT ? read_addr_r : prm_main_addr;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        forward_r <= 1'b0;
      end else begin
        forward_r <= rd_en && prm_wr_word_r[w] && prm_wr_addr_r == rd_addr;
      end
    end

    yf_ram_1r1w #(
        .DEPTH(2 * NUM_CHANNELS),
        .WIDTH(32)
    ) u_bank (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_rd_en(rd_en),
        .i_rd_addr(rd_addr),
        .o_rd_data(rd_data),
        .i_wr_en(prm_wr_word_r[w]),
        .i_wr_addr(prm_wr_addr_r),
        .i_wr_data(prm_wr_data_r)
    );

    assign prm[w] = forward_r ? prm_forward_data_r : rd_data;
  end

  assign cmd_period = prm[PRM_PERIOD];

  // AIDING QUEUE AND STATE
  logic              aid_rd_en;
  logic [CHAN_W-1:0] aid_rd_addr;

  assign aid_rd_en   = read_r;
  assign aid_rd_addr = read_addr_r[CHAN_W:1];

  for (genvar slot = 0; slot < AID_ENTRIES; slot++) begin : g_slot
    yf_ram_1r1w #(
        .DEPTH(NUM_CHANNELS),
        .WIDTH($bits(aid_entry_t))
    ) u_slot (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_rd_en(aid_rd_en),
        .i_rd_addr(aid_rd_addr),
        .o_rd_data(slot_rd[slot]),
        .i_wr_en(cmd_insert && aid_head_r[cmd_channel] + AID_SLOT_W'(aid_count_r[cmd_channel]) == AID_SLOT_W'(slot)),
        .i_wr_addr(cmd_channel),
        .i_wr_data(cmd_entry)
    );
  end

  // The aiding state is final when the job leaves the front, and no other job of the channel reads
  // it before this one's composition ends, so it is written then.
  yf_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH($bits(aid_state_t))
  ) u_aid_state (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(aid_rd_en),
      .i_rd_addr(aid_rd_addr),
      .o_rd_data(aid_state_rd),
      .i_wr_en(main_fire),
      .i_wr_addr(CHAN_W'(main_job.channel)),
      .i_wr_data(aid_state_new)
  );

  // FRONT INPUTS
  typedef struct packed {
    logic                   recompose;
    logic                   start;
    logic                   active;
    logic                   gen_before;
    logic                   recapture;
    logic                   kalman_forward;  // the bank's Kalman bit is being written
    logic [AID_SLOT_W-1:0]  head;
    logic [AID_COUNT_W-1:0] count;
    logic [AID_COUNT_W-1:0] noted;
    rx_time_t               epoch_time;
    job_t                   job;
  } take_t;

  take_t                        take_r;
  take_t                        front_r;  // with the front reads
  logic                         take_valid_r;
  logic                         front_valid_r;
  job_t                         front_job;
  logic                         front_starts;
  aid_entry_t [AID_ENTRIES-1:0] front_entries;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_valid_r  <= 1'b0;
      front_valid_r <= 1'b0;
    end else begin
      take_valid_r  <= in_fire;
      front_valid_r <= take_valid_r;
    end
  end

  // The front inputs are taken every cycle and used only in the cycle that take_valid_r marks.
  // An enable from in_fire had missed setup through the hold buffers of the item ports' paths,
  // which share the D pins.
  always_ff @(posedge i_clk) begin
    take_r.recompose       <= in_recompose;
    take_r.start           <= in_item.dflags.start;
    take_r.active          <= active_r[CHAN_W'(in_item.channel)];
    take_r.gen_before      <= gen_r[CHAN_W'(in_item.channel)];
    take_r.recapture       <= i_recapture[{CHAN_W'(in_item.channel), in_item.gen}];
    take_r.kalman_forward  <= kalman_wr_r && prm_wr_addr_r == prm_front_addr;
    take_r.head            <= aid_head_r[CHAN_W'(in_item.channel)];
    take_r.count           <= aid_count_r[CHAN_W'(in_item.channel)];
    take_r.noted           <= aid_noted_r[CHAN_W'(in_item.channel)];
    take_r.epoch_time      <= in_item.epoch_time;
    take_r.job             <= '0;
    take_r.job.channel     <= in_item.channel;
    take_r.job.gen         <= in_item.gen;
    take_r.job.update      <= in_update;
    take_r.job.recompose   <= in_recompose;
    take_r.job.final_dump  <= in_item.dflags.final_dump;
    take_r.job.kalman      <= in_update && in_filter.kalman;
    take_r.job.kalman_bank <= kalman_bank_r[CHAN_W'(in_item.channel)][in_item.gen];
    take_r.job.car_freq    <= in_item.car_freq;
    take_r.job.code_rate   <= in_item.code_rate;
    take_r.job.car_corr    <= in_res.car_corr;
    take_r.job.code_corr   <= in_res.code_corr;
    take_r.job.freq_step   <= in_filter.freq_step;
    take_r.job.phase_step  <= in_filter.phase_step;
    take_r.job.cn0         <= in_res.cn0;
    take_r.job.seq         <= in_item.seq;
  end

  // The Kalman bit written in the cycle of the take is forwarded here, where its data stands.
  always_ff @(posedge i_clk) begin
    front_r <= take_r;
    if (take_r.kalman_forward) begin
      front_r.job.kalman_bank <= prm_forward_data_r[0];
    end
  end

  // A recomposition finds its channel active and of its own generation, so it
  // never starts, reconfigures or captures. A start keeps the queue, because every entry in it was
  // accepted after the start.
  assign front_starts = front_r.start || !front_r.active;

  always_comb begin
    front_job              = front_r.job;
    front_job.starts       = front_starts;
    front_job.reconfigures = !front_starts && front_r.job.gen != front_r.gen_before;
    front_job.capture      = front_starts || (front_job.reconfigures && front_r.recapture);
    front_job.aided_code   = prm[PRM_CTRL][CTRL_CARRIER_AIDED];
    for (int index = 0; index < AID_ENTRIES; index++) begin
      front_entries[index] = slot_rd[front_r.head+AID_SLOT_W'(index)];
    end
  end

  // AIDING FRONT
  logic                          aid_valid;
  logic                          aid_a_valid;
  logic                          aid_b_valid;
  logic signed [     BASE_W-1:0] aid_term_a;
  logic signed [     BASE_W-1:0] aid_term_b;
  logic        [           31:0] aid_rate_a;
  logic        [           31:0] aid_rate_b;
  rx_time_t                      aid_b_stamp;
  logic        [AID_COUNT_W-1:0] aid_noted;
  logic        [AID_COUNT_W-1:0] aid_late;
  logic                          aid_hidden;

  yf_composer_aid u_aid (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (front_valid_r),
      .i_recompose (front_r.recompose),
      .i_capture   (front_job.capture),
      .i_count     (front_r.count),
      .i_noted     (front_r.noted),
      .i_entries   (front_entries),
      .i_state     (aid_state_rd),
      .i_epoch_time(front_r.epoch_time),
      .i_period    (prm[PRM_PERIOD]),
      .i_scale     (prm[PRM_AID_SCALE]),
      .i_acc_scale (prm[PRM_AID_ACC_SCALE]),
      .o_valid     (aid_valid),
      .o_a_valid   (aid_a_valid),
      .o_b_valid   (aid_b_valid),
      .o_term_a    (aid_term_a),
      .o_term_b    (aid_term_b),
      .o_rate_a    (aid_rate_a),
      .o_rate_b    (aid_rate_b),
      .o_b_stamp   (aid_b_stamp),
      .o_noted     (aid_noted),
      .o_late      (aid_late),
      .o_hidden    (aid_hidden),
      .o_state     (aid_state_new)
  );

  job_t job_line_r[1:AID_STAGES];

  always_ff @(posedge i_clk) begin
    job_line_r[1] <= front_job;
    for (int k = 2; k <= AID_STAGES; k++) begin
      job_line_r[k] <= job_line_r[k-1];
    end
  end

  assign main_fire = aid_valid;
  assign main_job  = job_line_r[AID_STAGES];

  // CHANNEL STATE
  logic                     state_write;
  logic        [CHAN_W-1:0] end_channel;
  chan_state_t              state_rd;
  composed_t                end_r;

  yf_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH($bits(chan_state_t))
  ) u_state (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(main_fire),
      .i_rd_addr(CHAN_W'(main_job.channel)),
      .o_rd_data(state_rd),
      .i_wr_en(state_write),
      .i_wr_addr(end_channel),
      .i_wr_data(end_r.state)
  );

  // WORD ARITHMETIC
  aid_result_t aid_result;
  logic        words_valid;
  composed_t   last_result;

  always_comb begin
    aid_result.a_valid = aid_a_valid;
    aid_result.b_valid = aid_b_valid;
    aid_result.term[0] = aid_term_a;
    aid_result.term[1] = aid_term_b;
    aid_result.rate_a  = aid_rate_a;
    aid_result.rate_b  = aid_rate_b;
    aid_result.b_stamp = aid_b_stamp;
    aid_result.noted   = aid_noted;
    aid_result.late    = aid_late;
    aid_result.hidden  = aid_hidden;
  end

  yf_composer_words u_words (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_fire  (main_fire),
      .i_job   (main_job),
      .i_aid   (aid_result),
      .i_state (state_rd),
      .i_prm   (prm),
      .o_valid (words_valid),
      .o_result(last_result)
  );

  // COMPOSITION END
  // Every job ends COMPOSE_STAGES cycles after its take. Its channel state, the channel's flags,
  // the queue bookkeeping and its pending update are written then, and only the item's reports
  // and record wait for the output stage.
  typedef struct packed {
    ch_t channel;
    logic gen;
    logic item;  // not a recomposition
    logic final_dump;
  } tag_t;

  tag_t tag_line_r[1:WORD_STAGES];
  tag_t end_tag_r;
  logic end_final;
  logic pend_sat;

  always_ff @(posedge i_clk) begin
    tag_line_r[1] <= '{
        channel: main_job.channel,
        gen: main_job.gen,
        item: !main_job.recompose,
        final_dump: main_job.final_dump
    };
    for (int k = 2; k <= WORD_STAGES; k++) begin
      tag_line_r[k] <= tag_line_r[k-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_valid_r <= 1'b0;
    end else begin
      end_valid_r <= words_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (words_valid) begin
      end_tag_r <= tag_line_r[WORD_STAGES];
      end_r     <= last_result;
    end
  end

  assign state_write = end_valid_r;
  assign end_channel = CHAN_W'(end_tag_r.channel);
  assign end_final = end_tag_r.final_dump;
  assign pend_sat    = end_r.car_sat || end_r.code_sat || end_r.filter_sat ||
                       (end_r.b_valid && (end_r.car_sat_b || end_r.code_sat_b));

  // PENDING UPDATE
  always_comb begin
    o_pend_valid            = end_valid_r && !end_final;
    o_pend                  = '0;
    o_pend.channel          = end_tag_r.channel;
    o_pend.gen              = end_tag_r.gen;
    o_pend.target           = end_r.state.target;
    o_pend.set_a.car_freq   = end_r.car_word;
    o_pend.set_a.car_rate   = end_r.car_rate;
    o_pend.set_a.code_rate  = end_r.code_word;
    o_pend.set_a.phase_step = end_r.state.phase_step;
    o_pend.cn0              = end_r.state.cn0;
    o_pend.sat              = pend_sat;
    if (end_r.b_valid) begin
      o_pend.b_valid          = 1'b1;
      o_pend.b_stamp          = end_r.b_stamp;
      o_pend.set_b.car_freq   = end_r.car_word_b;
      o_pend.set_b.car_rate   = end_r.car_rate_b;
      o_pend.set_b.code_rate  = end_r.code_word_b;
      o_pend.set_b.phase_step = end_r.state.phase_step;
    end
  end

  // REPORT QUEUE
  // What the output stage reports of each composed item, beside its work queue entry.
  logic                   report_push;
  report_t                report_in;
  report_t                report_head;
  logic                   report_valid;
  logic                   report_in_ready;
  logic    [CREDIT_W-1:0] report_count;

  assign report_push = end_valid_r && end_tag_r.item;

  always_comb begin
    report_in.car_word     = end_r.car_word;
    report_in.code_word    = end_r.code_word;
    report_in.phase_step   = end_r.state.phase_step;
    report_in.sat          = pend_sat;
    report_in.starts       = end_r.starts;
    report_in.reconfigures = end_r.reconfigures;
  end

  yf_fifo #(
      .DEPTH(CREDITS),
      .WIDTH($bits(report_t))
  ) u_report (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_in_valid(report_push),
      .o_in_ready(report_in_ready),
      .i_in_data(report_in),
      .o_out_valid(report_valid),
      .i_out_ready(out_load),
      .o_out_data(report_head),
      .o_count(report_count)
  );

  // OUTPUT STAGE
  logic rec_fire;
  logic out_saturated;

  yf_composer_out u_out (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_work_valid       (work_valid),
      .i_work             (work_head),
      .i_report_valid     (report_valid),
      .i_report           (report_head),
      .o_load             (out_load),
      .o_done_valid       (o_done_valid),
      .o_done_channel     (o_done_channel),
      .o_saturated        (out_saturated),
      .o_commit_done_valid(o_commit_done_valid),
      .o_commit_done      (o_commit_done),
      .o_rec_valid        (o_rec_valid),
      .o_rec              (o_rec),
      .i_rec_ready        (i_rec_ready)
  );

  assign rec_fire = o_rec_valid && i_rec_ready;

  // LATE ENTRY RECOMPOSITIONS
  // An item whose composition left out a visible entry is recomposed in the cycle after its
  // composition ends. The items wait from that end until the recompositions in flight have been
  // composed, because the channel's next item can follow the item's report at once.
  logic late_request;

  assign late_request = end_valid_r && end_tag_r.item && !end_final && end_r.hidden;
  assign late_hold    = late_request || late_valid_r || late_drain_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_valid_r <= 1'b0;
      late_drain_r <= 1'b0;
    end else begin
      late_valid_r <= late_request;
      if (late_fire) begin
        late_drain_r <= 1'b1;
      end else if (drained) begin
        late_drain_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (late_request) begin
      late_channel_r <= end_channel;
    end
  end

  // CHANNEL BOOKKEEPING
  // Only a final item empties the queue, and a composition marks the entries it saw.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= '0;
      gen_r    <= '0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        aid_head_r[c]  <= '0;
        aid_count_r[c] <= '0;
        aid_noted_r[c] <= '0;
      end
    end else begin
      if (end_valid_r) begin
        active_r[end_channel] <= !end_final;
        gen_r[end_channel]    <= end_tag_r.gen;
        if (end_final) begin
          aid_count_r[end_channel] <= '0;
          aid_noted_r[end_channel] <= '0;
        end else begin
          aid_noted_r[end_channel] <= end_r.noted;
        end
      end

      // A command drops the oldest entries and appends its own.
      if (cmd_decide) begin
        aid_head_r[cmd_channel] <= aid_head_r[cmd_channel] + cmd_drop;
        aid_count_r[cmd_channel] <= aid_count_r[cmd_channel] - AID_COUNT_W'(cmd_drop) +
                                    AID_COUNT_W'(cmd_insert);
        aid_noted_r[cmd_channel] <= (aid_noted_r[cmd_channel] > AID_COUNT_W'(cmd_drop)) ?
            aid_noted_r[cmd_channel] - AID_COUNT_W'(cmd_drop) : '0;
      end
    end
  end

  // REGISTERS
  yf_composer_regs u_regs (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_reg            (i_reg),
      .o_reg_rdata      (o_reg_rdata),
      .i_item           (o_done_valid),
      .i_record         (rec_fire && o_rec.last),
      .i_saturated      (out_saturated),
      .i_rec_wait       (o_rec_valid && !i_rec_ready),
      .i_aid_taken      (cmd_taken),
      .i_aid_late       (end_valid_r ? end_r.late : '0),
      .i_aid_recomposed (cmd_recomposed),
      .i_aid_order      (cmd_reject_order),
      .i_aid_full       (cmd_reject_full),
      .i_aid_not_running(cmd_reject_not_running)
  );

  logic unused;
  assign unused = ^{work_in_ready, report_in_ready, work_count, report_count, front_r.kalman_forward};

  // ASSERTIONS
`ifndef FORMAL
  a_recompose_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_recompose |-> drained);

  // Every job writes its effects a fixed number of cycles after its take.
  a_compose_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_fire |-> ##COMPOSE_STAGES end_valid_r);

  a_flight_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(flight_r) <= COMPOSE_STAGES);

  a_queue_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    end_valid_r && !end_final |-> end_r.noted <= aid_count_r[end_channel]);

  // The final item then empties exactly the entries accepted while the lane ran the channel.
  a_final_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    item_fire && in_item.dflags.final_dump |-> !i_running[CHAN_W'(in_item.channel)]);

  a_period_read_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_read |-> !in_fire);

  a_late_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    late_valid_r |-> !cmd_recompose && !cmd_read && !cmd_decide && !o_upd_ready && !o_epoch_ready);

  a_decide_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_decide |-> drained && !end_valid_r);

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cmd_insert |-> aid_count_r[cmd_channel] - AID_COUNT_W'(cmd_drop) < AID_COUNT_W'(AID_ENTRIES));

  a_work_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) item_fire |-> work_in_ready);

  a_report_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) report_push |-> report_in_ready);

  a_credit_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r == work_count);

  a_report_with_work :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) report_valid |-> work_valid);

  a_one_input :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_upd_ready && o_epoch_ready && i_upd_valid && i_epoch_valid));

  a_update_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_upd_valid |-> i_upd_item.kind == ITEM_UPDATE);

  a_one_prm_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({prm_wr_word_r, kalman_wr_r}));

  a_channel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_fire |-> 32'(in_item.channel) < NUM_CHANNELS);

`ifndef SYNTHESIS
  // One job per channel from its take to its composition end, and one item per channel from its
  // take to its report.
  logic [NUM_CHANNELS-1:0] job_busy_r;
  logic [NUM_CHANNELS-1:0] item_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_busy_r  <= '0;
      item_busy_r <= '0;
    end else begin
      if (end_valid_r) begin
        job_busy_r[end_channel] <= 1'b0;
      end
      if (o_done_valid) begin
        item_busy_r[CHAN_W'(o_done_channel)] <= 1'b0;
      end
      if (in_fire) begin
        job_busy_r[CHAN_W'(in_item.channel)] <= 1'b1;
      end
      if (item_fire) begin
        item_busy_r[CHAN_W'(in_item.channel)] <= 1'b1;
      end
    end
  end

  a_one_job_per_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_fire |-> !job_busy_r[CHAN_W'(in_item.channel)]);

  a_one_item_per_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    item_fire |-> !item_busy_r[CHAN_W'(in_item.channel)]);
`endif
`endif

endmodule
