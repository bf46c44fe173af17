// Power filters and the C/N0 estimate from the prompt and noise-correlator powers.
module yf_loop_cn0
  import yf_loop_tables_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    input  logic        [31:0] i_pp,            // prompt power at shift i_shift
    input  logic        [31:0] i_pn,            // noise power
    input  logic signed [ 6:0] i_shift,
    input  logic        [31:0] i_sp,
    input  logic        [31:0] i_sn,
    input  logic signed [ 7:0] i_se,
    input  logic               i_fresh,         // first update after a reload
    input  logic        [ 3:0] i_filter_shift,
    input  logic signed [15:0] i_offset,
    output logic               o_valid,
    output logic        [31:0] o_sp,
    output logic        [31:0] o_sn,
    output logic signed [ 7:0] o_se,
    output logic        [15:0] o_cn0
);

  localparam int unsigned STAGES = 13;
  localparam logic signed [15:0] DB_PER_LOG = 16'sd19266;

  logic valid_r[STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < STAGES; s++) begin
        valid_r[s] <= 1'b0;
      end
    end else begin
      valid_r[0] <= i_valid;
      for (int s = 1; s < STAGES; s++) begin
        valid_r[s] <= valid_r[s-1];
      end
    end
  end

  // SCALE DIFFERENCE
  logic [31:0] pp_1, pn_1, sp_1, sn_1;
  logic signed [8:0] delta_1;
  logic signed [7:0] se_1, shift_1;
  logic               fresh_1;
  logic        [ 3:0] filter_shift_1;
  logic signed [15:0] offset_1;

  always_ff @(posedge i_clk) begin
    pp_1           <= i_pp;
    pn_1           <= i_pn;
    sp_1           <= i_sp;
    sn_1           <= i_sn;
    delta_1        <= 9'(i_shift) - 9'(i_se);
    se_1           <= i_se;
    shift_1        <= 8'(i_shift);
    fresh_1        <= i_fresh;
    filter_shift_1 <= i_filter_shift;
    offset_1       <= i_offset;
  end

  // COMMON SCALE
  // The weaker side is shifted down, so no value ever overflows.
  function automatic logic [31:0] shift_down(logic [31:0] value, logic [8:0] amount);
    return (amount >= 9'd32) ? '0 : value >> amount[4:0];
  endfunction

  logic [8:0] down_new, down_old;
  logic [31:0] pp_2, pn_2, sp_2, sn_2;
  logic signed [ 7:0] se_2;
  logic               fresh_2;
  logic        [ 3:0] filter_shift_2;
  logic signed [15:0] offset_2;

  assign down_new = (fresh_1 || delta_1 < 0) ? '0 : 9'(delta_1 <<< 1);
  assign down_old = (fresh_1 || delta_1 >= 0) ? '0 : 9'(-(delta_1 <<< 1));

  always_ff @(posedge i_clk) begin
    pp_2           <= shift_down(pp_1, down_new);
    pn_2           <= shift_down(pn_1, down_new);
    sp_2           <= shift_down(sp_1, down_old);
    sn_2           <= shift_down(sn_1, down_old);
    se_2           <= (fresh_1 || delta_1 < 0) ? shift_1 : se_1;
    fresh_2        <= fresh_1;
    filter_shift_2 <= filter_shift_1;
    offset_2       <= offset_1;
  end

  // FILTER DIFFERENCES
  logic signed [32:0] dp_3, dn_3;
  logic [31:0] pp_3, pn_3, sp_3, sn_3;
  logic signed [ 7:0] se_3;
  logic               fresh_3;
  logic        [ 3:0] filter_shift_3;
  logic signed [15:0] offset_3;

  always_ff @(posedge i_clk) begin
    dp_3           <= $signed({1'b0, pp_2}) - $signed({1'b0, sp_2});
    dn_3           <= $signed({1'b0, pn_2}) - $signed({1'b0, sn_2});
    pp_3           <= pp_2;
    pn_3           <= pn_2;
    sp_3           <= sp_2;
    sn_3           <= sn_2;
    se_3           <= se_2;
    fresh_3        <= fresh_2;
    filter_shift_3 <= filter_shift_2;
    offset_3       <= offset_2;
  end

  // FILTERED POWERS
  logic [31:0] sp_f, sn_f;
  logic signed [ 7:0] se_f;
  logic signed [15:0] offset_f;

  always_ff @(posedge i_clk) begin
    sp_f     <= fresh_3 ? pp_3 : 32'($signed({1'b0, sp_3}) + (dp_3 >>> filter_shift_3));
    sn_f     <= fresh_3 ? pn_3 : 32'($signed({1'b0, sn_3}) + (dn_3 >>> filter_shift_3));
    se_f     <= se_3;
    offset_f <= offset_3;
  end

  // RENORMALIZATION
  logic [31:0] sp_4, sn_4;
  logic signed [ 7:0] se_4;
  logic signed [15:0] offset_4;

  always_ff @(posedge i_clk) begin
    if ((sp_f[31:29] | sn_f[31:29]) == 3'b0 && se_f < 8'sd27) begin
      sp_4 <= sp_f << 2;
      sn_4 <= sn_f << 2;
      se_4 <= se_f + 8'sd1;
    end else begin
      sp_4 <= sp_f;
      sn_4 <= sn_f;
      se_4 <= se_f;
    end
    offset_4 <= offset_f;
  end

  // EXCESS POWER
  logic [31:0] excess_5;
  logic        above_5;
  logic        noise_zero_5;
  logic [31:0] sp_5, sn_5;
  logic signed [ 7:0] se_5;
  logic signed [15:0] offset_5;

  always_ff @(posedge i_clk) begin
    excess_5     <= sp_4 - sn_4;
    above_5      <= sp_4 > sn_4;
    noise_zero_5 <= sn_4 == '0;
    sp_5         <= sp_4;
    sn_5         <= sn_4;
    se_5         <= se_4;
    offset_5     <= offset_4;
  end

  // LEADING ONES
  function automatic logic [4:0] leading_one(logic [31:0] value);
    logic [4:0] index = '0;
    for (int b = 0; b < 32; b++) begin
      if (value[b]) index = 5'(b);
    end
    return index;
  endfunction

  logic [4:0] lead_excess_6, lead_noise_6;
  logic [31:0] excess_6;
  logic above_6, noise_zero_6;
  logic [31:0] sp_6, sn_6;
  logic signed [ 7:0] se_6;
  logic signed [15:0] offset_6;

  always_ff @(posedge i_clk) begin
    lead_excess_6 <= leading_one(excess_5);
    lead_noise_6  <= leading_one(sn_5);
    excess_6      <= excess_5;
    above_6       <= above_5;
    noise_zero_6  <= noise_zero_5;
    sp_6          <= sp_5;
    sn_6          <= sn_5;
    se_6          <= se_5;
    offset_6      <= offset_5;
  end

  // LOGARITHMS
  logic [5:0] excess_fraction, noise_fraction;
  assign excess_fraction = 6'((excess_6 << (5'd31 - lead_excess_6)) >> 25);
  assign noise_fraction  = 6'((sn_6 << (5'd31 - lead_noise_6)) >> 25);

  logic [14:0] log_excess_7, log_noise_7;
  logic above_7, noise_zero_7;
  logic [31:0] sp_7, sn_7;
  logic signed [ 7:0] se_7;
  logic signed [15:0] offset_7;

  always_ff @(posedge i_clk) begin
    log_excess_7 <= {lead_excess_6, log2_fraction(excess_fraction)};
    log_noise_7  <= {lead_noise_6, log2_fraction(noise_fraction)};
    above_7      <= above_6;
    noise_zero_7 <= noise_zero_6;
    sp_7         <= sp_6;
    sn_7         <= sn_6;
    se_7         <= se_6;
    offset_7     <= offset_6;
  end

  // LOG RATIO
  logic signed [16:0] log_ratio_8;
  logic above_8, noise_zero_8;
  logic [31:0] sp_8, sn_8;
  logic signed [ 7:0] se_8;
  logic signed [15:0] offset_8;

  always_ff @(posedge i_clk) begin
    log_ratio_8  <= $signed({2'b0, log_excess_7}) - $signed({2'b0, log_noise_7});
    above_8      <= above_7;
    noise_zero_8 <= noise_zero_7;
    sp_8         <= sp_7;
    sn_8         <= sn_7;
    se_8         <= se_7;
    offset_8     <= offset_7;
  end

  // DECIBELS
  logic signed [32:0] product_9;
  logic above_9, noise_zero_9;
  logic [31:0] sp_9, sn_9;
  logic signed [ 7:0] se_9;
  logic signed [15:0] offset_9;

  always_ff @(posedge i_clk) begin
    product_9    <= log_ratio_8 * DB_PER_LOG;
    above_9      <= above_8;
    noise_zero_9 <= noise_zero_8;
    sp_9         <= sp_8;
    sn_9         <= sn_8;
    se_9         <= se_8;
    offset_9     <= offset_8;
  end

  logic signed [17:0] ratio_db_10;
  logic above_10, noise_zero_10;
  logic [31:0] sp_10, sn_10;
  logic signed [ 7:0] se_10;
  logic signed [15:0] offset_10;

  always_ff @(posedge i_clk) begin
    ratio_db_10   <= 18'((product_9 + 33'sd32768) >>> 16);
    above_10      <= above_9;
    noise_zero_10 <= noise_zero_9;
    sp_10         <= sp_9;
    sn_10         <= sn_9;
    se_10         <= se_9;
    offset_10     <= offset_9;
  end

  logic signed [18:0] cn0_11;
  logic above_11, noise_zero_11;
  logic [31:0] sp_11, sn_11;
  logic signed [7:0] se_11;

  always_ff @(posedge i_clk) begin
    cn0_11        <= 19'(ratio_db_10) + 19'(offset_10);
    above_11      <= above_10;
    noise_zero_11 <= noise_zero_10;
    sp_11         <= sp_10;
    sn_11         <= sn_10;
    se_11         <= se_10;
  end

  // CLAMP
  always_ff @(posedge i_clk) begin
    o_sp <= sp_11;
    o_sn <= sn_11;
    o_se <= se_11;
    if (!above_11) begin
      o_cn0 <= '0;
    end else if (noise_zero_11) begin
      o_cn0 <= 16'hFFFF;
    end else if (cn0_11 < 0) begin
      o_cn0 <= '0;
    end else if (cn0_11 > 19'sd65535) begin
      o_cn0 <= 16'hFFFF;
    end else begin
      o_cn0 <= 16'(cn0_11);
    end
  end

  assign o_valid = valid_r[STAGES-1];

  // ASSERTIONS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid));

endmodule
