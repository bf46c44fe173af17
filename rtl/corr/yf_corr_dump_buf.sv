// Per-slot dump buffers of a lane and their round-robin output.
module yf_corr_dump_buf
  import yf_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_wr_valid,
    input  logic  [SLOT_W-1:0] i_wr_slot,
    input  logic               i_wr_final,
    output logic               o_wr_accept,   // the slot's buffer takes the write
    input  dump_t              i_wr_dump,     // the cycle after i_wr_valid
    output logic               o_dump_valid,
    output dump_t              o_dump,
    input  logic               i_dump_ready
);

  localparam int unsigned DUMP_BITS = $bits(dump_t);

  // Each slot has a main entry and a reserve entry. The reserve takes only a final dump that
  // finds the main entry full, and it is read after the main entry. A slot writes nothing after
  // its final dump until the stop has completed, so the reserve is always free for it.
  logic [SLOTS_PER_LANE-1:0] full_r;
  logic [SLOTS_PER_LANE-1:0] reserve_r;
  logic                      out_valid_r;
  logic [        SLOT_W-1:0] out_slot_r;
  logic                      out_reserve_r;  // the output entry is a reserve entry
  logic [        SLOT_W-1:0] next_slot_r;  // round-robin start
  logic                      pop;
  logic                      main_free;
  logic                      wr_main;
  logic                      wr_reserve;
  logic [SLOTS_PER_LANE-1:0] main_left;
  logic [SLOTS_PER_LANE-1:0] reserve_left;
  logic [SLOTS_PER_LANE-1:0] candidates;
  logic                      pick_valid;
  logic [        SLOT_W-1:0] pick_slot;
  logic                      pick_reserve;
  logic                      take_pick;
  logic [          SLOT_W:0] rd_addr;
  logic [     DUMP_BITS-1:0] rd_data;
  logic                      wr_main_r;
  logic                      wr_reserve_r;
  logic [        SLOT_W-1:0] wr_slot_r;

  assign pop = out_valid_r && i_dump_ready;

  // WRITE
  // A main entry that is read out in the write cycle takes the new dump. The entry is chosen in
  // the write cycle and filled in the next, together with its flag, so the data can come from a
  // register. No slot writes twice within two cycles.
  assign main_free = !full_r[i_wr_slot] || (pop && !out_reserve_r && out_slot_r == i_wr_slot);
  assign wr_main = i_wr_valid && main_free;
  assign wr_reserve = i_wr_valid && !main_free && i_wr_final;
  assign o_wr_accept = wr_main || wr_reserve;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_main_r <= 1'b0;
      wr_reserve_r <= 1'b0;
    end else begin
      wr_main_r <= wr_main;
      wr_reserve_r <= wr_reserve;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_slot_r <= i_wr_slot;
  end

  // ROUND ROBIN PICK
  always_comb begin
    main_left = full_r;
    reserve_left = reserve_r;
    if (pop) begin
      if (out_reserve_r) begin
        reserve_left[out_slot_r] = 1'b0;
      end else begin
        main_left[out_slot_r] = 1'b0;
      end
    end
    candidates = main_left | reserve_left;
    pick_valid = 1'b0;
    pick_slot  = next_slot_r;
    for (int unsigned offset = 0; offset < SLOTS_PER_LANE; offset++) begin
      if (!pick_valid && candidates[SLOT_W'(next_slot_r+SLOT_W'(offset))]) begin
        pick_valid = 1'b1;
        pick_slot  = SLOT_W'(next_slot_r + SLOT_W'(offset));
      end
    end
    pick_reserve = !main_left[pick_slot];
  end

  // The output holds its entry until the transfer, so valid and data stay stable.
  assign take_pick = !out_valid_r || pop;
  assign rd_addr   = take_pick ? {pick_reserve, pick_slot} : {out_reserve_r, out_slot_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_r <= '0;
      reserve_r <= '0;
      out_valid_r <= 1'b0;
      out_slot_r <= '0;
      out_reserve_r <= 1'b0;
      next_slot_r <= '0;
    end else begin
      if (pop) begin
        if (out_reserve_r) begin
          reserve_r[out_slot_r] <= 1'b0;
        end else begin
          full_r[out_slot_r] <= 1'b0;
        end
        next_slot_r <= out_slot_r + SLOT_W'(1);
      end
      if (wr_main_r) begin
        full_r[wr_slot_r] <= 1'b1;
      end
      if (wr_reserve_r) begin
        reserve_r[wr_slot_r] <= 1'b1;
      end
      if (take_pick) begin
        out_valid_r <= pick_valid;
        out_slot_r <= pick_slot;
        out_reserve_r <= pick_reserve;
      end
    end
  end

  // STORAGE
  yf_ram_1r1w #(
      .DEPTH(2 * SLOTS_PER_LANE),
      .WIDTH(DUMP_BITS)
  ) u_ram (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (1'b1),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data),
      .i_wr_en  (wr_main_r || wr_reserve_r),
      .i_wr_addr({wr_reserve_r, wr_slot_r}),
      .i_wr_data(i_wr_dump)
  );

  assign o_dump_valid = out_valid_r;
  assign o_dump = dump_t'(rd_data);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_main |-> !full_r[i_wr_slot] || (pop && !out_reserve_r && out_slot_r == i_wr_slot));

  a_final_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_valid && i_wr_final |-> o_wr_accept);

  a_final_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_valid |=> i_wr_dump.flags.final_dump == $past(
      i_wr_final
  ));

  a_reserve_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_valid |-> !reserve_r[i_wr_slot] && !(wr_reserve_r && wr_slot_r == i_wr_slot));

  a_one_write_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_valid && (wr_main_r || wr_reserve_r) |-> wr_slot_r != i_wr_slot);

  a_output_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dump_valid && !i_dump_ready |=> o_dump_valid && $stable(
      o_dump
  ));

  a_output_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dump_valid |-> (out_reserve_r ? reserve_r[out_slot_r] : full_r[out_slot_r]));

  a_main_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dump_valid && out_reserve_r |-> !full_r[out_slot_r]);
`endif

endmodule
