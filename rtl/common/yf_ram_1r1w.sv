// One-read one-write RAM wrapper on flops or tiled fakeregfile macros.
module yf_ram_1r1w
  import yf_ram_pkg::*;
#(
    parameter  int unsigned DEPTH      = 64,
    parameter  int unsigned WIDTH      = 32,
    localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_rd_en,
    input  logic [ADDR_WIDTH-1:0] i_rd_addr,
    output logic [     WIDTH-1:0] o_rd_data,
    input  logic                  i_wr_en,
    input  logic [ADDR_WIDTH-1:0] i_wr_addr,
    input  logic [     WIDTH-1:0] i_wr_data
);

  localparam bit USE_MACROS = DEPTH * WIDTH > FLOP_LIMIT_BITS;

  // o_rd_data holds the word of a read in the following cycle only, and is
  // undefined after a cycle without a read. A read of the word that is written
  // in the same cycle returns the old word. Users rely on nothing else.

  if (!USE_MACROS) begin : g_flops

    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem_r[i_wr_addr] <= i_wr_data;
      end
      rd_data_r <= (32'(i_rd_addr) < DEPTH) ? mem_r[i_rd_addr] : '0;
    end

`ifndef SYNTHESIS
    // Simulation shows x after a cycle without a read, as the macros do, so
    // that no user comes to rely on the flops holding their word.
    logic rd_en_r;

    always_ff @(posedge i_clk) begin
      rd_en_r <= i_rd_en;
    end

    assign o_rd_data = (rd_en_r === 1'b1) ? rd_data_r : 'x;
`else
    assign o_rd_data = rd_data_r;
`endif

  end else begin : g_macros

    // TILING
    localparam int unsigned SHAPE = rf_shape(DEPTH, WIDTH);
    localparam int unsigned MACRO_DEPTH = RF_DEPTH[SHAPE];
    localparam int unsigned MACRO_WIDTH = RF_WIDTH[SHAPE];
    localparam int unsigned MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned FULL_ADDR_WIDTH = ROW_WIDTH + MACRO_ADDR_WIDTH;
    localparam int unsigned PADDED_WIDTH = COLUMNS * MACRO_WIDTH;
    localparam int unsigned ROW_SLOTS = 2 ** ROW_WIDTH;  // rows padded to a power of two

    logic [FULL_ADDR_WIDTH-1:0] rd_full_addr;
    logic [FULL_ADDR_WIDTH-1:0] wr_full_addr;
    logic [      ROW_WIDTH-1:0] rd_row;
    logic [      ROW_WIDTH-1:0] rd_row_r;
    logic [      ROW_WIDTH-1:0] wr_row;
    logic [   PADDED_WIDTH-1:0] padded_wr_data;
    logic [   PADDED_WIDTH-1:0] row_rd_data    [ROW_SLOTS];

    always_comb begin
      rd_full_addr = '0;
      rd_full_addr[ADDR_WIDTH-1:0] = i_rd_addr;
      wr_full_addr = '0;
      wr_full_addr[ADDR_WIDTH-1:0] = i_wr_addr;
      padded_wr_data = '0;
      padded_wr_data[WIDTH-1:0] = i_wr_data;
    end

    assign rd_row = rd_full_addr[FULL_ADDR_WIDTH-1-:ROW_WIDTH];
    assign wr_row = wr_full_addr[FULL_ADDR_WIDTH-1-:ROW_WIDTH];

    always_ff @(posedge i_clk) begin
      rd_row_r <= rd_row;
    end

    assign o_rd_data = row_rd_data[rd_row_r][WIDTH-1:0];

    for (genvar r = ROWS; r < ROW_SLOTS; r++) begin : g_no_row
      assign row_rd_data[r] = '0;
    end

    // MACROS
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic rd_select;
      logic wr_select;
      assign rd_select = i_rd_en && (rd_row == ROW_WIDTH'(r));
      assign wr_select = i_wr_en && (wr_row == ROW_WIDTH'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        fakeregfile_64x64 u_macro (
            .rclk(i_clk),
            .ren_in(rd_select),
            .raddr_in(rd_full_addr[MACRO_ADDR_WIDTH-1:0]),
            .rdata_out(row_rd_data[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk(i_clk),
            .wen_in(wr_select),
            .waddr_in(wr_full_addr[MACRO_ADDR_WIDTH-1:0]),
            .wdata_in(padded_wr_data[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in({MACRO_WIDTH{1'b1}})
        );
      end
    end

  end

  // ASSERTIONS
  // verilog_format: off
  a_enables_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_rd_en, i_wr_en}));

  a_rd_addr_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> !$isunknown(i_rd_addr));

  a_wr_addr_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> !$isunknown(i_wr_addr));

  a_rd_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> 32'(i_rd_addr) < DEPTH);

  a_wr_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> 32'(i_wr_addr) < DEPTH);

  c_same_word :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en && i_wr_en && i_rd_addr == i_wr_addr);
  // verilog_format: on

endmodule
