// Single-port RAM wrapper on flops or tiled fakeram macros.
module yf_ram_sp
  import yf_ram_pkg::*;
#(
    parameter  int unsigned DEPTH      = 64,
    parameter  int unsigned WIDTH      = 32,
    localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_req,
    input  logic                  i_write,
    input  logic [ADDR_WIDTH-1:0] i_addr,
    input  logic [     WIDTH-1:0] i_wdata,
    output logic [     WIDTH-1:0] o_rdata
);

  localparam bit USE_MACROS = DEPTH * WIDTH > FLOP_LIMIT_BITS;

  // o_rdata holds the word of a read request in the following cycle only.
  // After a write or an idle cycle it is undefined.

  if (!USE_MACROS) begin : g_flops

    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_req && i_write) begin
        mem_r[i_addr] <= i_wdata;
      end
      rdata_r <= (32'(i_addr) < DEPTH) ? mem_r[i_addr] : '0;
    end

`ifndef SYNTHESIS
    // Simulation shows x after a write or an idle cycle, as the macros do, so
    // that no user comes to rely on the flops holding their word.
    logic read_r;

    always_ff @(posedge i_clk) begin
      read_r <= i_req && !i_write;
    end

    assign o_rdata = (read_r === 1'b1) ? rdata_r : 'x;
`else
    assign o_rdata = rdata_r;
`endif

  end else begin : g_macros

    // TILING
    localparam int unsigned SHAPE = sp_shape(DEPTH, WIDTH);
    localparam int unsigned MACRO_DEPTH = SP_DEPTH[SHAPE];
    localparam int unsigned MACRO_WIDTH = SP_WIDTH[SHAPE];
    localparam int unsigned MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned FULL_ADDR_WIDTH = ROW_WIDTH + MACRO_ADDR_WIDTH;
    localparam int unsigned PADDED_WIDTH = COLUMNS * MACRO_WIDTH;
    localparam int unsigned ROW_SLOTS = 2 ** ROW_WIDTH;  // rows padded to a power of two

    logic [ FULL_ADDR_WIDTH-1:0] full_addr;
    logic [       ROW_WIDTH-1:0] row;
    logic [       ROW_WIDTH-1:0] row_r;
    logic [MACRO_ADDR_WIDTH-1:0] macro_addr;
    logic [    PADDED_WIDTH-1:0] padded_wdata;
    logic [    PADDED_WIDTH-1:0] row_rdata    [ROW_SLOTS];

    always_comb begin
      full_addr = '0;
      full_addr[ADDR_WIDTH-1:0] = i_addr;
      padded_wdata = '0;
      padded_wdata[WIDTH-1:0] = i_wdata;
    end

    assign row = full_addr[FULL_ADDR_WIDTH-1-:ROW_WIDTH];
    assign macro_addr = full_addr[MACRO_ADDR_WIDTH-1:0];

    always_ff @(posedge i_clk) begin
      row_r <= row;
    end

    assign o_rdata = row_rdata[row_r][WIDTH-1:0];

    for (genvar r = ROWS; r < ROW_SLOTS; r++) begin : g_no_row
      assign row_rdata[r] = '0;
    end

    // MACROS
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic select;
      assign select = i_req && (row == ROW_WIDTH'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (SHAPE == SP_256X32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk(i_clk),
              .ce_in(select),
              .we_in(i_write),
              .addr_in(macro_addr),
              .wd_in(padded_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (SHAPE == SP_128X64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk(i_clk),
              .ce_in(select),
              .we_in(i_write),
              .addr_in(macro_addr),
              .wd_in(padded_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk(i_clk),
              .ce_in(select),
              .we_in(i_write),
              .addr_in(macro_addr),
              .wd_in(padded_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

  end

  // ASSERTIONS
  // verilog_format: off
  a_req_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_req));

  a_access_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req |-> !$isunknown({i_write, i_addr}));

  a_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req |-> 32'(i_addr) < DEPTH);
  // verilog_format: on

endmodule
