// Synchronous FIFO with valid/ready on both sides, on flops or a 1R1W RAM.
module yf_fifo
  import yf_ram_pkg::*;
#(
    parameter  int unsigned DEPTH       = 8,
    parameter  int unsigned WIDTH       = 32,
    localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_in_valid,
    output logic                   o_in_ready,
    input  logic [      WIDTH-1:0] i_in_data,
    output logic                   o_out_valid,
    input  logic                   i_out_ready,
    output logic [      WIDTH-1:0] o_out_data,
    output logic [COUNT_WIDTH-1:0] o_count
);

  localparam bit USE_RAM = DEPTH * WIDTH > FLOP_LIMIT_BITS;
  localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [ADDR_WIDTH-1:0] LAST_ADDR = ADDR_WIDTH'(DEPTH - 1);
  localparam logic [COUNT_WIDTH-1:0] FULL_COUNT = COUNT_WIDTH'(DEPTH);

  logic                   push;
  logic                   pop;
  logic [COUNT_WIDTH-1:0] count_r;  // entries accepted and not yet popped
  logic [COUNT_WIDTH-1:0] count_nxt;
  logic                   not_full_r;
  logic [ ADDR_WIDTH-1:0] wr_addr_r;

  assign push = i_in_valid && o_in_ready;
  assign pop = o_out_valid && i_out_ready;

  // OCCUPANCY
  // Ready is held low during reset and is high in the first cycle after it.
  assign count_nxt = count_r + COUNT_WIDTH'(push) - COUNT_WIDTH'(pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r    <= '0;
      not_full_r <= 1'b1;
      wr_addr_r  <= '0;
    end else begin
      count_r    <= count_nxt;
      not_full_r <= count_nxt != FULL_COUNT;
      if (push) begin
        wr_addr_r <= (wr_addr_r == LAST_ADDR) ? '0 : wr_addr_r + 1'b1;
      end
    end
  end

  assign o_in_ready = not_full_r && i_rst_n;
  assign o_count = count_r;

  if (!USE_RAM) begin : g_flops

    // FLOP STORAGE
    logic [     WIDTH-1:0] mem_r       [DEPTH];
    logic [ADDR_WIDTH-1:0] rd_addr_r;
    logic                  out_valid_r;

    always_ff @(posedge i_clk) begin
      if (push) begin
        mem_r[wr_addr_r] <= i_in_data;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rd_addr_r   <= '0;
        out_valid_r <= 1'b0;
      end else begin
        out_valid_r <= count_nxt != '0;
        if (pop) begin
          rd_addr_r <= (rd_addr_r == LAST_ADDR) ? '0 : rd_addr_r + 1'b1;
        end
      end
    end

    assign o_out_valid = out_valid_r;
    assign o_out_data  = (32'(rd_addr_r) < DEPTH) ? mem_r[rd_addr_r] : '0;

  end else begin : g_ram

    // RAM STORAGE
    // Words leave the RAM through a two-entry output buffer. A read is issued
    // only when the buffer has room for its word one cycle later, counting the
    // pop of this cycle, so the FIFO streams one word per cycle.
    logic                              rd_en;
    logic [ ADDR_WIDTH-1:0]            rd_addr_r;
    logic [      WIDTH-1:0]            rd_data;
    logic [COUNT_WIDTH-1:0]            ram_count_r;  // words in the RAM not yet read
    logic                              rd_pending_r;  // read data arrives this cycle
    logic [            1:0][WIDTH-1:0] buffer_r;
    logic                              head_r;
    logic [            1:0]            buffer_count_r;
    logic                              tail;

    assign rd_en = ram_count_r != '0 && (buffer_count_r + 2'(rd_pending_r) <= 2'd1 + 2'(pop));

    yf_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_rd_en(rd_en),
        .i_rd_addr(rd_addr_r),
        .o_rd_data(rd_data),
        .i_wr_en(push),
        .i_wr_addr(wr_addr_r),
        .i_wr_data(i_in_data)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rd_addr_r      <= '0;
        ram_count_r    <= '0;
        rd_pending_r   <= 1'b0;
        head_r         <= 1'b0;
        buffer_count_r <= '0;
      end else begin
        ram_count_r    <= ram_count_r + COUNT_WIDTH'(push) - COUNT_WIDTH'(rd_en);
        rd_pending_r   <= rd_en;
        head_r         <= head_r ^ pop;
        buffer_count_r <= buffer_count_r + 2'(rd_pending_r) - 2'(pop);
        if (rd_en) begin
          rd_addr_r <= (rd_addr_r == LAST_ADDR) ? '0 : rd_addr_r + 1'b1;
        end
      end
    end

    // OUTPUT BUFFER
    assign tail = head_r ^ buffer_count_r[0];

    always_ff @(posedge i_clk) begin
      if (rd_pending_r) begin
        buffer_r[tail] <= rd_data;
      end
    end

    assign o_out_valid = buffer_count_r != '0;
    assign o_out_data  = buffer_r[head_r];

  end

  // ASSERTIONS
  // verilog_format: off
  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_in_valid, i_out_ready}));

  a_flags_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({o_in_ready, o_out_valid, o_count}));

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(o_count) <= DEPTH);

  a_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_count == FULL_COUNT |-> !o_in_ready);

  a_no_pop_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_count == '0 |-> !o_out_valid);

  a_out_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_out_valid && !i_out_ready |=> o_out_valid && $stable(o_out_data));

  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_in_ready);

  if (USE_RAM) begin : g_ram_assertions
    a_buffer_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) g_ram.rd_pending_r |-> g_ram.buffer_count_r <= 2'd1);

    a_no_same_word :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(g_ram.rd_en && push && g_ram.rd_addr_r == wr_addr_r));

    a_ram_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(g_ram.ram_count_r) + 32'(g_ram.rd_pending_r) + 32'(g_ram.buffer_count_r) == 32'(count_r));
  end
  // verilog_format: on

`ifndef SYNTHESIS
  // ORDER CHECK
  // One word at a time is followed from its push to its pop, with the count
  // of words ahead of it, and must leave with the data it entered with.
  logic                   track_valid_r;
  logic [COUNT_WIDTH-1:0] track_ahead_r;
  logic [      WIDTH-1:0] track_data_r;
  logic                   track_done;

  assign track_done = track_valid_r && pop && track_ahead_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_valid_r <= 1'b0;
    end else if ((!track_valid_r || track_done) && push) begin
      track_valid_r <= 1'b1;
      track_ahead_r <= count_r - COUNT_WIDTH'(pop);
      track_data_r  <= i_in_data;
    end else if (track_done) begin
      track_valid_r <= 1'b0;
    end else if (track_valid_r && pop) begin
      track_ahead_r <= track_ahead_r - 1'b1;
    end
  end

  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_done |-> o_out_data == track_data_r);
`endif

endmodule
