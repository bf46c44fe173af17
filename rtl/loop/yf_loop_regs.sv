// Loop-unit registers: event enable and counters.
module yf_loop_regs
  import yf_pkg::*;
(
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  reg_req_t        i_reg,
    output logic     [31:0] o_reg_rdata,
    input  logic            i_request,
    input  logic            i_lock_event,
    input  logic            i_false_lock,
    input  logic            i_reload,
    output logic            o_events_en
);

  localparam logic [11:0] R_EVENTS = 12'h000;
  localparam logic [11:0] R_REQUESTS = 12'h004;
  localparam logic [11:0] R_LOCK_EVENTS = 12'h008;
  localparam logic [11:0] R_FALSE_LOCKS = 12'h00C;
  localparam logic [11:0] R_RELOADS = 12'h010;

  logic [31:0] requests_r, lock_events_r, false_locks_r, reloads_r;
  logic write;

  assign write = i_reg.req && i_reg.wr;

  // A count in the cycle of a clearing write is kept.
  function automatic logic [31:0] count_step(logic [31:0] count, logic clear, logic increment);
    if (clear) return {31'b0, increment};
    if (increment && count != '1) return count + 1'b1;
    return count;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_events_en   <= 1'b1;
      requests_r    <= '0;
      lock_events_r <= '0;
      false_locks_r <= '0;
      reloads_r     <= '0;
      o_reg_rdata   <= '0;
    end else begin
      if (write && i_reg.addr == R_EVENTS) begin
        o_events_en <= i_reg.wdata[0];
      end
      requests_r <= count_step(requests_r, write && i_reg.addr == R_REQUESTS, i_request);
      lock_events_r <= count_step(
          lock_events_r, write && i_reg.addr == R_LOCK_EVENTS, i_lock_event
      );
      false_locks_r <= count_step(
          false_locks_r, write && i_reg.addr == R_FALSE_LOCKS, i_false_lock
      );
      reloads_r <= count_step(reloads_r, write && i_reg.addr == R_RELOADS, i_reload);
      o_reg_rdata <= '0;
      if (i_reg.req) begin
        case (i_reg.addr)
          R_EVENTS:      o_reg_rdata <= {31'b0, o_events_en};
          R_REQUESTS:    o_reg_rdata <= requests_r;
          R_LOCK_EVENTS: o_reg_rdata <= lock_events_r;
          R_FALSE_LOCKS: o_reg_rdata <= false_locks_r;
          R_RELOADS:     o_reg_rdata <= reloads_r;
          default:       o_reg_rdata <= '0;
        endcase
      end
    end
  end

  // ASSERTIONS
  a_request_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_reg.req));

  a_rdata_idle_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_reg.req |=> o_reg_rdata == '0);

endmodule
