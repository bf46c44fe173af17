// Per-channel generation, running and staging state, and the commit protocol around it.
module yf_context_store
  import yf_pkg::*;
  import yf_context_pkg::*;
#(
    parameter int unsigned NUM_LANES = 16
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  reg_req_t                          i_reg,
    output logic          [             31:0] o_reg_rdata,
    input  logic                              i_prm_valid,
    input  prm_write_t                        i_prm,
    input  logic                              i_req_valid,
    input  logic                              i_req_commit,
    input  ch_t                               i_req_channel,
    input  commit_flags_t                     i_req_flags,
    input  rx_time_t                          i_req_not_before,
    output logic                              o_rsp_valid,
    output logic                              o_rsp_ok,
    output logic          [              7:0] o_rsp_reason,
    output logic                              o_rsp_bank,
    input  logic                              i_ho_req_valid,
    input  ch_t                               i_ho_req_source,
    input  ch_t                               i_ho_req_target,
    output logic                              o_ho_rsp_valid,
    output logic                              o_ho_rsp_ok,
    output logic          [              7:0] o_ho_rsp_reason,
    input  logic                              i_ho_release_valid,
    input  ch_t                               i_ho_release_channel,
    output logic                              o_commit_valid,
    output commit_req_t                       o_commit,
    input  logic                              i_done_valid,
    input  commit_done_t                      i_done,
    output logic                              o_ev_valid,
    output event_t                            o_ev,
    input  logic                              i_ev_ready,
    output logic          [2*8*NUM_LANES-1:0] o_reload_loop,
    output logic          [2*8*NUM_LANES-1:0] o_reload_filter,
    output logic          [2*8*NUM_LANES-1:0] o_reload_nco,
    output logic          [  8*NUM_LANES-1:0] o_running
);

  localparam int unsigned NUM_CH = SLOTS_PER_LANE * NUM_LANES;
  localparam int unsigned INDEX_W = $clog2(NUM_CH);
  localparam int unsigned ENTRY_W = $bits(event_entry_t);

  channel_state_t state_r[NUM_CH];
  channel_state_t state_nxt[NUM_CH];
  channel_state_t after_done[NUM_CH];
  logic done_hit[NUM_CH];
  logic req_hit[NUM_CH];
  logic prm_hit[NUM_CH];
  logic ho_hit[NUM_CH];
  logic release_hit[NUM_CH];
  logic shadow_hit[NUM_CH];  // merged entry of the previous write
  logic shadow_valid;
  logic [INDEX_W-1:0] shadow_index;

  logic [INDEX_W-1:0] req_index;
  logic [INDEX_W-1:0] done_index;
  logic target_running;  // requested channel after this cycle's completion
  logic target_busy;
  logic inactive_bank;
  logic accept;
  logic [7:0] reason;
  logic immediate_stop;
  logic to_lane;
  logic frame_write;
  logic ctrl_write;
  logic code_write;
  logic loop_ctrl_write;
  logic composer_ctrl_write;
  logic filter_ctrl_write;
  logic enable_commit;
  logic incomplete;
  logic short_code;
  logic mode_bad;
  logic nonfinite;
  bank_flags_t flags_r[NUM_CH];
  bank_flags_t flags_nxt[NUM_CH];

  logic stop_pending_r;  // immediate stop accepted in the last cycle
  event_entry_t stop_entry_r;
  event_entry_t done_entry;
  event_entry_t out_entry;
  logic ev_taken;

  place_count_t places_r[NUM_CH];
  place_count_t places_nxt[NUM_CH];
  logic places_full;  // requested channel
  logic ho_places_full;  // reservation target

  // COMPLETION FIRST
  // A completion or hand-over release and a request for one channel in one cycle: the completion
  // is applied first, so the request sees released staging.
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      done_hit[c] = i_done_valid && i_done.channel == CH_W'(c);
      req_hit[c] = i_req_valid && i_req_channel == CH_W'(c);
      prm_hit[c] = i_prm_valid && i_prm.channel == CH_W'(c);
      ho_hit[c] = i_ho_req_valid && i_ho_req_target == CH_W'(c);
      release_hit[c] = i_ho_release_valid && i_ho_release_channel == CH_W'(c);
      shadow_hit[c] = shadow_valid && shadow_index == INDEX_W'(c);
      after_done[c] = state_r[c];
      if (done_hit[c]) begin
        after_done[c].busy = 1'b0;
        after_done[c].pending = PEND_NONE;
        after_done[c].gen = !state_r[c].gen;
        after_done[c].running = i_done.kind != DONE_STOP;
      end
      if (release_hit[c]) begin
        after_done[c].busy = 1'b0;
        after_done[c].pending = PEND_NONE;
      end
    end
  end

  // REQUEST DECISION
  // The decoder checks the channel number, so the index drops the upper bits.
  assign req_index = i_req_channel[INDEX_W-1:0];
  assign done_index = i_done.channel[INDEX_W-1:0];
  assign target_running = after_done[req_index].running;
  assign target_busy = after_done[req_index].busy;
  assign inactive_bank = !after_done[req_index].gen;
  assign immediate_stop = i_req_commit && !i_req_flags.enable && !target_running;
  assign places_full = places_r[req_index] == place_count_t'(EVENT_PLACES);

  // BANK CHECKS
  // The inactive bank is the new one, and the active bank the code a running channel leaves.
  logic new_bank;
  logic old_bank;
  assign new_bank = inactive_bank;
  assign old_bank = !inactive_bank;
  assign enable_commit = i_req_commit && i_req_flags.enable;

  function automatic logic bank_incomplete(logic base_done, logic kalman, logic filter_done);
    return !base_done || (kalman && !filter_done);
  endfunction

  function automatic logic bank_mode_bad(logic data_flag, logic single_period, logic multi_block,
                                         logic costas, logic kalman, logic aided);
    return (data_flag && single_period && (multi_block || !costas)) || (kalman && !aided);
  endfunction

  assign incomplete = bank_incomplete(
      flags_r[req_index].base_done[new_bank],
      flags_r[req_index].kalman[new_bank],
      flags_r[req_index].filter_done[new_bank]
  );
  assign short_code = target_running &&
      (flags_r[req_index].below_short[old_bank] || flags_r[req_index].below_short[new_bank] ||
       (flags_r[req_index].memory[new_bank] && flags_r[req_index].below_flip[old_bank]));

  // The filter would carry or subtract a frequency step that the composer drops at the flip.
  logic kalman_reload;
  assign kalman_reload = target_running &&
      (flags_r[req_index].kalman[old_bank] || flags_r[req_index].kalman[new_bank]) &&
      (i_req_flags.reload_nco || i_req_flags.reload_loop) && !i_req_flags.reload_filter;

  // Into Kalman mode from scalar mode. The engine saw no scalar item, so its stored filter is
  // stale. A loop capture without an NCO reload would take the DLL's last correction into the
  // code base, where no loop removes it.
  logic kalman_entry;
  logic kalman_entry_bad;
  assign kalman_entry = target_running && !flags_r[req_index].kalman[old_bank] &&
      flags_r[req_index].kalman[new_bank];
  assign kalman_entry_bad = kalman_entry &&
      (!i_req_flags.reload_filter || (i_req_flags.reload_loop && !i_req_flags.reload_nco));
  assign mode_bad = bank_mode_bad(
      after_done[req_index].data_flag[new_bank],
      flags_r[req_index].single_period[new_bank],
      after_done[req_index].multi_block[new_bank],
      flags_r[req_index].costas[new_bank],
      flags_r[req_index].kalman[new_bank],
      flags_r[req_index].aided[new_bank]
  ) || kalman_reload || kalman_entry_bad;
  assign nonfinite = flags_r[req_index].kalman[new_bank] && flags_r[req_index].nonfinite[new_bank];

  always_comb begin
    accept = 1'b1;
    reason = 8'h00;
    if (target_busy || (i_req_commit && places_full)) begin
      accept = 1'b0;
      reason = REJ_BUSY;
    end else if (enable_commit && incomplete) begin
      accept = 1'b0;
      reason = REJ_INCOMPLETE;
    end else if (enable_commit && short_code) begin
      accept = 1'b0;
      reason = REJ_SHORT_CODE;
    end else if (enable_commit && mode_bad) begin
      accept = 1'b0;
      reason = REJ_MODE;
    end else if (enable_commit && nonfinite) begin
      accept = 1'b0;
      reason = REJ_NONFINITE;
    end
  end

  // HAND-OVER RESERVATION
  // The target is reserved like a start and passed to the lane as a start timed for the end of
  // time, so only the hand-over bus can start it.
  logic [INDEX_W-1:0] ho_source_index;
  logic [INDEX_W-1:0] ho_target_index;
  logic               ho_accept;
  logic [        7:0] ho_reason;

  assign ho_source_index = i_ho_req_source[INDEX_W-1:0];
  assign ho_target_index = i_ho_req_target[INDEX_W-1:0];
  assign ho_places_full  = places_r[ho_target_index] == place_count_t'(EVENT_PLACES);

  logic ho_source_l5;
  logic ho_target_l5;

  logic ho_target_bank;
  logic ho_target_bad;

  assign ho_source_l5 = flags_r[ho_source_index].band[after_done[ho_source_index].gen];
  assign ho_target_bank = !after_done[ho_target_index].gen;
  assign ho_target_l5 = flags_r[ho_target_index].band[ho_target_bank];

  // A memory code needs 64 windows to fill its chip window, and the target starts after eight.
  assign ho_target_bad = flags_r[ho_target_index].memory[ho_target_bank] || bank_incomplete(
      flags_r[ho_target_index].base_done[ho_target_bank],
      flags_r[ho_target_index].kalman[ho_target_bank],
      flags_r[ho_target_index].filter_done[ho_target_bank]
  ) || bank_mode_bad(
      after_done[ho_target_index].data_flag[ho_target_bank],
      flags_r[ho_target_index].single_period[ho_target_bank],
      after_done[ho_target_index].multi_block[ho_target_bank],
      flags_r[ho_target_index].costas[ho_target_bank],
      flags_r[ho_target_index].kalman[ho_target_bank],
      flags_r[ho_target_index].aided[ho_target_bank]
  ) || (flags_r[ho_target_index].kalman[ho_target_bank] &&
        flags_r[ho_target_index].nonfinite[ho_target_bank]);

  always_comb begin
    ho_accept = 1'b0;
    ho_reason = 8'h00;
    if (!after_done[ho_source_index].running || after_done[ho_source_index].busy ||
        ho_source_l5) begin
      ho_reason = REJ_HO_SOURCE;
    end else if (after_done[ho_target_index].running || after_done[ho_target_index].busy ||
                 !ho_target_l5 || ho_target_bad) begin
      ho_reason = REJ_HO_TARGET;
    end else if (ho_places_full) begin
      ho_reason = REJ_BUSY;
    end else begin
      ho_accept = 1'b1;
    end
  end

  assign to_lane = (i_req_valid && i_req_commit && accept && !immediate_stop) ||
      (i_ho_req_valid && ho_accept);

  // NEXT STATE
  assign frame_write = i_prm.addr == {PRM_UNIT_LANE, LANE_FRAME};
  assign ctrl_write = i_prm.addr == {PRM_UNIT_INTEG, yf_integ_pkg::INTEG_CTRL};
  assign code_write = i_prm.addr == {PRM_UNIT_LANE, LANE_CODE};
  assign loop_ctrl_write = i_prm.addr == {PRM_UNIT_LOOP, 8'h00};
  assign composer_ctrl_write = i_prm.addr == {PRM_UNIT_COMPOSER, 8'h00};
  assign filter_ctrl_write = i_prm.addr == {PRM_UNIT_FILTER, 8'h00};

  // SHADOW OF THE WRITTEN WORDS
  logic [1:0] merged_base_done;
  logic [1:0] merged_filter_done;
  logic [1:0] merged_nonfinite;

  yf_context_shadow #(
      .NUM_CH(NUM_CH)
  ) u_shadow (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_prm_valid(i_prm_valid),
      .i_prm(i_prm),
      .o_valid(shadow_valid),
      .o_index(shadow_index),
      .o_base_done(merged_base_done),
      .o_filter_done(merged_filter_done),
      .o_nonfinite(merged_nonfinite)
  );

  // CHECK FIELDS
  // Fields taken from a word's data change with the write. The mask results follow one cycle
  // later, from the merged entry.
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      flags_nxt[c] = flags_r[c];
      if (prm_hit[c] && code_write) begin
        flags_nxt[c].memory[i_prm.bank] = i_prm.data[20];
        flags_nxt[c].band[i_prm.bank] = i_prm.data[22];
        flags_nxt[c].below_short[i_prm.bank] = 32'(i_prm.data[13:0]) < SHORT_CODE_MIN;
        flags_nxt[c].below_flip[i_prm.bank] = 32'(i_prm.data[13:0]) < MEMORY_FLIP_MIN;
      end
      if (prm_hit[c] && frame_write) begin
        flags_nxt[c].single_period[i_prm.bank] = i_prm.data[4:0] == 5'd1;
      end
      if (prm_hit[c] && loop_ctrl_write) begin
        flags_nxt[c].costas[i_prm.bank] = i_prm.data[0];
      end
      if (prm_hit[c] && composer_ctrl_write) begin
        flags_nxt[c].aided[i_prm.bank] = i_prm.data[0];
      end
      if (prm_hit[c] && filter_ctrl_write) begin
        flags_nxt[c].kalman[i_prm.bank] = i_prm.data[0];
      end
      if (shadow_hit[c]) begin
        for (int bank = 0; bank < 2; bank++) begin
          flags_nxt[c].base_done[bank]   = merged_base_done[bank];
          flags_nxt[c].filter_done[bank] = merged_filter_done[bank];
          flags_nxt[c].nonfinite[bank]   = merged_nonfinite[bank];
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      state_nxt[c] = after_done[c];

      // The flags go to the generation that the commit makes. An immediate stop makes none, and
      // its flags land in the inactive generation, which the next commit overwrites.
      if (req_hit[c] && i_req_commit && accept) begin
        state_nxt[c].reload_loop = i_req_flags.reload_loop;
        state_nxt[c].reload_filter = i_req_flags.reload_filter;
        state_nxt[c].reload[!after_done[c].gen] = '{
            loop: i_req_flags.reload_loop,
            filter: i_req_flags.reload_filter,
            nco: i_req_flags.reload_nco
        };
        if (!immediate_stop) begin
          state_nxt[c].busy = 1'b1;
          if (!i_req_flags.enable) begin
            state_nxt[c].pending = PEND_STOP;
          end else if (after_done[c].running) begin
            state_nxt[c].pending = PEND_RECONFIG;
          end else begin
            state_nxt[c].pending = PEND_START;
          end
        end
      end

      if (ho_hit[c] && ho_accept) begin
        state_nxt[c].busy = 1'b1;
        state_nxt[c].pending = PEND_START;
        state_nxt[c].reload_loop = 1'b0;
        state_nxt[c].reload_filter = 1'b0;
        state_nxt[c].reload[!after_done[c].gen] = '0;
      end

      if (prm_hit[c] && frame_write) begin
        state_nxt[c].multi_block[i_prm.bank] = i_prm.data[7:5] > 3'd1;
      end
      if (prm_hit[c] && ctrl_write) begin
        state_nxt[c].data_flag[i_prm.bank] = i_prm.data[0];
      end
    end
  end

  // CHANNEL REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CH; c++) begin
        state_r[c] <= '0;
        flags_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        state_r[c] <= state_nxt[c];
        flags_r[c] <= flags_nxt[c];
      end
    end
  end

  always_comb begin
    o_running       = '0;
    o_reload_loop   = '0;
    o_reload_filter = '0;
    o_reload_nco    = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      o_running[c] = state_r[c].running;
      for (int g = 0; g < 2; g++) begin
        o_reload_loop[2*c+g]   = state_r[c].reload[g].loop;
        o_reload_filter[2*c+g] = state_r[c].reload[g].filter;
        o_reload_nco[2*c+g]    = state_r[c].reload[g].nco;
      end
    end
  end

  // RESPONSE AND COMMIT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rsp_valid     <= 1'b0;
      o_rsp_ok        <= 1'b0;
      o_rsp_reason    <= '0;
      o_rsp_bank      <= 1'b0;
      o_commit_valid  <= 1'b0;
      o_commit        <= '0;
      o_ho_rsp_valid  <= 1'b0;
      o_ho_rsp_ok     <= 1'b0;
      o_ho_rsp_reason <= '0;
    end else begin
      o_rsp_valid     <= i_req_valid;
      o_rsp_ok        <= i_req_valid && accept;
      o_rsp_reason    <= i_req_valid ? reason : 8'h00;
      o_rsp_bank      <= i_req_valid && inactive_bank;
      o_commit_valid  <= to_lane;
      o_ho_rsp_valid  <= i_ho_req_valid;
      o_ho_rsp_ok     <= i_ho_req_valid && ho_accept;
      o_ho_rsp_reason <= i_ho_req_valid ? ho_reason : 8'h00;
      if (i_ho_req_valid) begin
        o_commit.channel    <= i_ho_req_target;
        o_commit.flags      <= '{enable: 1'b1, timed: 1'b1, default: 1'b0};
        o_commit.not_before <= '1;
      end else if (to_lane) begin
        o_commit.channel    <= i_req_channel;
        o_commit.flags      <= i_req_flags;
        o_commit.not_before <= i_req_not_before;
      end
    end
  end

  // EVENT PLACES
  // A place is taken by an accepted COMMIT or reservation and given back when the host interface
  // takes the channel's event or the hand-over unit releases the target. The refusals read the
  // count registered at the start of the cycle.
  logic place_taken[NUM_CH];
  logic event_taken[NUM_CH];

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      place_taken[c] = (req_hit[c] && i_req_commit && accept) || (ho_hit[c] && ho_accept);
      event_taken[c] = ev_taken && out_entry.channel == CH_W'(c);
      places_nxt[c] = places_r[c] + place_count_t'(place_taken[c]) -
          place_count_t'(event_taken[c]) - place_count_t'(release_hit[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CH; c++) begin
        places_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        places_r[c] <= places_nxt[c];
      end
    end
  end

  // EVENTS
  // Two FIFOs of NUM_CH entries are written in turn and read in turn, so together they take two
  // events in a cycle and pass every event on in the order it came. The immediate stop accepted in
  // the last cycle goes in ahead of this cycle's completion. Every waiting event holds a place of
  // its channel, so the queue always has room.
  localparam int unsigned WAY_DEPTH = NUM_CH;
  localparam int unsigned WAY_COUNT_W = $clog2(WAY_DEPTH + 1);

  logic                                write_way_r;  // FIFO that takes the next event
  logic                                read_way_r;  // FIFO that holds the oldest event
  logic                                first_valid;
  logic                                second_valid;
  event_entry_t                        first_entry;
  logic         [1:0]                  way_in_valid;
  logic         [1:0]                  way_in_ready;
  event_entry_t [1:0]                  way_in_data;
  logic         [1:0]                  way_out_valid;
  logic         [1:0]                  way_out_ready;
  event_entry_t [1:0]                  way_out_data;
  logic         [1:0][WAY_COUNT_W-1:0] way_count;

  assign done_entry.kind = i_done.kind;
  assign done_entry.channel = i_done.channel;
  assign done_entry.time_stamp = i_done.epoch_time;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_pending_r <= 1'b0;
      stop_entry_r   <= '0;
    end else begin
      stop_pending_r <= i_req_valid && immediate_stop && accept;
      if (i_req_valid && immediate_stop && accept) begin
        stop_entry_r <= '{kind: DONE_STOP, channel: i_req_channel, time_stamp: '0};
      end
    end
  end

  assign first_valid = stop_pending_r || i_done_valid;
  assign second_valid = stop_pending_r && i_done_valid;
  assign first_entry = stop_pending_r ? stop_entry_r : done_entry;

  assign way_in_valid[0] = write_way_r ? second_valid : first_valid;
  assign way_in_valid[1] = write_way_r ? first_valid : second_valid;
  assign way_in_data[0] = write_way_r ? done_entry : first_entry;
  assign way_in_data[1] = write_way_r ? first_entry : done_entry;

  assign o_ev_valid = way_out_valid[read_way_r];
  assign out_entry = way_out_data[read_way_r];
  assign ev_taken = o_ev_valid && i_ev_ready;
  assign way_out_ready[0] = i_ev_ready && !read_way_r;
  assign way_out_ready[1] = i_ev_ready && read_way_r;

  always_comb begin
    o_ev            = '0;
    o_ev.channel    = out_entry.channel;
    o_ev.time_stamp = out_entry.time_stamp;
    case (out_entry.kind)
      DONE_START: o_ev.code = EV_START_DONE;
      DONE_STOP:  o_ev.code = EV_STOP_DONE;
      default:    o_ev.code = EV_COMMIT_DONE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_way_r <= 1'b0;
      read_way_r  <= 1'b0;
    end else begin
      write_way_r <= write_way_r ^ stop_pending_r ^ i_done_valid;
      read_way_r  <= read_way_r ^ ev_taken;
    end
  end

  for (genvar w = 0; w < 2; w++) begin : g_way
    yf_fifo #(
        .DEPTH(WAY_DEPTH),
        .WIDTH(ENTRY_W)
    ) u_events (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_in_valid(way_in_valid[w]),
        .o_in_ready(way_in_ready[w]),
        .i_in_data(way_in_data[w]),
        .o_out_valid(way_out_valid[w]),
        .i_out_ready(way_out_ready[w]),
        .o_out_data(way_out_data[w]),
        .o_count(way_count[w])
    );
  end

  // REGISTERS
  logic [       31:0] commits_r;
  logic [       31:0] cfg_writes_r;
  logic [       31:0] reject_busy_r;
  logic [       31:0] reject_param_r;
  logic [       31:0] events_r;
  logic [       31:0] reject_incomplete_r;
  logic [       31:0] reject_short_code_r;
  logic [       31:0] reject_mode_r;
  logic [       31:0] reject_nonfinite_r;
  logic [       31:0] rdata;
  logic               status_read;
  logic [        7:0] status_index;
  logic [INDEX_W-1:0] status_channel;

  function automatic logic [31:0] count_step(logic [31:0] count, logic clear, logic step);
    if (clear) begin
      return {31'b0, step};
    end
    return (step && count != '1) ? count + 1'b1 : count;
  endfunction

  // Any write clears a counter, whatever its data.
  logic unused_write_data;
  assign unused_write_data = ^i_reg.wdata;

  function automatic logic reg_write(logic [11:0] offset);
    return i_reg.req && i_reg.wr && i_reg.addr == offset;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commits_r           <= '0;
      cfg_writes_r        <= '0;
      reject_busy_r       <= '0;
      reject_param_r      <= '0;
      events_r            <= '0;
      reject_incomplete_r <= '0;
      reject_short_code_r <= '0;
      reject_mode_r       <= '0;
      reject_nonfinite_r  <= '0;
    end else begin
      commits_r <= count_step(
          commits_r, reg_write(REG_COMMITS), i_req_valid && i_req_commit && accept
      );
      cfg_writes_r <= count_step(
          cfg_writes_r, reg_write(REG_CFG_WRITES), i_req_valid && !i_req_commit && accept
      );
      reject_busy_r <= count_step(
          reject_busy_r, reg_write(REG_REJECT_BUSY), i_req_valid && reason == REJ_BUSY
      );
      reject_param_r <= count_step(
          reject_param_r, reg_write(REG_REJECT_PARAM), i_req_valid && reason == REJ_PARAM
      );
      events_r <= count_step(events_r, reg_write(REG_EVENTS), ev_taken);
      reject_incomplete_r <= count_step(
          reject_incomplete_r,
          reg_write(
              REG_REJECT_INCOMPLETE
          ),
          i_req_valid && reason == REJ_INCOMPLETE
      );
      reject_short_code_r <= count_step(
          reject_short_code_r,
          reg_write(
              REG_REJECT_SHORT_CODE
          ),
          i_req_valid && reason == REJ_SHORT_CODE
      );
      reject_mode_r <= count_step(
          reject_mode_r, reg_write(REG_REJECT_MODE), i_req_valid && reason == REJ_MODE
      );
      reject_nonfinite_r <= count_step(
          reject_nonfinite_r,
          reg_write(
              REG_REJECT_NONFINITE
          ),
          i_req_valid && reason == REJ_NONFINITE
      );
    end
  end

  assign status_read = i_reg.addr[11:10] == REG_STATUS_PAGE;
  assign status_index = i_reg.addr[9:2];
  assign status_channel = status_index[INDEX_W-1:0];

  always_comb begin
    rdata = '0;
    if (status_read) begin
      if (32'(status_index) < NUM_CH) begin
        rdata[0]    = state_r[status_channel].running;
        rdata[1]    = state_r[status_channel].gen;
        rdata[2]    = state_r[status_channel].busy;
        rdata[4:3]  = state_r[status_channel].pending;
        rdata[5]    = state_r[status_channel].reload_loop;
        rdata[6]    = state_r[status_channel].reload_filter;
        rdata[8:7]  = state_r[status_channel].data_flag;
        rdata[10:9] = state_r[status_channel].multi_block;
      end
    end else begin
      case (i_reg.addr)
        REG_COMMITS:           rdata = commits_r;
        REG_CFG_WRITES:        rdata = cfg_writes_r;
        REG_REJECT_BUSY:       rdata = reject_busy_r;
        REG_REJECT_PARAM:      rdata = reject_param_r;
        REG_EVENTS:            rdata = events_r;
        REG_REJECT_INCOMPLETE: rdata = reject_incomplete_r;
        REG_REJECT_SHORT_CODE: rdata = reject_short_code_r;
        REG_REJECT_MODE:       rdata = reject_mode_r;
        REG_REJECT_NONFINITE:  rdata = reject_nonfinite_r;
        default:               rdata = '0;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_reg_rdata <= '0;
    end else begin
      o_reg_rdata <= i_reg.req ? rdata : '0;
    end
  end

  // ASSERTIONS
`ifndef FORMAL
  logic [NUM_CH-1:0] touched;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      touched[c] = done_hit[c] || req_hit[c] || prm_hit[c] || ho_hit[c] || release_hit[c] ||
          shadow_hit[c];
    end
  end

  // A request, completion or parameter write for channel c changes only c's
  // state. The next state is compared, not a sampled past value, so the check
  // does not depend on how a simulator samples at the edge.
  for (genvar c = 0; c < NUM_CH; c++) begin : g_channel_assert
    channel_state_t current;
    channel_state_t next;
    assign current = state_r[c];
    assign next    = state_nxt[c];

    a_only_touched :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !touched[c] |-> next == current);

    a_flags_only_touched :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !touched[c] |-> flags_nxt[c] == flags_r[c]);
  end

  // The same check with the touch taken from the ports, as the proof takes it, so that a hit
  // signal that fires for the wrong channel is caught. A parameter write touches its channel
  // again in the next cycle, when its merged entry lands in the check flags.
  logic prm_last_valid_r;
  ch_t prm_last_channel_r;
  logic [NUM_CH-1:0] port_touched;

  always_ff @(posedge i_clk) begin
    prm_last_valid_r   <= i_rst_n && i_prm_valid;
    prm_last_channel_r <= i_prm.channel;
  end

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      port_touched[c] = (i_req_valid && 32'(i_req_channel) == c) ||
          (i_done_valid && 32'(i_done.channel) == c) || (i_prm_valid && 32'(i_prm.channel) == c) ||
          (i_ho_req_valid && 32'(i_ho_req_target) == c) ||
          (i_ho_release_valid && 32'(i_ho_release_channel) == c) ||
          (prm_last_valid_r && 32'(prm_last_channel_r) == c);
    end
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_port_assert
    a_only_port_touched :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !port_touched[c] |-> state_nxt[c] == state_r[c] && flags_nxt[c] == flags_r[c]);
  end

  a_prm_channel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_prm_valid |-> 32'(i_prm.channel) < NUM_CH);

  a_ho_channel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ho_req_valid |-> 32'(i_ho_req_source) < NUM_CH && 32'(i_ho_req_target) < NUM_CH);

  a_ho_req_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_ho_req_valid && i_req_valid));

  a_release_pending_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ho_release_valid |-> state_r[i_ho_release_channel[INDEX_W-1:0]].busy &&
        state_r[i_ho_release_channel[INDEX_W-1:0]].pending == PEND_START &&
        !(i_done_valid && i_done.channel == i_ho_release_channel));

  // The checks read flags that follow a parameter write two cycles later.
  a_no_request_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shadow_valid |-> !i_req_valid);

  a_rsp_next_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid |=> o_rsp_valid);

  a_rsp_only_after_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_req_valid |=> !o_rsp_valid);

  a_req_channel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid |-> 32'(i_req_channel) < NUM_CH);

  a_done_channel_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_done_valid |-> 32'(i_done.channel) < NUM_CH && state_r[done_index].busy);

  a_done_kind_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_done_valid |-> (i_done.kind == DONE_STOP) == (state_r[done_index].pending == PEND_STOP));

  // The FIFO that takes the next event never holds more than the other, and holds one less when
  // the oldest event is in the other, so the turns give the order of arrival.
  a_ways_in_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_way_r == read_way_r ? way_count[0] == way_count[1] :
        32'(way_count[read_way_r]) == 32'(way_count[!read_way_r]) + 1);

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (way_in_valid & ~way_in_ready) == '0);

  // Each channel's places cover its staging, its immediate stop on the way to the queue and its
  // events in the queue, counted here from the FIFOs' ports.
  logic [1:0] queued_r[NUM_CH];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CH; c++) begin
        queued_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        queued_r[c] <= queued_r[c] + 2'(way_in_valid[0] && way_in_data[0].channel == CH_W'(c)) +
            2'(way_in_valid[1] && way_in_data[1].channel == CH_W'(c)) -
            2'(ev_taken && o_ev.channel == CH_W'(c));
      end
    end
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_place_assert
    a_places_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(places_r[c]) <= EVENT_PLACES);

    a_places_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(places_r[c]) == 32'(state_r[c].busy) +
          32'(stop_pending_r && stop_entry_r.channel == CH_W'(c)) + 32'(queued_r[c]));
  end

  a_commit_follows_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) to_lane |=> o_commit_valid);

  a_event_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ev_valid && !i_ev_ready |=> o_ev_valid && $stable(
      o_ev
  ));
`endif

endmodule
