// Kalman engine memory spaces: thread inputs, filter parameter banks and channel state.
module yf_kf_spaces
  import yf_pkg::*;
  import yf_kf_pkg::*;
#(
    parameter  int unsigned NUM_CHANNELS = SLOTS_PER_LANE * 16,
    localparam int unsigned IN_WORD_W    = $clog2(IN_WORDS)
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    // input words
    input  logic                                i_word_valid,
    input  logic       [THREAD_W+IN_WORD_W-1:0] i_word_tag,
    input  logic       [                  31:0] i_word_data,
    // parameter writes
    input  logic                                i_prm_valid,
    input  prm_write_t                          i_prm,
    // loads and stores of the execute stage
    input  logic                                i_load,
    input  logic                                i_store,
    input  space_e                              i_space,
    input  logic       [                   7:0] i_word,
    input  logic       [          THREAD_W-1:0] i_thread,
    input  ch_t                                 i_channel,
    input  logic                                i_gen,
    input  logic       [                  31:0] i_store_data,
    output logic       [                  31:0] o_load_data    // the cycle after the load
);

  localparam int unsigned CHAN_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int unsigned PRM_WORD_W = $clog2(PRM_WORDS);
  localparam int unsigned STATE_WORD_W = $clog2(STATE_WORDS);
  localparam int unsigned BANK_DEPTH = 2 * NUM_CHANNELS * PRM_WORDS;
  localparam int unsigned STATE_DEPTH = NUM_CHANNELS * STATE_WORDS;

  logic [       1:0] load_space_r;
  logic [      31:0] in_rd_data;
  logic [      31:0] bank_rd_data;
  logic [      31:0] state_rd_data;
  logic              prm_write;
  logic [CHAN_W-1:0] prm_channel;

  // THREAD INPUTS
  yf_ram_1r1w #(
      .DEPTH(THREADS * IN_WORDS),
      .WIDTH(32)
  ) u_inputs (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(i_load && i_space == SPACE_IN),
      .i_rd_addr({i_thread, i_word[IN_WORD_W-1:0]}),
      .o_rd_data(in_rd_data),
      .i_wr_en(i_word_valid),
      .i_wr_addr(i_word_tag),
      .i_wr_data(i_word_data)
  );

  // PARAMETER BANKS
  assign prm_write   = i_prm_valid && i_prm.addr[15:8] == PRM_UNIT_FILTER &&
                       i_prm.addr[7:0] < 8'(PRM_WORDS) && 32'(i_prm.channel) < NUM_CHANNELS;
  assign prm_channel = CHAN_W'(i_prm.channel);

  yf_ram_1r1w #(
      .DEPTH(BANK_DEPTH),
      .WIDTH(32)
  ) u_banks (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(i_load && i_space == SPACE_PRM),
      .i_rd_addr({i_gen, CHAN_W'(i_channel), i_word[PRM_WORD_W-1:0]}),
      .o_rd_data(bank_rd_data),
      .i_wr_en(prm_write),
      .i_wr_addr({i_prm.bank, prm_channel, i_prm.addr[PRM_WORD_W-1:0]}),
      .i_wr_data(i_prm.data)
  );

  // CHANNEL STATE
  yf_ram_1r1w #(
      .DEPTH(STATE_DEPTH),
      .WIDTH(32)
  ) u_state (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(i_load && i_space == SPACE_STATE),
      .i_rd_addr({CHAN_W'(i_channel), i_word[STATE_WORD_W-1:0]}),
      .o_rd_data(state_rd_data),
      .i_wr_en(i_store),
      .i_wr_addr({CHAN_W'(i_channel), i_word[STATE_WORD_W-1:0]}),
      .i_wr_data(i_store_data)
  );

  // LOAD SELECT
  always_ff @(posedge i_clk) begin
    load_space_r <= i_space;
  end

  always_comb begin
    case (load_space_r)
      SPACE_IN:    o_load_data = in_rd_data;
      SPACE_PRM:   o_load_data = bank_rd_data;
      SPACE_STATE: o_load_data = state_rd_data;
      default:     o_load_data = '0;
    endcase
  end

  logic unused;
  assign unused = ^{i_prm.addr, i_channel, i_word};

  // ASSERTIONS
  a_ld_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> i_space != space_e'(2'd3));

endmodule
