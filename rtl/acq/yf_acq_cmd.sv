// Checks of ACQ_START and its answer to the decoder, three cycles after the request.
module yf_acq_cmd
  import yf_pkg::*;
  import yf_acq_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_cmd_valid,
    input  cmd_words_t       i_cmd_words,
    input  logic             i_busy,        // a search runs
    input  logic             i_l1_enable,   // host CTRL[0]
    output logic             o_rsp_valid,
    output logic             o_rsp_ok,
    output logic       [7:0] o_rsp_reason,
    output logic             o_accept,      // with o_rsp_valid when the search starts
    output acq_cmd_t         o_cmd
);

  localparam logic signed [32:0] LAST_MAX = 33'(BIN_MAX_HZ);
  localparam logic signed [31:0] FIRST_MIN = 32'(BIN_MIN_HZ);

  // STAGE 1: fields
  logic             request_r;
  logic [5:1][31:0] words_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_r <= 1'b0;
    end else begin
      request_r <= i_cmd_valid && i_cmd_words[0][7:0] == OP_ACQ_START;
    end
    if (i_cmd_valid) begin
      words_r <= i_cmd_words[5:1];
    end
  end

  // STAGE 2: field ranges, span of the window and headroom above the first bin
  logic               check_r;
  logic               fields_bad_r;
  logic        [23:0] span_r;  // (N - 1) step
  logic signed [32:0] headroom_r;  // highest bin minus the first
  acq_cmd_t           cmd_r;
  logic        [ 7:0] bins_less_one;

  assign bins_less_one = words_r[4][7:0] - 8'd1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_r <= 1'b0;
    end else begin
      check_r <= request_r;
    end
    fields_bad_r <= words_r[4] == '0 || words_r[4] > 32'(MAX_BINS) ||
                    words_r[5] == '0 || words_r[5] > 32'(MAX_BLOCKS) ||
                    words_r[3] > 32'hFFFF || $signed(
        words_r[2]
    ) < FIRST_MIN;
    span_r <= bins_less_one * words_r[3][15:0];
    headroom_r <= LAST_MAX - 33'($signed(words_r[2]));
    cmd_r.code_num <= words_r[1][5:0];
    cmd_r.mem_src <= words_r[1][6];
    cmd_r.four_ms <= words_r[1][7];
    cmd_r.quarter <= words_r[1][9:8];
    cmd_r.first_hz <= $signed(words_r[2]);
    cmd_r.step_hz <= words_r[3][15:0];
    cmd_r.bin_count <= words_r[4][BIN_W-1:0];
    cmd_r.block_count <= words_r[5][BLOCK_W-1:0];
  end

  // STAGE 3: answer
  logic range_bad;

  assign range_bad = fields_bad_r || $signed({9'd0, span_r}) > headroom_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rsp_valid  <= 1'b0;
      o_rsp_ok     <= 1'b0;
      o_rsp_reason <= '0;
      o_accept     <= 1'b0;
    end else begin
      o_rsp_valid <= check_r;
      o_rsp_ok <= check_r && !range_bad && i_l1_enable && !i_busy;
      o_rsp_reason <= !check_r ? 8'h00 : range_bad ? REJ_RANGE : !i_l1_enable ? REJ_NOT_RUNNING :
          i_busy ? REJ_ACQ_BUSY : 8'h00;
      o_accept <= check_r && !range_bad && i_l1_enable && !i_busy;
    end
    o_cmd <= cmd_r;
  end

  // Words 6 and 7 carry nothing for ACQ_START.
  logic unused_words;
  assign unused_words = ^i_cmd_words[7:6];

  // ASSERTIONS
  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid |-> !request_r && !check_r && !o_rsp_valid);

endmodule
