// Raw dump records of extended integration, queued whole and sent as four beats.
module yf_integ_raw
  import yf_pkg::*;
  import yf_integ_pkg::*;
#(
    parameter int unsigned DEPTH = 2
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_push,
    /* verilator lint_off UNUSEDSIGNAL */
    input  dump_t                           i_dump,       // the record holds part of it
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [$clog2(DEPTH+1)-1:0] o_count,
    output logic                            o_rec_valid,
    output rec_beat_t                       o_rec,
    input  logic                            i_rec_ready,
    output logic                            o_pop         // the last beat of a record is taken
);

  localparam int unsigned REC_W = RAW_BEATS * AXI_DATA_W;

  logic             push_ready;
  logic [REC_W-1:0] record;
  logic [REC_W-1:0] rec_head;
  logic [      1:0] beat_r;

  // RECORD
  always_comb begin
    record = '0;
    record[2:0] = CLASS_RAW_DUMP;
    record[14:8] = i_dump.channel;
    record[15] = i_dump.gen;
    record[24:16] = {
      i_dump.flags.interval_end,
      i_dump.flags.block_end,
      i_dump.flags.set_b,
      i_dump.flags.sat,
      i_dump.flags.dropped,
      i_dump.flags.late,
      i_dump.flags.final_dump,
      i_dump.flags.flip,
      i_dump.flags.start
    };
    record[32+:16] = i_dump.seq;
    record[48+:5] = i_dump.frame.period;
    record[53+:3] = i_dump.frame.block;
    record[56+:7] = i_dump.frame.sec;
    record[64+:64] = i_dump.epoch_time;
    for (int c = 0; c < NUM_CORR; c++) begin
      record[128+64*c+:32] = i_dump.sums[c].i;
      record[160+64*c+:32] = i_dump.sums[c].q;
    end
  end

  // QUEUE AND BEATS
  yf_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(REC_W)
  ) u_records (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_in_valid(i_push),
      .o_in_ready(push_ready),
      .i_in_data(record),
      .o_out_valid(o_rec_valid),
      .i_out_ready(o_pop),
      .o_out_data(rec_head),
      .o_count(o_count)
  );

  assign o_rec.data = rec_head[AXI_DATA_W*beat_r+:AXI_DATA_W];
  assign o_rec.last = beat_r == 2'(RAW_BEATS - 1);
  assign o_pop      = o_rec_valid && i_rec_ready && o_rec.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
    end else if (o_rec_valid && i_rec_ready) begin
      beat_r <= beat_r + 1'b1;
    end
  end

  // ASSERTIONS
`ifndef FORMAL
  a_record_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> push_ready);

  a_record_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rec_valid && !i_rec_ready |=> o_rec_valid && $stable(
      o_rec
  ));
`endif

endmodule
