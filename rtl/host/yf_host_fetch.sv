// Command ring fetch and code-load DMA, sharing the AXI4 read channels.
module yf_host_fetch
  import yf_pkg::*;
  import yf_host_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // COMMAND QUEUE REGISTERS
    input  logic [          63:0]       i_cmd_base,
    input  logic [           4:0]       i_cmd_size,
    input  logic                        i_cmd_enable,
    input  logic                        i_cmd_start,
    input  logic                        i_cmd_resume,
    input  logic [          15:0]       i_cmd_tail,
    output logic [          15:0]       o_cmd_head,
    output logic                        o_cmd_halted,
    output logic                        o_cmd_read_error,
    // DECODER
    output logic                        o_cmd_valid,
    input  logic                        i_cmd_ready,
    output logic [           7:0][31:0] o_cmd_words,
    output logic [          15:0]       o_cmd_index,
    input  logic                        i_cmd_done,
    input  logic                        i_cmd_advance,
    input  logic                        i_load_valid,
    output logic                        o_load_ready,
    input  logic [ CM_ADDR_W-1:0]       i_load_first,
    input  logic [          15:0]       i_load_count,
    input  logic [          63:0]       i_load_addr,
    output logic                        o_load_done,
    output logic                        o_load_error,
    // CODE MEMORY
    output logic                        o_cm_load_valid,
    output logic [ CM_ADDR_W-1:0]       o_cm_load_addr,
    output logic [          31:0]       o_cm_load_data,
    input  logic                        i_cm_load_ready,
    // AXI4 READ MASTER
    output logic [  AXI_ID_W-1:0]       o_m_arid,
    output logic [AXI_ADDR_W-1:0]       o_m_araddr,
    output logic [           7:0]       o_m_arlen,
    output logic [           2:0]       o_m_arsize,
    output logic [           1:0]       o_m_arburst,
    output logic [           3:0]       o_m_arcache,
    output logic [           2:0]       o_m_arprot,
    output logic                        o_m_arvalid,
    input  logic                        i_m_arready,
    input  logic [  AXI_ID_W-1:0]       i_m_rid,
    input  logic [AXI_DATA_W-1:0]       i_m_rdata,
    input  logic [           1:0]       i_m_rresp,
    input  logic                        i_m_rlast,
    input  logic                        i_m_rvalid,
    output logic                        o_m_rready
);

  localparam logic [AXI_ID_W-1:0] ID_CMD = 4'd0;
  localparam logic [AXI_ID_W-1:0] ID_LOAD = 4'd1;
  localparam int unsigned LOAD_FIFO_BEATS = 16;
  localparam int unsigned LOAD_BURST_BEATS = 16;  // bursts stay inside aligned 256-byte blocks
  localparam int unsigned GAP_W = $clog2(LOAD_SPACING + 1);

  // READ ADDRESS STAGE
  logic [AXI_ADDR_W-1:0] load_addr_r;  // next code-load burst address
  logic                  ar_valid_r;
  logic [  AXI_ID_W-1:0] ar_id_r;
  logic [AXI_ADDR_W-1:0] ar_addr_r;
  logic [           7:0] ar_len_r;
  logic                  ar_free;
  logic                  cmd_ar_req;
  logic [AXI_ADDR_W-1:0] cmd_ar_addr;
  logic                  load_ar_req;
  logic [           4:0] load_ar_beats;
  logic                  cmd_ar_grant;
  logic                  load_ar_grant;

  assign ar_free = !ar_valid_r || i_m_arready;
  assign load_ar_grant = load_ar_req && ar_free;
  assign cmd_ar_grant = cmd_ar_req && ar_free && !load_ar_req;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (load_ar_grant || cmd_ar_grant) begin
      ar_valid_r <= 1'b1;
    end else if (i_m_arready) begin
      ar_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_ar_grant) begin
      ar_id_r   <= ID_LOAD;
      ar_addr_r <= load_addr_r;
      ar_len_r  <= 8'(load_ar_beats - 5'd1);
    end else if (cmd_ar_grant) begin
      ar_id_r   <= ID_CMD;
      ar_addr_r <= cmd_ar_addr;
      ar_len_r  <= 8'd1;
    end
  end

  assign o_m_arvalid = i_rst_n && ar_valid_r;
  assign o_m_arid = ar_id_r;
  assign o_m_araddr = ar_addr_r;
  assign o_m_arlen = ar_len_r;
  assign o_m_arsize = AXI_SIZE_16;
  assign o_m_arburst = AXI_BURST_INCR;
  assign o_m_arcache = AXI_CACHE;
  assign o_m_arprot = AXI_PROT;

  // COMMAND FETCH
  typedef enum logic [2:0] {
    CF_IDLE,
    CF_DATA,
    CF_OFFER,
    CF_EXEC
  } cmd_state_e;

  cmd_state_e              cmd_state_r;
  logic       [15:0]       head_r;
  logic       [15:0]       index_mask;
  logic       [20:0]       ring_mask;  // byte offset bits inside the ring
  logic                    halted_r;
  logic                    read_error_r;
  logic                    beat_r;  // second beat expected
  logic                    rresp_bad_r;
  logic       [ 7:0][31:0] words_r;
  logic                    stale_r;  // queue re-enabled while this command ran
  logic                    cmd_r_beat;

  assign index_mask = 16'((17'd1 << i_cmd_size) - 17'd1);
  assign ring_mask = 21'((22'd1 << (i_cmd_size + 5'd5)) - 22'd1);
  // No fetch in the start cycle, because head_r still holds the old queue's head then.
  assign cmd_ar_req = cmd_state_r == CF_IDLE && i_cmd_enable && !i_cmd_start && !halted_r &&
      head_r != (i_cmd_tail & index_mask);
  assign cmd_ar_addr = {i_cmd_base[63:21], (i_cmd_base[20:0] & ~ring_mask) | {head_r, 5'd0}};
  assign cmd_r_beat = i_m_rvalid && o_m_rready && i_m_rid == ID_CMD;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_state_r  <= CF_IDLE;
      head_r       <= '0;
      halted_r     <= 1'b0;
      read_error_r <= 1'b0;
      beat_r       <= 1'b0;
      rresp_bad_r  <= 1'b0;
      stale_r      <= 1'b0;
    end else begin
      read_error_r <= 1'b0;
      case (cmd_state_r)
        CF_IDLE: begin
          if (cmd_ar_grant) begin
            cmd_state_r <= CF_DATA;
            beat_r      <= 1'b0;
            rresp_bad_r <= 1'b0;
          end
        end
        CF_DATA: begin
          if (cmd_r_beat) begin
            beat_r <= 1'b1;
            if (i_m_rresp != AXI_OKAY) begin
              rresp_bad_r <= 1'b1;
            end
            if (beat_r) begin
              if (rresp_bad_r || i_m_rresp != AXI_OKAY) begin
                cmd_state_r  <= CF_IDLE;
                halted_r     <= 1'b1;
                read_error_r <= 1'b1;
              end else begin
                cmd_state_r <= CF_OFFER;
              end
            end
          end
        end
        CF_OFFER: begin
          if (i_cmd_ready) begin
            cmd_state_r <= CF_EXEC;
          end
        end
        CF_EXEC: begin
          if (i_cmd_done) begin
            cmd_state_r <= CF_IDLE;
            if (i_cmd_advance && !stale_r) begin
              head_r <= (head_r + 16'd1) & index_mask;
            end
            stale_r <= 1'b0;
          end
        end
        default: cmd_state_r <= CF_IDLE;
      endcase

      // A failed code load halts the queue at its command.
      if (o_load_done && o_load_error) begin
        halted_r     <= 1'b1;
        read_error_r <= 1'b1;
      end

      if (i_cmd_start) begin
        head_r   <= '0;
        halted_r <= 1'b0;
        stale_r  <= cmd_state_r != CF_IDLE;
      end else if (i_cmd_resume) begin
        halted_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmd_r_beat) begin
      if (beat_r) begin
        words_r[7:4] <= i_m_rdata;
      end else begin
        words_r[3:0] <= i_m_rdata;
      end
    end
  end

  assign o_cmd_valid = cmd_state_r == CF_OFFER;
  assign o_cmd_words = words_r;
  assign o_cmd_index = head_r;
  assign o_cmd_head = head_r;
  assign o_cmd_halted = halted_r;
  assign o_cmd_read_error = read_error_r;

  // CODE LOAD
  // One burst at a time. The next burst, or the end of the load, comes LOAD_SPACING cycles after
  // the last beat of a burst, by which time the code memory has taken every word of it whatever
  // the lanes and the acquisition engine read. The FIFO check before a burst and the late end
  // only act when those readers break their bounds, and an assertion reports it.
  logic                  loading_r;
  logic                  load_error_r;
  logic [          15:0] beats_left_r;  // beats not yet requested
  logic [          15:0] words_left_r;  // words not yet written to code memory
  logic [ CM_ADDR_W-1:0] cm_addr_r;
  logic [           1:0] word_index_r;
  logic                  burst_open_r;  // a burst is requested and its last beat not yet in
  logic [     GAP_W-1:0] gap_r;  // cycles left of the spacing after a burst
  logic                  late_r;  // the end is due and words are still waiting
  logic                  carry_r;  // upper address word still to take the carry
  logic                  load_done_r;
  logic [           4:0] beats_to_block;
  logic [          32:0] addr_low_sum;
  logic                  gap_over;
  logic                  last_burst_done;
  logic                  end_due;
  logic [          15:0] words_left_next;
  logic                  fifo_empty_next;

  logic                  fifo_push;
  logic                  fifo_in_ready;
  logic                  fifo_out_valid;
  logic                  fifo_pop;
  logic [AXI_DATA_W-1:0] fifo_out_data;
  logic [           4:0] fifo_count;
  logic                  load_r_beat;
  logic                  cm_take;

  assign beats_to_block = 5'(LOAD_BURST_BEATS) - 5'(load_addr_r[7:4]);
  assign load_ar_beats = (beats_left_r < 16'(beats_to_block)) ? beats_left_r[4:0] : beats_to_block;
  assign addr_low_sum = {1'b0, load_addr_r[31:0]} + 33'({load_ar_beats, 4'd0});

  assign load_r_beat = i_m_rvalid && o_m_rready && i_m_rid == ID_LOAD;
  assign fifo_push = load_r_beat && !load_error_r && i_m_rresp == AXI_OKAY;
  assign cm_take = o_cm_load_valid && i_cm_load_ready;
  assign fifo_pop = fifo_out_valid && (load_error_r ||
                                       (cm_take && (word_index_r == 2'd3 || words_left_r == 16'd1)));

  // SPACING
  assign gap_over = gap_r <= GAP_W'(1);
  assign last_burst_done = beats_left_r == '0 && !burst_open_r;
  assign end_due = (last_burst_done && gap_r == GAP_W'(1)) || late_r;
  assign words_left_next = words_left_r - 16'(cm_take);
  assign fifo_empty_next = fifo_count == '0 || (fifo_count == 5'd1 && fifo_pop);

  assign load_ar_req = loading_r && !load_error_r && !carry_r && beats_left_r != '0 &&
      !burst_open_r && gap_over && fifo_empty_next;

  assign o_load_ready = !loading_r && !load_done_r;

  // The load address sits in the read address register between bursts, so the
  // next burst address is formed there, with the upper word one cycle later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loading_r    <= 1'b0;
      load_error_r <= 1'b0;
      load_done_r  <= 1'b0;
      beats_left_r <= '0;
      words_left_r <= '0;
      burst_open_r <= 1'b0;
      gap_r        <= '0;
      late_r       <= 1'b0;
      carry_r      <= 1'b0;
      word_index_r <= '0;
    end else begin
      load_done_r <= 1'b0;
      if (i_load_valid && o_load_ready) begin
        loading_r    <= 1'b1;
        load_error_r <= 1'b0;
        beats_left_r <= 16'((17'(i_load_count) + 17'd3) >> 2);
        words_left_r <= i_load_count;
        word_index_r <= '0;
        burst_open_r <= 1'b0;
        gap_r        <= '0;
        late_r       <= 1'b0;
      end else if (loading_r) begin
        if (load_ar_grant) begin
          beats_left_r <= beats_left_r - 16'(load_ar_beats);
          burst_open_r <= 1'b1;
          carry_r      <= addr_low_sum[32];
        end else begin
          carry_r <= 1'b0;
        end
        if (load_r_beat && i_m_rlast) begin
          burst_open_r <= 1'b0;
          gap_r        <= GAP_W'(LOAD_SPACING - 1);
        end else if (gap_r != '0) begin
          gap_r <= gap_r - 1'b1;
        end
        if (load_r_beat && i_m_rresp != AXI_OKAY) begin
          load_error_r <= 1'b1;
        end
        if (cm_take) begin
          words_left_r <= words_left_next;
          word_index_r <= word_index_r + 2'd1;
        end
        if (fifo_pop) begin
          word_index_r <= '0;
        end

        if (load_error_r) begin
          if (!burst_open_r && fifo_count == '0 && !carry_r) begin
            loading_r   <= 1'b0;
            load_done_r <= 1'b1;
          end
        end else if (end_due) begin
          late_r <= words_left_next != '0;
          if (words_left_next == '0) begin
            loading_r   <= 1'b0;
            load_done_r <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load_valid && o_load_ready) begin
      cm_addr_r <= i_load_first;
    end else if (cm_take) begin
      cm_addr_r <= cm_addr_r + 1'b1;
    end
  end

  // The upper address word takes the carry one cycle after a burst request.
  always_ff @(posedge i_clk) begin
    if (i_load_valid && o_load_ready) begin
      load_addr_r <= i_load_addr;
    end else if (load_ar_grant) begin
      load_addr_r[31:0] <= addr_low_sum[31:0];
    end else if (carry_r) begin
      load_addr_r[63:32] <= load_addr_r[63:32] + 32'd1;
    end
  end

  yf_fifo #(
      .DEPTH(LOAD_FIFO_BEATS),
      .WIDTH(AXI_DATA_W)
  ) u_load_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_in_valid(fifo_push),
      .o_in_ready(fifo_in_ready),
      .i_in_data(i_m_rdata),
      .o_out_valid(fifo_out_valid),
      .i_out_ready(fifo_pop),
      .o_out_data(fifo_out_data),
      .o_count(fifo_count)
  );

  assign o_cm_load_valid = i_rst_n && loading_r && !load_error_r && fifo_out_valid &&
      words_left_r != '0;
  assign o_cm_load_addr = cm_addr_r;
  assign o_cm_load_data = fifo_out_data[32*word_index_r+:32];
  assign o_load_done = load_done_r;
  assign o_load_error = load_error_r;

  assign o_m_rready = i_rst_n;

  // ASSERTIONS
  a_ar_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_arvalid && !i_m_arready |=> o_m_arvalid && $stable(
      o_m_araddr
  ) && $stable(
      o_m_arlen
  ) && $stable(
      o_m_arid
  ));

  a_ar_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_arvalid |-> 13'(o_m_araddr[11:0]) + (13'(o_m_arlen) + 13'd1) * 13'd16 <= 13'h1000);

  a_load_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_push |-> fifo_in_ready);

  // Every word of a burst is written by the cycle before the next burst or the end of the load.
  a_burst_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    loading_r && !load_error_r && !burst_open_r && gap_r == GAP_W'(1) |-> fifo_empty_next);

  a_load_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    loading_r && !load_error_r && last_burst_done && gap_r == GAP_W'(1) |-> words_left_next == '0);

  a_load_beat_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_r_beat |-> burst_open_r);

  a_cmd_rid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cmd_r_beat |-> cmd_state_r == CF_DATA && i_m_rlast == beat_r);

  a_load_rid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_r_beat |-> loading_r);

endmodule
