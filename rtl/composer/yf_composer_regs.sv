// Composer counters on the register bus.
module yf_composer_regs
  import yf_pkg::*;
(
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  reg_req_t        i_reg,
    output logic     [31:0] o_reg_rdata,
    input  logic            i_item,
    input  logic            i_record,
    input  logic            i_saturated,
    input  logic            i_rec_wait,
    input  logic            i_aid_taken,
    input  logic     [ 2:0] i_aid_late,        // entries counted in this cycle
    input  logic            i_aid_recomposed,
    input  logic            i_aid_order,
    input  logic            i_aid_full,
    input  logic            i_aid_not_running
);

  localparam logic [11:0] REG_ITEMS = 12'h000;
  localparam logic [11:0] REG_RECORDS = 12'h004;
  localparam logic [11:0] REG_SATURATED = 12'h008;
  localparam logic [11:0] REG_REC_WAIT = 12'h00C;
  localparam logic [11:0] REG_AID_TAKEN = 12'h010;
  localparam logic [11:0] REG_AID_LATE = 12'h014;
  localparam logic [11:0] REG_AID_RECOMPOSED = 12'h018;
  localparam logic [11:0] REG_AID_ORDER = 12'h01C;
  localparam logic [11:0] REG_AID_FULL = 12'h020;
  localparam logic [11:0] REG_AID_NOT_RUNNING = 12'h024;

  logic [31:0] reg_value;
  logic [31:0] items_r;
  logic [31:0] records_r;
  logic [31:0] saturated_r;
  logic [31:0] rec_wait_r;
  logic [31:0] aid_taken_r;
  logic [31:0] aid_late_r;
  logic [31:0] aid_recomposed_r;
  logic [31:0] aid_order_r;
  logic [31:0] aid_full_r;
  logic [31:0] aid_not_running_r;

  // Any write clears a counter, whatever its data.
  logic unused_write_data;
  assign unused_write_data = ^i_reg.wdata;

  function automatic logic reg_write(logic [11:0] offset);
    return i_reg.req && i_reg.wr && i_reg.addr == offset;
  endfunction

  // The clear selects after the increment, as in the Kalman engine, where a write decode that
  // fed the add missed setup in layout.
  function automatic logic [31:0] counter_next(logic [31:0] value, logic clear, logic increment);
    logic [31:0] counted;
    counted = (increment && value != '1) ? value + 1'b1 : value;
    return clear ? 32'(increment) : counted;
  endfunction

  function automatic logic [31:0] counter_add(logic [31:0] value, logic clear, logic [2:0] amount);
    logic [32:0] counted;
    counted = 33'(value) + 33'(amount);
    if (clear) begin
      return 32'(amount);
    end
    return counted[32] ? '1 : counted[31:0];
  endfunction

  // COUNTERS
  // The counters take their reset through a register of their own, because the reset port with
  // its hold buffers missed setup into their clear in layout. No counted event can come in the
  // first cycle after reset, so the late release is not seen.
  logic counter_rst_n_r;

  always_ff @(posedge i_clk) begin
    counter_rst_n_r <= i_rst_n;
  end

  always_ff @(posedge i_clk) begin
    if (!counter_rst_n_r) begin
      items_r           <= '0;
      records_r         <= '0;
      saturated_r       <= '0;
      rec_wait_r        <= '0;
      aid_taken_r       <= '0;
      aid_late_r        <= '0;
      aid_recomposed_r  <= '0;
      aid_order_r       <= '0;
      aid_full_r        <= '0;
      aid_not_running_r <= '0;
    end else begin
      items_r <= counter_next(items_r, reg_write(REG_ITEMS), i_item);
      records_r <= counter_next(records_r, reg_write(REG_RECORDS), i_record);
      saturated_r <= counter_next(saturated_r, reg_write(REG_SATURATED), i_saturated);
      rec_wait_r <= counter_next(rec_wait_r, reg_write(REG_REC_WAIT), i_rec_wait);
      aid_taken_r <= counter_next(aid_taken_r, reg_write(REG_AID_TAKEN), i_aid_taken);
      aid_late_r <= counter_add(aid_late_r, reg_write(REG_AID_LATE), i_aid_late);
      aid_recomposed_r <= counter_next(
          aid_recomposed_r, reg_write(REG_AID_RECOMPOSED), i_aid_recomposed
      );
      aid_order_r <= counter_next(aid_order_r, reg_write(REG_AID_ORDER), i_aid_order);
      aid_full_r <= counter_next(aid_full_r, reg_write(REG_AID_FULL), i_aid_full);
      aid_not_running_r <= counter_next(
          aid_not_running_r, reg_write(REG_AID_NOT_RUNNING), i_aid_not_running
      );
    end
  end

  // READ
  always_comb begin
    case (i_reg.addr)
      REG_ITEMS:           reg_value = items_r;
      REG_RECORDS:         reg_value = records_r;
      REG_SATURATED:       reg_value = saturated_r;
      REG_REC_WAIT:        reg_value = rec_wait_r;
      REG_AID_TAKEN:       reg_value = aid_taken_r;
      REG_AID_LATE:        reg_value = aid_late_r;
      REG_AID_RECOMPOSED:  reg_value = aid_recomposed_r;
      REG_AID_ORDER:       reg_value = aid_order_r;
      REG_AID_FULL:        reg_value = aid_full_r;
      REG_AID_NOT_RUNNING: reg_value = aid_not_running_r;
      default:             reg_value = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_reg_rdata <= '0;
    end else begin
      o_reg_rdata <= i_reg.req ? reg_value : '0;
    end
  end

endmodule
