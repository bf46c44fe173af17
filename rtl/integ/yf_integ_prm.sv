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
        .i_wr_en(i_prm_valid && i_prm.addr == {PRM_UNIT_INTEG, 8'(w)}),
        .i_wr_addr({i_prm.channel, i_prm.bank}),
        .i_wr_data(i_prm.data[PRM_WORD_W[w]-1:0])
    );

    assign prm_word[w] = 32'(rd_data);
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
