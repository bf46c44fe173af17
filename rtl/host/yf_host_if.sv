// Host interface: register slave, command queue, record rings and interrupts.
module yf_host_if
  import yf_pkg::*;
  import yf_host_pkg::*;
#(
    parameter int unsigned        NUM_LANES          = 16,
    parameter int unsigned        MAX_M              = 5,
    parameter int unsigned        ACC_WIDTH          = 24,
    parameter int unsigned        NUM_EVENT_SOURCES  = 3,
    // trailing sources with a queue of their own
    parameter int unsigned        NUM_QUEUED_SOURCES = 2,
    parameter logic        [15:0] UNIT_WINDOWS       = 16'h0fff
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // AXI4-LITE SLAVE
    input  logic          [            15:0] i_s_awaddr,
    input  logic          [             2:0] i_s_awprot,
    input  logic                             i_s_awvalid,
    output logic                             o_s_awready,
    input  logic          [            31:0] i_s_wdata,
    input  logic          [             3:0] i_s_wstrb,
    input  logic                             i_s_wvalid,
    output logic                             o_s_wready,
    output logic          [             1:0] o_s_bresp,
    output logic                             o_s_bvalid,
    input  logic                             i_s_bready,
    input  logic          [            15:0] i_s_araddr,
    input  logic          [             2:0] i_s_arprot,
    input  logic                             i_s_arvalid,
    output logic                             o_s_arready,
    output logic          [            31:0] o_s_rdata,
    output logic          [             1:0] o_s_rresp,
    output logic                             o_s_rvalid,
    input  logic                             i_s_rready,
    // AXI4 MASTER
    output logic          [    AXI_ID_W-1:0] o_m_awid,
    output logic          [  AXI_ADDR_W-1:0] o_m_awaddr,
    output logic          [             7:0] o_m_awlen,
    output logic          [             2:0] o_m_awsize,
    output logic          [             1:0] o_m_awburst,
    output logic          [             3:0] o_m_awcache,
    output logic          [             2:0] o_m_awprot,
    output logic                             o_m_awvalid,
    input  logic                             i_m_awready,
    output logic          [  AXI_DATA_W-1:0] o_m_wdata,
    output logic          [AXI_DATA_W/8-1:0] o_m_wstrb,
    output logic                             o_m_wlast,
    output logic                             o_m_wvalid,
    input  logic                             i_m_wready,
    input  logic          [    AXI_ID_W-1:0] i_m_bid,
    input  logic          [             1:0] i_m_bresp,
    input  logic                             i_m_bvalid,
    output logic                             o_m_bready,
    output logic          [    AXI_ID_W-1:0] o_m_arid,
    output logic          [  AXI_ADDR_W-1:0] o_m_araddr,
    output logic          [             7:0] o_m_arlen,
    output logic          [             2:0] o_m_arsize,
    output logic          [             1:0] o_m_arburst,
    output logic          [             3:0] o_m_arcache,
    output logic          [             2:0] o_m_arprot,
    output logic                             o_m_arvalid,
    input  logic                             i_m_arready,
    input  logic          [    AXI_ID_W-1:0] i_m_rid,
    input  logic          [  AXI_DATA_W-1:0] i_m_rdata,
    input  logic          [             1:0] i_m_rresp,
    input  logic                             i_m_rlast,
    input  logic                             i_m_rvalid,
    output logic                             o_m_rready,
    // INTERRUPT AND GLOBAL CONTROL
    output logic                             o_irq,
    input  logic          [             1:0] i_irq_sample_overflow,
    output logic          [             1:0] o_band_enable,
    input  rx_time_t                         i_time,
    // REGISTER BUS
    output reg_req_t                         o_reg_req            [16],
    input  logic          [            31:0] i_reg_rdata          [16],
    // CONTEXT STORE
    output logic                             o_ctx_req_valid,
    output logic                             o_ctx_req_commit,
    output ch_t                              o_ctx_req_channel,
    output commit_flags_t                    o_ctx_req_flags,
    output rx_time_t                         o_ctx_req_not_before,
    input  logic                             i_ctx_rsp_valid,
    input  logic                             i_ctx_rsp_ok,
    input  logic          [             7:0] i_ctx_rsp_reason,
    input  logic                             i_ctx_rsp_bank,
    // PARAMETER WRITES
    output logic                             o_prm_valid,
    output prm_write_t                       o_prm,
    // FILTER RESTART
    output logic                             o_restart_valid,
    output ch_t                              o_restart_channel,

    output logic o_unit_valid,
    output cmd_words_t o_unit_words,
    input logic i_unit_rsp_valid,
    input logic i_unit_rsp_ok,
    input logic [7:0] i_unit_rsp_reason,
    // CODE MEMORY LOAD
    output logic o_cm_load_valid,
    output logic [CM_ADDR_W-1:0] o_cm_load_addr,
    output logic [31:0] o_cm_load_data,
    input logic i_cm_load_ready,
    // RECORD STREAMS (class 4 is fed by the event merger)
    input logic [NUM_CLASSES-1:0] i_rec_valid,
    input rec_beat_t i_rec[NUM_CLASSES],
    output logic [NUM_CLASSES-1:0] o_rec_ready,
    // EVENT STREAMS
    input logic [NUM_EVENT_SOURCES-1:0] i_ev_valid,
    input event_t i_ev[NUM_EVENT_SOURCES],
    output logic [NUM_EVENT_SOURCES-1:0] o_ev_ready
);

  localparam int unsigned FIRST_QUEUED = NUM_EVENT_SOURCES - NUM_QUEUED_SOURCES;

  if (NUM_QUEUED_SOURCES > NUM_EVENT_SOURCES) begin : g_queue_check
    $error("yf_host_if has more queued event sources than event sources");
  end

  // REGISTER ACCESS
  reg_req_t        reg_req    [16];
  logic     [31:0] reg_rdata  [16];
  logic     [31:0] host_rdata;

  yf_host_axil #(
      .UNIT_WINDOWS(UNIT_WINDOWS)
  ) u_axil (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_s_awaddr(i_s_awaddr),
      .i_s_awprot(i_s_awprot),
      .i_s_awvalid(i_s_awvalid),
      .o_s_awready(o_s_awready),
      .i_s_wdata(i_s_wdata),
      .i_s_wstrb(i_s_wstrb),
      .i_s_wvalid(i_s_wvalid),
      .o_s_wready(o_s_wready),
      .o_s_bresp(o_s_bresp),
      .o_s_bvalid(o_s_bvalid),
      .i_s_bready(i_s_bready),
      .i_s_araddr(i_s_araddr),
      .i_s_arprot(i_s_arprot),
      .i_s_arvalid(i_s_arvalid),
      .o_s_arready(o_s_arready),
      .o_s_rdata(o_s_rdata),
      .o_s_rresp(o_s_rresp),
      .o_s_rvalid(o_s_rvalid),
      .i_s_rready(i_s_rready),
      .o_reg_req(reg_req),
      .i_reg_rdata(reg_rdata)
  );

  // The host window is answered here and never leaves the unit.
  always_comb begin
    for (int window = 0; window < 16; window++) begin
      o_reg_req[window] = reg_req[window];
      reg_rdata[window] = i_reg_rdata[window];
    end
    o_reg_req[WIN_HOST].req = 1'b0;
    reg_rdata[WIN_HOST] = host_rdata;
  end

  // HOST REGISTERS
  logic [             63:0] cmd_base;
  logic [              4:0] cmd_size;
  logic                     cmd_enable;
  logic                     cmd_start;
  logic                     cmd_resume;
  logic [             15:0] cmd_tail;
  logic [             15:0] cmd_head;
  logic                     cmd_halted;
  logic                     cmd_read_error;
  logic [             63:0] ring_base        [NUM_CLASSES];
  logic [              4:0] ring_size        [NUM_CLASSES];
  logic [  NUM_CLASSES-1:0] ring_enable;
  logic [  NUM_CLASSES-1:0] ring_start;
  logic [RING_OFFSET_W-1:0] ring_rd          [NUM_CLASSES];
  logic [              3:0] ring_credit      [NUM_CLASSES];
  logic [RING_OFFSET_W-1:0] ring_wr          [NUM_CLASSES];
  logic [  NUM_CLASSES-1:0] ring_write_error;
  logic [  NUM_CLASSES-1:0] ring_advance;
  logic [              1:0] ring_drops       [NUM_CLASSES];
  logic [              1:0] overflow_episode;

  yf_host_regs #(
      .NUM_LANES(NUM_LANES),
      .MAX_M(MAX_M),
      .ACC_WIDTH(ACC_WIDTH)
  ) u_regs (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req(reg_req[WIN_HOST]),
      .o_rdata(host_rdata),
      .o_band_enable(o_band_enable),
      .i_sample_overflow(i_irq_sample_overflow),
      .o_overflow_episode(overflow_episode),
      .o_irq(o_irq),
      .o_cmd_base(cmd_base),
      .o_cmd_size(cmd_size),
      .o_cmd_enable(cmd_enable),
      .o_cmd_start(cmd_start),
      .o_cmd_resume(cmd_resume),
      .o_cmd_tail(cmd_tail),
      .i_cmd_head(cmd_head),
      .i_cmd_halted(cmd_halted),
      .i_cmd_read_error(cmd_read_error),
      .o_ring_base(ring_base),
      .o_ring_size(ring_size),
      .o_ring_enable(ring_enable),
      .o_ring_start(ring_start),
      .o_ring_rd(ring_rd),
      .o_ring_credit(ring_credit),
      .i_ring_wr(ring_wr),
      .i_ring_write_error(ring_write_error),
      .i_ring_advance(ring_advance),
      .i_ring_drops(ring_drops)
  );

  // COMMAND FETCH AND CODE LOAD
  logic                       cmd_valid;
  logic                       cmd_ready;
  logic [          7:0][31:0] cmd_words;
  logic [         15:0]       cmd_index;
  logic                       cmd_done;
  logic                       cmd_advance;
  logic                       load_valid;
  logic                       load_ready;
  logic [CM_ADDR_W-1:0]       load_first;
  logic [         15:0]       load_count;
  logic [         63:0]       load_addr;
  logic                       load_done;
  logic                       load_error;

  yf_host_fetch u_fetch (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_cmd_base(cmd_base),
      .i_cmd_size(cmd_size),
      .i_cmd_enable(cmd_enable),
      .i_cmd_start(cmd_start),
      .i_cmd_resume(cmd_resume),
      .i_cmd_tail(cmd_tail),
      .o_cmd_head(cmd_head),
      .o_cmd_halted(cmd_halted),
      .o_cmd_read_error(cmd_read_error),
      .o_cmd_valid(cmd_valid),
      .i_cmd_ready(cmd_ready),
      .o_cmd_words(cmd_words),
      .o_cmd_index(cmd_index),
      .i_cmd_done(cmd_done),
      .i_cmd_advance(cmd_advance),
      .i_load_valid(load_valid),
      .o_load_ready(load_ready),
      .i_load_first(load_first),
      .i_load_count(load_count),
      .i_load_addr(load_addr),
      .o_load_done(load_done),
      .o_load_error(load_error),
      .o_cm_load_valid(o_cm_load_valid),
      .o_cm_load_addr(o_cm_load_addr),
      .o_cm_load_data(o_cm_load_data),
      .i_cm_load_ready(i_cm_load_ready),
      .o_m_arid(o_m_arid),
      .o_m_araddr(o_m_araddr),
      .o_m_arlen(o_m_arlen),
      .o_m_arsize(o_m_arsize),
      .o_m_arburst(o_m_arburst),
      .o_m_arcache(o_m_arcache),
      .o_m_arprot(o_m_arprot),
      .o_m_arvalid(o_m_arvalid),
      .i_m_arready(i_m_arready),
      .i_m_rid(i_m_rid),
      .i_m_rdata(i_m_rdata),
      .i_m_rresp(i_m_rresp),
      .i_m_rlast(i_m_rlast),
      .i_m_rvalid(i_m_rvalid),
      .o_m_rready(o_m_rready)
  );

  // COMMAND DECODER
  logic   decoder_ev_valid;
  logic   decoder_ev_ready;
  event_t decoder_ev;

  yf_host_decoder #(
      .NUM_LANES(NUM_LANES),
      .MAX_M(MAX_M)
  ) u_decoder (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_time(i_time),
      .i_cmd_valid(cmd_valid),
      .o_cmd_ready(cmd_ready),
      .i_cmd_words(cmd_words),
      .i_cmd_index(cmd_index),
      .o_cmd_done(cmd_done),
      .o_cmd_advance(cmd_advance),
      .o_load_valid(load_valid),
      .i_load_ready(load_ready),
      .o_load_first(load_first),
      .o_load_count(load_count),
      .o_load_addr(load_addr),
      .i_load_done(load_done),
      .i_load_error(load_error),
      .o_ctx_req_valid(o_ctx_req_valid),
      .o_ctx_req_commit(o_ctx_req_commit),
      .o_ctx_req_channel(o_ctx_req_channel),
      .o_ctx_req_flags(o_ctx_req_flags),
      .o_ctx_req_not_before(o_ctx_req_not_before),
      .i_ctx_rsp_valid(i_ctx_rsp_valid),
      .i_ctx_rsp_ok(i_ctx_rsp_ok),
      .i_ctx_rsp_reason(i_ctx_rsp_reason),
      .i_ctx_rsp_bank(i_ctx_rsp_bank),
      .o_prm_valid(o_prm_valid),
      .o_prm(o_prm),
      .o_restart_valid(o_restart_valid),
      .o_restart_channel(o_restart_channel),
      .o_unit_valid(o_unit_valid),
      .o_unit_words(o_unit_words),
      .i_unit_rsp_valid(i_unit_rsp_valid),
      .i_unit_rsp_ok(i_unit_rsp_ok),
      .i_unit_rsp_reason(i_unit_rsp_reason),
      .o_ev_valid(decoder_ev_valid),
      .i_ev_ready(decoder_ev_ready),
      .o_ev(decoder_ev)
  );

  // EVENT QUEUES
  localparam int unsigned MERGE_SOURCES = NUM_EVENT_SOURCES + 1;
  localparam int unsigned EVENT_W = $bits(event_t);
  localparam int unsigned CMD_EVENT_W = $bits(cmd_event_t);

  logic       [            MERGE_SOURCES-1:0] merge_valid;
  logic       [            MERGE_SOURCES-1:0] merge_ready;
  event_t                                     merge_ev     [MERGE_SOURCES];
  logic                                       ev_rec_valid;
  logic                                       ev_rec_ready;
  rec_beat_t                                  ev_rec;
  cmd_event_t                                 cmd_ev_in;
  logic       [              CMD_EVENT_W-1:0] cmd_ev_out;
  // The queues' fill levels are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [$clog2(CMD_EVENT_DEPTH+1)-1:0] cmd_ev_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cmd_ev_in = cmd_event_pack(decoder_ev);

  yf_fifo #(
      .DEPTH(CMD_EVENT_DEPTH),
      .WIDTH(CMD_EVENT_W)
  ) u_cmd_events (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_in_valid(decoder_ev_valid),
      .o_in_ready(decoder_ev_ready),
      .i_in_data(cmd_ev_in),
      .o_out_valid(merge_valid[0]),
      .i_out_ready(merge_ready[0]),
      .o_out_data(cmd_ev_out),
      .o_count(cmd_ev_count)
  );

  assign merge_ev[0] = cmd_event_unpack(cmd_ev_out);

  for (genvar source = 0; source < NUM_EVENT_SOURCES; source++) begin : g_source
    if (source >= FIRST_QUEUED) begin : g_queued
      logic [                     EVENT_W-1:0] out;
      /* verilator lint_off UNUSEDSIGNAL */
      logic [$clog2(SOURCE_EVENT_DEPTH+1)-1:0] count;
      /* verilator lint_on UNUSEDSIGNAL */

      yf_fifo #(
          .DEPTH(SOURCE_EVENT_DEPTH),
          .WIDTH(EVENT_W)
      ) u_events (
          .i_clk(i_clk),
          .i_rst_n(i_rst_n),
          .i_in_valid(i_ev_valid[source]),
          .o_in_ready(o_ev_ready[source]),
          .i_in_data(i_ev[source]),
          .o_out_valid(merge_valid[source+1]),
          .i_out_ready(merge_ready[source+1]),
          .o_out_data(out),
          .o_count(count)
      );

      assign merge_ev[source+1] = out;
    end else begin : g_waiting
      assign merge_valid[source+1] = i_ev_valid[source];
      assign merge_ev[source+1] = i_ev[source];
      assign o_ev_ready[source] = merge_ready[source+1];
    end
  end

  // EVENT RECORDS
  yf_host_ev_merge #(
      .NUM_SOURCES(MERGE_SOURCES)
  ) u_ev_merge (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_time(i_time),
      .i_ev_valid(merge_valid),
      .o_ev_ready(merge_ready),
      .i_ev(merge_ev),
      .i_sample_overflow(overflow_episode),
      .o_rec_valid(ev_rec_valid),
      .i_rec_ready(ev_rec_ready),
      .o_rec(ev_rec)
  );

  // RECORD STAGING AND ARBITRATION
  logic      [NUM_CLASSES-1:0] stage_valid;
  logic      [NUM_CLASSES-1:0] stage_ready;
  rec_beat_t                   stage_beat  [NUM_CLASSES];
  logic                        grant_valid;
  logic      [            2:0] grant_class;
  logic                        grant_take;
  logic      [NUM_CLASSES-1:0] beat_valid;
  rec_beat_t                   beat        [NUM_CLASSES];
  logic      [NUM_CLASSES-1:0] beat_pop;

  always_comb begin
    stage_valid = i_rec_valid;
    stage_valid[CLASS_EVENT] = ev_rec_valid;
    for (int rec_class = 0; rec_class < NUM_CLASSES; rec_class++) begin
      stage_beat[rec_class] = i_rec[rec_class];
    end
    stage_beat[CLASS_EVENT] = ev_rec;
    o_rec_ready = stage_ready;
    o_rec_ready[CLASS_EVENT] = 1'b0;
  end

  assign ev_rec_ready = stage_ready[CLASS_EVENT];

  yf_host_rec_arb u_rec_arb (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rec_valid(stage_valid),
      .o_rec_ready(stage_ready),
      .i_rec(stage_beat),
      .i_credit(ring_credit),
      .o_grant_valid(grant_valid),
      .o_grant_class(grant_class),
      .i_grant_take(grant_take),
      .o_beat_valid(beat_valid),
      .o_beat(beat),
      .i_beat_pop(beat_pop)
  );

  // RING WRITER
  yf_host_rec_wr u_rec_wr (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_grant_valid(grant_valid),
      .i_grant_class(grant_class),
      .o_grant_take(grant_take),
      .i_beat_valid(beat_valid),
      .i_beat(beat),
      .o_beat_pop(beat_pop),
      .i_ring_base(ring_base),
      .i_ring_size(ring_size),
      .i_ring_enable(ring_enable),
      .i_ring_start(ring_start),
      .i_ring_rd(ring_rd),
      .o_ring_wr(ring_wr),
      .o_write_error(ring_write_error),
      .o_advance(ring_advance),
      .o_drops(ring_drops),
      .o_m_awid(o_m_awid),
      .o_m_awaddr(o_m_awaddr),
      .o_m_awlen(o_m_awlen),
      .o_m_awsize(o_m_awsize),
      .o_m_awburst(o_m_awburst),
      .o_m_awcache(o_m_awcache),
      .o_m_awprot(o_m_awprot),
      .o_m_awvalid(o_m_awvalid),
      .i_m_awready(i_m_awready),
      .o_m_wdata(o_m_wdata),
      .o_m_wstrb(o_m_wstrb),
      .o_m_wlast(o_m_wlast),
      .o_m_wvalid(o_m_wvalid),
      .i_m_wready(i_m_wready),
      .i_m_bid(i_m_bid),
      .i_m_bresp(i_m_bresp),
      .i_m_bvalid(i_m_bvalid),
      .o_m_bready(o_m_bready)
  );

  // ASSERTIONS
  a_reset_quiet :
  assert property (@(posedge i_clk)
    !i_rst_n |-> !o_m_awvalid && !o_m_wvalid && !o_m_arvalid && !o_s_awready && !o_s_wready &&
    !o_s_arready && !o_s_bvalid && !o_s_rvalid && !o_irq && o_rec_ready == '0 && o_ev_ready == '0);

  a_prm_after_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ctx_req_valid |-> !o_prm_valid);

  a_cmd_event_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decoder_ev_valid |-> cmd_event_unpack(
      cmd_ev_in
  ) == decoder_ev);

`ifndef SYNTHESIS
  // A queued source that waits must offer the same event in the next cycle. The check keeps its
  // own copy of the offered events, because Verilator 5.052 failed a $stable form of it inside a
  // generate loop while the inputs were stable.
  logic   [NUM_EVENT_SOURCES-1:0] waited_r;
  event_t                         offered_r[NUM_EVENT_SOURCES];
  logic   [NUM_EVENT_SOURCES-1:0] held_ok;

  always_ff @(posedge i_clk) begin
    waited_r <= {NUM_EVENT_SOURCES{i_rst_n}} & i_ev_valid & ~o_ev_ready;
    for (int source = 0; source < NUM_EVENT_SOURCES; source++) begin
      offered_r[source] <= i_ev[source];
    end
  end

  always_comb begin
    held_ok = '1;
    for (int source = FIRST_QUEUED; source < NUM_EVENT_SOURCES; source++) begin
      held_ok[source] = !waited_r[source] ||
          (i_ev_valid[source] && i_ev[source] == offered_r[source]);
    end
  end

  a_source_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &held_ok);
`endif

endmodule
