// Parameter RAM of the loop unit, with its write registered ahead of the macros.
module yf_loop_prm_ram #(
    parameter  int unsigned DEPTH      = 4096,
    parameter  int unsigned WIDTH      = 32,
    localparam int unsigned ADDR_WIDTH = $clog2(DEPTH)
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

  // WRITE REGISTER
  // Every data bit of the parameter port fans out to every macro, and on the port's own timing
  // the hold buffers in front of those pins left slew violations. The write is registered first,
  // and a read in the cycle of the delayed write takes the registered word instead of the RAM's.
  logic                  wr_en_r;
  logic [ADDR_WIDTH-1:0] wr_addr_r;
  logic [     WIDTH-1:0] wr_data_r;
  logic                  forward_r;
  logic [     WIDTH-1:0] forward_data_r;
  logic [     WIDTH-1:0] ram_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_en_r <= 1'b0;
    end else begin
      wr_en_r <= i_wr_en;
    end
    wr_addr_r <= i_wr_addr;
    wr_data_r <= i_wr_data;
  end

  always_ff @(posedge i_clk) begin
    forward_r      <= i_rd_en && wr_en_r && wr_addr_r == i_rd_addr;
    forward_data_r <= wr_data_r;
  end

  // RAM
  yf_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(i_rd_en),
      .i_rd_addr(i_rd_addr),
      .o_rd_data(ram_data),
      .i_wr_en(wr_en_r),
      .i_wr_addr(wr_addr_r),
      .i_wr_data(wr_data_r)
  );

  assign o_rd_data = forward_r ? forward_data_r : ram_data;

endmodule
