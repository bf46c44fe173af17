// Code source of the lane: steps the slot's generator or memory pointer and shifts its chip window.
module yf_code_src
  import yf_pkg::*;
  import yf_corr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input logic [SLOT_W-1:0] i_slot,
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_state_t i_state,
    input slot_cfg_t i_src_cfg,  // bank of the code being generated
    input slot_cfg_t i_new_cfg,  // inactive bank
    input logic i_advance,  // the chip index steps
    input logic i_prefill,  // a start wants its next chip
    input logic i_init,  // a start loads the source
    input logic i_arm,  // a flip to a memory code was decided
    input slot_cfg_t i_arm_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [SLOTS_PER_LANE-1:0] o_cm_req,
    output logic [SLOTS_PER_LANE-1:0][14:0] o_cm_addr,
    input logic i_cm_gnt_valid,
    input logic [SLOT_W-1:0] i_cm_gnt_slot,
    input logic i_cm_rsp_valid,
    input logic [SLOT_W-1:0] i_cm_rsp_slot,
    input logic [31:0] i_cm_rsp_data,
    output code_src_t o_src_r,  // results one cycle later
    output logic [WIN_CHIPS-1:0] o_win_r,
    output logic [WIN_CHIPS-1:0] o_win_valid_r,
    output logic [2:0] o_shift_chips_r  // chips shifted into the window
);

  /* verilator lint_off UNUSEDSIGNAL */
  slot_cfg_t                                    next_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                         period_end;
  logic                                         switch_code;
  logic                                         gold_chip;
  logic        [           31:0]                mem_word;
  logic                                         mem_chip;
  logic                                         mem_chip_valid;
  logic                                         chip;
  logic                                         chip_valid;
  logic                                         shift;
  logic                                         mem_prefill;
  code_src_t                                    src_nxt;
  logic        [  WIN_CHIPS-1:0]                win_nxt;
  logic        [  WIN_CHIPS-1:0]                win_valid_nxt;
  gold_state_t                                  gold_r;
  code_src_t                                    src_r;
  logic                                         ctl_valid;
  logic        [MEM_ENTRIES-1:0]                ctl_mask;
  logic        [MEM_ENTRIES-1:0][CM_ADDR_W-1:0] ctl_addr;
  logic        [            1:0]                ctl_first;

  // NEXT CHIP
  assign period_end = (i_state.src.pos + CHIP_W'(1) == i_src_cfg.code_len);
  assign mem_chip = mem_word[i_state.src.mem.bit_index];
  assign chip = i_src_cfg.mem_src ? mem_chip : gold_chip;
  assign chip_valid = i_src_cfg.mem_src ? mem_chip_valid : 1'b1;

  // The flip was decided a period ahead, so the source takes the new code at its own period end.
  assign switch_code = period_end && i_state.flip_armed && !i_state.flip_stop &&
      i_state.src.gen == i_state.gen;
  assign next_cfg = (switch_code || i_init) ? i_new_cfg : i_src_cfg;
  assign shift = i_valid && (i_advance || (i_prefill && chip_valid));

  // A memory code fills the whole prefill from its first word in one pass, because that word can
  // arrive late in the windows before the start.
  assign mem_prefill = i_prefill && i_src_cfg.mem_src;

  always_comb begin
    logic [WORD_IDX_W-1:0] word_next;
    logic [WORD_IDX_W-1:0] last;
    logic [WORD_IDX_W-1:0] after_last;
    logic [WORD_IDX_W:0] ahead;
    logic [5:0] after_num;
    logic after_mem;
    logic [1:0] entry_1;
    logic [1:0] entry_2;
    logic [CHIP_W-1:0] index;

    src_nxt = i_state.src;
    win_nxt = i_state.win;
    win_valid_nxt = i_state.win_valid;
    ctl_valid = 1'b0;
    ctl_mask = '0;
    ctl_addr = '0;
    ctl_first = '0;
    word_next = i_state.src.mem.word;
    last = last_word(next_cfg.code_len);
    after_last = last;
    ahead = '0;
    after_num = next_cfg.code_num;
    after_mem = 1'b1;
    entry_1 = next_entry(src_nxt.mem.entry);
    entry_2 = next_entry(entry_1);
    index = '0;

    if (i_init) begin
      src_nxt.gen = !i_state.gen;
      src_nxt.pos = '0;
      src_nxt.mem = '0;
      win_valid_nxt = '0;
      ctl_valid = i_new_cfg.mem_src;
      ctl_mask = '1;
      for (int k = 0; k < MEM_ENTRIES; k++) begin
        ctl_addr[k] = code_base(i_new_cfg.code_num) +
            CM_ADDR_W'(word_at((WORD_IDX_W + 1)'(k), last_word(i_new_cfg.code_len)));
      end
    end else if (shift && mem_prefill) begin
      // chips 0 to 5, wrapping at the period end of codes shorter than six chips
      for (int j = 0; j < PREFILL_CHIPS; j++) begin
        win_nxt[WIN_BEHIND+j] = mem_word[5'(index)];
        win_valid_nxt[WIN_BEHIND+j] = 1'b1;
        index = (index + CHIP_W'(1) == i_src_cfg.code_len) ? '0 : index + CHIP_W'(1);
      end
      win_nxt[WIN_BEHIND-1:0] = i_state.win[WIN_CHIPS-1-:WIN_BEHIND];
      win_valid_nxt[WIN_BEHIND-1:0] = i_state.win_valid[WIN_CHIPS-1-:WIN_BEHIND];
      src_nxt.pos = index;
      src_nxt.mem.bit_index = 5'(index);
    end else if (shift) begin
      win_nxt = {chip, i_state.win[WIN_CHIPS-1:1]};
      win_valid_nxt = {1'b1, i_state.win_valid[WIN_CHIPS-1:1]};
      src_nxt.pos = period_end ? '0 : i_state.src.pos + CHIP_W'(1);
      src_nxt.gen = i_state.src.gen ^ switch_code;
      if (next_cfg.mem_src) begin
        if (switch_code && !i_src_cfg.mem_src) begin
          src_nxt.mem = '0;
        end else if (period_end && !switch_code && last == '0) begin
          // A one-word code stays on its entry and needs no refill.
          src_nxt.mem.bit_index = '0;
        end else if (period_end || i_state.src.mem.bit_index == 5'd31) begin
          // Moving onto the next entry frees this one for the word two ahead.
          word_next = period_end ? '0 : i_state.src.mem.word + WORD_IDX_W'(1);
          src_nxt.mem.entry = next_entry(i_state.src.mem.entry);
          src_nxt.mem.bit_index = '0;
          src_nxt.mem.word = word_next;
          ahead = (WORD_IDX_W + 1)'(word_next) + (WORD_IDX_W + 1)'(2);
          if (ahead > (WORD_IDX_W + 1)'(last) && src_nxt.gen == i_state.gen &&
              i_state.flip_armed && !i_state.flip_stop) begin
            after_num = i_new_cfg.code_num;
            after_mem = i_new_cfg.mem_src;
            after_last = last_word(i_new_cfg.code_len);
            ahead = ahead - (WORD_IDX_W + 1)'(last) - (WORD_IDX_W + 1)'(1);
          end
          ctl_valid = after_mem;
          ctl_mask[i_state.src.mem.entry] = 1'b1;
          ctl_first = i_state.src.mem.entry;
          ctl_addr[i_state.src.mem.entry] = code_base(after_num) +
              CM_ADDR_W'(word_at(ahead, after_last));
        end else begin
          src_nxt.mem.bit_index = i_state.src.mem.bit_index + 5'd1;
        end
      end
    end

    // flip decided
    if (i_arm && i_arm_cfg.mem_src && !i_src_cfg.mem_src) begin
      ctl_valid = 1'b1;
      ctl_mask  = '1;
      ctl_first = '0;
      for (int k = 0; k < MEM_ENTRIES; k++) begin
        ctl_addr[k] = code_base(i_arm_cfg.code_num) +
            CM_ADDR_W'(word_at((WORD_IDX_W + 1)'(k), last_word(i_arm_cfg.code_len)));
      end
    end else if (i_arm && i_arm_cfg.mem_src) begin
      // Words already asked for past the period end are asked for again from the new code.
      last = last_word(i_src_cfg.code_len);
      entry_1 = next_entry(src_nxt.mem.entry);
      entry_2 = next_entry(entry_1);
      if (src_nxt.mem.word + WORD_IDX_W'(1) >= last) begin
        ctl_valid = 1'b1;
        ctl_mask[entry_2] = 1'b1;
        ctl_first = entry_2;
        ctl_addr[entry_2] = code_base(
          i_arm_cfg.code_num
        ) + CM_ADDR_W'(word_at(
          (WORD_IDX_W + 1)'(src_nxt.mem.word) + (WORD_IDX_W + 1)'(1) - (WORD_IDX_W + 1)'(last),
          last_word(
            i_arm_cfg.code_len)
        ));
      end
      if (src_nxt.mem.word == last) begin
        ctl_valid = 1'b1;
        ctl_mask[entry_1] = 1'b1;
        ctl_first = entry_1;
        ctl_addr[entry_1] = code_base(i_arm_cfg.code_num);
      end
    end
    if (!i_valid) begin
      ctl_valid = 1'b0;
    end
  end

  // GENERATORS
  yf_gold_gen u_gold (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_state     (i_state.src.gold),
      .i_g1        (i_src_cfg.g1),
      .i_g2        (i_src_cfg.g2),
      .i_load      (i_valid && i_init),
      .i_advance   (shift),
      .i_period_end(period_end),
      .i_load_g1   (next_cfg.g1),
      .i_load_g2   (next_cfg.g2),
      .o_chip      (gold_chip),
      .o_state_r   (gold_r)
  );

  yf_mem_code_src u_mem (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rd_slot     (i_slot),
      .i_rd_entry    (i_state.src.mem.entry),
      .o_rd_word     (mem_word),
      .o_rd_valid    (mem_chip_valid),
      .i_ctl_valid   (ctl_valid),
      .i_ctl_slot    (i_slot),
      .i_ctl_mask    (ctl_mask),
      .i_ctl_addr    (ctl_addr),
      .i_ctl_first   (ctl_first),
      .o_cm_req      (o_cm_req),
      .o_cm_addr     (o_cm_addr),
      .i_cm_gnt_valid(i_cm_gnt_valid),
      .i_cm_gnt_slot (i_cm_gnt_slot),
      .i_cm_rsp_valid(i_cm_rsp_valid),
      .i_cm_rsp_slot (i_cm_rsp_slot),
      .i_cm_rsp_data (i_cm_rsp_data)
  );

  // RESULTS
  always_ff @(posedge i_clk) begin
    src_r <= src_nxt;
    o_win_r <= win_nxt;
    o_win_valid_r <= win_valid_nxt;
    o_shift_chips_r <= !shift ? 3'd0 : mem_prefill ? 3'(PREFILL_CHIPS) : 3'd1;
  end

  always_comb begin
    o_src_r = src_r;
    o_src_r.gold = gold_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_chip_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_advance |-> chip_valid);

  a_source_follows_flip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_state.running && !i_state.flip_armed |-> i_state.src.gen == i_state.gen);
`endif

endmodule
