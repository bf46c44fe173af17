// Rotation (cos, sin) of a notch frequency in Q14, three cycles after the frequency is presented.
module yf_cond_rotation
  import yf_cond_trig_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,  // for the assertions only
    input  logic        [12:0] i_freq_top,  // frequency bits [31:19]
    output logic signed [15:0] o_rot_i,
    output logic signed [15:0] o_rot_q
);

  localparam int unsigned TRIG_W = 15;  // table entries, 2^14 is one
  localparam int unsigned EIGHTH = 512;

  typedef logic signed [15:0] operand_t;

  // OCTANT
  // The index rounds bits [31:20] by bit 19. The mirror 1024 - j of the index
  // j within its quadrant is ~top + 1 - round, formed beside it. The octant is
  // chosen here, a cycle ahead of the table, so that the table read has a
  // cycle of its own.
  logic [11:0] index;
  logic [ 9:0] mirror;
  logic        past_eighth;
  logic [ 9:0] octant_r;
  logic [ 1:0] quadrant_1_r;
  logic        swap_1_r;

  assign index       = i_freq_top[12:1] + 12'(i_freq_top[0]);
  assign mirror      = ~i_freq_top[10:1] + 10'(!i_freq_top[0]);
  assign past_eighth = 32'(index[9:0]) > EIGHTH;

  always_ff @(posedge i_clk) begin
    octant_r     <= past_eighth ? mirror : index[9:0];
    quadrant_1_r <= index[11:10];
    swap_1_r     <= past_eighth;
  end

  // TABLE READ
  // Past the eighth wave, sin and cos swap and the table is read at the mirror.
  logic [       1:0] quadrant_r;
  logic              swap_r;
  logic [TRIG_W-1:0] sine_r;
  logic [TRIG_W-1:0] cosine_r;

  always_ff @(posedge i_clk) begin
    quadrant_r <= quadrant_1_r;
    swap_r     <= swap_1_r;
    sine_r     <= octant_sine(octant_r);
    cosine_r   <= octant_cosine(octant_r);
  end

  // QUADRANT
  operand_t sine;
  operand_t cosine;

  assign sine   = swap_r ? operand_t'(cosine_r) : operand_t'(sine_r);
  assign cosine = swap_r ? operand_t'(sine_r) : operand_t'(cosine_r);

  always_ff @(posedge i_clk) begin
    case (quadrant_r)
      2'd0: begin
        o_rot_i <= cosine;
        o_rot_q <= sine;
      end
      2'd1: begin
        o_rot_i <= -sine;
        o_rot_q <= cosine;
      end
      2'd2: begin
        o_rot_i <= -cosine;
        o_rot_q <= -sine;
      end
      default: begin
        o_rot_i <= sine;
        o_rot_q <= -cosine;
      end
    endcase
  end

  // ASSERTIONS
  a_octant_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(octant_r) <= EIGHTH);

  a_unit_magnitude :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(o_rot_i) * 32'(o_rot_i) + 32'(o_rot_q) * 32'(o_rot_q) <= 32'sd268435456);

endmodule
