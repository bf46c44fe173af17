// Behavioral model of a one-port fakeram macro for four-state simulation.
module yf_fakeram_model #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned ADDR_WIDTH = 8
) (
    input  logic                  clk,
    input  logic                  ce_in,
    input  logic                  we_in,
    input  logic [ADDR_WIDTH-1:0] addr_in,
    input  logic [     WIDTH-1:0] wd_in,
    output logic [     WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];  // never initialized, so unwritten words read as x

  // ACCESS
  // Read data is x after a write, an idle cycle or an unknown control, so a
  // user that relies on anything but a plain read fails in simulation.
  always_ff @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0 && !$isunknown(addr_in)) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end

    if (ce_in === 1'b1 && we_in === 1'b1 && !$isunknown(addr_in)) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      for (int unsigned word = 0; word < DEPTH; word++) begin
        mem[word] <= 'x;
      end
    end
  end

endmodule
