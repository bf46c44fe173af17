// Kalman engine output stage: thread results in the order the items were accepted.
module yf_kf_output
  import yf_pkg::*;
  import yf_kf_pkg::*;
#(
    localparam int unsigned OUT_WORD_W = $clog2(OUT_WORDS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_accept,  // an item takes a thread
    input logic [THREAD_W-1:0] i_accept_thread,
    input logic i_out_write,  // OUT of a thread
    input logic [THREAD_W-1:0] i_out_thread,
    input logic [OUT_WORD_W-1:0] i_out_word,
    input logic [31:0] i_out_data,
    input logic [THREADS-1:0] i_complete,  // every OUT of the thread is written
    input logic [THREADS-1:0] i_done,  // every write-back of the thread is done
    output logic [THREAD_W-1:0] o_head_thread,
    output logic o_release,  // the head thread is free again
    output logic o_res_valid,
    output filter_result_t o_res,
    input logic i_res_ready,
    output logic o_ev_valid,
    input logic i_ev_ready,
    output logic o_res_fire,
    output logic [4:0][31:0] o_diag
);

  typedef enum logic [1:0] {
    OUT_IDLE  = 2'd0,
    OUT_READ  = 2'd1,
    OUT_WAIT  = 2'd2,
    OUT_OFFER = 2'd3
  } out_state_e;

  out_state_e                                   state_r;
  logic           [       OUT_WORD_W-1:0]       count_r;
  logic                                         rd_en;
  logic           [       OUT_WORD_W-1:0]       rd_word;
  logic           [                 31:0]       rd_data;
  logic                                         data_valid_r;
  logic           [       OUT_WORD_W-1:0]       data_word_r;
  logic                                         order_valid;
  logic                                         order_room;
  logic           [$clog2(THREADS+1)-1:0]       order_count;
  logic                                         res_pending_r;
  logic                                         ev_pending_r;
  logic                                         ev_fire;
  filter_result_t                               res_r;
  logic           [                  4:0][31:0] diag_r;

  // ORDER
  // The head thread's sixteen result words are read once its last OUT is
  // written, and the thread is free when its result and event are taken and
  // its last write-back is done.
  yf_fifo #(
      .DEPTH(THREADS),
      .WIDTH(THREAD_W)
  ) u_order (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_in_valid(i_accept),
      .o_in_ready(order_room),
      .i_in_data(i_accept_thread),
      .o_out_valid(order_valid),
      .i_out_ready(o_release),
      .o_out_data(o_head_thread),
      .o_count(order_count)
  );

  // THREAD RESULTS
  yf_ram_1r1w #(
      .DEPTH(THREADS * OUT_WORDS),
      .WIDTH(32)
  ) u_results (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(rd_en),
      .i_rd_addr({o_head_thread, rd_word}),
      .o_rd_data(rd_data),
      .i_wr_en(i_out_write),
      .i_wr_addr({i_out_thread, i_out_word}),
      .i_wr_data(i_out_data)
  );

  // READ AND OFFER
  assign rd_en       = (state_r == OUT_IDLE && order_valid && i_complete[o_head_thread]) || state_r == OUT_READ;
  assign rd_word = (state_r == OUT_IDLE) ? '0 : count_r;
  assign o_res_valid = state_r == OUT_OFFER && res_pending_r;
  assign o_ev_valid = state_r == OUT_OFFER && ev_pending_r;
  assign o_res_fire = o_res_valid && i_res_ready;
  assign ev_fire = o_ev_valid && i_ev_ready;
  assign o_release   = state_r == OUT_OFFER && (!res_pending_r || o_res_fire) && (!ev_pending_r || ev_fire) &&
                       i_done[o_head_thread];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= OUT_IDLE;
      count_r       <= '0;
      data_valid_r  <= 1'b0;
      res_pending_r <= 1'b0;
      ev_pending_r  <= 1'b0;
    end else begin
      data_valid_r <= rd_en;
      case (state_r)
        OUT_IDLE: begin
          if (rd_en) begin
            state_r <= OUT_READ;
            count_r <= OUT_WORD_W'(1);
          end
        end
        OUT_READ: begin
          count_r <= count_r + 1'b1;
          if (count_r == '1) begin
            state_r <= OUT_WAIT;
          end
        end
        OUT_WAIT: begin
          state_r       <= OUT_OFFER;
          res_pending_r <= 1'b1;
          ev_pending_r  <= rd_data[0];
        end
        default: begin
          if (o_res_fire) begin
            res_pending_r <= 1'b0;
          end
          if (ev_fire) begin
            ev_pending_r <= 1'b0;
          end
          if (o_release) begin
            state_r <= OUT_IDLE;
          end
        end
      endcase
    end
  end

  // RESULT FIELDS
  always_ff @(posedge i_clk) begin
    data_word_r <= rd_word;
    if (data_valid_r) begin
      case (data_word_r)
        4'(OUT_PHASE_STEP):    res_r.phase_step <= rd_data;
        4'(OUT_FREQ_STEP):     res_r.freq_step <= rd_data;
        4'(OUT_FAIL):          res_r.fail <= rd_data[5:0];
        4'(OUT_FAIL_RUN):      res_r.fail_run <= rd_data[7:0];
        4'(OUT_ISOLATED):      res_r.isolated <= rd_data[0];
        4'(OUT_NEW_ISOLATION): res_r.new_isolation <= rd_data[0];
        default: begin
          if (data_word_r >= 4'(OUT_DIAG)) begin
            diag_r[data_word_r-4'(OUT_DIAG)] <= rd_data;
          end else begin
            res_r.state[data_word_r-4'(OUT_STATE)] <= rd_data;
          end
        end
      endcase
    end
    res_r.kalman <= 1'b1;
  end

  assign o_res  = res_r;
  assign o_diag = diag_r;

  logic unused;
  assign unused = ^{order_count};

  // ASSERTIONS
`ifndef FORMAL
  a_order_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_accept |-> order_room);

  a_complete_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_release |-> order_valid);
`endif

endmodule
