// Proof harness: a request, completion or parameter write for channel c changes only c's state.
module yf_context_store_formal
  import yf_pkg::*;
#(
    parameter int unsigned NUM_LANES = 1
) (
    input logic          i_clk,
    input logic          i_rst_n,
    input reg_req_t      i_reg,
    input logic          i_prm_valid,
    input prm_write_t    i_prm,
    input logic          i_req_valid,
    input logic          i_req_commit,
    input ch_t           i_req_channel,
    input commit_flags_t i_req_flags,
    input rx_time_t      i_req_not_before,
    input logic          i_done_valid,
    input commit_done_t  i_done,
    input logic          i_ev_ready,
    input logic          i_ho_req_valid,
    input ch_t           i_ho_req_source,
    input ch_t           i_ho_req_target,
    input logic          i_ho_release_valid,
    input ch_t           i_ho_release_channel
);

  localparam int unsigned NUM_CH = SLOTS_PER_LANE * NUM_LANES;

  yf_context_store #(
      .NUM_LANES(NUM_LANES)
  ) u_dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_reg(i_reg),
      .o_reg_rdata(),
      .i_prm_valid(i_prm_valid),
      .i_prm(i_prm),
      .i_req_valid(i_req_valid),
      .i_req_commit(i_req_commit),
      .i_req_channel(i_req_channel),
      .i_req_flags(i_req_flags),
      .i_req_not_before(i_req_not_before),
      .o_rsp_valid(),
      .o_rsp_ok(),
      .o_rsp_reason(),
      .o_rsp_bank(),
      .i_ho_req_valid(i_ho_req_valid),
      .i_ho_req_source(i_ho_req_source),
      .i_ho_req_target(i_ho_req_target),
      .o_ho_rsp_valid(),
      .o_ho_rsp_ok(),
      .o_ho_rsp_reason(),
      .i_ho_release_valid(i_ho_release_valid),
      .i_ho_release_channel(i_ho_release_channel),
      .o_commit_valid(),
      .o_commit(),
      .i_done_valid(i_done_valid),
      .i_done(i_done),
      .o_ev_valid(),
      .o_ev(),
      .i_ev_ready(i_ev_ready),
      .o_reload_loop(),
      .o_reload_filter(),
      .o_reload_nco(),
      .o_running()
  );

  // ENVIRONMENT
  // The decoder checks channel numbers before it asks or writes parameters,
  // and the composer completes only channels it knows.
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_comb begin
    if (first_r) assume (!i_rst_n);
    if (i_req_valid) assume (32'(i_req_channel) < NUM_CH);
    if (i_prm_valid) assume (32'(i_prm.channel) < NUM_CH);
    if (i_done_valid) assume (32'(i_done.channel) < NUM_CH);
    if (i_ho_req_valid) assume (32'(i_ho_req_source) < NUM_CH && 32'(i_ho_req_target) < NUM_CH);
    if (i_ho_release_valid) assume (32'(i_ho_release_channel) < NUM_CH);
  end

  // PROPERTY
  // The shadow RAM is cut, so its read data is free. The merged entry of a parameter write lands
  // in the check fields one cycle after the write, which counts as a touch of that channel.
  logic                       prm_last_valid_r = 1'b0;
  ch_t                        prm_last_channel_r;
  logic                       past_active_r = 1'b0;
  yf_context_pkg::channel_state_t past_state_r[NUM_CH];
  yf_context_pkg::bank_flags_t    past_flags_r[NUM_CH];
  logic        [NUM_CH-1:0]   past_touched_r;
  logic        [NUM_CH-1:0]   touched;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      touched[c] = (i_req_valid && i_req_channel == CH_W'(c)) ||
                   (i_done_valid && i_done.channel == CH_W'(c)) ||
                   (i_prm_valid && i_prm.channel == CH_W'(c)) ||
                   (i_ho_req_valid && i_ho_req_target == CH_W'(c)) ||
                   (i_ho_release_valid && i_ho_release_channel == CH_W'(c)) ||
                   (prm_last_valid_r && prm_last_channel_r == CH_W'(c));
    end
  end

  always_ff @(posedge i_clk) begin
    prm_last_valid_r   <= i_rst_n && i_prm_valid;
    prm_last_channel_r <= i_prm.channel;
    past_active_r  <= i_rst_n && !first_r;
    past_touched_r <= touched;
    for (int c = 0; c < NUM_CH; c++) begin
      past_state_r[c] <= u_dut.state_r[c];
      past_flags_r[c] <= u_dut.flags_r[c];
    end
  end

  always_comb begin
    if (past_active_r) begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (!past_touched_r[c]) assert (u_dut.state_r[c] == past_state_r[c]);
        if (!past_touched_r[c]) assert (u_dut.flags_r[c] == past_flags_r[c]);
      end
    end
  end

  // A touched channel can change, so the check is not vacuous.
  always_comb begin
    cover (past_active_r && past_touched_r[2] && u_dut.state_r[2] != past_state_r[2]);
  end

endmodule
