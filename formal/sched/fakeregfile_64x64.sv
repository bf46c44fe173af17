// Proof model of the fakeregfile_64x64 macro, whose read data is free in a cycle after no read.
module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] mem_r[64];
  logic [63:0] read_r;
  logic        read_valid_r;

  (* anyseq *) logic [63:0] junk;

  always_ff @(posedge rclk) begin
    read_valid_r <= ren_in;
    if (ren_in) begin
      read_r <= mem_r[raddr_in];
    end
  end

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_r[waddr_in] <= (mem_r[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  assign rdata_out = read_valid_r ? read_r : junk;

endmodule
