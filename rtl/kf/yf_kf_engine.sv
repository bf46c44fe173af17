// Kalman engine: a 16-thread barrel that runs the channel filter microprogram.
module yf_kf_engine
  import yf_pkg::*;
  import yf_kf_pkg::*;
  import yf_kf_program_pkg::*;
#(
    parameter int unsigned NUM_LANES    = 16,
    parameter int unsigned NUM_CHANNELS = SLOTS_PER_LANE * NUM_LANES
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  reg_req_t                            i_reg,
    output logic           [              31:0] o_reg_rdata,
    input  logic                                i_prm_valid,
    input  prm_write_t                          i_prm,
    input  logic           [2*NUM_CHANNELS-1:0] i_reload_filter,
    input  logic                                i_restart_valid,
    input  ch_t                                 i_restart_channel,
    input  logic                                i_scalar_valid,
    input  ch_t                                 i_scalar_channel,
    input  logic                                i_item_valid,
    input  item_t                               i_item,
    output logic                                o_item_ready,
    output logic                                o_res_valid,
    output ch_t                                 o_res_channel,
    output filter_result_t                      o_res,
    input  logic                                i_res_ready,
    output logic                                o_ev_valid,
    output event_t                              o_ev,
    input  logic                                i_ev_ready
);

  localparam int unsigned RF_ADDR_W = THREAD_W + REG_W;
  localparam int unsigned IN_WORD_W = $clog2(IN_WORDS);
  localparam int unsigned OUT_WORD_W = $clog2(OUT_WORDS);
  localparam int unsigned EX_STAGE = 3;  // issue to operand registers
  localparam int unsigned DIV_WB = WB_LATENCY + THREADS * DIV_TURNS;
  localparam int unsigned DIV_HOLD = DIV_WB - 1 - EX_STAGE - DIV_LATENCY;
  localparam int unsigned PROGRAM_END = PROGRAM_LENGTH;
  localparam int unsigned ROM_INDEX_W = (PROGRAM_LENGTH > 1) ? $clog2(PROGRAM_LENGTH) : 1;

  typedef logic [PC_W:0] pc_t;  // one more bit for the end of the program

  if (PROGRAM_LENGTH > MAX_PROGRAM || PROGRAM_LENGTH == 0) begin : g_program_check
    $error("program length %0d out of range", PROGRAM_LENGTH);
  end

  // THREAD TABLE
  logic [THREADS-1:0] free_r;  // no item
  logic [THREADS-1:0] run_r;  // inputs written, program not finished
  logic [THREADS-1:0] complete_r;  // every OUT of the program is written
  logic [THREADS-1:0] done_r;  // every write-back of the program is done
  pc_t pc_r[THREADS];
  logic [1:0] skip_r[THREADS];  // turns left to skip after a divide
  ch_t channel_r[THREADS];
  logic gen_r[THREADS];
  rx_time_t time_r[THREADS];
  logic [31:0] stamp_r[THREADS];  // cycle of acceptance

  logic [31:0] cycle_r;

  // SEQUENCER
  logic [THREAD_W-1:0] slot_r;
  logic [THREAD_W-1:0] fetch_thread;
  logic [THREAD_W-1:0] select_thread;
  logic [PC_W-1:0] rom_addr_r;
  instr_t rom_word;
  logic fetch_go;
  logic fetch_end;
  logic fetch_skip;

  // ISSUE, READ AND EXECUTE STAGES
  logic issue_valid_r;
  instr_t issue_instr_r;
  logic [THREAD_W-1:0] issue_thread_r;
  logic issue_last_r;
  logic read_valid_r;
  instr_t read_instr_r;
  logic [THREAD_W-1:0] read_thread_r;
  logic read_last_r;
  logic data_valid_r;  // register file data arrives
  instr_t data_instr_r;
  logic [THREAD_W-1:0] data_thread_r;
  logic data_last_r;
  logic ex_valid_r;
  instr_t ex_instr_r;
  logic [THREAD_W-1:0] ex_thread_r;
  logic ex_last_r;
  logic [31:0] op_a_r;
  logic [31:0] op_b_r;
  logic [31:0] op_c_r;
  logic [31:0] rf_a;
  logic [31:0] rf_b;
  logic [31:0] rf_c;

  // INPUT STAGE
  logic item_fire;
  logic [THREAD_W-1:0] alloc_thread;
  logic conv_valid;
  logic [31:0] conv_result;
  logic [THREAD_W+IN_WORD_W-1:0] conv_tag;

  // OUTPUT STAGE
  logic [THREAD_W-1:0] order_thread;  // thread of the oldest item
  ch_t head_channel_r;  // channel of the oldest item, a cycle late
  rx_time_t head_time_r;  // its epoch time, a cycle late
  logic [31:0] head_stamp_r;  // its cycle of acceptance, a cycle late
  logic order_pop;
  logic res_fire;
  logic release_thread;
  filter_result_t out_res;
  logic [4:0][31:0] out_diag;

  // SEQUENCER
  // The ROM address is picked two cycles ahead of the issue and the word is
  // registered one cycle ahead, so the ROM lookup has a cycle of its own.
  assign fetch_thread = slot_r + 1'b1;
  assign select_thread = slot_r + THREAD_W'(2);
  assign rom_word      = (32'(rom_addr_r) < PROGRAM_LENGTH) ? instr_t'(PROGRAM[rom_addr_r[ROM_INDEX_W-1:0]]) : '0;
  assign fetch_skip = run_r[fetch_thread] && skip_r[fetch_thread] != '0;
  assign fetch_go      = run_r[fetch_thread] && skip_r[fetch_thread] == '0 &&
                         pc_r[fetch_thread] != pc_t'(PROGRAM_END);
  assign fetch_end     = run_r[fetch_thread] && skip_r[fetch_thread] == '0 &&
                         pc_r[fetch_thread] == pc_t'(PROGRAM_END);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r        <= '0;
      cycle_r       <= '0;
      issue_valid_r <= 1'b0;
      read_valid_r  <= 1'b0;
      data_valid_r  <= 1'b0;
      ex_valid_r    <= 1'b0;
    end else begin
      slot_r        <= slot_r + 1'b1;
      cycle_r       <= cycle_r + 1'b1;
      issue_valid_r <= fetch_go;
      read_valid_r  <= issue_valid_r;
      data_valid_r  <= read_valid_r;
      ex_valid_r    <= data_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    rom_addr_r     <= pc_r[select_thread][PC_W-1:0];
    issue_instr_r  <= rom_word;
    issue_thread_r <= fetch_thread;
    issue_last_r   <= pc_r[fetch_thread] == pc_t'(PROGRAM_END - 1);
    read_instr_r   <= issue_instr_r;
    read_thread_r  <= issue_thread_r;
    read_last_r    <= issue_last_r;
    data_instr_r   <= read_instr_r;
    data_thread_r  <= read_thread_r;
    data_last_r    <= read_last_r;
    ex_instr_r     <= data_instr_r;
    ex_thread_r    <= data_thread_r;
    ex_last_r      <= data_last_r;
  end

  // THREAD TABLE
  assign release_thread = order_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r     <= '1;
      run_r      <= '0;
      complete_r <= '0;
      done_r     <= '0;
      for (int t = 0; t < THREADS; t++) begin
        pc_r[t]   <= '0;
        skip_r[t] <= '0;
      end
    end else begin
      if (item_fire) begin
        free_r[alloc_thread] <= 1'b0;
        pc_r[alloc_thread]   <= '0;
        skip_r[alloc_thread] <= '0;
      end

      // Word 9 starts the thread, as it did before the load words were added. Words 10 and 11
      // are written in the next two cycles, long before the program first reads them.
      if (conv_valid && conv_tag[IN_WORD_W-1:0] == IN_WORD_W'(IN_LOADED)) begin
        run_r[conv_tag[THREAD_W+IN_WORD_W-1:IN_WORD_W]] <= 1'b1;
      end

      if (fetch_skip) begin
        skip_r[fetch_thread] <= skip_r[fetch_thread] - 1'b1;
      end
      if (fetch_go) begin
        pc_r[fetch_thread] <= pc_r[fetch_thread] + 1'b1;
      end
      if (fetch_end) begin
        run_r[fetch_thread]  <= 1'b0;
        done_r[fetch_thread] <= 1'b1;
      end

      if (issue_valid_r && issue_instr_r.op == OP_DIV) begin
        skip_r[issue_thread_r] <= 2'(DIV_TURNS);
      end

      if (ex_valid_r && ex_last_r) begin
        complete_r[ex_thread_r] <= 1'b1;
      end

      if (release_thread) begin
        free_r[order_thread]     <= 1'b1;
        complete_r[order_thread] <= 1'b0;
        done_r[order_thread]     <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (item_fire) begin
      channel_r[alloc_thread] <= i_item.channel;
      gen_r[alloc_thread]     <= i_item.gen;
      time_r[alloc_thread]    <= i_item.epoch_time;
      stamp_r[alloc_thread]   <= cycle_r;
    end
  end

  // INPUT STAGE
  yf_kf_input #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_input (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_item_valid(i_item_valid),
      .i_item(i_item),
      .o_item_ready(o_item_ready),
      .i_reload_filter(i_reload_filter),
      .i_restart_valid(i_restart_valid),
      .i_restart_channel(i_restart_channel),
      .i_scalar_valid(i_scalar_valid),
      .i_scalar_channel(i_scalar_channel),
      .i_free(free_r),
      .o_accept(item_fire),
      .o_accept_thread(alloc_thread),
      .o_word_valid(conv_valid),
      .o_word_tag(conv_tag),
      .o_word_data(conv_result)
  );

  // REGISTER FILE
  logic                 wb_valid_r;
  logic [RF_ADDR_W-1:0] wb_addr_r;
  logic [         31:0] wb_data_r;

  yf_ram_1r1w #(
      .DEPTH(THREADS * REGS),
      .WIDTH(32)
  ) u_rf_a (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(read_valid_r),
      .i_rd_addr({read_thread_r, read_instr_r.src_a}),
      .o_rd_data(rf_a),
      .i_wr_en(wb_valid_r),
      .i_wr_addr(wb_addr_r),
      .i_wr_data(wb_data_r)
  );

  yf_ram_1r1w #(
      .DEPTH(THREADS * REGS),
      .WIDTH(32)
  ) u_rf_b (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(read_valid_r),
      .i_rd_addr({read_thread_r, read_instr_r.src_b}),
      .o_rd_data(rf_b),
      .i_wr_en(wb_valid_r),
      .i_wr_addr(wb_addr_r),
      .i_wr_data(wb_data_r)
  );

  yf_ram_1r1w #(
      .DEPTH(THREADS * REGS),
      .WIDTH(32)
  ) u_rf_c (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(read_valid_r),
      .i_rd_addr({read_thread_r, read_instr_r.src_c}),
      .o_rd_data(rf_c),
      .i_wr_en(wb_valid_r),
      .i_wr_addr(wb_addr_r),
      .i_wr_data(wb_data_r)
  );

  // OPERANDS
  // The FMA sign flips are applied here, so the unit sees plain operands.
  logic data_fma;

  assign data_fma = data_instr_r.op == OP_FMA;

  always_ff @(posedge i_clk) begin
    op_a_r <= rf_a ^ {data_fma && data_instr_r.neg_product, 31'b0};
    op_b_r <= rf_b;
    op_c_r <= rf_c ^ {data_fma && data_instr_r.neg_addend, 31'b0};
  end

  // MEMORY SPACES
  logic          ex_ld;
  logic          ex_st;
  logic          ex_out;
  space_e        ex_space;
  logic   [ 7:0] ex_word;
  logic   [31:0] load_data;

  assign ex_ld    = ex_valid_r && ex_instr_r.op == OP_LD;
  assign ex_st    = ex_valid_r && ex_instr_r.op == OP_ST;
  assign ex_out   = ex_valid_r && ex_instr_r.op == OP_OUT;
  assign ex_space = space_e'(ex_instr_r.imm[9:8]);
  assign ex_word  = ex_instr_r.imm[7:0];

  yf_kf_spaces #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_spaces (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_word_valid(conv_valid),
      .i_word_tag(conv_tag),
      .i_word_data(conv_result),
      .i_prm_valid(i_prm_valid),
      .i_prm(i_prm),
      .i_load(ex_ld),
      .i_store(ex_st),
      .i_space(ex_space),
      .i_word(ex_word),
      .i_thread(ex_thread_r),
      .i_channel(channel_r[ex_thread_r]),
      .i_gen(gen_r[ex_thread_r]),
      .i_store_data(op_a_r),
      .o_load_data(load_data)
  );

  // ARITHMETIC UNITS
  logic             fma_valid;
  logic      [31:0] fma_result;
  fp_flags_t        fma_flags;
  logic             div_valid;
  logic      [31:0] div_result;
  fp_flags_t        div_flags;
  logic             misc_valid;
  logic      [31:0] misc_result;
  fp_flags_t        misc_flags;
  logic             ex_misc;

  always_comb begin
    case (ex_instr_r.op)
      OP_CLE, OP_CLT, OP_SEL, OP_ABS, OP_I2F, OP_F2I, OP_LDI, OP_LD: ex_misc = ex_valid_r;
      default:                                                       ex_misc = 1'b0;
    endcase
  end

  yf_kf_fma u_fma (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(ex_valid_r && ex_instr_r.op == OP_FMA),
      .i_a(op_a_r),
      .i_b(op_b_r),
      .i_c(op_c_r),
      .o_valid(fma_valid),
      .o_result(fma_result),
      .o_flags(fma_flags)
  );

  yf_kf_div u_div (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(ex_valid_r && ex_instr_r.op == OP_DIV),
      .i_a(op_a_r),
      .i_b(op_b_r),
      .o_valid(div_valid),
      .o_result(div_result),
      .o_flags(div_flags)
  );

  yf_kf_misc u_misc (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(ex_misc),
      .i_op(ex_instr_r.op),
      .i_a(op_a_r),
      .i_b(op_b_r),
      .i_c(op_c_r),
      .i_imm(ex_instr_r.imm),
      .i_load_data(load_data),
      .o_valid(misc_valid),
      .o_result(misc_result),
      .o_flags(misc_flags)
  );

  // WRITE-BACK
  // Every result but a quotient arrives FMA_LATENCY after the operands, with
  // its destination carried alongside. A quotient waits DIV_HOLD cycles more
  // for the write slot of the thread's last skipped turn.
  logic                      alu_writes;
  logic                      alu_wb_valid;
  logic                      alu_wb_fma;
  logic      [RF_ADDR_W-1:0] alu_wb_addr;
  logic                      div_meta_valid;
  logic      [RF_ADDR_W-1:0] div_meta_addr;
  logic                      div_wb_valid;
  logic      [RF_ADDR_W-1:0] div_wb_addr;
  logic      [         31:0] div_wb_result;
  fp_flags_t                 div_wb_flags;
  logic                      flags_valid_r;
  fp_flags_t                 flags_r;

  assign alu_writes = ex_misc || (ex_valid_r && ex_instr_r.op == OP_FMA);

  yf_kf_delay #(
      .WIDTH(1),
      .DEPTH(FMA_LATENCY),
      .RESET(1'b1)
  ) u_alu_valid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (alu_writes),
      .o_data (alu_wb_valid)
  );

  yf_kf_delay #(
      .WIDTH(1 + RF_ADDR_W),
      .DEPTH(FMA_LATENCY)
  ) u_alu_meta (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data ({ex_instr_r.op == OP_FMA, ex_thread_r, ex_instr_r.dst}),
      .o_data ({alu_wb_fma, alu_wb_addr})
  );

  yf_kf_delay #(
      .WIDTH(1),
      .DEPTH(DIV_LATENCY),
      .RESET(1'b1)
  ) u_div_valid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (ex_valid_r && ex_instr_r.op == OP_DIV),
      .o_data (div_meta_valid)
  );

  yf_kf_delay #(
      .WIDTH(RF_ADDR_W),
      .DEPTH(DIV_LATENCY)
  ) u_div_meta (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data ({ex_thread_r, ex_instr_r.dst}),
      .o_data (div_meta_addr)
  );

  yf_kf_delay #(
      .WIDTH(1),
      .DEPTH(DIV_HOLD),
      .RESET(1'b1)
  ) u_div_hold_valid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (div_meta_valid),
      .o_data (div_wb_valid)
  );

  yf_kf_delay #(
      .WIDTH(RF_ADDR_W + 32 + $bits(fp_flags_t)),
      .DEPTH(DIV_HOLD)
  ) u_div_hold (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data ({div_meta_addr, div_result, div_flags}),
      .o_data ({div_wb_addr, div_wb_result, div_wb_flags})
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_valid_r    <= 1'b0;
      flags_valid_r <= 1'b0;
    end else begin
      wb_valid_r    <= alu_wb_valid || div_wb_valid;
      flags_valid_r <= alu_wb_valid || div_wb_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (alu_wb_valid) begin
      wb_addr_r <= alu_wb_addr;
      wb_data_r <= alu_wb_fma ? fma_result : misc_result;
      flags_r   <= alu_wb_fma ? fma_flags : misc_flags;
    end else begin
      wb_addr_r <= div_wb_addr;
      wb_data_r <= div_wb_result;
      flags_r   <= div_wb_flags;
    end
  end

  // OUTPUT STAGE
  yf_kf_output u_output (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_accept(item_fire),
      .i_accept_thread(alloc_thread),
      .i_out_write(ex_out),
      .i_out_thread(ex_thread_r),
      .i_out_word(ex_word[OUT_WORD_W-1:0]),
      .i_out_data(op_a_r),
      .i_complete(complete_r),
      .i_done(done_r),
      .o_head_thread(order_thread),
      .o_release(order_pop),
      .o_res_valid(o_res_valid),
      .o_res(out_res),
      .i_res_ready(i_res_ready),
      .o_ev_valid(o_ev_valid),
      .i_ev_ready(i_ev_ready),
      .o_res_fire(res_fire),
      .o_diag(out_diag)
  );

  // The oldest item's channel and epoch time are registered on their way to the ports, because
  // the read through the order FIFO missed the output budget. The head stays for at least the
  // sixteen cycles of its result read before it is offered, so the copies are current then.
  always_ff @(posedge i_clk) begin
    head_channel_r <= channel_r[order_thread];
    head_time_r    <= time_r[order_thread];
    head_stamp_r   <= stamp_r[order_thread];
  end

  assign o_res         = out_res;
  assign o_res_channel = head_channel_r;

  always_comb begin
    o_ev            = '0;
    o_ev.code       = EV_ISOLATED;
    o_ev.channel    = head_channel_r;
    o_ev.arg        = 16'(out_res.fail_run);
    o_ev.time_stamp = head_time_r;
  end

  // REGISTERS
  yf_kf_regs u_regs (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_reg(i_reg),
      .o_reg_rdata(o_reg_rdata),
      .i_done(res_fire),
      .i_done_channel(o_res_channel),
      .i_done_fail(out_res.fail),
      .i_done_isolation(out_res.new_isolation),
      .i_done_diag(out_diag),
      .i_done_latency(cycle_r - head_stamp_r),
      .i_flags_valid(flags_valid_r),
      .i_flags(flags_r)
  );

  logic unused;
  assign unused = ^{NUM_LANES, i_item, ex_word, ex_instr_r, div_valid};

  // ASSERTIONS
`ifndef FORMAL
`ifndef SYNTHESIS
  // WRITE-BACK TIMING
  // Every issue that writes a register is remembered until its write slot.
  logic                 issue_writes;
  logic                 issue_div;
  logic [     DIV_WB:1] alu_history_r;
  logic [     DIV_WB:1] div_history_r;
  logic [RF_ADDR_W-1:0] addr_history_r[1:DIV_WB];

  assign issue_writes = issue_valid_r && issue_instr_r.op inside {OP_FMA, OP_CLE, OP_CLT, OP_SEL, OP_ABS,
                                                                  OP_I2F, OP_F2I, OP_LDI, OP_LD};
  assign issue_div = issue_valid_r && issue_instr_r.op == OP_DIV;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alu_history_r <= '0;
      div_history_r <= '0;
    end else begin
      alu_history_r <= {alu_history_r[DIV_WB-1:1], issue_writes};
      div_history_r <= {div_history_r[DIV_WB-1:1], issue_div};
    end
  end

  always_ff @(posedge i_clk) begin
    addr_history_r[1] <= {issue_thread_r, issue_instr_r.dst};
    for (int k = 2; k <= DIV_WB; k++) begin
      addr_history_r[k] <= addr_history_r[k-1];
    end
  end

  a_wb_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    alu_history_r[WB_LATENCY] |-> wb_valid_r && wb_addr_r == addr_history_r[WB_LATENCY]);

  a_wb_div_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    div_history_r[DIV_WB] |-> wb_valid_r && wb_addr_r == addr_history_r[DIV_WB]);

  // A thread that divided lets its next DIV_TURNS turns pass.
  for (genvar k = 1; k <= DIV_TURNS; k++) begin : g_div_skip
    a_div_skip :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_valid_r |-> !div_history_r[k*THREADS]);
  end

  a_wb_from_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wb_valid_r |-> alu_history_r[WB_LATENCY] || div_history_r[DIV_WB]);
`endif

  // units and handshakes
  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(alu_wb_valid && div_wb_valid));

  a_div_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) div_valid == div_meta_valid);

  a_fma_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fma_valid == (alu_wb_valid && alu_wb_fma));

  a_misc_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) misc_valid == (alu_wb_valid && !alu_wb_fma));

  a_issue_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_valid_r |-> issue_thread_r == slot_r);

  a_res_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_res_valid && !i_res_ready |=> o_res_valid && $stable(
      o_res
  ) && $stable(
      o_res_channel
  ));

  a_ev_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ev_valid && !i_ev_ready |=> o_ev_valid && $stable(
      o_ev
  ));

  a_head_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_res_valid || o_ev_valid) |->
    head_channel_r == channel_r[order_thread] && head_time_r == time_r[order_thread] &&
    head_stamp_r == stamp_r[order_thread]);

  a_release_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_pop |-> done_r[order_thread] && complete_r[order_thread]);

  a_item_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_item_valid |-> 32'(i_item.channel) < NUM_CHANNELS);

  a_scalar_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_scalar_valid |-> 32'(i_scalar_channel) < NUM_CHANNELS);
`endif

endmodule
