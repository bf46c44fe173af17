// Extended integration parameter banks, read by the dump that is taken.
module yf_integ_prm
  import yf_pkg::*;
  import yf_integ_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_prm_valid,
    input  prm_write_t i_prm,
    input  logic       i_rd_en,
    input  ch_t        i_rd_channel,
    input  logic       i_rd_gen,
    output integ_prm_t o_prm          // the cycle after i_rd_en
);

  localparam int unsigned PRM_DEPTH = 2 * MAX_CHANNELS;
  localparam int unsigned PRM_WORD_W[INTEG_WORDS] = '{2, 32, 32, 32, 4};

  // WRITE REGISTER
  // Every data bit of the port fans out to every parameter macro, and on the port's own timing
  // the hold buffers in front of those pins left slew violations. The write is registered first,
  // and a read in the cycle of the delayed write takes the registered word instead of the RAM's.
  logic [INTEG_WORDS-1:0] wr_word_r;
  logic [         CH_W:0] wr_addr_r;  // channel and bank
  logic [           31:0] wr_data_r;
  logic [INTEG_WORDS-1:0] forward_r;
  logic [           31:0] forward_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_word_r <= '0;
    end else begin
      for (int w = 0; w < INTEG_WORDS; w++) begin
        wr_word_r[w] <= i_prm_valid && i_prm.addr == {PRM_UNIT_INTEG, 8'(w)};
      end
    end
    wr_addr_r <= {i_prm.channel, i_prm.bank};
    wr_data_r <= i_prm.data;
  end

  always_ff @(posedge i_clk) begin
    for (int w = 0; w < INTEG_WORDS; w++) begin
      forward_r[w] <= i_rd_en && wr_word_r[w] && wr_addr_r == {i_rd_channel, i_rd_gen};
    end
    forward_data_r <= wr_data_r;
  end

  // BANKS
  logic [31:0] prm_word[INTEG_WORDS];

  for (genvar w = 0; w < INTEG_WORDS; w++) begin : g_prm_word
    logic [PRM_WORD_W[w]-1:0] rd_data;

    yf_ram_1r1w #(
        .DEPTH(PRM_DEPTH),
        .WIDTH(PRM_WORD_W[w])
    ) u_ram (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_rd_en(i_rd_en),
        .i_rd_addr({i_rd_channel, i_rd_gen}),
        .o_rd_data(rd_data),
        .i_wr_en(wr_word_r[w]),
        .i_wr_addr(wr_addr_r),
        .i_wr_data(wr_data_r[PRM_WORD_W[w]-1:0])
    );

    assign prm_word[w] = forward_r[w] ? 32'(forward_data_r[PRM_WORD_W[w]-1:0]) : 32'(rd_data);
  end

  assign o_prm.data = prm_word[int'(INTEG_CTRL)][CTRL_DATA_BIT];
  assign o_prm.raw = prm_word[int'(INTEG_CTRL)][CTRL_RAW_BIT];
  assign o_prm.sec_code = {
    prm_word[int'(INTEG_SEC_CODE_3)][3:0],
    prm_word[int'(INTEG_SEC_CODE_2)],
    prm_word[int'(INTEG_SEC_CODE_1)],
    prm_word[int'(INTEG_SEC_CODE_0)]
  };

endmodule
