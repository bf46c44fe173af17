// Rotation (cos, sin) of a notch frequency in Q14, three cycles after the frequency is presented.
module yf_cond_rotation
  import yf_cond_trig_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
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
  // The table is read in four blocks of 128 entries, and the next stage picks the
  // block, because a read of all 513 entries in one cycle missed the clock in
  // whole-block synthesis. Entry 512, where sine and cosine meet, is a constant.
  localparam int unsigned BLOCKS = 4;
  localparam int unsigned BLOCK_W = 7;  // index bits within a block
  localparam logic [TRIG_W-1:0] EIGHTH_SINE = octant_sine(10'(EIGHTH));
  localparam logic [TRIG_W-1:0] EIGHTH_COSINE = octant_cosine(10'(EIGHTH));

  logic [       1:0] quadrant_r;
  logic              swap_r;
  logic [       2:0] block_r;  // octant bits [9:7]
  logic [TRIG_W-1:0] block_sine_r                  [BLOCKS];
  logic [TRIG_W-1:0] block_cosine_r                [BLOCKS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      block_r <= '0;
    end else begin
      block_r <= octant_r[9:BLOCK_W];
    end
  end

  always_ff @(posedge i_clk) begin
    quadrant_r <= quadrant_1_r;
    swap_r     <= swap_1_r;
    for (int block = 0; block < BLOCKS; block++) begin
      block_sine_r[block]   <= octant_sine({1'b0, 2'(block), octant_r[BLOCK_W-1:0]});
      block_cosine_r[block] <= octant_cosine({1'b0, 2'(block), octant_r[BLOCK_W-1:0]});
    end
  end

  // QUADRANT
  logic     [TRIG_W-1:0] sine_entry;
  logic     [TRIG_W-1:0] cosine_entry;
  operand_t              sine;
  operand_t              cosine;

  assign sine_entry   = block_r[2] ? EIGHTH_SINE : block_sine_r[block_r[1:0]];
  assign cosine_entry = block_r[2] ? EIGHTH_COSINE : block_cosine_r[block_r[1:0]];
  assign sine         = swap_r ? operand_t'(cosine_entry) : operand_t'(sine_entry);
  assign cosine       = swap_r ? operand_t'(sine_entry) : operand_t'(cosine_entry);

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
