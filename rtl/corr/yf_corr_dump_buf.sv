// Per-slot dump buffers of a lane and their round-robin output.
module yf_corr_dump_buf
  import yf_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_wr_valid,
    input  logic [SLOT_W-1:0]         i_wr_slot,
    input  dump_t                     i_wr_dump,
    output logic                      o_wr_accept,  // the slot's buffer takes the write
    output logic                      o_dump_valid,
    output dump_t                     o_dump,
    input  logic                      i_dump_ready
);

  localparam int unsigned DUMP_BITS = $bits(dump_t);

  logic [SLOTS_PER_LANE-1:0] full_r;
  logic                      out_valid_r;
  logic [        SLOT_W-1:0] out_slot_r;
  logic [        SLOT_W-1:0] next_slot_r;  // round-robin start
  logic                      pop;
  logic [SLOTS_PER_LANE-1:0] candidates;
  logic                      pick_valid;
  logic [        SLOT_W-1:0] pick_slot;
  logic                      take_pick;
  logic [        SLOT_W-1:0] rd_slot;
  logic [     DUMP_BITS-1:0] rd_data;

  assign pop = out_valid_r && i_dump_ready;

  // WRITE
  // A buffer that is read out in the write cycle takes the new dump.
  assign o_wr_accept = i_wr_valid && (!full_r[i_wr_slot] || (pop && out_slot_r == i_wr_slot));

  // ROUND ROBIN PICK
  always_comb begin
    candidates = full_r;
    if (pop) begin
      candidates[out_slot_r] = 1'b0;
    end
    pick_valid = 1'b0;
    pick_slot  = next_slot_r;
    for (int unsigned offset = 0; offset < SLOTS_PER_LANE; offset++) begin
      if (!pick_valid && candidates[SLOT_W'(next_slot_r+SLOT_W'(offset))]) begin
        pick_valid = 1'b1;
        pick_slot  = SLOT_W'(next_slot_r + SLOT_W'(offset));
      end
    end
  end

  // The output holds its slot until the transfer, so valid and data stay stable.
  assign take_pick = !out_valid_r || pop;
  assign rd_slot   = take_pick ? pick_slot : out_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_r <= '0;
      out_valid_r <= 1'b0;
      out_slot_r <= '0;
      next_slot_r <= '0;
    end else begin
      if (pop) begin
        full_r[out_slot_r] <= 1'b0;
        next_slot_r <= out_slot_r + SLOT_W'(1);
      end
      if (o_wr_accept) begin
        full_r[i_wr_slot] <= 1'b1;
      end
      if (take_pick) begin
        out_valid_r <= pick_valid;
        out_slot_r  <= pick_slot;
      end
    end
  end

  // STORAGE
  yf_ram_1r1w #(
      .DEPTH(SLOTS_PER_LANE),
      .WIDTH(DUMP_BITS)
  ) u_ram (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (1'b1),
      .i_rd_addr(rd_slot),
      .o_rd_data(rd_data),
      .i_wr_en  (o_wr_accept),
      .i_wr_addr(i_wr_slot),
      .i_wr_data(i_wr_dump)
  );

  assign o_dump_valid = out_valid_r;
  assign o_dump = dump_t'(rd_data);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_accept |-> !full_r[i_wr_slot] || (pop && out_slot_r == i_wr_slot));

  a_output_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dump_valid && !i_dump_ready |=> o_dump_valid && $stable(o_dump));

  a_output_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dump_valid |-> full_r[out_slot_r]);
`endif

endmodule
