// Compare, select, absolute value, conversions and loads, padded to the FMA latency.
module yf_kf_misc
  import yf_kf_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    input  opcode_e          i_op,
    input  logic      [31:0] i_a,
    input  logic      [31:0] i_b,
    input  logic      [31:0] i_c,
    input  logic      [31:0] i_imm,
    input  logic      [31:0] i_load_data,  // one cycle after i_valid
    output logic             o_valid,
    output logic      [31:0] o_result,
    output fp_flags_t        o_flags
);

  localparam int unsigned I2F_LATENCY = 6;
  localparam int unsigned F2I_LATENCY = 4;
  localparam int unsigned JOIN = I2F_LATENCY;  // stage where the paths meet
  localparam int unsigned TAIL = FMA_LATENCY - JOIN - 1;

  typedef enum logic [1:0] {
    PATH_FAST = 2'd0,
    PATH_I2F  = 2'd1,
    PATH_F2I  = 2'd2
  } path_e;

  // QUIET COMPARE
  logic a_nan;
  logic b_nan;
  logic both_zero;
  logic mag_less;
  logic equal;
  logic less;

  assign a_nan     = i_a[30:23] == '1 && i_a[22:0] != '0;
  assign b_nan     = i_b[30:23] == '1 && i_b[22:0] != '0;
  assign both_zero = i_a[30:0] == '0 && i_b[30:0] == '0;
  assign mag_less  = i_a[30:0] < i_b[30:0];
  assign equal     = i_a == i_b || both_zero;

  always_comb begin
    if (both_zero) begin
      less = 1'b0;
    end else if (i_a[31] != i_b[31]) begin
      less = i_a[31];
    end else if (i_a[31]) begin
      less = !mag_less && i_a[30:0] != i_b[30:0];
    end else begin
      less = mag_less;
    end
  end

  // FAST PATH, FIRST STAGE
  logic        valid_1_r;
  logic [31:0] value_1_r;
  logic        load_1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_1_r <= 1'b0;
    end else begin
      valid_1_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    load_1_r <= i_op == OP_LD;
    case (i_op)
      OP_CLE:  value_1_r <= (!a_nan && !b_nan && (less || equal)) ? FLOAT_ONE : '0;
      OP_CLT:  value_1_r <= (!a_nan && !b_nan && less) ? FLOAT_ONE : '0;
      OP_SEL:  value_1_r <= (i_a != '0) ? i_b : i_c;
      OP_ABS:  value_1_r <= a_nan ? CANONICAL_NAN : {1'b0, i_a[30:0]};
      default: value_1_r <= i_imm;
    endcase
  end

  // FAST PATH, LOAD DATA
  logic [31:0] fast_2_r;
  logic [31:0] fast_joined;

  always_ff @(posedge i_clk) begin
    fast_2_r <= load_1_r ? i_load_data : value_1_r;
  end

  yf_kf_delay #(
      .WIDTH(32),
      .DEPTH(JOIN - 2)
  ) u_fast_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (fast_2_r),
      .o_data (fast_joined)
  );

  // CONVERSIONS
  logic      [31:0] i2f_result;
  logic             i2f_inexact;
  logic             i2f_valid;
  logic             i2f_tag;
  logic      [31:0] f2i_result;
  fp_flags_t        f2i_flags;
  logic      [31:0] f2i_joined;
  fp_flags_t        f2i_flags_joined;

  yf_kf_i2f #(
      .WIDTH(32),
      .TAG_W(1)
  ) u_i2f (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid && i_op == OP_I2F),
      .i_value(i_a),
      .i_tag(1'b0),
      .o_valid(i2f_valid),
      .o_result(i2f_result),
      .o_inexact(i2f_inexact),
      .o_tag(i2f_tag)
  );

  yf_kf_f2i u_f2i (
      .i_clk(i_clk),
      .i_value(i_a),
      .o_result(f2i_result),
      .o_flags(f2i_flags)
  );

  yf_kf_delay #(
      .WIDTH(32 + $bits(fp_flags_t)),
      .DEPTH(JOIN - F2I_LATENCY)
  ) u_f2i_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data ({f2i_result, f2i_flags}),
      .o_data ({f2i_joined, f2i_flags_joined})
  );

  // PATH SELECT
  path_e       path_joined;
  logic  [1:0] path_bits;
  logic        valid_joined;
  path_e       path_in;

  always_comb begin
    case (i_op)
      OP_I2F:  path_in = PATH_I2F;
      OP_F2I:  path_in = PATH_F2I;
      default: path_in = PATH_FAST;
    endcase
  end

  yf_kf_delay #(
      .WIDTH($bits(path_e)),
      .DEPTH(JOIN)
  ) u_path_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (path_in),
      .o_data (path_bits)
  );

  assign path_joined = path_e'(path_bits);

  yf_kf_delay #(
      .WIDTH(1),
      .DEPTH(JOIN - 1),
      .RESET(1'b1)
  ) u_valid_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (valid_1_r),
      .o_data (valid_joined)
  );

  // JOIN AND PAD
  logic             valid_join_r;
  logic      [31:0] result_join_r;
  fp_flags_t        flags_join_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_join_r <= 1'b0;
    end else begin
      valid_join_r <= valid_joined;
    end
  end

  always_ff @(posedge i_clk) begin
    flags_join_r <= '0;
    case (path_joined)
      PATH_I2F: begin
        result_join_r        <= i2f_result;
        flags_join_r.inexact <= i2f_inexact;
      end
      PATH_F2I: begin
        result_join_r <= f2i_joined;
        flags_join_r  <= f2i_flags_joined;
      end
      default: begin
        result_join_r <= fast_joined;
      end
    endcase
  end

  yf_kf_delay #(
      .WIDTH(1),
      .DEPTH(TAIL),
      .RESET(1'b1)
  ) u_valid_tail (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (valid_join_r),
      .o_data (o_valid)
  );

  yf_kf_delay #(
      .WIDTH(32 + $bits(fp_flags_t)),
      .DEPTH(TAIL)
  ) u_result_tail (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data ({result_join_r, flags_join_r}),
      .o_data ({o_result, o_flags})
  );

  logic unused;
  assign unused = i2f_tag;

  // ASSERTIONS
`ifndef FORMAL
  a_i2f_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i2f_valid |-> path_joined == PATH_I2F);
`endif

endmodule
