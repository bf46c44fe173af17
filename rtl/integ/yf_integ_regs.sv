// Extended integration counters on the register bus.
module yf_integ_regs
  import yf_pkg::*;
  import yf_integ_pkg::*;
(
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  reg_req_t        i_reg,
    output logic     [31:0] o_reg_rdata,
    input  logic            i_dump,
    input  logic            i_update,
    input  logic            i_record,
    input  logic            i_sum_sat,
    input  logic            i_dump_wait,
    input  logic            i_record_wait
);

  logic [31:0] dumps_r;
  logic [31:0] updates_r;
  logic [31:0] records_r;
  logic [31:0] sum_sat_r;
  logic [31:0] dump_waits_r;
  logic [31:0] record_waits_r;
  logic [31:0] rdata;

  // A count in the cycle of a clearing write is kept.
  function automatic logic [31:0] count_step(logic [31:0] count, logic clear, logic step);
    if (clear) return {31'b0, step};
    return (step && count != '1) ? count + 1'b1 : count;
  endfunction

  // Any write clears a counter, whatever its data.
  logic unused_write_data;
  assign unused_write_data = ^i_reg.wdata;

  function automatic logic reg_write(logic [11:0] offset);
    return i_reg.req && i_reg.wr && i_reg.addr == offset;
  endfunction

  // COUNTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dumps_r        <= '0;
      updates_r      <= '0;
      records_r      <= '0;
      sum_sat_r      <= '0;
      dump_waits_r   <= '0;
      record_waits_r <= '0;
    end else begin
      dumps_r        <= count_step(dumps_r, reg_write(REG_DUMPS), i_dump);
      updates_r      <= count_step(updates_r, reg_write(REG_UPDATES), i_update);
      records_r      <= count_step(records_r, reg_write(REG_RAW_RECORDS), i_record);
      sum_sat_r      <= count_step(sum_sat_r, reg_write(REG_SUM_SAT), i_sum_sat);
      dump_waits_r   <= count_step(dump_waits_r, reg_write(REG_DUMP_WAITS), i_dump_wait);
      record_waits_r <= count_step(record_waits_r, reg_write(REG_RECORD_WAITS), i_record_wait);
    end
  end

  // READ
  always_comb begin
    case (i_reg.addr)
      REG_DUMPS:        rdata = dumps_r;
      REG_UPDATES:      rdata = updates_r;
      REG_RAW_RECORDS:  rdata = records_r;
      REG_SUM_SAT:      rdata = sum_sat_r;
      REG_DUMP_WAITS:   rdata = dump_waits_r;
      REG_RECORD_WAITS: rdata = record_waits_r;
      default:          rdata = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_reg_rdata <= '0;
    end else begin
      o_reg_rdata <= i_reg.req ? rdata : '0;
    end
  end

endmodule
