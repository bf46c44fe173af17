// Acquisition engine: capture, replica, FFT search over Doppler bins and the acquisition record.
module yf_acq_engine
  import yf_pkg::*;
  import yf_acq_pkg::*;
#(
    localparam int unsigned CM_ADDR_W = 15
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    // window samples
    input  logic                 i_window_start,
    input  sample_t              i_sample,
    input  rx_time_t             i_window_time,
    // unit commands
    input  logic                 i_cmd_valid,
    input  cmd_words_t           i_cmd_words,
    output logic                 o_cmd_rsp_valid,
    output logic                 o_cmd_rsp_ok,
    output logic [          7:0] o_cmd_rsp_reason,
    // code memory reads
    output logic                 o_code_valid,
    input  logic                 i_code_ready,
    output logic [CM_ADDR_W-1:0] o_code_addr,
    input  logic                 i_code_rvalid,
    input  logic [         31:0] i_code_rdata,
    // acquisition records
    output logic                 o_rec_valid,
    output rec_beat_t            o_rec,
    input  logic                 i_rec_ready,
    // registers
    input  reg_req_t             i_reg,
    output logic [         31:0] o_reg_rdata
);

  // The datapath is not built yet, and every output is idle.
  assign o_cmd_rsp_valid  = 1'b0;
  assign o_cmd_rsp_ok     = 1'b0;
  assign o_cmd_rsp_reason = '0;
  assign o_code_valid     = 1'b0;
  assign o_code_addr      = '0;
  assign o_rec_valid      = 1'b0;
  assign o_rec            = '0;
  assign o_reg_rdata      = '0;

  logic unused;
  assign unused = ^{i_clk, i_rst_n, i_window_start, i_sample, i_window_time, i_cmd_valid,
                    i_cmd_words, i_code_ready, i_code_rvalid, i_code_rdata, i_rec_ready, i_reg};

endmodule
