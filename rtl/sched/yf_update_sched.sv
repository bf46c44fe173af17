// Update scheduler: per-channel request buffer and arrival-order dispatch by class.
module yf_update_sched
  import yf_pkg::*;
#(
    parameter int unsigned NUM_LANES = 16,
    parameter int unsigned NUM_CHANNELS = SLOTS_PER_LANE * NUM_LANES,
    parameter int unsigned ENGINE_THREADS = 16  // updates the Kalman engine holds at once
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  reg_req_t              i_reg,
    output logic           [31:0] o_reg_rdata,
    input  logic                  i_prm_valid,
    input  prm_write_t            i_prm,
    input  logic                  i_item_valid,
    input  item_t                 i_item,
    output logic                  o_item_ready,
    output logic                  o_loop_valid,
    output item_t                 o_loop_item,
    input  logic                  i_loop_ready,
    output logic                  o_epoch_valid,
    output item_t                 o_epoch_item,
    input  logic                  i_epoch_ready,
    input  logic                  i_done_valid,
    input  ch_t                   i_done_channel,
    input  logic                  i_lres_valid,
    input  item_t                 i_lres_item,
    input  loop_result_t          i_lres,
    output logic                  o_lres_ready,
    output logic                  o_kf_valid,
    output item_t                 o_kf_item,
    input  logic                  i_kf_ready,
    input  logic                  i_kf_res_valid,
    input  ch_t                   i_kf_res_channel,
    input  filter_result_t        i_kf_res,
    output logic                  o_kf_res_ready,
    output logic                  o_scalar_valid,    // a scalar item left for the composer
    output ch_t                   o_scalar_channel,
    output logic                  o_upd_valid,
    output item_t                 o_upd_item,
    output loop_result_t          o_upd_res,
    output filter_result_t        o_upd_filter,
    input  logic                  i_upd_ready
);

  // CLASSES
  // Each class has its own queue and destination. Loop results of the update
  // class come back and take the filter path further below.
  localparam int unsigned CLASSES = 2;
  localparam int unsigned CLASS_UPDATE = 0;
  localparam int unsigned CLASS_EPOCH = 1;

  localparam int unsigned CHAN_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int unsigned STAMP_W = 32;
  localparam int unsigned ITEM_W = $bits(item_t);
  localparam int unsigned ENTRY_W = STAMP_W + ITEM_W;
  localparam int unsigned COUNT_W = $clog2(NUM_CHANNELS + 1);

  localparam logic [11:0] REG_LATE = 12'h000;
  localparam logic [11:0] REG_MERGED = 12'h004;
  localparam logic [11:0] REG_MAX_LATENCY = 12'h008;
  localparam logic [11:0] REG_OCCUPANCY = 12'h00C;

  typedef struct packed {
    logic [STAMP_W-1:0] stamp;  // cycle of acceptance
    item_t item;
  } entry_t;

  typedef struct packed {
    item_t        item;
    loop_result_t res;
  } update_t;

  // Load report of the update items merged away since the channel's last accepted update item
  typedef struct packed {
    logic valid;
    logic set_loaded;
    logic step_loaded;
    seq_t load_seq;  // epoch of the first load
  } merged_load_t;

  // Load fields of an item after the fold of the merged report
  typedef struct packed {
    logic step_loaded;
    logic set_loaded;
    logic [LOAD_AGE_W-1:0] load_age;
  } fold_t;

  localparam int unsigned UPDATE_W = $bits(update_t);
  localparam logic [PRM_ADDR_W-1:0] PRM_FILTER_CTRL = {PRM_UNIT_FILTER, 8'h00};
  localparam int unsigned FILTER_QUEUE_DEPTH = 2;
  localparam int unsigned WAIT_DEPTH = ENGINE_THREADS + FILTER_QUEUE_DEPTH;
  localparam int unsigned WAIT_COUNT_W = $clog2(WAIT_DEPTH + 1);
  localparam int unsigned QUEUE_COUNT_W = $clog2(FILTER_QUEUE_DEPTH + 1);

  logic [STAMP_W-1:0] cycle_r;  // free-running cycle count

  // PER-CHANNEL STATE
  logic [NUM_CHANNELS-1:0] held_r;  // an item waits in the request buffer, not yet read
  logic [NUM_CHANNELS-1:0] sending_r;  // an item is read out and offered, not yet transferred
  logic [NUM_CHANNELS-1:0] parked_r;  // the held item waits for its channel's done
  logic [NUM_CHANNELS-1:0] flight_r;  // an item is in flight
  logic [NUM_CHANNELS-1:0] merge_mark_r;  // later items were merged into the held item
  dump_flags_t [NUM_CHANNELS-1:0] merge_flags_r;  // their dump flags, until the held item is read
  logic [NUM_CHANNELS-1:0] held_update_r;  // class of the held item
  merged_load_t [NUM_CHANNELS-1:0] merged_load_r;

  // ARRIVAL
  logic in_fire;
  logic [CHAN_W-1:0] in_channel;
  logic in_done_now;
  logic in_held;
  logic in_busy;
  logic in_merge;
  logic merge_load;  // the merge goes straight into the output register
  logic in_park;
  logic in_queue;
  entry_t in_entry;

  // MERGED LOAD REPORTS
  merged_load_t merged_load;
  merged_load_t merged_load_nxt;
  seq_t in_load_seq;
  seq_t fold_distance;
  fold_t [NUM_CHANNELS-1:0] fold_r;  // folded load fields of each buffered item

  // RELEASE OF PARKED ITEMS
  logic release_valid_r;
  logic [CHAN_W-1:0] release_channel_r;
  logic release_update_r;
  logic [CHAN_W-1:0] done_channel;

  // QUEUES
  logic [CLASSES-1:0] push;
  logic [CLASSES-1:0][CHAN_W-1:0] push_channel;
  logic [CLASSES-1:0] push_ready;
  logic [CLASSES-1:0] head_valid;
  logic [CLASSES-1:0][CHAN_W-1:0] head_channel;
  logic [CLASSES-1:0][COUNT_W-1:0] queue_count;

  // DISPATCH
  logic [CLASSES-1:0] request;
  logic [CLASSES-1:0] grant;
  logic grant_any;
  logic [CHAN_W-1:0] grant_channel;
  logic last_class_r;  // class granted last, for round robin
  logic [CLASSES-1:0] read_pending_r;
  logic [CHAN_W-1:0] read_channel_r;
  entry_t read_entry;
  logic [CLASSES-1:0] out_valid_r;
  item_t [CLASSES-1:0] out_item_r;
  logic [CLASSES-1:0] out_ready;
  logic [CLASSES-1:0] out_fire;
  logic [CLASSES-1:0][CHAN_W-1:0] out_channel;

  // LATENCY
  logic stamp_rd_pending_r;
  logic [STAMP_W-1:0] flight_stamp;
  logic [STAMP_W-1:0] latency_r;
  logic latency_valid_r;

  // REGISTERS
  logic [31:0] late_count_r;
  logic [31:0] merge_count_r;
  logic [31:0] max_latency_r;
  logic [COUNT_W-1:0] held_count_r;
  logic [COUNT_W-1:0] flight_count_r;
  logic reg_write;
  logic [31:0] reg_value;

  // FILTER CLASS
  logic [NUM_CHANNELS-1:0][1:0] kalman_r;  // Kalman mode by channel and bank
  logic ctrl_write;
  logic [CHAN_W-1:0] lres_channel;
  logic lres_fire;
  logic in_valid_r;
  update_t in_r;
  logic in_kalman_r;  // mode of the result in the input register
  logic kalman_push;
  logic filter_queue_ready;
  logic wait_in_ready;
  logic [QUEUE_COUNT_W-1:0] filter_queue_count;
  logic scalar_valid;
  logic wait_valid;
  update_t wait_head;
  logic [WAIT_COUNT_W-1:0] wait_count;
  logic upd_free;
  logic scalar_grant;
  logic kalman_grant;
  logic last_kalman_r;  // path granted last, for round robin
  logic upd_valid_r;
  update_t upd_r;
  filter_result_t upd_filter_r;
  logic skid_valid_r;  // a later update waits behind the output register
  update_t skid_r;
  filter_result_t skid_filter_r;
  logic grant_any_path;
  update_t grant_update;
  filter_result_t grant_filter;
  logic to_skid;

  // ARRIVAL
  // A transfer or a done in the cycle of the arrival comes first.
  assign o_item_ready = i_rst_n && !release_valid_r;
  assign in_fire      = i_item_valid && o_item_ready;
  assign in_channel   = CHAN_W'(i_item.channel);
  assign done_channel = CHAN_W'(i_done_channel);
  assign in_done_now  = i_done_valid && done_channel == in_channel;
  assign in_held      = held_r[in_channel];
  // An item offered in the arrival cycle is still sending, so its transfer needs no term here.
  assign in_busy      = (flight_r[in_channel] || sending_r[in_channel]) && !in_done_now;
  assign in_merge     = in_fire && in_held;
  assign merge_load   = in_merge && |read_pending_r && read_channel_r == in_channel;
  assign in_park      = in_fire && !in_held && in_busy;
  assign in_queue     = in_fire && !in_held && !in_busy;

  always_comb begin
    in_entry                           = '{stamp: cycle_r, item: i_item};
    in_entry.item.iflags.sched_late    = i_item.iflags.sched_late || in_busy;
    in_entry.item.iflags.sched_dropped = i_item.iflags.sched_dropped;
  end

  // MERGED LOAD REPORTS
  // The first load since the channel's last accepted update item is kept by its epoch, so that
  // the age folded into the next update item counts every period since, dropped ones included.
  assign merged_load = i_item.dflags.start ? '0 : merged_load_r[in_channel];
  assign in_load_seq = i_item.seq - seq_t'(i_item.load_age);

  always_comb begin
    merged_load_nxt = merged_load;
    if (i_item.kind == ITEM_UPDATE) begin
      if (!in_held) begin
        merged_load_nxt = '0;
      end else if (!merged_load.valid || (!merged_load.set_loaded && i_item.iflags.set_loaded)) begin
        merged_load_nxt.valid       = 1'b1;
        merged_load_nxt.set_loaded  = i_item.iflags.set_loaded;
        merged_load_nxt.step_loaded = i_item.iflags.step_loaded && !merged_load.valid;
        merged_load_nxt.load_seq    = in_load_seq;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      merged_load_r <= '0;
    end else if (in_fire) begin
      merged_load_r[in_channel] <= merged_load_nxt;
    end
  end

  // QUEUE PUSHES
  // Arrivals stop while a release is queued, so a queue takes one push a cycle.
  always_comb begin
    push = '0;
    push_channel = '0;
    push[CLASS_UPDATE] = (in_queue && i_item.kind == ITEM_UPDATE) ||
                         (release_valid_r && release_update_r);
    push[CLASS_EPOCH] = (in_queue && i_item.kind == ITEM_EPOCH) ||
                        (release_valid_r && !release_update_r);
    for (int k = 0; k < CLASSES; k++) begin
      push_channel[k] = release_valid_r ? release_channel_r : in_channel;
    end
  end

  for (genvar k = 0; k < CLASSES; k++) begin : g_queue
    yf_fifo #(
        .DEPTH(NUM_CHANNELS),
        .WIDTH(CHAN_W)
    ) u_queue (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_in_valid(push[k]),
        .o_in_ready(push_ready[k]),
        .i_in_data(push_channel[k]),
        .o_out_valid(head_valid[k]),
        .i_out_ready(grant[k]),
        .o_out_data(head_channel[k]),
        .o_count(queue_count[k])
    );
  end

  // DISPATCH
  // A class asks for the buffer's read port when its output register is free
  // by the time the word arrives.
  assign out_ready[CLASS_UPDATE] = i_loop_ready;
  assign out_ready[CLASS_EPOCH] = i_epoch_ready;
  assign out_fire = out_valid_r & out_ready;

  for (genvar k = 0; k < CLASSES; k++) begin : g_out_channel
    assign out_channel[k] = CHAN_W'(out_item_r[k].channel);
  end

  always_comb begin
    for (int k = 0; k < CLASSES; k++) begin
      request[k] = head_valid[k] && !read_pending_r[k] && (!out_valid_r[k] || out_fire[k]);
    end
    grant = '0;
    if (request[CLASS_UPDATE] && (!request[CLASS_EPOCH] || last_class_r)) begin
      grant[CLASS_UPDATE] = 1'b1;
    end else if (request[CLASS_EPOCH]) begin
      grant[CLASS_EPOCH] = 1'b1;
    end
  end

  assign grant_any = |grant;
  assign grant_channel = grant[CLASS_EPOCH] ? head_channel[CLASS_EPOCH] : head_channel[CLASS_UPDATE];

  // REQUEST BUFFER
  logic [ENTRY_W-1:0] read_word;

  yf_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(ENTRY_W)
  ) u_buffer (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(grant_any),
      .i_rd_addr(grant_channel),
      .o_rd_data(read_word),
      .i_wr_en(in_fire && !in_held),
      .i_wr_addr(in_channel),
      .i_wr_data(in_entry)
  );

  assign read_entry = entry_t'(read_word);

  // OUTPUT REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r    <= '0;
      read_pending_r <= '0;
      last_class_r   <= 1'b0;
    end else begin
      read_pending_r <= grant;
      if (grant_any) begin
        last_class_r <= grant[CLASS_EPOCH];
      end
      for (int k = 0; k < CLASSES; k++) begin
        if (read_pending_r[k]) begin
          out_valid_r[k] <= 1'b1;
        end else if (out_fire[k]) begin
          out_valid_r[k] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (grant_any) begin
      read_channel_r <= grant_channel;
    end

    // The channel is the buffer address and the class is the queue, so
    // neither is taken from the stored word, nor are the folded load fields.
    for (int k = 0; k < CLASSES; k++) begin
      if (read_pending_r[k]) begin
        out_item_r[k] <= read_entry.item;
        out_item_r[k].iflags.step_loaded <= fold_r[read_channel_r].step_loaded;
        out_item_r[k].iflags.set_loaded <= fold_r[read_channel_r].set_loaded;
        out_item_r[k].load_age <= fold_r[read_channel_r].load_age;
        out_item_r[k].channel <= ch_t'(read_channel_r);
        out_item_r[k].kind <= (k == CLASS_UPDATE) ? ITEM_UPDATE : ITEM_EPOCH;
        out_item_r[k].dflags  <= read_entry.item.dflags | merge_flags_r[read_channel_r] |
            (merge_load ? i_item.dflags : '0);
        out_item_r[k].iflags.sched_dropped <= read_entry.item.iflags.sched_dropped ||
            merge_mark_r[read_channel_r] || merge_load;
      end
    end
  end

  assign o_loop_valid  = out_valid_r[CLASS_UPDATE];
  assign o_loop_item   = out_item_r[CLASS_UPDATE];
  assign o_epoch_valid = out_valid_r[CLASS_EPOCH];
  assign o_epoch_item  = out_item_r[CLASS_EPOCH];

  // CHANNEL STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r            <= '0;
      sending_r         <= '0;
      parked_r          <= '0;
      flight_r          <= '0;
      merge_mark_r      <= '0;
      merge_flags_r     <= '0;
      held_update_r     <= '0;
      release_valid_r   <= 1'b0;
      release_update_r  <= 1'b0;
      release_channel_r <= '0;
    end else begin
      release_valid_r <= 1'b0;

      if (i_done_valid) begin
        flight_r[done_channel] <= 1'b0;
        if (parked_r[done_channel]) begin
          parked_r[done_channel] <= 1'b0;
          release_valid_r        <= 1'b1;
          release_channel_r      <= done_channel;
          release_update_r       <= held_update_r[done_channel];
        end
      end

      // An item is sent from its read until its transfer, and is in flight from then on.
      for (int k = 0; k < CLASSES; k++) begin
        if (out_fire[k]) begin
          sending_r[out_channel[k]] <= 1'b0;
          flight_r[out_channel[k]]  <= 1'b1;
        end
      end

      // An item leaves the buffer when it is loaded into its output register, and a later
      // arrival then waits behind it as a new held item.
      if (|read_pending_r) begin
        held_r[read_channel_r]        <= 1'b0;
        sending_r[read_channel_r]     <= 1'b1;
        merge_flags_r[read_channel_r] <= '0;
        merge_mark_r[read_channel_r]  <= 1'b0;
      end

      if (in_merge) begin
        if (!merge_load) begin
          merge_flags_r[in_channel] <= merge_flags_r[in_channel] | i_item.dflags;
          merge_mark_r[in_channel]  <= 1'b1;
        end
      end else if (in_fire) begin
        held_r[in_channel]        <= 1'b1;
        held_update_r[in_channel] <= i_item.kind == ITEM_UPDATE;
        merge_flags_r[in_channel] <= '0;
        merge_mark_r[in_channel]  <= 1'b0;
        if (in_park) begin
          parked_r[in_channel] <= 1'b1;
        end
      end
    end
  end

  // LOAD FOLD
  // The merged load report is folded into a buffered item one cycle after its arrival and kept
  // by channel, because the subtract and compare missed the clock on the buffer's write data. An
  // item is read two cycles after its arrival at the earliest, so the folded fields are ready.
  logic fold_valid_r;
  logic [CHAN_W-1:0] fold_channel_r;
  logic fold_update_r;
  seq_t fold_seq_r;
  fold_t fold_item_r;  // fields as they arrived
  merged_load_t fold_load_r;
  fold_t fold_next;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fold_valid_r <= 1'b0;
    end else begin
      fold_valid_r <= in_fire && !in_held;
    end
  end

  always_ff @(posedge i_clk) begin
    fold_channel_r <= in_channel;
    fold_update_r <= i_item.kind == ITEM_UPDATE;
    fold_seq_r <= i_item.seq;
    fold_item_r <= '{
        step_loaded: i_item.iflags.step_loaded,
        set_loaded: i_item.iflags.set_loaded,
        load_age: i_item.load_age
    };
    fold_load_r <= merged_load;
  end

  assign fold_distance = fold_seq_r - fold_load_r.load_seq;

  always_comb begin
    fold_next = fold_item_r;

    // A load after the merged intervals carries no phase step, because the only set with the
    // step targets the first epoch after the channel's last accepted update item.
    if (fold_update_r && fold_load_r.valid) begin
      fold_next.step_loaded = fold_load_r.set_loaded && fold_load_r.step_loaded;
      if (fold_load_r.set_loaded) begin
        fold_next.set_loaded = 1'b1;
        fold_next.load_age = (fold_distance > seq_t'(LOAD_AGE_MAX)) ?
            LOAD_AGE_W'(LOAD_AGE_MAX) : fold_distance[LOAD_AGE_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fold_valid_r) begin
      fold_r[fold_channel_r] <= fold_next;
    end
  end

  // LATENCY
  // The stamp of an item follows it into flight and is read back at its done.
  yf_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(STAMP_W)
  ) u_flight_stamp (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(i_done_valid),
      .i_rd_addr(done_channel),
      .o_rd_data(flight_stamp),
      .i_wr_en(|read_pending_r),
      .i_wr_addr(read_channel_r),
      .i_wr_data(read_entry.stamp)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r            <= '0;
      stamp_rd_pending_r <= 1'b0;
      latency_valid_r    <= 1'b0;
      latency_r          <= '0;
    end else begin
      cycle_r            <= cycle_r + 1'b1;
      stamp_rd_pending_r <= i_done_valid;
      latency_valid_r    <= stamp_rd_pending_r;
      latency_r          <= cycle_r - flight_stamp - 1'b1;
    end
  end

  // OCCUPANCY
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_count_r   <= '0;
      flight_count_r <= '0;
    end else begin
      held_count_r <= held_count_r + COUNT_W'(in_fire && !in_held) - COUNT_W'($countones(out_fire));
      flight_count_r <= flight_count_r + COUNT_W'($countones(out_fire)) - COUNT_W'(i_done_valid);
    end
  end

  // REGISTERS
  assign reg_write = i_reg.req && i_reg.wr;

  // The clear selects after the increment, as in the Kalman engine, where a write decode that
  // fed the add missed setup in layout.
  function automatic logic [31:0] counter_next(logic [31:0] value, logic clear, logic increment);
    logic [31:0] counted;
    counted = (increment && value != '1) ? value + 1'b1 : value;
    return clear ? 32'(increment) : counted;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_count_r  <= '0;
      merge_count_r <= '0;
      max_latency_r <= '0;
      o_reg_rdata   <= '0;
    end else begin
      late_count_r <= counter_next(late_count_r, reg_write && i_reg.addr == REG_LATE, in_park);
      merge_count_r <= counter_next(merge_count_r, reg_write && i_reg.addr == REG_MERGED, in_merge);
      if (reg_write && i_reg.addr == REG_MAX_LATENCY) begin
        max_latency_r <= latency_valid_r ? 32'(latency_r) : '0;
      end else if (latency_valid_r && latency_r > max_latency_r) begin
        max_latency_r <= latency_r;
      end
      o_reg_rdata <= i_reg.req ? reg_value : '0;
    end
  end

  always_comb begin
    case (i_reg.addr)
      REG_LATE:        reg_value = late_count_r;
      REG_MERGED:      reg_value = merge_count_r;
      REG_MAX_LATENCY: reg_value = max_latency_r;
      REG_OCCUPANCY:   reg_value = (32'(flight_count_r) << 8) | 32'(held_count_r);
      default:         reg_value = '0;
    endcase
  end

  // KALMAN MODE
  // One bit per channel and bank from CTRL[0] of the filter bank. Reset
  // clears them, so every channel starts in scalar mode.
  assign ctrl_write = i_prm_valid && i_prm.addr == PRM_FILTER_CTRL && 32'(i_prm.channel) < NUM_CHANNELS;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kalman_r <= '0;
    end else if (ctrl_write) begin
      kalman_r[CHAN_W'(i_prm.channel)][i_prm.bank] <= i_prm.data[0];
    end
  end

  // LOOP RESULTS
  // A result waits in the input register until its path takes it. Ready
  // comes from registers only, so neither the offered result nor the
  // composer's ready reaches the loop unit in the same cycle.
  assign lres_channel = CHAN_W'(i_lres_item.channel);
  assign kalman_push  = in_valid_r && in_kalman_r && filter_queue_ready && wait_in_ready;
  assign o_lres_ready = i_rst_n && (!in_valid_r || kalman_push);
  assign lres_fire    = i_lres_valid && o_lres_ready;
  assign scalar_valid = in_valid_r && !in_kalman_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else if (lres_fire) begin
      in_valid_r <= 1'b1;
    end else if (kalman_push || scalar_grant) begin
      in_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (lres_fire) begin
      in_r        <= '{item: i_lres_item, res: i_lres};
      in_kalman_r <= kalman_r[lres_channel][i_lres_item.gen];
    end
  end

  // FILTER QUEUE AND WAITING ITEMS
  // A Kalman result enters both FIFOs in the same cycle. The waiting FIFO
  // holds it until the engine returns its filter result.
  yf_fifo #(
      .DEPTH(FILTER_QUEUE_DEPTH),
      .WIDTH(ITEM_W)
  ) u_filter_queue (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_in_valid(kalman_push),
      .o_in_ready(filter_queue_ready),
      .i_in_data(in_r.item),
      .o_out_valid(o_kf_valid),
      .i_out_ready(i_kf_ready),
      .o_out_data(o_kf_item),
      .o_count(filter_queue_count)
  );

  yf_fifo #(
      .DEPTH(WAIT_DEPTH),
      .WIDTH(UPDATE_W)
  ) u_wait (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_in_valid(kalman_push),
      .o_in_ready(wait_in_ready),
      .i_in_data(in_r),
      .o_out_valid(wait_valid),
      .i_out_ready(kalman_grant),
      .o_out_data(wait_head),
      .o_count(wait_count)
  );

  // UPDATE OUTPUT
  // The two paths take the output in turn when both offer. A grant needs only an
  // empty skid register, so neither the composer's ready nor the engine's valid
  // reaches the engine's result ready. A grant that finds the output register
  // held goes to the skid register, which refills the output register next.
  assign upd_free       = !skid_valid_r;
  assign o_kf_res_ready = i_rst_n && upd_free && wait_valid && (!scalar_valid || !last_kalman_r);
  assign kalman_grant   = i_kf_res_valid && o_kf_res_ready;
  assign scalar_grant   = i_rst_n && upd_free && scalar_valid && !kalman_grant;
  assign grant_any_path = kalman_grant || scalar_grant;
  assign to_skid        = grant_any_path && upd_valid_r && !i_upd_ready;

  always_comb begin
    grant_update = in_r;
    grant_filter = '0;
    if (kalman_grant) begin
      grant_update        = wait_head;
      grant_filter        = i_kf_res;
      grant_filter.kalman = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_valid_r   <= 1'b0;
      skid_valid_r  <= 1'b0;
      last_kalman_r <= 1'b0;
    end else begin
      if (grant_any_path) begin
        last_kalman_r <= kalman_grant;
      end
      if (!upd_valid_r || i_upd_ready) begin
        upd_valid_r <= skid_valid_r || grant_any_path;
      end
      if (to_skid) begin
        skid_valid_r <= 1'b1;
      end else if (i_upd_ready) begin
        skid_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!upd_valid_r || i_upd_ready) begin
      if (skid_valid_r) begin
        upd_r        <= skid_r;
        upd_filter_r <= skid_filter_r;
      end else if (grant_any_path) begin
        upd_r        <= grant_update;
        upd_filter_r <= grant_filter;
      end
    end
    if (to_skid) begin
      skid_r        <= grant_update;
      skid_filter_r <= grant_filter;
    end
  end

  // SCALAR NOTICE
  // Tell the engine of every scalar item so that the channel's next Kalman
  // item starts from its bank, because its generation may match the last one.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_scalar_valid <= 1'b0;
    end else begin
      o_scalar_valid <= scalar_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    if (scalar_grant) begin
      o_scalar_channel <= in_r.item.channel;
    end
  end

  assign o_upd_valid  = upd_valid_r;
  assign o_upd_item   = upd_r.item;
  assign o_upd_res    = upd_r.res;
  assign o_upd_filter = upd_filter_r;

  logic unused;
  assign unused = ^{i_prm.data[31:1], queue_count, i_reg.wdata, i_done_channel, i_item.channel,
                    i_lres_item.channel, i_prm.channel, i_kf_res_channel};

  // ASSERTIONS
`ifndef FORMAL
  a_channel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_item_valid |-> 32'(i_item.channel) < NUM_CHANNELS);

  a_done_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done_valid |-> flight_r[done_channel]);

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (push & ~push_ready) == '0);

  a_grant_not_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_any |-> !flight_r[grant_channel] && held_r[grant_channel] && !sending_r[grant_channel]);

  a_sent_not_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_fire[CLASS_UPDATE] |-> !flight_r[out_channel[CLASS_UPDATE]]);

  a_sent_not_in_flight_epoch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_fire[CLASS_EPOCH] |-> !flight_r[out_channel[CLASS_EPOCH]]);

  a_parked_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (parked_r & ~(flight_r | sending_r)) == '0);

  a_held_parked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (parked_r & ~held_r) == '0);

  a_sending_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (sending_r & flight_r) == '0);

  a_loop_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_loop_valid && !i_loop_ready |=> o_loop_valid && $stable(
      o_loop_item
  ));

  a_epoch_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_epoch_valid && !i_epoch_ready |=> o_epoch_valid && $stable(
      o_epoch_item
  ));

  a_loop_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_loop_valid |-> o_loop_item.kind == ITEM_UPDATE);

  a_epoch_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_epoch_valid |-> o_epoch_item.kind == ITEM_EPOCH);

  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_item_ready);

  // FILTER CLASS
  a_lres_channel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lres_valid |-> 32'(i_lres_item.channel) < NUM_CHANNELS);

  a_lres_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lres_valid |-> flight_r[lres_channel]);

  a_lres_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lres_valid |-> i_lres_item.kind == ITEM_UPDATE);

  a_lres_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_lres_valid && !o_lres_ready |=> i_lres_valid && $stable(
      i_lres_item
  ) && $stable(
      i_lres
  ));

  a_kf_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_kf_valid && !i_kf_ready |=> o_kf_valid && $stable(
      o_kf_item
  ));

  a_kf_res_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_kf_res_valid && !o_kf_res_ready |=> i_kf_res_valid && $stable(
      i_kf_res_channel
  ) && $stable(
      i_kf_res
  ));

  a_upd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_upd_valid && !i_upd_ready |=> o_upd_valid && $stable(
      o_upd_item
  ) && $stable(
      o_upd_res
  ) && $stable(
      o_upd_filter
  ));

  a_wait_covers_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wait_count) >= 32'(filter_queue_count));

  a_kf_res_taken_item :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_kf_res_valid |-> 32'(wait_count) > 32'(filter_queue_count));

  a_kf_res_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) kalman_grant |-> wait_head.item.channel == i_kf_res_channel);

  a_upd_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_upd_valid |-> o_upd_item.kind == ITEM_UPDATE);

  a_upd_scalar_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_upd_valid && !o_upd_filter.kalman |-> o_upd_filter == '0);

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(kalman_grant && scalar_grant));

  a_skid_behind_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> upd_valid_r);

  a_skid_scalar_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r && !skid_filter_r.kalman |-> skid_filter_r == '0);

  a_filter_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_lres_ready && !o_kf_res_ready);

`ifndef SYNTHESIS
  // SERVICE BOUND
  // A queued item is transferred after at most NUM_CHANNELS - 1 transfers of
  // other items of its class, and within 2 * NUM_CHANNELS - 1 cycles in which
  // its destination does not hold off an offered item. The counts restart when
  // the item is queued.
  int unsigned overtaken[NUM_CHANNELS];
  int unsigned unstalled[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] queued_r;
  logic [NUM_CHANNELS-1:0] queued_update_r;
  logic [CLASSES-1:0] out_stall;
  int unsigned worst_overtaken;
  int unsigned worst_unstalled;

  assign out_stall = out_valid_r & ~out_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queued_r <= '0;
      worst_overtaken <= 0;
      worst_unstalled <= 0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (queued_r[c]) begin
          if (unstalled[c] > worst_unstalled) begin
            worst_unstalled <= unstalled[c];
          end
          if (!(queued_update_r[c] ? out_stall[CLASS_UPDATE] : out_stall[CLASS_EPOCH])) begin
            unstalled[c] <= unstalled[c] + 1;
          end
        end
      end
      for (int k = 0; k < CLASSES; k++) begin
        if (out_fire[k]) begin
          queued_r[out_channel[k]] <= 1'b0;
          for (int c = 0; c < NUM_CHANNELS; c++) begin
            if (queued_r[c] && queued_update_r[c] == (k == CLASS_UPDATE) && c != int'(out_channel[k])) begin
              overtaken[c] <= overtaken[c] + 1;
              if (overtaken[c] + 1 > worst_overtaken) begin
                worst_overtaken <= overtaken[c] + 1;
              end
            end
          end
        end
        if (push[k]) begin
          queued_r[push_channel[k]] <= 1'b1;
          queued_update_r[push_channel[k]] <= k == CLASS_UPDATE;
          overtaken[push_channel[k]] <= 0;
          unstalled[push_channel[k]] <= 0;
        end
      end
    end
  end

  a_service_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) worst_overtaken <= NUM_CHANNELS - 1);

  a_service_cycles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) worst_unstalled <= 2 * NUM_CHANNELS - 1);

  a_one_transfer_per_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(out_fire[CLASS_UPDATE] && out_fire[CLASS_EPOCH] && out_channel[CLASS_UPDATE] == out_channel[CLASS_EPOCH]));

  // ITEM ACCOUNTING
  // Each channel's accepted items that are neither transferred nor merged, oldest first, with
  // the flags merged into them. A transfer must be the oldest open item of its channel.
  logic        [1:0] open_count_r[NUM_CHANNELS];
  seq_t        [1:0] open_seq_r  [NUM_CHANNELS];
  dump_flags_t [1:0] open_flags_r[NUM_CHANNELS];
  logic        [1:0] open_mark_r [NUM_CHANNELS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        open_count_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        logic        [1:0] count;
        seq_t        [1:0] seqs;
        dump_flags_t [1:0] flags;
        logic        [1:0] marks;
        count = open_count_r[c];
        seqs  = open_seq_r[c];
        flags = open_flags_r[c];
        marks = open_mark_r[c];
        if ((out_fire[CLASS_UPDATE] && int'(out_channel[CLASS_UPDATE]) == c) ||
            (out_fire[CLASS_EPOCH] && int'(out_channel[CLASS_EPOCH]) == c)) begin
          seqs[0]  = seqs[1];
          flags[0] = flags[1];
          marks[0] = marks[1];
          count    = count - 1'b1;
        end
        if (in_fire && int'(in_channel) == c) begin
          if (in_merge) begin
            flags[1'(count-1'b1)] = flags[1'(count-1'b1)] | i_item.dflags;
            marks[1'(count-1'b1)] = 1'b1;
          end else begin
            seqs[1'(count)]  = i_item.seq;
            flags[1'(count)] = i_item.dflags;
            marks[1'(count)] = i_item.iflags.sched_dropped;
            count            = count + 1'b1;
          end
        end
        open_count_r[c] <= count;
        open_seq_r[c]   <= seqs;
        open_flags_r[c] <= flags;
        open_mark_r[c]  <= marks;
      end
    end
  end

  for (genvar k = 0; k < CLASSES; k++) begin : g_transfer_check
    a_transfer_oldest :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_fire[k] |-> open_count_r[out_channel[k]] != '0 &&
                      out_item_r[k].seq == open_seq_r[out_channel[k]][0] &&
                      out_item_r[k].dflags == open_flags_r[out_channel[k]][0] &&
                      out_item_r[k].iflags.sched_dropped == open_mark_r[out_channel[k]][0]);
  end

  a_open_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_merge |-> open_count_r[in_channel] != '0);

  // MERGED LOAD REPORTS
  logic [CHAN_W-1:0] last_channel_r;

  always_ff @(posedge i_clk) begin
    last_channel_r <= in_channel;
  end

  a_merged_load_form :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (merged_load_r[in_channel].set_loaded || merged_load_r[in_channel].step_loaded) |->
        merged_load_r[in_channel].valid);

  a_merged_load_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_merge && i_item.kind == ITEM_UPDATE |=> merged_load_r[last_channel_r].valid);

  a_merged_load_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_fire && !in_held && i_item.kind == ITEM_UPDATE |=> !merged_load_r[last_channel_r].valid);

  // FILTER PATH ACCOUNTING
  // Every loop result taken is in the input register, waits for the engine
  // or sits in the output or skid register until the composer takes it.
  int unsigned filter_inside_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      filter_inside_r <= 0;
    end else begin
      filter_inside_r <= filter_inside_r + 32'(lres_fire) - 32'(o_upd_valid && i_upd_ready);
    end
  end

  a_filter_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    filter_inside_r == 32'(in_valid_r) + 32'(wait_count) + 32'(upd_valid_r) + 32'(skid_valid_r));

  a_scalar_notice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    scalar_grant |=> o_scalar_valid && o_scalar_channel == $past(
      in_r.item.channel
  ));

  // FILTER PATH ORDER
  // Each path hands its results to the composer in the order the scheduler took them, the
  // engine takes the Kalman results in that order, and a Kalman result leaves with the engine's
  // result that came back for it. The route follows CTRL[0] as written at the ports.
  localparam int unsigned TRACK_DEPTH = 32;  // more than a path can hold
  localparam int unsigned TRACK_W = $clog2(TRACK_DEPTH);

  logic [NUM_CHANNELS-1:0][1:0] route_mode_r;
  logic route_kalman;
  update_t track_update[2][TRACK_DEPTH];  // taken and not yet delivered, by path
  logic [TRACK_W-1:0] track_head_r[2];
  logic [TRACK_W-1:0] track_tail_r[2];
  item_t track_engine[TRACK_DEPTH];  // Kalman items not yet taken by the engine
  logic [TRACK_W-1:0] engine_head_r;
  logic [TRACK_W-1:0] engine_tail_r;
  filter_result_t track_result[TRACK_DEPTH];  // engine results not yet delivered
  logic [TRACK_W-1:0] result_head_r;
  logic [TRACK_W-1:0] result_tail_r;
  logic kf_fire;
  logic upd_fire;
  logic upd_path;
  filter_result_t upd_expected;

  assign route_kalman = route_mode_r[lres_channel][i_lres_item.gen];
  assign kf_fire      = o_kf_valid && i_kf_ready;
  assign upd_fire     = o_upd_valid && i_upd_ready;
  assign upd_path     = o_upd_filter.kalman;

  always_comb begin
    upd_expected        = track_result[result_head_r];
    upd_expected.kalman = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      route_mode_r  <= '0;
      track_head_r  <= '{default: '0};
      track_tail_r  <= '{default: '0};
      engine_head_r <= '0;
      engine_tail_r <= '0;
      result_head_r <= '0;
      result_tail_r <= '0;
    end else begin
      if (ctrl_write) begin
        route_mode_r[CHAN_W'(i_prm.channel)][i_prm.bank] <= i_prm.data[0];
      end
      if (lres_fire) begin
        track_update[route_kalman][track_tail_r[route_kalman]] <= '{
            item: i_lres_item,
            res: i_lres
        };
        track_tail_r[route_kalman] <= track_tail_r[route_kalman] + 1'b1;
        if (route_kalman) begin
          track_engine[engine_tail_r] <= i_lres_item;
          engine_tail_r <= engine_tail_r + 1'b1;
        end
      end
      if (kf_fire) begin
        engine_head_r <= engine_head_r + 1'b1;
      end
      if (kalman_grant) begin
        track_result[result_tail_r] <= i_kf_res;
        result_tail_r <= result_tail_r + 1'b1;
      end
      if (upd_fire) begin
        track_head_r[upd_path] <= track_head_r[upd_path] + 1'b1;
        if (upd_path) begin
          result_head_r <= result_head_r + 1'b1;
        end
      end
    end
  end

  a_kf_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    kf_fire |-> engine_head_r != engine_tail_r && o_kf_item == track_engine[engine_head_r]);

  a_upd_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    upd_fire |-> track_head_r[upd_path] != track_tail_r[upd_path] &&
                 o_upd_item == track_update[upd_path][track_head_r[upd_path]].item &&
                 o_upd_res == track_update[upd_path][track_head_r[upd_path]].res);

  a_upd_own_filter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    upd_fire && upd_path |-> result_head_r != result_tail_r && o_upd_filter == upd_expected);
`endif
`endif

endmodule
