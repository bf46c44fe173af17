// Code source of the lane: steps the slot's generator or memory pointer and shifts its chip window.
module yf_code_src
  import yf_pkg::*;
  import yf_corr_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_valid,
    input  logic [SLOT_W-1:0]               i_slot,
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_state_t                     i_state,
    input  slot_cfg_t                       i_src_cfg,      // bank of the code being generated
    input  slot_cfg_t                       i_new_cfg,      // inactive bank
    input  logic                            i_advance,      // the chip index steps
    input  logic                            i_prefill,      // a start wants its next chip
    input  logic                            i_init,         // a start loads the source
    input  logic                            i_arm,          // a flip to a memory code was decided
    input  slot_cfg_t                       i_arm_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [SLOTS_PER_LANE-1:0]       o_cm_req,
    output logic [SLOTS_PER_LANE-1:0][14:0] o_cm_addr,
    input  logic                            i_cm_gnt_valid,
    input  logic [SLOT_W-1:0]               i_cm_gnt_slot,
    input  logic                            i_cm_rsp_valid,
    input  logic [SLOT_W-1:0]               i_cm_rsp_slot,
    input  logic [31:0]                     i_cm_rsp_data,
    output code_src_t                       o_src_r,        // results one cycle later
    output logic [WIN_CHIPS-1:0]            o_win_r,
    output logic [WIN_CHIPS-1:0]            o_win_valid_r,
    output logic                            o_shifted_r
);

  /* verilator lint_off UNUSEDSIGNAL */
  slot_cfg_t            next_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 period_end;
  logic                 switch_code;
  logic                 gold_chip;
  logic                 mem_chip;
  logic                 mem_chip_valid;
  logic                 chip;
  logic                 chip_valid;
  logic                 shift;
  code_src_t            src_nxt;
  logic [WIN_CHIPS-1:0] win_nxt;
  logic [WIN_CHIPS-1:0] win_valid_nxt;
  gold_state_t          gold_r;
  code_src_t            src_r;
  logic                 ctl_valid;
  logic                 ctl_init;
  logic                 ctl_entry;
  logic [CM_ADDR_W-1:0] ctl_addr0;
  logic [CM_ADDR_W-1:0] ctl_addr1;

  // NEXT CHIP
  assign period_end = (i_state.src.pos + CHIP_W'(1) == i_src_cfg.code_len);
  assign chip = i_src_cfg.mem_src ? mem_chip : gold_chip;
  assign chip_valid = i_src_cfg.mem_src ? mem_chip_valid : 1'b1;

  // The flip was decided a period ahead, so the source takes the new code at its own period end.
  assign switch_code = period_end && i_state.flip_armed && !i_state.flip_stop &&
      i_state.src.gen == i_state.gen;
  assign next_cfg = (switch_code || i_init) ? i_new_cfg : i_src_cfg;
  assign shift = i_valid && (i_advance || (i_prefill && chip_valid));

  always_comb begin
    logic [WORD_IDX_W-1:0] word_next;
    logic [5:0] after_num;
    logic after_mem;

    src_nxt = i_state.src;
    win_nxt = i_state.win;
    win_valid_nxt = i_state.win_valid;
    ctl_valid = 1'b0;
    ctl_init = 1'b0;
    ctl_entry = i_state.src.mem.entry;
    ctl_addr0 = '0;
    ctl_addr1 = '0;
    word_next = i_state.src.mem.word;
    after_num = next_cfg.code_num;
    after_mem = 1'b1;

    if (i_init) begin
      src_nxt.gen = !i_state.gen;
      src_nxt.pos = '0;
      src_nxt.mem = '0;
      win_valid_nxt = '0;
      ctl_valid = i_new_cfg.mem_src;
      ctl_init = 1'b1;
      ctl_addr0 = code_base(i_new_cfg.code_num);
      ctl_addr1 = ctl_addr0 + CM_ADDR_W'(last_word(i_new_cfg.code_len) != '0);
    end else if (shift) begin
      win_nxt = {chip, i_state.win[WIN_CHIPS-1:1]};
      win_valid_nxt = {1'b1, i_state.win_valid[WIN_CHIPS-1:1]};
      src_nxt.pos = period_end ? '0 : i_state.src.pos + CHIP_W'(1);
      src_nxt.gen = i_state.src.gen ^ switch_code;
      if (next_cfg.mem_src) begin
        if (switch_code && !i_src_cfg.mem_src) begin
          src_nxt.mem = '0;
        end else if (period_end || i_state.src.mem.bit_index == 5'd31) begin
          // Moving onto the other entry frees this one for the word after the next.
          word_next = period_end ? '0 : i_state.src.mem.word + WORD_IDX_W'(1);
          src_nxt.mem.entry = !i_state.src.mem.entry;
          src_nxt.mem.bit_index = '0;
          src_nxt.mem.word = word_next;
          if (word_next == last_word(next_cfg.code_len) && src_nxt.gen == i_state.gen &&
              i_state.flip_armed && !i_state.flip_stop) begin
            after_num = i_new_cfg.code_num;
            after_mem = i_new_cfg.mem_src;
          end
          ctl_valid = after_mem;
          if (word_next == last_word(next_cfg.code_len)) begin
            ctl_addr0 = code_base(after_num);
          end else begin
            ctl_addr0 = code_base(next_cfg.code_num) + CM_ADDR_W'(word_next) + CM_ADDR_W'(1);
          end
        end else begin
          src_nxt.mem.bit_index = i_state.src.mem.bit_index + 5'd1;
        end
      end
    end
    if (i_arm && i_arm_cfg.mem_src && !i_src_cfg.mem_src) begin
      ctl_valid = 1'b1;
      ctl_init = 1'b1;
      ctl_addr0 = code_base(i_arm_cfg.code_num);
      ctl_addr1 = ctl_addr0 + CM_ADDR_W'(last_word(i_arm_cfg.code_len) != '0);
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
      .i_rd_bit      (i_state.src.mem.bit_index),
      .o_rd_chip     (mem_chip),
      .o_rd_valid    (mem_chip_valid),
      .i_ctl_valid   (ctl_valid),
      .i_ctl_slot    (i_slot),
      .i_ctl_init    (ctl_init),
      .i_ctl_entry   (ctl_entry),
      .i_ctl_addr0   (ctl_addr0),
      .i_ctl_addr1   (ctl_addr1),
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
    o_shifted_r <= shift;
  end

  always_comb begin
    o_src_r = src_r;
    o_src_r.gold = gold_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_chip_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_advance |-> chip_valid);

  a_source_follows_flip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_state.running && !i_state.flip_armed |-> i_state.src.gen == i_state.gen);
`endif

endmodule
