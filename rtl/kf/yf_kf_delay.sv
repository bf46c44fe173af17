// Fixed delay line of registers, with optional reset for control bits.
module yf_kf_delay #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned DEPTH = 1,
    parameter bit          RESET = 1'b0  // clear the stages in reset
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_data,
    output logic [WIDTH-1:0] o_data
);

  if (DEPTH == 0) begin : g_wire

    assign o_data = i_data;

    logic unused;
    assign unused = ^{i_clk, i_rst_n};

  end else begin : g_stages

    logic [WIDTH-1:0] stage_r[DEPTH];

    if (RESET) begin : g_reset
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          for (int k = 0; k < DEPTH; k++) begin
            stage_r[k] <= '0;
          end
        end else begin
          stage_r[0] <= i_data;
          for (int k = 1; k < DEPTH; k++) begin
            stage_r[k] <= stage_r[k-1];
          end
        end
      end
    end else begin : g_plain
      always_ff @(posedge i_clk) begin
        stage_r[0] <= i_data;
        for (int k = 1; k < DEPTH; k++) begin
          stage_r[k] <= stage_r[k-1];
        end
      end

      logic unused;
      assign unused = i_rst_n;
    end

    assign o_data = stage_r[DEPTH-1];

  end

endmodule
