// Kalman engine registers: counters, covariance capture, sticky flags and latency.
module yf_kf_regs
  import yf_pkg::*;
  import yf_kf_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  reg_req_t               i_reg,
    output logic      [31:0]       o_reg_rdata,
    input  logic                   i_done,            // a result was taken
    input  ch_t                    i_done_channel,
    input  logic      [ 5:0]       i_done_fail,
    input  logic                   i_done_isolation,
    input  logic      [ 4:0][31:0] i_done_diag,
    input  logic      [31:0]       i_done_latency,
    input  logic                   i_flags_valid,
    input  fp_flags_t              i_flags
);

  localparam logic [REG_ADDR_W-1:0] REG_UPDATES = 12'h000;
  localparam logic [REG_ADDR_W-1:0] REG_FAILS = 12'h004;
  localparam logic [REG_ADDR_W-1:0] REG_ISOLATIONS = 12'h008;
  localparam logic [REG_ADDR_W-1:0] REG_DIAG_CHANNEL = 12'h00C;
  localparam logic [REG_ADDR_W-1:0] REG_DIAG_FIRST = 12'h010;
  localparam logic [REG_ADDR_W-1:0] REG_FP_FLAGS = 12'h024;
  localparam logic [REG_ADDR_W-1:0] REG_MAX_LATENCY = 12'h028;
  localparam int unsigned DIAG_WORDS = 5;

  logic [          31:0]       updates_r;
  logic [          31:0]       fails_r;
  logic [          31:0]       isolations_r;
  ch_t                         diag_channel_r;
  logic [           4:0][31:0] diag_r;
  logic [           3:0]       fp_flags_r;  // invalid, division by zero, overflow, underflow
  logic [          31:0]       max_latency_r;
  logic [REG_ADDR_W-1:0]       addr;
  logic                        reg_write;
  logic [          31:0]       reg_value;
  logic [           3:0]       new_flags;

  assign addr = {i_reg.addr[REG_ADDR_W-1:2], 2'b00};
  assign reg_write = i_reg.req && i_reg.wr;
  assign new_flags = i_flags_valid ? {i_flags.underflow, i_flags.overflow, i_flags.div_zero, i_flags.invalid} : '0;

  // DONE INPUTS
  // A taken result is registered first, so the latency subtract and the
  // compare with the maximum fall in separate cycles.
  logic              done_r;
  ch_t               done_channel_r;
  logic [ 5:0]       done_fail_r;
  logic              done_isolation_r;
  logic [ 4:0][31:0] done_diag_r;
  logic [31:0]       done_latency_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
    end else begin
      done_r <= i_done;
    end
  end

  always_ff @(posedge i_clk) begin
    done_channel_r   <= i_done_channel;
    done_fail_r      <= i_done_fail;
    done_isolation_r <= i_done_isolation;
    done_diag_r      <= i_done_diag;
    done_latency_r   <= i_done_latency;
  end

  // The clear selects after the saturating add and never feeds it, because the write decode
  // arrives late from the register bus and missed the clock through the adder.
  function automatic logic [31:0] counter_next(logic [31:0] value, logic clear,
                                               logic [31:0] increment);
    logic [32:0] sum;
    logic [31:0] counted;
    sum     = {1'b0, value} + {1'b0, increment};
    counted = sum[32] ? '1 : sum[31:0];
    return clear ? increment : counted;
  endfunction

  // COUNTERS AND CAPTURE
  // These registers take their reset through a register of their own, because the reset port
  // with its hold buffers missed setup into their load in layout. No result and no register
  // request can reach them in the first cycle after reset, so the late release is not seen.
  logic regs_rst_n_r;

  always_ff @(posedge i_clk) begin
    regs_rst_n_r <= i_rst_n;
  end

  always_ff @(posedge i_clk) begin
    if (!regs_rst_n_r) begin
      updates_r      <= '0;
      fails_r        <= '0;
      isolations_r   <= '0;
      diag_channel_r <= '0;
      diag_r         <= '0;
      fp_flags_r     <= '0;
      max_latency_r  <= '0;
      o_reg_rdata    <= '0;
    end else begin
      updates_r <= counter_next(updates_r, reg_write && addr == REG_UPDATES, 32'(done_r));
      fails_r <= counter_next(
          fails_r, reg_write && addr == REG_FAILS, done_r ? 32'($countones(done_fail_r)) : '0
      );
      isolations_r <= counter_next(
          isolations_r, reg_write && addr == REG_ISOLATIONS, 32'(done_r && done_isolation_r)
      );

      if (reg_write && addr == REG_DIAG_CHANNEL) begin
        diag_channel_r <= i_reg.wdata[CH_W-1:0];
      end
      if (done_r && done_channel_r == diag_channel_r) begin
        diag_r <= done_diag_r;
      end

      if (reg_write && addr == REG_FP_FLAGS) begin
        fp_flags_r <= (fp_flags_r & ~i_reg.wdata[3:0]) | new_flags;
      end else begin
        fp_flags_r <= fp_flags_r | new_flags;
      end

      if (reg_write && addr == REG_MAX_LATENCY) begin
        max_latency_r <= done_r ? done_latency_r : '0;
      end else if (done_r && done_latency_r > max_latency_r) begin
        max_latency_r <= done_latency_r;
      end

      o_reg_rdata <= i_reg.req ? reg_value : '0;
    end
  end

  // READ MUX
  always_comb begin
    reg_value = '0;
    case (addr)
      REG_UPDATES:      reg_value = updates_r;
      REG_FAILS:        reg_value = fails_r;
      REG_ISOLATIONS:   reg_value = isolations_r;
      REG_DIAG_CHANNEL: reg_value = 32'(diag_channel_r);
      REG_FP_FLAGS:     reg_value = 32'(fp_flags_r);
      REG_MAX_LATENCY:  reg_value = max_latency_r;
      default: begin
        for (int k = 0; k < DIAG_WORDS; k++) begin
          if (addr == REG_DIAG_FIRST + REG_ADDR_W'(4 * k)) begin
            reg_value = diag_r[k];
          end
        end
      end
    endcase
  end

  logic unused;
  assign unused = ^{i_reg.addr[1:0], i_reg.wdata[31:4], i_flags.inexact};

endmodule
