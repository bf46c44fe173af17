// Written-word shadow of each channel's two banks, merged one parameter write at a time.
module yf_context_shadow
  import yf_pkg::*;
  import yf_context_pkg::*;
#(
    parameter int unsigned NUM_CH = 128
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_prm_valid,
    input  prm_write_t                      i_prm,
    output logic                            o_valid,        // merged entry of the write before
    output logic       [$clog2(NUM_CH)-1:0] o_index,
    output logic       [               1:0] o_base_done,    // by bank
    output logic       [               1:0] o_filter_done,
    output logic       [               1:0] o_nonfinite
);

  localparam int unsigned INDEX_W = $clog2(NUM_CH);

  logic                            valid_r;
  logic          [    INDEX_W-1:0] index_r;

  // MERGE
  // Every parameter write reads its channel's entry and writes it back in the next cycle. The
  // RAM returns the old word when a read meets a write, so the word written in the cycle before
  // is taken from its register instead.
  logic          [     MASK_W-1:0] mask_bit;
  logic                            bank_r;
  logic          [     MASK_W-1:0] bit_r;
  logic          [FLOAT_WORDS-1:0] float_bit;
  logic                            float_bad;
  logic          [FLOAT_WORDS-1:0] float_bit_r;
  logic                            float_bad_r;
  shadow_entry_t                   ram_entry;
  shadow_entry_t                   old_entry;
  shadow_entry_t                   merged_entry;
  logic                            last_valid_r;
  logic          [    INDEX_W-1:0] last_index_r;
  shadow_entry_t                   last_entry_r;
  logic          [     NUM_CH-1:0] entry_written_r;

  localparam logic [MASK_W-1:0] BASE_MASK = {{PRM_FILTER_WORDS{1'b0}}, {MASK_FILTER{1'b1}}};
  localparam logic [MASK_W-1:0] FILTER_MASK = ~BASE_MASK;

  always_comb begin
    mask_bit = '0;
    case (i_prm.addr[15:8])
      PRM_UNIT_LANE: begin
        if (32'(i_prm.addr[7:0]) < LANE_WORDS) mask_bit = MASK_W'(1) << i_prm.addr[7:0];
        if (i_prm.addr[7:0] == LANE_CAR_RATE) begin
          mask_bit[MASK_COMPOSER+COMPOSER_CAR_RATE] = 1'b1;
        end
      end
      PRM_UNIT_INTEG: begin
        if (32'(i_prm.addr[7:0]) < PRM_INTEG_WORDS) begin
          mask_bit = MASK_W'(1) << (MASK_INTEG + 32'(i_prm.addr[7:0]));
        end
      end
      PRM_UNIT_LOOP: begin
        if (32'(i_prm.addr[7:0]) < PRM_LOOP_WORDS) begin
          mask_bit = MASK_W'(1) << (MASK_LOOP + 32'(i_prm.addr[7:0]));
        end
      end
      PRM_UNIT_COMPOSER: begin
        if (32'(i_prm.addr[7:0]) < REQUIRED_COMPOSER_WORDS) begin
          mask_bit = MASK_W'(1) << (MASK_COMPOSER + 32'(i_prm.addr[7:0]));
        end
      end
      PRM_UNIT_FILTER: begin
        if (32'(i_prm.addr[7:0]) < PRM_FILTER_WORDS) begin
          mask_bit = MASK_W'(1) << (MASK_FILTER + 32'(i_prm.addr[7:0]));
        end
      end
      default: mask_bit = '0;
    endcase
  end

  // OUT-OF-RANGE FILTER WORDS
  // A zero or subnormal TS, R20 or initial variance is refused with the negative ones, because
  // the engine divides by TS and R20 and a start needs a positive diagonal.
  assign float_bad = i_prm.data[30:23] == 8'hFF ||
      (|(float_bit & POSITIVE_WORDS) && (i_prm.data[31] || i_prm.data[30:23] == 8'h00));

  always_comb begin
    float_bit = '0;
    if (i_prm.addr[15:8] == PRM_UNIT_FILTER && 32'(i_prm.addr[7:0]) >= FLOAT_FIRST &&
        32'(i_prm.addr[7:0]) < PRM_FILTER_WORDS) begin
      float_bit = FLOAT_WORDS'(1) << (32'(i_prm.addr[7:0]) - FLOAT_FIRST);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_prm_valid;
    end
    index_r  <= i_prm.channel[INDEX_W-1:0];
    bank_r   <= i_prm.bank;
    bit_r    <= mask_bit;
    float_bit_r <= float_bit;
    float_bad_r <= float_bad;
  end

  yf_ram_1r1w #(
      .DEPTH(NUM_CH),
      .WIDTH($bits(shadow_entry_t))
  ) u_shadow (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(i_prm_valid),
      .i_rd_addr(i_prm.channel[INDEX_W-1:0]),
      .o_rd_data(ram_entry),
      .i_wr_en(valid_r),
      .i_wr_addr(index_r),
      .i_wr_data(merged_entry)
  );

  always_comb begin
    if (last_valid_r && last_index_r == index_r) begin
      old_entry = last_entry_r;
    end else if (entry_written_r[index_r]) begin
      old_entry = ram_entry;
    end else begin
      old_entry = '0;
    end
    merged_entry = old_entry;
    merged_entry[bank_r].written = old_entry[bank_r].written | bit_r;
    merged_entry[bank_r].nonfinite = (old_entry[bank_r].nonfinite &
        ~float_bit_r) | (float_bad_r ? float_bit_r : '0);
    for (int bank = 0; bank < 2; bank++) begin
      o_base_done[bank]   = (merged_entry[bank].written & BASE_MASK) == BASE_MASK;
      o_filter_done[bank] = (merged_entry[bank].written & FILTER_MASK) == FILTER_MASK;
      o_nonfinite[bank]   = |merged_entry[bank].nonfinite;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_valid_r    <= 1'b0;
      entry_written_r <= '0;
    end else begin
      last_valid_r <= valid_r;
      if (valid_r) begin
        entry_written_r[index_r] <= 1'b1;
      end
    end
    last_index_r <= index_r;
    last_entry_r <= merged_entry;
  end

  assign o_valid = valid_r;
  assign o_index = index_r;

  // ASSERTIONS
`ifndef FORMAL
  // An entry read from the RAM was written before, and not in the cycle of the read.
  a_ram_entry_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r && entry_written_r[index_r] && !(last_valid_r && last_index_r == index_r) |->
    !$isunknown(
      ram_entry
  ));
`endif

endmodule
