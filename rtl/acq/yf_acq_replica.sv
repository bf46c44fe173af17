// Replica chips of one millisecond from the Gold generator or code memory, sampled at 4.096 MS/s.
module yf_acq_replica
  import yf_pkg::*;
  import yf_corr_pkg::gold_state_t;
  import yf_acq_pkg::*;
#(
    localparam int unsigned CM_ADDR_W = 15
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // code selection, taken with i_start
    input  logic                        i_start,
    input  logic                        i_mem_src,
    input  logic        [          5:0] i_code_num,
    input  logic                        i_four_ms,
    input  logic        [          1:0] i_quarter,
    input  lfsr_cfg_t                   i_g1,
    input  lfsr_cfg_t                   i_g2,
    output logic                        o_loaded,       // chips ready for i_emit
    // code memory reads
    output logic                        o_code_valid,
    input  logic                        i_code_ready,
    output logic        [CM_ADDR_W-1:0] o_code_addr,
    input  logic                        i_code_rvalid,
    input  logic        [         31:0] i_code_rdata,
    // samples
    input  logic                        i_emit,         // 4,096 samples from the next cycle on
    output logic                        o_valid,
    output logic signed [   WIPE_W-1:0] o_value
);

  localparam int unsigned CHIP_IDX_W = 12;
  localparam int unsigned SAMPLE_W = ACQ_LOG_N;

  typedef enum logic [2:0] {
    FILL_IDLE,
    FILL_GOLD,
    FILL_REQUEST,
    FILL_WAIT,
    FILL_SHIFT,
    FILL_DONE
  } fill_e;

  // SETTINGS
  logic                       boc_r;
  logic      [           5:0] code_num_r;
  lfsr_cfg_t                  g1_r;
  lfsr_cfg_t                  g2_r;
  logic      [CHIP_IDX_W-1:0] first_chip_r;  // 1023 q
  logic      [CHIP_IDX_W-1:0] end_chip_r;  // first chip past the replica

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      boc_r <= i_four_ms;
      code_num_r <= i_code_num;
      g1_r <= i_g1;
      g2_r <= i_g2;
      first_chip_r <= i_four_ms ? (CHIP_IDX_W'(i_quarter) << 10) - CHIP_IDX_W'(i_quarter) : '0;
      end_chip_r   <= i_four_ms ? (CHIP_IDX_W'(i_quarter) << 10) - CHIP_IDX_W'(i_quarter) +
                                  CHIP_IDX_W'(CHIPS) : CHIP_IDX_W'(CHIPS);
    end
  end

  // FILL
  fill_e                        fill_r;
  logic        [CHIP_IDX_W-1:0] chip_r;  // code chip of the next fill step
  logic        [          31:0] word_r;
  logic        [     CHIPS-1:0] chips_r;  // chips_r[0] is the chip of the current sample
  logic                         gold_chip;
  gold_state_t                  gold_state;
  logic                         gold_load;
  logic                         gold_advance;
  logic                         fill_shift;
  logic                         fill_bit;
  logic                         last_chip;

  assign gold_load    = i_start;
  assign gold_advance = fill_r == FILL_GOLD;
  assign last_chip    = chip_r == end_chip_r - 1'b1;
  assign fill_shift   = (fill_r == FILL_GOLD && chip_r >= first_chip_r) || fill_r == FILL_SHIFT;
  assign fill_bit     = fill_r == FILL_GOLD ? gold_chip : word_r[chip_r[4:0]];

  yf_gold_gen u_gold (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_state     (gold_state),
      .i_g1        (g1_r),
      .i_g2        (g2_r),
      .i_load      (gold_load),
      .i_advance   (gold_advance),
      .i_period_end(1'b0),
      .i_load_g1   (i_g1),
      .i_load_g2   (i_g2),
      .o_chip      (gold_chip),
      .o_state_r   (gold_state)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r <= FILL_IDLE;
    end else if (i_start) begin
      fill_r <= i_mem_src ? FILL_REQUEST : FILL_GOLD;
    end else begin
      case (fill_r)
        FILL_GOLD: begin
          if (last_chip) begin
            fill_r <= FILL_DONE;
          end
        end
        FILL_REQUEST: begin
          if (i_code_ready) begin
            fill_r <= FILL_WAIT;
          end
        end
        FILL_WAIT: begin
          if (i_code_rvalid) begin
            fill_r <= FILL_SHIFT;
          end
        end
        FILL_SHIFT: begin
          if (last_chip) begin
            fill_r <= FILL_DONE;
          end else if (chip_r[4:0] == 5'd31) begin
            fill_r <= FILL_REQUEST;
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      chip_r <= i_mem_src && i_four_ms ?
          (CHIP_IDX_W'(i_quarter) << 10) - CHIP_IDX_W'(i_quarter) : '0;
    end else if (gold_advance || fill_r == FILL_SHIFT) begin
      chip_r <= chip_r + 1'b1;
    end
    if (fill_r == FILL_WAIT && i_code_rvalid) begin
      word_r <= i_code_rdata;
    end
  end

  // The memory code n starts at word 320 n, that is 256 n + 64 n.
  assign o_code_valid = fill_r == FILL_REQUEST;
  assign o_code_addr  = (CM_ADDR_W'(code_num_r) << 8) + (CM_ADDR_W'(code_num_r) << 6) +
                        CM_ADDR_W'(chip_r[CHIP_IDX_W-1:5]);
  assign o_loaded = fill_r == FILL_DONE;

  // SAMPLES
  // The code NCO gains 1023 in 1/4096 chip per sample. A carry moves to the
  // next chip by rotating the register, so 4,096 samples rotate it back.
  logic                emitting_r;
  logic [SAMPLE_W-1:0] sample_r;
  logic [SAMPLE_W-1:0] code_phase_r;  // (1023 n) mod 4096
  logic                carry;
  logic                chip_value;

  assign carry      = 32'(code_phase_r) + CHIP_STEP >= ACQ_N;
  assign chip_value = chips_r[0] ^ (boc_r && code_phase_r[SAMPLE_W-1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      emitting_r <= 1'b0;
    end else if (i_emit) begin
      emitting_r <= 1'b1;
    end else if (emitting_r && sample_r == SAMPLE_W'(ACQ_N - 1)) begin
      emitting_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_emit) begin
      sample_r     <= '0;
      code_phase_r <= '0;
    end else if (emitting_r) begin
      sample_r     <= sample_r + 1'b1;
      code_phase_r <= code_phase_r + SAMPLE_W'(CHIP_STEP);
    end
    if (fill_shift) begin
      chips_r <= {fill_bit, chips_r[CHIPS-1:1]};
    end else if (emitting_r && carry) begin
      chips_r <= {chips_r[0], chips_r[CHIPS-1:1]};
    end
  end

  assign o_valid = emitting_r;
  assign o_value = chip_value ? -WIPE_W'(REPLICA_AMP) : WIPE_W'(REPLICA_AMP);

  // ASSERTIONS
  a_emit_after_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_emit |-> o_loaded && !emitting_r);

  a_no_start_while_emitting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !emitting_r);

  a_code_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_code_valid |-> 32'(o_code_addr) < 20480);

  a_rvalid_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_code_rvalid |-> fill_r == FILL_WAIT);

endmodule
