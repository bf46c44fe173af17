// Per-slot registers of a lane outside the ring word, and the banks read for each stage.
module yf_corr_lane_slots
  import yf_pkg::*;
  import yf_corr_pkg::*;
  import yf_corr_lane_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic        [        TAKE_W-1:0]       i_window_low,        // low bits of i_window_time
    input  logic                                   i_prm_valid,
    input  prm_write_t                             i_prm,
    input  logic                                   i_commit_valid,
    input  commit_req_t                            i_commit,
    input  logic                                   i_pend_valid,
    input  pending_t                               i_pend,
    input  logic                                   i_ho_release_valid,
    input  logic        [        SLOT_W-1:0]       i_ho_release_slot,
    // passes, of which a few fields are read
    input  logic        [        SLOT_W-1:0]       i_s0_slot,
    /* verilator lint_off UNUSEDSIGNAL */
    input  lane_pass_t                             i_s1,
    input  lane_pass_t                             i_p2,
    input  lane_pass_t                             i_p3,
    input  lane_pass_t                             i_p4,
    input  lane_pass_t                             i_p7,
    /* verilator lint_on UNUSEDSIGNAL */
    // slot updates from stages 3 and 4
    input  logic                                   i_pend_clear3,
    input  logic                                   i_drop3,
    input  logic                                   i_late4,
    input  logic                                   i_commit_take4,
    input  logic                                   i_commit_early4,
    // banks and registers for the stages
    output slot_cfg_t                              o_cfg1,
    output logic                                   o_ring_init1,
    output slot_cfg_t                              o_cfg2,
    output slot_cfg_t                              o_cfg3,
    output slot_cfg_t                              o_cfg3_new,
    output slot_cfg_t                              o_cfg4,
    output slot_cfg_t                              o_cfg4_new,
    output logic                                   o_pend_valid3,
    output pending_t                               o_pend3,
    output logic                                   o_commit_valid3,
    output commit_req_t                            o_commit3,
    output logic        [        TAKE_W-1:0]       o_commit_take3,
    output logic                                   o_commit_early3,
    output logic                                   o_ho_reset3,
    output logic        [SLOTS_PER_LANE-1:0]       o_running,
    output logic        [SLOTS_PER_LANE-1:0]       o_gen,
    output logic        [SLOTS_PER_LANE-1:0][15:0] o_late_count,
    output logic        [SLOTS_PER_LANE-1:0][15:0] o_drop_count
);

  // SLOT STORAGE
  logic [SLOTS_PER_LANE-1:0][1:0][LANE_WORDS-1:0][31:0] prm_r;
  logic [SLOTS_PER_LANE-1:0] ring_init_r;  // the slot's ring word has been written
  logic [SLOTS_PER_LANE-1:0] running_r;
  logic [SLOTS_PER_LANE-1:0] gen_r;
  logic [SLOTS_PER_LANE-1:0][15:0] late_count_r;
  logic [SLOTS_PER_LANE-1:0][15:0] drop_count_r;

  logic [SLOTS_PER_LANE-1:0] pend_valid_r;
  pending_t [SLOTS_PER_LANE-1:0] pend_r;

  logic [SLOTS_PER_LANE-1:0] commit_valid_r;
  commit_req_t [SLOTS_PER_LANE-1:0] commit_r;
  logic [SLOTS_PER_LANE-1:0][TAKE_W-1:0] commit_take_r;  // low bits of the window time at the commit
  logic [SLOTS_PER_LANE-1:0] commit_early_r;  // the earliest start window has passed
  logic [SLOTS_PER_LANE-1:0] ho_reset_r;  // released hand-over target
  logic [SLOTS_PER_LANE-1:0] pend_valid_nxt;
  logic [SLOTS_PER_LANE-1:0] commit_valid_nxt;
  logic [SLOTS_PER_LANE-1:0] commit_early_nxt;
  logic [SLOTS_PER_LANE-1:0] ho_reset_nxt;

  // PARAMETER BANKS
  always_ff @(posedge i_clk) begin
    if (i_prm_valid && i_prm.addr[15:8] == PRM_UNIT_LANE && 32'(i_prm.addr[7:0]) < LANE_WORDS) begin
      prm_r[i_prm.channel[SLOT_W-1:0]][i_prm.bank][i_prm.addr[3:0]] <= i_prm.data;
    end
  end

  // Stage 1's bank is selected and decoded here, a cycle early, to keep the bank multiplexer off
  // the ring read path. The generation register and the ring word are written by the same
  // write-back, and writes go to the inactive bank, so the words are those of stage 1.
  always_ff @(posedge i_clk) begin
    o_cfg1 <= decode_cfg(prm_r[i_s0_slot][gen_r[i_s0_slot]]);
    o_ring_init1 <= ring_init_r[i_s0_slot];
  end

  // Stages 2 to 4 take their banks from registers loaded a stage early, to keep the slot's bank
  // multiplexers off their paths. The active bank is never written. The inactive one is written
  // only before the commit that makes it count, so a pass that sees the commit in stage 3 read
  // it after the last write.
  always_ff @(posedge i_clk) begin
    o_cfg2 <= o_cfg1;
    o_cfg3 <= o_cfg2;
    o_cfg3_new <= decode_cfg(prm_r[i_p2.slot][!i_p2.ring.st.gen]);
    o_cfg4 <= o_cfg3;
    o_cfg4_new <= o_cfg3_new;
  end

  // SLOT REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_init_r <= '0;
      running_r <= '0;
      gen_r <= '0;
      late_count_r <= '0;
      drop_count_r <= '0;
      pend_valid_r <= '0;
      commit_valid_r <= '0;
      commit_early_r <= '0;
      ho_reset_r <= '0;
    end else begin
      if (i_p7.valid) begin
        ring_init_r[i_p7.slot] <= 1'b1;
        running_r[i_p7.slot] <= i_p7.ring.st.running;
        gen_r[i_p7.slot] <= i_p7.ring.st.gen;
      end

      if (i_drop3 && drop_count_r[i_p3.slot] != '1) begin
        drop_count_r[i_p3.slot] <= drop_count_r[i_p3.slot] + 16'd1;
      end
      if (i_late4 && late_count_r[i_p4.slot] != '1) begin
        late_count_r[i_p4.slot] <= late_count_r[i_p4.slot] + 16'd1;
      end

      pend_valid_r <= pend_valid_nxt;
      commit_valid_r <= commit_valid_nxt;
      commit_early_r <= commit_early_nxt;
      ho_reset_r <= ho_reset_nxt;
    end
  end

  always_comb begin
    pend_valid_nxt = pend_valid_r;
    commit_valid_nxt = commit_valid_r;
    commit_early_nxt = commit_early_r;
    ho_reset_nxt = ho_reset_r;

    // A write in the load cycle wins over the clear of the word it replaces.
    if (i_pend_clear3) begin
      pend_valid_nxt[i_p3.slot] = 1'b0;
    end
    if (i_pend_valid) begin
      pend_valid_nxt[i_pend.channel[SLOT_W-1:0]] = 1'b1;
    end

    if (i_commit_early4) begin
      commit_early_nxt[i_p4.slot] = 1'b1;
    end
    if (i_commit_take4) begin
      commit_valid_nxt[i_p4.slot] = 1'b0;
    end
    if (i_p3.valid) begin
      ho_reset_nxt[i_p3.slot] = 1'b0;
    end
    if (i_ho_release_valid) begin
      ho_reset_nxt[i_ho_release_slot] = 1'b1;
      commit_valid_nxt[i_ho_release_slot] = 1'b0;
    end
    // A stop for a stopped slot completes at once and is not kept.
    if (i_commit_valid && (i_commit.flags.enable || running_r[i_commit.channel[SLOT_W-1:0]])) begin
      commit_valid_nxt[i_commit.channel[SLOT_W-1:0]] = 1'b1;
      commit_early_nxt[i_commit.channel[SLOT_W-1:0]] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_pend_valid) begin
      pend_r[i_pend.channel[SLOT_W-1:0]] <= i_pend;
    end
    if (i_commit_valid) begin
      commit_r[i_commit.channel[SLOT_W-1:0]] <= i_commit;
      commit_take_r[i_commit.channel[SLOT_W-1:0]] <= i_window_low;
    end
  end

  // STAGE 3 COPIES
  // Stage 3 sees each slot register as it stands after the stage 2 cycle, so the next values are
  // registered for the slot in stage 2, with the words written in that cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_pend_valid3 <= 1'b0;
      o_commit_valid3 <= 1'b0;
      o_commit_early3 <= 1'b0;
      o_ho_reset3 <= 1'b0;
    end else begin
      o_pend_valid3 <= pend_valid_nxt[i_p2.slot];
      o_commit_valid3 <= commit_valid_nxt[i_p2.slot];
      o_commit_early3 <= commit_early_nxt[i_p2.slot];
      o_ho_reset3 <= ho_reset_nxt[i_p2.slot];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_pend_valid && i_pend.channel[SLOT_W-1:0] == i_p2.slot) begin
      o_pend3 <= i_pend;
    end else begin
      o_pend3 <= pend_r[i_p2.slot];
    end
    if (i_commit_valid && i_commit.channel[SLOT_W-1:0] == i_p2.slot) begin
      o_commit3 <= i_commit;
      o_commit_take3 <= i_window_low;
    end else begin
      o_commit3 <= commit_r[i_p2.slot];
      o_commit_take3 <= commit_take_r[i_p2.slot];
    end
  end

  assign o_running = running_r;
  assign o_gen = gen_r;
  assign o_late_count = late_count_r;
  assign o_drop_count = drop_count_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_commit_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_commit_valid |-> !commit_valid_r[i_commit.channel[SLOT_W-1:0]]);

  a_stage1_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_s1.valid && i_s1.ring.st.running |-> o_cfg1 == decode_cfg(
      prm_r[i_s1.slot][i_s1.ring.st.gen]
  ));

  // The banks read a stage early are those of the stage itself wherever a pass uses them. Words
  // never written compare as equal.
  a_stage3_new_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_p3.valid && (o_commit_valid3 || i_p3.ring.st.flip_armed)
        |-> o_cfg3_new === decode_cfg(
      prm_r[i_p3.slot][!i_p3.ring.st.gen]
  ));

  a_stage4_active_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_p4.valid && i_p4.ring.st.running |-> o_cfg4 === decode_cfg(
      prm_r[i_p4.slot][i_p4.ring.st.gen]
  ));

  a_stage4_new_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_p4.valid && (i_p4.commit_valid || i_p4.ring.st.flip_armed)
        |-> o_cfg4_new === decode_cfg(
      prm_r[i_p4.slot][!i_p4.ring.st.gen]
  ));
`endif

endmodule
