// Behavioral model of a one-read one-write fakeregfile macro for four-state simulation.
module yf_fakeregfile_model #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned ADDR_WIDTH = 6
) (
    input  logic                  rclk,
    input  logic                  ren_in,
    input  logic [ADDR_WIDTH-1:0] raddr_in,
    output logic [     WIDTH-1:0] rdata_out,
    input  logic                  wclk,
    input  logic                  wen_in,
    input  logic [ADDR_WIDTH-1:0] waddr_in,
    input  logic [     WIDTH-1:0] wdata_in,
    input  logic [     WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] mem[DEPTH];  // never initialized, so unwritten words read as x

  // READ PORT
  // A read of the word written on the same edge returns the old word.
  always_ff @(posedge rclk) begin
    if (ren_in === 1'b1 && !$isunknown(raddr_in)) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

  // WRITE PORT
  always_ff @(posedge wclk) begin
    if (wen_in === 1'b1 && !$isunknown(waddr_in)) begin
      if ($isunknown(wmask_in)) begin
        mem[waddr_in] <= 'x;
      end else begin
        mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
      end
    end else if (wen_in !== 1'b0) begin
      for (int unsigned word = 0; word < DEPTH; word++) begin
        mem[word] <= 'x;
      end
    end
  end

endmodule
