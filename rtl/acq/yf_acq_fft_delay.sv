// Delay line of an SDF butterfly stage that moves on beats only.
module yf_acq_fft_delay
  import yf_acq_fft_pkg::*;
#(
    parameter int unsigned DEPTH = 16,  // beats
    parameter int unsigned WIDTH = 32
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_beat,
    input  logic [WIDTH-1:0] i_data,
    output logic [WIDTH-1:0] o_data    // i_data of DEPTH beats before
);

  localparam bit USE_RAM = DEPTH * WIDTH > SHIFT_LIMIT_BITS;

  if (DEPTH < 1 || (USE_RAM && (DEPTH < 4 || 2 ** $clog2(DEPTH) != DEPTH))) begin : g_depth_check
    $error("yf_acq_fft_delay on RAM takes a power of two of at least 4 beats, not %0d", DEPTH);
  end

  if (!USE_RAM) begin : g_shift

    logic [WIDTH-1:0] line_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_beat) begin
        line_r[0] <= i_data;
        for (int i = 1; i < DEPTH; i++) begin
          line_r[i] <= line_r[i-1];
        end
      end
    end

    assign o_data = line_r[DEPTH-1];

  end else begin : g_ram

    // The RAM has one port, so a word holds two samples. Even beats read the pair that the next
    // two beats deliver, and odd beats write the pair just completed. The read lands in the cycle
    // after its beat, which may come before the next beat, so it is caught in fetched_r.
    localparam int unsigned WORDS = DEPTH / 2;
    localparam int unsigned ADDR_W = $clog2(WORDS);
    localparam int unsigned SLOT_W = ADDR_W + 1;

    logic [ SLOT_W-1:0] slot_r;
    logic [ ADDR_W-1:0] pair;
    logic               odd;
    logic [ ADDR_W-1:0] address;
    logic [2*WIDTH-1:0] read_word;
    logic               fetch_r;
    logic [2*WIDTH-1:0] fetched_r;
    logic [  WIDTH-1:0] even_r;  // first sample of the pair being written
    logic [  WIDTH-1:0] out_r;

    assign pair = slot_r[SLOT_W-1:1];
    assign odd = slot_r[0];
    assign address = odd ? pair : pair + ADDR_W'(1);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        slot_r  <= '0;
        fetch_r <= 1'b0;
      end else begin
        if (i_beat) begin
          slot_r <= slot_r + SLOT_W'(1);
        end
        fetch_r <= i_beat && !odd;
      end
    end

    always_ff @(posedge i_clk) begin
      if (fetch_r) begin
        fetched_r <= read_word;
      end
      if (i_beat && !odd) begin
        even_r <= i_data;
      end
    end

    // OUTPUT REGISTER
    // The sample of the next beat is chosen at this beat, so the butterfly's adders start from a
    // register and not from a select on the beat parity, whose flip-flop synthesis shares among
    // all the stages. An odd beat right after the fetch takes its sample from the RAM itself.
    always_ff @(posedge i_clk) begin
      if (i_beat) begin
        if (odd) begin
          out_r <= fetch_r ? read_word[WIDTH-1:0] : fetched_r[WIDTH-1:0];
        end else begin
          out_r <= fetched_r[2*WIDTH-1:WIDTH];
        end
      end
    end

    yf_ram_sp #(
        .DEPTH(WORDS),
        .WIDTH(2 * WIDTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_req  (i_beat),
        .i_write(odd),
        .i_addr (address),
        .i_wdata({i_data, even_r}),
        .o_rdata(read_word)
    );

    assign o_data = out_r;

  end

  // ASSERTIONS
  // verilog_format: off
  a_beat_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_beat));
  // verilog_format: on

endmodule
