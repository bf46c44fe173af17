// Host interface testbench: AXI memory, register host, context store and producers around yf_host_if.
`include "yf_tb_pkg.svh"

module tb_host_if #(
    parameter int unsigned NUM_LANES = 16,
    parameter int unsigned MAX_M     = 5,
    parameter int unsigned ACC_WIDTH = 24
);

  import yf_pkg::*;

  // context store, timebase, loop unit, Kalman engine, hand-over unit and acquisition engine
  localparam int unsigned NEV = 6;
  localparam int unsigned WAITING_SOURCES = 4;  // the first four wait for the merge
  localparam int HANDOVER_SOURCE = 4;
  localparam int ACQUISITION_SOURCE = 5;
  localparam int unsigned NUM_CHANNELS = 8 * NUM_LANES;

  // register offsets, written out from the specification tables
  localparam logic [15:0] A_ID = 16'h0000;
  localparam logic [15:0] A_BUILD = 16'h0004;
  localparam logic [15:0] A_CTRL = 16'h0008;
  localparam logic [15:0] A_IRQ_STATUS = 16'h0010;
  localparam logic [15:0] A_IRQ_ENABLE = 16'h0014;
  localparam logic [15:0] A_CMD_BASE_LO = 16'h0040;
  localparam logic [15:0] A_CMD_BASE_HI = 16'h0044;
  localparam logic [15:0] A_CMD_SIZE = 16'h0048;
  localparam logic [15:0] A_CMD_CTRL = 16'h004c;
  localparam logic [15:0] A_CMD_TAIL = 16'h0050;
  localparam logic [15:0] A_CMD_HEAD = 16'h0054;

  function automatic logic [15:0] ring_reg(int ring, int offset);
    return 16'(32'h100 + 32'h40 * ring + offset);
  endfunction

  localparam int R_BASE_LO = 'h00;
  localparam int R_BASE_HI = 'h04;
  localparam int R_SIZE = 'h08;
  localparam int R_CTRL = 'h0c;
  localparam int R_WR = 'h10;
  localparam int R_RD = 'h14;
  localparam int R_OVERFLOW = 'h18;
  localparam int R_COAL_COUNT = 'h1c;
  localparam int R_COAL_TIMER = 'h20;
  localparam int R_CREDIT = 'h24;

  function automatic int rec_beats(int rec_class);
    return (rec_class == 0) ? 8 : (rec_class == 4) ? 2 : 4;
  endfunction

  // CLOCK, RESET, TIME
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  `YF_WATCHDOG(clk, 400000)

  // DUT SIGNALS
  logic [15:0] s_awaddr = '0;
  logic s_awvalid = 1'b0;
  logic s_awready;
  logic [31:0] s_wdata = '0;
  logic [3:0] s_wstrb = '0;
  logic s_wvalid = 1'b0;
  logic s_wready;
  logic [1:0] s_bresp;
  logic s_bvalid;
  logic s_bready = 1'b0;
  logic [15:0] s_araddr = '0;
  logic s_arvalid = 1'b0;
  logic s_arready;
  logic [31:0] s_rdata;
  logic [1:0] s_rresp;
  logic s_rvalid;
  logic s_rready = 1'b0;

  logic [3:0] m_awid;
  logic [63:0] m_awaddr;
  logic [7:0] m_awlen;
  logic [2:0] m_awsize;
  logic [1:0] m_awburst;
  logic [3:0] m_awcache;
  logic [2:0] m_awprot;
  logic m_awvalid;
  logic m_awready = 1'b0;
  logic [127:0] m_wdata;
  logic [15:0] m_wstrb;
  logic m_wlast;
  logic m_wvalid;
  logic m_wready = 1'b0;
  logic [3:0] m_bid = '0;
  logic [1:0] m_bresp = '0;
  logic m_bvalid = 1'b0;
  logic m_bready;
  logic [3:0] m_arid;
  logic [63:0] m_araddr;
  logic [7:0] m_arlen;
  logic [2:0] m_arsize;
  logic [1:0] m_arburst;
  logic [3:0] m_arcache;
  logic [2:0] m_arprot;
  logic m_arvalid;
  logic m_arready = 1'b0;
  logic [3:0] m_rid = '0;
  logic [127:0] m_rdata = '0;
  logic [1:0] m_rresp = '0;
  logic m_rlast = 1'b0;
  logic m_rvalid = 1'b0;
  logic m_rready;

  logic irq;
  logic [1:0] sample_overflow = '0;
  logic [1:0] band_enable;
  rx_time_t rx_time;
  reg_req_t reg_req[16];
  logic [31:0] reg_rdata[16];
  logic ctx_req_valid;
  logic ctx_req_commit;
  ch_t ctx_req_channel;
  commit_flags_t ctx_req_flags;
  rx_time_t ctx_req_not_before;
  logic ctx_rsp_valid = 1'b0;
  logic ctx_rsp_ok = 1'b0;
  logic [7:0] ctx_rsp_reason = '0;
  logic ctx_rsp_bank = 1'b0;
  logic prm_valid;
  prm_write_t prm;
  logic restart_valid;
  ch_t restart_channel;
  logic unit_valid;
  cmd_words_t unit_words;
  logic unit_rsp_valid = 1'b0;
  logic unit_rsp_ok = 1'b0;
  logic [7:0] unit_rsp_reason = '0;
  logic cm_valid;
  logic [14:0] cm_addr;
  logic [31:0] cm_data;
  logic cm_ready = 1'b0;
  logic [4:0] rec_valid = '0;
  rec_beat_t rec[5];
  logic [4:0] rec_ready;
  logic [NEV-1:0] ev_valid = '0;
  event_t ev[NEV];
  logic [NEV-1:0] ev_ready;

  assign rx_time = rx_time_t'(cycle);

  yf_host_if #(
      .NUM_LANES(NUM_LANES),
      .MAX_M(MAX_M),
      .ACC_WIDTH(ACC_WIDTH),
      .NUM_EVENT_SOURCES(NEV)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_s_awaddr(s_awaddr),
      .i_s_awprot(3'd0),
      .i_s_awvalid(s_awvalid),
      .o_s_awready(s_awready),
      .i_s_wdata(s_wdata),
      .i_s_wstrb(s_wstrb),
      .i_s_wvalid(s_wvalid),
      .o_s_wready(s_wready),
      .o_s_bresp(s_bresp),
      .o_s_bvalid(s_bvalid),
      .i_s_bready(s_bready),
      .i_s_araddr(s_araddr),
      .i_s_arprot(3'd0),
      .i_s_arvalid(s_arvalid),
      .o_s_arready(s_arready),
      .o_s_rdata(s_rdata),
      .o_s_rresp(s_rresp),
      .o_s_rvalid(s_rvalid),
      .i_s_rready(s_rready),
      .o_m_awid(m_awid),
      .o_m_awaddr(m_awaddr),
      .o_m_awlen(m_awlen),
      .o_m_awsize(m_awsize),
      .o_m_awburst(m_awburst),
      .o_m_awcache(m_awcache),
      .o_m_awprot(m_awprot),
      .o_m_awvalid(m_awvalid),
      .i_m_awready(m_awready),
      .o_m_wdata(m_wdata),
      .o_m_wstrb(m_wstrb),
      .o_m_wlast(m_wlast),
      .o_m_wvalid(m_wvalid),
      .i_m_wready(m_wready),
      .i_m_bid(m_bid),
      .i_m_bresp(m_bresp),
      .i_m_bvalid(m_bvalid),
      .o_m_bready(m_bready),
      .o_m_arid(m_arid),
      .o_m_araddr(m_araddr),
      .o_m_arlen(m_arlen),
      .o_m_arsize(m_arsize),
      .o_m_arburst(m_arburst),
      .o_m_arcache(m_arcache),
      .o_m_arprot(m_arprot),
      .o_m_arvalid(m_arvalid),
      .i_m_arready(m_arready),
      .i_m_rid(m_rid),
      .i_m_rdata(m_rdata),
      .i_m_rresp(m_rresp),
      .i_m_rlast(m_rlast),
      .i_m_rvalid(m_rvalid),
      .o_m_rready(m_rready),
      .o_irq(irq),
      .i_irq_sample_overflow(sample_overflow),
      .o_band_enable(band_enable),
      .i_time(rx_time),
      .o_reg_req(reg_req),
      .i_reg_rdata(reg_rdata),
      .o_ctx_req_valid(ctx_req_valid),
      .o_ctx_req_commit(ctx_req_commit),
      .o_ctx_req_channel(ctx_req_channel),
      .o_ctx_req_flags(ctx_req_flags),
      .o_ctx_req_not_before(ctx_req_not_before),
      .i_ctx_rsp_valid(ctx_rsp_valid),
      .i_ctx_rsp_ok(ctx_rsp_ok),
      .i_ctx_rsp_reason(ctx_rsp_reason),
      .i_ctx_rsp_bank(ctx_rsp_bank),
      .o_prm_valid(prm_valid),
      .o_prm(prm),
      .o_restart_valid(restart_valid),
      .o_restart_channel(restart_channel),
      .o_unit_valid(unit_valid),
      .o_unit_words(unit_words),
      .i_unit_rsp_valid(unit_rsp_valid),
      .i_unit_rsp_ok(unit_rsp_ok),
      .i_unit_rsp_reason(unit_rsp_reason),
      .o_cm_load_valid(cm_valid),
      .o_cm_load_addr(cm_addr),
      .o_cm_load_data(cm_data),
      .i_cm_load_ready(cm_ready),
      .i_rec_valid(rec_valid),
      .i_rec(rec),
      .o_rec_ready(rec_ready),
      .i_ev_valid(ev_valid),
      .i_ev(ev),
      .o_ev_ready(ev_ready)
  );

  // MODEL SETTINGS
  int unsigned ar_stall = 20;  // percent of cycles without ready or valid
  int unsigned r_stall = 20;
  int unsigned aw_stall = 20;
  int unsigned w_stall = 20;
  int unsigned b_stall = 20;
  bit b_hold = 1'b0;  // keep write responses back
  bit aw_hold = 1'b0;  // keep awready low
  bit w_hold = 1'b0;  // keep wready low
  int unsigned b_within = 0;  // a response comes at most this many cycles after its data, 0 for any
  int b_start_ring = -1;  // release one held response in the cycle this ring starts
  int unsigned cm_stall = 30;
  int unsigned rec_stall = 0;
  int unsigned r_latency = 0;  // read data this many cycles after the address, 0 for 2 to 5

  // HOST MEMORY
  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
  } range_t;

  logic [127:0] mem[longint unsigned];
  range_t read_errors[$];
  range_t write_errors[$];

  function automatic bit in_ranges(longint unsigned addr, ref range_t ranges[$]);
    foreach (ranges[index]) begin
      if (addr >= ranges[index].lo && addr < ranges[index].hi) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [31:0] mem_word(longint unsigned addr);
    longint unsigned beat;
    beat = addr >> 4;
    if (!mem.exists(beat)) return '0;
    return mem[beat][32*int'((addr>>2)&3)+:32];
  endfunction

  function automatic void mem_set_word(longint unsigned addr, logic [31:0] value);
    longint unsigned beat;
    logic [127:0] data;
    beat = addr >> 4;
    data = mem.exists(beat) ? mem[beat] : '0;
    data[32*int'((addr>>2)&3)+:32] = value;
    mem[beat] = data;
  endfunction

  // READ SLAVE
  typedef struct {
    logic [3:0] id;
    longint unsigned addr;
    int beats;
    int sent;
    longint unsigned ready_at;
  } rburst_t;

  rburst_t rq[$];
  longint unsigned cmd_base = 64'h0000_0001_2000_0000;
  int cmd_size_log2 = 4;
  longint unsigned ar_log[$];  // addresses of accepted read bursts
  logic [3:0] ar_id_log[$];
  longint unsigned ar_cycle_log[$];
  longint unsigned load_last_beat_log[$];  // cycles of the last beat of each code-load burst

  // WRITE SLAVE
  typedef struct {
    longint unsigned addr;
    int beats;
  } aw_t;

  typedef struct {
    logic [127:0] data;
    logic last;
  } w_t;

  typedef struct {
    logic [1:0] resp;
    longint unsigned ready_at;
    longint unsigned due;  // latest cycle under b_within
    int ring;
  } b_t;

  aw_t awq[$];
  w_t wq[$];
  b_t bq[$];
  logic [4:0] b_held = '0;  // by ring, the oldest owed response is held back this cycle
  logic r_held_command = 1'b0;  // a command read waits for its data this cycle

  // WRITTEN RECORDS
  typedef struct {
    longint unsigned offset;
    logic [31:0] words[32];
    bit error;
    longint unsigned at;
  } written_t;

  longint unsigned ring_base_tb[5];
  longint unsigned ring_bytes_tb[5];
  written_t written[5][$];
  longint unsigned aw_class_log[$];  // class of each accepted record burst, in order
  int aw_outstanding = 0;
  longint unsigned last_b_cycle = 0;

  function automatic int ring_of(longint unsigned addr);
    for (int ring = 0; ring < 5; ring++) begin
      if (ring_bytes_tb[ring] != 0 && addr >= ring_base_tb[ring] &&
          addr < ring_base_tb[ring] + ring_bytes_tb[ring]) return ring;
    end
    return -1;
  endfunction

  // CONTEXT STORE STAND-IN
  typedef struct {
    bit ok;
    logic [7:0] reason;
    bit bank;
  } ctx_answer_t;

  typedef struct {
    bit commit;
    ch_t channel;
    commit_flags_t flags;
    rx_time_t not_before;
  } ctx_req_t;

  ctx_answer_t ctx_script[$];
  ctx_answer_t unit_script[$];  // answers of the units that execute unit commands
  cmd_words_t unit_log[$];
  bit unit_pending = 1'b0;
  ctx_answer_t unit_next;
  // Unit commands that the decoder still rejects as not built.
  int not_built_ops[$];
  ctx_req_t ctx_log[$];
  bit ctx_pending = 1'b0;
  ctx_answer_t ctx_next;

  // COMMANDS WAITING TO BE COPIED INTO HOST MEMORY
  typedef struct {
    int index;
    logic [31:0] words[8];
  } staged_cmd_t;

  staged_cmd_t cmd_stage_q[$];

  // OTHER LOGS
  prm_write_t prm_log[$];
  ch_t restart_log[$];
  longint unsigned restart_cycle_log[$];
  logic [31:0] cm_mem[int];
  int cm_writes = 0;
  longint unsigned cm_last_cycle = 0;

  // UNIT REGISTER MODELS
  logic [31:0] unit_regs[16][int];
  logic [31:0] unit_rdata_next[16];
  reg_req_t unit_req_log[$];
  int unit_req_window_log[$];

  // PRODUCERS
  typedef struct {
    logic [127:0] beats[8];
    int count;
  } record_t;

  record_t send_q[5][$];
  int beat_index[5];
  longint unsigned staged_at[5][$];  // cycle each record's last beat was accepted
  int ready_low_seen[5];
  event_t ev_q[NEV][$];

  // RECORD CONTENT
  function automatic logic [31:0] rec_word(int rec_class, int id, int word);
    if (word == 0) return {16'(id), 1'b0, 7'(id % 128), 5'd0, 3'(rec_class)};
    if (word == 1) return 32'(id);
    return 32'ha500_0000 ^ (32'(rec_class) << 20) ^ (32'(id) << 6) ^ 32'(word);
  endfunction

  function automatic record_t make_record(int rec_class, int id);
    record_t record;
    record.count = rec_beats(rec_class);
    for (int beat = 0; beat < 8; beat++) begin
      for (int lane = 0; lane < 4; lane++) begin
        record.beats[beat][32*lane+:32] = rec_word(rec_class, id, 4 * beat + lane);
      end
    end
    return record;
  endfunction

  task automatic send_records(int rec_class, int first_id, int count);
    for (int index = 0; index < count; index++) begin
      send_q[rec_class].push_back(make_record(rec_class, first_id + index));
    end
  endtask

  // CODE MEMORY USERS
  // The lanes and the acquisition port as the code memory's rules allow them, every read on the
  // load's bank. Each slot has one request waiting at most, starts with three reads in a row and
  // then asks at most once every 256 cycles. One request is picked per cycle, the oldest first, and
  // its read takes the bank two cycles later. The acquisition port reads 33 words, each with a
  // request and a data cycle, and takes turns with the load when both want the free bank.
  localparam int NUM_SLOTS = 8 * NUM_LANES;
  localparam int GRANT_BOUND = 8 * NUM_LANES;
  localparam int REFILL_SPACING = 256;
  localparam int ACQ_WORDS = 33;

  bit cm_users = 1'b0;
  longint unsigned slot_raised[NUM_SLOTS];
  bit slot_pending[NUM_SLOTS];
  int slot_starts[NUM_SLOTS];  // start reads still to ask after the waiting one
  longint unsigned slot_due[NUM_SLOTS];  // earliest cycle of the next refill request
  bit [1:0] lane_reads = '0;  // picks of the last two cycles
  int acq_left = 0;
  bit acq_data = 1'b0;
  bit acq_first = 1'b0;
  int cm_low_cycles = 0;

  function automatic void cm_users_start();
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      slot_pending[slot] = 1'b1;
      slot_raised[slot] = cycle;
      slot_starts[slot] = 2;
      slot_due[slot] = cycle;
    end
    lane_reads = '0;
    acq_left = ACQ_WORDS;
    acq_data = 1'b0;
    acq_first = 1'b0;
    cm_low_cycles = 0;
    cm_users = 1'b1;
  endfunction

  function automatic bit cm_users_ready();
    bit bank_free;
    bit acq_valid;
    bit ready;
    int pick;
    bank_free = !lane_reads[1];
    pick = -1;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (!slot_pending[slot] && slot_starts[slot] == 0 && cycle >= slot_due[slot]) begin
        slot_pending[slot] = 1'b1;
        slot_raised[slot] = cycle;
        slot_due[slot] = cycle + 64'(REFILL_SPACING);
      end
      if (slot_pending[slot] && slot_raised[slot] <= cycle &&
          (pick < 0 || slot_raised[slot] < slot_raised[pick])) begin
        pick = slot;
      end
    end
    if (pick >= 0) begin
      `YF_CHECK(cycle + 1 - slot_raised[pick] <= 64'(GRANT_BOUND), "lane model within the grant bound");
      slot_pending[pick] = 1'b0;
      if (slot_starts[pick] != 0) begin
        slot_starts[pick]--;
        slot_pending[pick] = 1'b1;
        slot_raised[pick] = cycle + 2;
      end
    end
    lane_reads = {lane_reads[0], pick >= 0};

    acq_valid = acq_left != 0 && !acq_data;
    ready = bank_free && !(acq_valid && acq_first);
    acq_data = 1'b0;
    if (acq_valid && bank_free && !(cm_valid && !acq_first)) begin
      acq_left--;
      acq_data = 1'b1;
    end
    if (acq_valid && bank_free && cm_valid) acq_first = !acq_first;
    if (!ready) cm_low_cycles++;
    return ready;
  endfunction

  // MODEL PROCESS
  // Every model acts at the falling edge. DUT valids and readies only change at
  // the rising edge, so a handshake decided here completes at the next one.
  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  task automatic models_reset();
    rq.delete();
    awq.delete();
    wq.delete();
    bq.delete();
    ctx_pending = 1'b0;
    unit_pending = 1'b0;
    for (int rec_class = 0; rec_class < 5; rec_class++) begin
      send_q[rec_class].delete();
      beat_index[rec_class] = 0;
    end
    for (int source = 0; source < NEV; source++) ev_q[source].delete();
    aw_outstanding = 0;
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      m_arready = 1'b0;
      m_rvalid = 1'b0;
      m_awready = 1'b0;
      m_wready = 1'b0;
      m_bvalid = 1'b0;
      ctx_rsp_valid = 1'b0;
      unit_rsp_valid = 1'b0;
      cm_ready = 1'b0;
      rec_valid = '0;
      ev_valid = '0;
      for (int window = 0; window < 16; window++) begin
        reg_rdata[window] = '0;
        unit_rdata_next[window] = '0;
      end
    end else begin
      while (cmd_stage_q.size() != 0) begin
        staged_cmd_t staged;
        staged = cmd_stage_q.pop_front();
        put_command(staged.index, staged.words);
      end
      model_read();
      model_write();
      model_ctx();
      model_unit_cmd();
      model_units();
      model_producers();
      if (prm_valid) prm_log.push_back(prm);
      if (restart_valid) begin
        restart_log.push_back(restart_channel);
        restart_cycle_log.push_back(cycle);
      end
      // Ready is drawn before the handshake is judged, as for the AXI channels, because valid,
      // address and data already show the coming edge's values here.
      cm_ready = cm_users ? cm_users_ready() : !chance(cm_stall);
      if (cm_valid && cm_ready) begin
        cm_mem[int'(cm_addr)] = cm_data;
        cm_writes++;
        cm_last_cycle = cycle;
      end
    end
  end

  task automatic model_read();
    m_arready = !chance(ar_stall);
    if (m_arvalid && m_arready) begin
      int latency;
      latency = 2 + int'($urandom % 4);
      if (r_latency != 0) latency = int'(r_latency);
      `YF_CHECK_EQ(m_arsize, 3'b100, "arsize");
      `YF_CHECK_EQ(m_arburst, 2'b01, "arburst");
      `YF_CHECK((m_araddr & 64'hfff) + (64'(m_arlen) + 1) * 16 <= 64'h1000, "read burst crosses 4 KB");
      rq.push_back('{id: m_arid, addr: m_araddr, beats: int'(m_arlen) + 1, sent: 0,
                     ready_at: cycle + 64'(latency)});
      ar_log.push_back(m_araddr);
      ar_id_log.push_back(m_arid);
      ar_cycle_log.push_back(cycle);
    end
    m_rvalid = 1'b0;
    if (rq.size() != 0 && rq[0].ready_at <= cycle && !chance(r_stall) && m_rready) begin
      longint unsigned addr;
      addr = rq[0].addr + 64'(16 * rq[0].sent);
      m_rvalid = 1'b1;
      m_rid = rq[0].id;
      m_rdata = mem.exists(addr >> 4) ? mem[addr>>4] : '0;
      m_rresp = in_ranges(addr, read_errors) ? 2'b10 : 2'b00;
      m_rlast = rq[0].sent == rq[0].beats - 1;
      if (m_rlast && m_rid == 4'd1) load_last_beat_log.push_back(cycle);
      rq[0].sent++;
      if (rq[0].sent == rq[0].beats) void'(rq.pop_front());
    end
    r_held_command = rq.size() != 0 && !m_rvalid && rq[0].addr >= cmd_base &&
        rq[0].addr < cmd_base + (64'd32 << cmd_size_log2);
  endtask

  task automatic model_write();
    m_awready = !chance(aw_stall) && !aw_hold;
    if (m_awvalid && m_awready) begin
      `YF_CHECK_EQ(m_awsize, 3'b100, "awsize");
      `YF_CHECK_EQ(m_awburst, 2'b01, "awburst");
      `YF_CHECK((m_awaddr & 64'hfff) + (64'(m_awlen) + 1) * 16 <= 64'h1000, "write burst crosses 4 KB");
      awq.push_back('{addr: m_awaddr, beats: int'(m_awlen) + 1});
      aw_class_log.push_back(longint'(ring_of(m_awaddr)));
      aw_outstanding++;
      `YF_CHECK(aw_outstanding <= 8, "more than eight bursts outstanding");
    end
    m_wready = !chance(w_stall) && !w_hold;
    if (m_wvalid && m_wready) begin
      `YF_CHECK_EQ(m_wstrb, 16'hffff, "wstrb");
      wq.push_back('{data: m_wdata, last: m_wlast});
    end
    while (awq.size() != 0 && wq.size() >= awq[0].beats) begin
      aw_t aw;
      bit error;
      written_t record;
      int ring;
      aw = awq.pop_front();
      error = in_ranges(aw.addr, write_errors);
      for (int beat = 0; beat < aw.beats; beat++) begin
        w_t w;
        w = wq.pop_front();
        `YF_CHECK_EQ(w.last, beat == aw.beats - 1, "wlast");
        if (!error) mem[(aw.addr>>4)+64'(beat)] = w.data;
        for (int lane = 0; lane < 4; lane++) record.words[4*beat+lane] = w.data[32*lane+:32];
      end
      ring = ring_of(aw.addr);
      `YF_CHECK(ring >= 0, $sformatf("record write outside every ring at %0h", aw.addr));
      if (ring >= 0) begin
        `YF_CHECK_EQ(aw.beats, rec_beats(ring), "record burst length");
        record.offset = aw.addr - ring_base_tb[ring];
        record.error = error;
        record.at = cycle;
        written[ring].push_back(record);
      end
      bq.push_back('{resp: error ? 2'b10 : 2'b00, ready_at: cycle + 64'(1 + int'($urandom % 6)),
                     due: cycle + 64'(b_within), ring: ring});
    end
    m_bvalid = 1'b0;
    if (b_hold && b_start_ring >= 0 && bq.size() != 0 && u_dut.ring_start[b_start_ring]) begin
      m_bvalid = 1'b1;
      m_bresp = bq[0].resp;
      m_bid = '0;
      void'(bq.pop_front());
      aw_outstanding--;
      last_b_cycle = cycle;
      b_start_ring = -1;
    end else if (bq.size() != 0 && bq[0].ready_at <= cycle && m_bready && !b_hold &&
                 (!chance(b_stall) || (b_within != 0 && cycle >= bq[0].due))) begin
      m_bvalid = 1'b1;
      m_bresp = bq[0].resp;
      m_bid = '0;
      void'(bq.pop_front());
      aw_outstanding--;
      last_b_cycle = cycle;
    end
    b_held = '0;
    if (bq.size() != 0 && !m_bvalid && bq[0].ring >= 0) b_held[bq[0].ring] = 1'b1;
  endtask

  // The unit behind a unit command answers AID_FULL in the next cycle.
  task automatic model_unit();
    unit_rsp_valid = unit_pending;
    unit_pending = unit_valid;
  endtask

  task automatic model_ctx();
    ctx_rsp_valid = 1'b0;
    if (ctx_pending) begin
      ctx_rsp_valid = 1'b1;
      ctx_rsp_ok = ctx_next.ok;
      ctx_rsp_reason = ctx_next.reason;
      ctx_rsp_bank = ctx_next.bank;
      ctx_pending = 1'b0;
    end
    if (ctx_req_valid) begin
      ctx_log.push_back('{commit: ctx_req_commit, channel: ctx_req_channel, flags: ctx_req_flags,
                          not_before: ctx_req_not_before});
      ctx_next = (ctx_script.size() != 0) ? ctx_script.pop_front() : '{ok: 1'b1, reason: 8'd0, bank: 1'b0};
      ctx_pending = 1'b1;
    end
  endtask

  // A unit answers its command in the cycle after the request.
  task automatic model_unit_cmd();
    unit_rsp_valid = 1'b0;
    if (unit_pending) begin
      unit_rsp_valid = 1'b1;
      unit_rsp_ok = unit_next.ok;
      unit_rsp_reason = unit_next.reason;
      unit_pending = 1'b0;
    end
    if (unit_valid) begin
      unit_log.push_back(unit_words);
      unit_next = (unit_script.size() != 0) ? unit_script.pop_front() : '{ok: 1'b1, reason: 8'd0, bank: 1'b0};
      unit_pending = 1'b1;
    end
  endtask

  task automatic model_units();
    for (int window = 0; window < 16; window++) begin
      reg_rdata[window] = unit_rdata_next[window];
      unit_rdata_next[window] = '0;
      if (reg_req[window].req) begin
        int addr;
        addr = int'(reg_req[window].addr);
        unit_req_log.push_back(reg_req[window]);
        unit_req_window_log.push_back(window);
        if (reg_req[window].wr) begin
          unit_regs[window][addr] = reg_req[window].wdata;
        end else begin
          unit_rdata_next[window] = unit_regs[window].exists(addr) ? unit_regs[window][addr] :
              {16'h7e00 | 16'(window), 16'(addr)};
        end
      end
    end
  endtask

  task automatic model_producers();
    for (int rec_class = 0; rec_class < 4; rec_class++) begin
      if (rec_valid[rec_class] && !rec_ready[rec_class]) ready_low_seen[rec_class]++;
      rec_valid[rec_class] = 1'b0;
      if (send_q[rec_class].size() != 0 && !chance(rec_stall)) begin
        int beat;
        beat = beat_index[rec_class];
        rec_valid[rec_class] = 1'b1;
        rec[rec_class].data = send_q[rec_class][0].beats[beat];
        rec[rec_class].last = beat == send_q[rec_class][0].count - 1;
        if (rec_ready[rec_class]) begin
          if (rec[rec_class].last) begin
            void'(send_q[rec_class].pop_front());
            beat_index[rec_class] = 0;
            staged_at[rec_class].push_back(cycle);
          end else begin
            beat_index[rec_class]++;
          end
        end
      end
    end
  endtask

  // QUEUED SOURCE WAITS
  // A queued source may wait only while its own queue is full, and the queue holds two events of
  // that source, which are not yet written. So a source that waits has at least two events taken
  // and not written.
  localparam int QUEUED_PLACES = 2;

  bit queued_watch = 1'b0;
  int ev_taken[NEV];
  int queued_waits[NEV];

  function automatic logic [7:0] queued_code(int source);
    return (source == HANDOVER_SOURCE) ? 8'h09 : 8'h0b;
  endfunction

  function automatic void queued_check();
    for (int source = HANDOVER_SOURCE; source <= ACQUISITION_SOURCE; source++) begin
      int unwritten;
      if (!ev_valid[source] || ev_ready[source]) continue;
      queued_waits[source]++;
      unwritten = ev_taken[source];
      for (int index = 0; index < written[4].size(); index++) begin
        if (written[4][index].words[0][23:16] == queued_code(source)) unwritten--;
      end
      `YF_CHECK(unwritten >= QUEUED_PLACES,
                $sformatf("source %0d waits with %0d events in the host interface", source, unwritten));
    end
  endfunction

  function automatic void queued_watch_start();
    for (int source = 0; source < NEV; source++) begin
      ev_taken[source] = 0;
      queued_waits[source] = 0;
    end
    queued_watch = 1'b1;
  endfunction

  // The merger's ready follows its valid inputs within the cycle, so event
  // sources look at ready only after the inputs have settled.
  always @(negedge clk) begin
    if (rst_n) begin
      for (int source = 0; source < NEV; source++) begin
        ev_valid[source] = ev_q[source].size() != 0;
        if (ev_valid[source]) ev[source] = ev_q[source][0];
      end
      #1;
      if (queued_watch) queued_check();
      for (int source = 0; source < NEV; source++) begin
        if (ev_valid[source] && ev_ready[source]) begin
          void'(ev_q[source].pop_front());
          ev_taken[source]++;
        end
      end
    end
  end

  // COVER POINTS
  // write responses held back by the memory while a record of the class waits for its own
  c_b_stall_tracking : cover property (@(posedge clk) rst_n && m_bready && b_held[0]);
  c_b_stall_raw_dump : cover property (@(posedge clk) rst_n && m_bready && b_held[1]);
  c_b_stall_measurement : cover property (@(posedge clk) rst_n && m_bready && b_held[2]);
  c_b_stall_acquisition : cover property (@(posedge clk) rst_n && m_bready && b_held[3]);
  c_b_stall_event : cover property (@(posedge clk) rst_n && m_bready && b_held[4]);
  c_r_stall_command : cover property (@(posedge clk) rst_n && m_rready && r_held_command);

  // reject reasons in the first beat of an event record on its way to the ring
  logic w_first = 1'b1;
  logic reject_beat;
  logic [15:0] reject_reason;

  always @(posedge clk) begin
    if (!rst_n) w_first <= 1'b1;
    else if (m_wvalid && m_wready) w_first <= m_wlast;
  end

  assign reject_beat = rst_n && m_wvalid && m_wready && w_first && m_wdata[2:0] == 3'd4 &&
      m_wdata[23:16] == 8'h01;
  assign reject_reason = m_wdata[47:32];

  c_reject_opcode :
  cover property (@(posedge clk) reject_beat && reject_reason == 16'(REJ_OPCODE));

  c_reject_channel :
  cover property (@(posedge clk) reject_beat && reject_reason == 16'(REJ_CHANNEL));

  c_reject_busy :
  cover property (@(posedge clk) reject_beat && reject_reason == 16'(REJ_BUSY));

  c_reject_param :
  cover property (@(posedge clk) reject_beat && reject_reason == 16'(REJ_PARAM));

  c_reject_not_built :
  cover property (@(posedge clk) reject_beat && reject_reason == 16'(REJ_NOT_BUILT));

  c_reject_range :
  cover property (@(posedge clk) reject_beat && reject_reason == 16'(REJ_RANGE));

  c_reject_aid_order :
  cover property (@(posedge clk) reject_beat && reject_reason == 16'(REJ_AID_ORDER));

  c_reject_aid_full :
  cover property (@(posedge clk) reject_beat && reject_reason == 16'(REJ_AID_FULL));

  c_reject_ho_armed :
  cover property (@(posedge clk) reject_beat && reject_reason == 16'(REJ_HO_ARMED));

  c_reject_ho_source :
  cover property (@(posedge clk) reject_beat && reject_reason == 16'(REJ_HO_SOURCE));

  c_reject_ho_target :
  cover property (@(posedge clk) reject_beat && reject_reason == 16'(REJ_HO_TARGET));

  c_reject_not_running :
  cover property (@(posedge clk) reject_beat && reject_reason == 16'(REJ_NOT_RUNNING));

  c_reject_acq_busy :
  cover property (@(posedge clk) reject_beat && reject_reason == 16'(REJ_ACQ_BUSY));

  c_reject_incomplete :
  cover property (@(posedge clk) reject_beat && reject_reason == 16'(REJ_INCOMPLETE));

  c_reject_short_code :
  cover property (@(posedge clk) reject_beat && reject_reason == 16'(REJ_SHORT_CODE));

  c_reject_mode :
  cover property (@(posedge clk) reject_beat && reject_reason == 16'(REJ_MODE));

  c_reject_nonfinite :
  cover property (@(posedge clk) reject_beat && reject_reason == 16'(REJ_NONFINITE));

  // AXI4-LITE HOST
  // One driver process performs every access, and the tasks below only post a
  // request and wait for it. Keeping the handshake loops out of the call sites
  // keeps the compiled testbench small.
  logic [15:0] host_addr;
  logic [31:0] host_wdata;
  logic [3:0] host_strb;
  bit host_write;
  bit host_pending = 1'b0;
  logic [31:0] host_rdata;
  logic [1:0] host_resp;
  bit host_check_resp;  // the driver checks for OKAY
  bit host_check_data;  // the driver checks read data under host_mask
  logic [31:0] host_expect;
  logic [31:0] host_mask;
  string host_what;

  initial begin : host_driver
    forever begin
      bit aw_done;
      bit w_done;
      bit got;
      wait (host_pending);
      @(negedge clk);
      if (host_write) begin
        s_awaddr = host_addr;
        s_awvalid = 1'b1;
        s_wdata = host_wdata;
        s_wstrb = host_strb;
        s_wvalid = 1'b1;
        aw_done = 1'b0;
        w_done = 1'b0;
        while (!(aw_done && w_done)) begin
          #1;
          if (s_awvalid && s_awready) aw_done = 1'b1;
          if (s_wvalid && s_wready) w_done = 1'b1;
          @(negedge clk);
          if (aw_done) s_awvalid = 1'b0;
          if (w_done) s_wvalid = 1'b0;
        end
        s_bready = 1'b1;
        got = 1'b0;
        while (!got) begin
          #1;
          got = s_bvalid;
          host_resp = s_bresp;
          @(negedge clk);
        end
        s_bready = 1'b0;
      end else begin
        s_araddr = host_addr;
        s_arvalid = 1'b1;
        got = 1'b0;
        while (!got) begin
          #1;
          got = s_arready;
          @(negedge clk);
        end
        s_arvalid = 1'b0;
        s_rready = 1'b1;
        got = 1'b0;
        while (!got) begin
          #1;
          got = s_rvalid;
          host_rdata = s_rdata;
          host_resp = s_rresp;
          @(negedge clk);
        end
        s_rready = 1'b0;
      end
      if (host_check_resp) begin
        `YF_CHECK_EQ(host_resp, 2'b00, $sformatf("response at %04h", host_addr));
      end
      if (host_check_data) begin
        `YF_CHECK_EQ(host_rdata & host_mask, host_expect, host_what);
      end
      host_pending = 1'b0;
    end
  end

  task automatic axil_write(input logic [15:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [1:0] resp);
    host_addr = addr;
    host_wdata = data;
    host_strb = strb;
    host_write = 1'b1;
    host_check_resp = 1'b0;
    host_check_data = 1'b0;
    host_pending = 1'b1;
    wait (!host_pending);
    resp = host_resp;
  endtask

  task automatic axil_read(input logic [15:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    host_addr = addr;
    host_write = 1'b0;
    host_check_resp = 1'b0;
    host_check_data = 1'b0;
    host_pending = 1'b1;
    wait (!host_pending);
    data = host_rdata;
    resp = host_resp;
  endtask

  task automatic host_access(input bit write, input logic [15:0] addr, input logic [31:0] data,
                             input bit check_data, input logic [31:0] mask,
                             input logic [31:0] expected, input string what);
    host_addr = addr;
    host_wdata = data;
    host_strb = 4'hf;
    host_write = write;
    host_check_resp = 1'b1;
    host_check_data = check_data;
    host_mask = mask;
    host_expect = expected;
    host_what = what;
    host_pending = 1'b1;
    wait (!host_pending);
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data);
    host_access(1'b1, addr, data, 1'b0, '0, '0, "");
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data);
    host_access(1'b0, addr, '0, 1'b0, '0, '0, "");
    data = host_rdata;
  endtask

  task automatic expect_reg(input logic [15:0] addr, input logic [31:0] expected, input string what);
    host_access(1'b0, addr, '0, 1'b1, '1, expected, what);
  endtask

  task automatic expect_bits(input logic [15:0] addr, input logic [31:0] mask,
                             input logic [31:0] expected, input string what);
    host_access(1'b0, addr, '0, 1'b1, mask, expected, what);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // RESET
  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    s_awvalid = 1'b0;
    s_wvalid = 1'b0;
    s_arvalid = 1'b0;
    s_bready = 1'b0;
    s_rready = 1'b0;
    models_reset();
    repeat (cycles) begin
      #1;
      `YF_CHECK(!s_awready && !s_wready && !s_arready && !s_bvalid && !s_rvalid, "slave quiet in reset");
      `YF_CHECK(!m_awvalid && !m_wvalid && !m_arvalid && !irq, "master quiet in reset");
      `YF_CHECK(rec_ready == '0 && ev_ready == '0, "producers held in reset");
      @(negedge clk);
    end
    rst_n = 1'b1;
  endtask

  // RING SETUP
  task automatic ring_setup(int ring, longint unsigned base, int size_log2, int credit,
                            int coal_count, int coal_timer);
    logic [15:0] addrs[8];
    logic [31:0] values[8];
    ring_base_tb[ring] = base;
    ring_bytes_tb[ring] = 64'd1 << size_log2;
    addrs = '{ring_reg(ring, R_BASE_LO), ring_reg(ring, R_BASE_HI), ring_reg(ring, R_SIZE),
              ring_reg(ring, R_CREDIT), ring_reg(ring, R_COAL_COUNT), ring_reg(ring, R_COAL_TIMER),
              ring_reg(ring, R_RD), ring_reg(ring, R_CTRL)};
    values = '{base[31:0], base[63:32], 32'(size_log2), 32'(credit), 32'(coal_count),
               32'(coal_timer), 32'd0, 32'd1};
    for (int index = 0; index < 8; index++) wr(addrs[index], values[index]);
  endtask

  task automatic wait_sent(int timeout);
    int waited = 0;
    while (waited < timeout) begin
      bit busy = 1'b0;
      for (int rec_class = 0; rec_class < 5; rec_class++) busy |= send_q[rec_class].size() != 0;
      for (int source = 0; source < NEV; source++) busy |= ev_q[source].size() != 0;
      busy |= awq.size() != 0 || bq.size() != 0 || aw_outstanding != 0;
      if (!busy) break;
      @(negedge clk);
      waited++;
    end
    wait_cycles(60);
    `YF_CHECK(waited < timeout, "traffic did not drain");
  endtask

  // Checks that the written records of a ring are the given ids, in order,
  // at consecutive offsets starting from first_offset.
  task automatic check_ring_ids(int ring, int ids[$], longint unsigned first_offset);
    longint unsigned offset;
    int size;
    offset = first_offset;
    size = 16 * rec_beats(ring);
    `YF_CHECK_EQ(written[ring].size(), ids.size(), $sformatf("records written to ring %0d", ring));
    for (int index = 0; index < written[ring].size() && index < ids.size(); index++) begin
      written_t record;
      record = written[ring][index];
      `YF_CHECK_EQ(record.offset, offset, $sformatf("ring %0d record %0d offset", ring, index));
      for (int word = 0; word < 4 * rec_beats(ring); word++) begin
        `YF_CHECK_EQ(record.words[word], rec_word(ring, ids[index], word),
                     $sformatf("ring %0d record %0d word %0d", ring, index, word));
      end
      offset = (offset + 64'(size)) % ring_bytes_tb[ring];
    end
  endtask

  // COMMANDS
  int cmd_tail = 0;

  function automatic void put_command(int index, logic [31:0] words[8]);
    longint unsigned addr;
    addr = cmd_base + 64'(32 * index);
    for (int word = 0; word < 8; word++) mem_set_word(addr + 64'(4 * word), words[word]);
  endfunction

  function automatic logic [31:0] header(logic [7:0] opcode, logic [7:0] channel, logic [15:0] arg);
    return {arg, channel, opcode};
  endfunction

  task automatic cmd_queue_setup();
    logic [15:0] addrs[5];
    logic [31:0] values[5];
    addrs = '{A_CMD_BASE_LO, A_CMD_BASE_HI, A_CMD_SIZE, A_CMD_TAIL, A_CMD_CTRL};
    values = '{cmd_base[31:0], cmd_base[63:32], 32'(cmd_size_log2), 32'd0, 32'd1};
    for (int index = 0; index < 5; index++) wr(addrs[index], values[index]);
    cmd_tail = 0;
  endtask

  // Commands are copied into host memory by the model process at the next
  // falling edge, ahead of the doorbell write.
  task automatic push_command(logic [31:0] words[8]);
    cmd_stage_q.push_back('{index: cmd_tail, words: words});
    cmd_tail = (cmd_tail + 1) % (1 << cmd_size_log2);
  endtask

  task automatic ring_doorbell();
    wr(A_CMD_TAIL, 32'(cmd_tail));
  endtask

  task automatic wait_head(int head, int timeout);
    logic [31:0] data;
    int tries = 0;
    do begin
      rd(A_CMD_HEAD, data);
      tries++;
    end while (data != 32'(head) && tries < timeout);
    `YF_CHECK_EQ(data, 32'(head), "CMD_HEAD reached");
  endtask

  // EVENT RECORDS
  typedef struct {
    logic [7:0] code;
    logic [6:0] channel;
    logic [15:0] arg;
    logic [63:0] stamp;
    logic [31:0] data0;
    logic [31:0] data1;
  } ev_rec_t;

  function automatic ev_rec_t decode_event(written_t record);
    ev_rec_t event_record;
    event_record.code = record.words[0][23:16];
    event_record.channel = record.words[0][14:8];
    event_record.arg = record.words[1][15:0];
    event_record.stamp = {record.words[3], record.words[2]};
    event_record.data0 = record.words[4];
    event_record.data1 = record.words[5];
    return event_record;
  endfunction

  function automatic void check_event_format(written_t record);
    `YF_CHECK_EQ(record.words[0][7:0], 8'h04, "event header class");
    `YF_CHECK_EQ(record.words[0][31:24], 8'h00, "event header top byte");
    `YF_CHECK_EQ(record.words[1][31:16], 16'h0000, "event word 1 top");
    `YF_CHECK_EQ(record.words[6], 32'h0, "event word 6");
    `YF_CHECK_EQ(record.words[7], 32'h0, "event word 7");
  endfunction

  // REFERENCE COMMAND OUTCOME
  // Written from the command and lane parameter tables of the specification.
  function automatic bit ref_lane_ok(int word, logic [31:0] data);
    int n;
    int m;
    int sec;
    case (word)
      0: return data[13:0] >= 1 && data[13:0] <= 10230;
      1, 3: return data[17:14] <= 14;
      7: begin
        n = int'(data[4:0]);
        m = int'(data[7:5]);
        sec = int'(data[14:8]);
        if (n < 1 || n > 20 || m < 1 || m > MAX_M || sec < 1 || sec > 100) return 0;
        return int'(data[19:15]) < n && int'(data[22:20]) < m && int'(data[29:23]) < sec;
      end
      default: return 1;
    endcase
  endfunction

  function automatic bit ref_addr_ok(int addr);
    int unit;
    int word;
    unit = (addr >> 8) & 255;
    word = addr & 255;
    case (unit)
      0: return word < 13;
      1: return word < 5;
      2: return word < 16;
      3: return word < 12;
      4: return word < 22;
      default: return 0;
    endcase
  endfunction

  // Static reason, 0 when the command passes to the context store or runs.
  function automatic int ref_static_reason(logic [31:0] words[8]);
    int opcode;
    int channel;
    int count;
    bit needs_channel;
    opcode = int'(words[0][7:0]);
    channel = int'(words[0][15:8]);
    if (opcode > 8) return 1;
    needs_channel = opcode inside {1, 2, 3, 4, 8};
    if (needs_channel && channel >= NUM_CHANNELS) return 2;
    if (opcode == 3 && int'(words[1][6:0]) >= NUM_CHANNELS) return 2;
    foreach (not_built_ops[index]) if (opcode == not_built_ops[index]) return 5;
    if (opcode == 1) begin
      count = int'(words[0][18:16]);
      if (count < 1 || count > 6) return 4;
      for (int index = 0; index < count; index++) begin
        int addr;
        addr = (int'(words[1][15:0]) + index) & 32'hffff;
        if (!ref_addr_ok(addr)) return 4;
        if ((addr >> 8) == 0 && !ref_lane_ok(addr & 255, words[2+index])) return 4;
      end
    end
    if (opcode == 6) begin
      longint count_words;
      longint first;
      count_words = longint'(words[2]);
      first = longint'(words[1][14:0]);
      if (count_words == 0 || first + count_words > 20480 || words[4][3:0] != 0) return 6;
    end
    return 0;
  endfunction

  // LATENCY PROBES
  // Cycle numbers of the handshakes that the latency rules of the specification start from.
  longint unsigned probe_take = 0;
  longint unsigned probe_aw = 0;
  longint unsigned probe_w = 0;
  longint unsigned probe_b = 0;
  longint unsigned probe_status = 0;
  longint unsigned probe_irq = 0;
  bit              probe_on = 0;
  int              probe_source = 0;

  always @(posedge clk) begin
    if (probe_on) begin
      if (ev_valid[probe_source] && ev_ready[probe_source] && probe_take == 0) probe_take = cycle;
      if (m_awvalid && probe_aw == 0) probe_aw = cycle;
      if (m_wvalid && probe_w == 0) probe_w = cycle;
      if (m_bvalid && m_bready && probe_b == 0) probe_b = cycle;
      if (u_dut.u_regs.irq_status_r[4] && probe_status == 0) probe_status = cycle;
      if (irq && probe_irq == 0) probe_irq = cycle;
    end
  end

  task automatic probe_event(int timer);
    probe_take = 0;
    probe_aw = 0;
    probe_w = 0;
    probe_b = 0;
    probe_status = 0;
    probe_irq = 0;
    probe_on = 1;
    ev_q[probe_source].push_back('{code: 8'h02, channel: 7'd3, arg: 16'd7, time_stamp: 64'h42,
                                   data0: 32'h1, data1: 32'h2});
    wait_cycles(200 + timer);
    probe_on = 0;
    `YF_CHECK(probe_take != 0 && probe_aw != 0 && probe_b != 0 && probe_irq != 0,
              "every latency probe fired");
  endtask

  task automatic test_latency();
    logic [31:0] value;
    aw_stall = 0;
    w_stall = 0;
    b_stall = 0;
    wr(A_IRQ_ENABLE, 32'h10);

    // count rule with a threshold of one
    ring_setup(4, 64'h0000_000c_0000_0000, 16, 1, 1, 0);
    wait_cycles(20);
    for (int round = 0; round < 4; round++) begin
      probe_event(0);
      $display("event taken %0d, AW +%0d, W +%0d, response +%0d, status +%0d, irq +%0d",
               probe_take, probe_aw - probe_take, probe_w - probe_take, probe_b - probe_take,
               probe_status - probe_b, probe_irq - probe_b);
      `YF_CHECK_EQ(probe_aw - probe_take, 64'd4, "AW of the event record 4 cycles after the event");
      `YF_CHECK_EQ(probe_w - probe_take, 64'd4, "first W beat 4 cycles after the event");
      `YF_CHECK_EQ(probe_status - probe_b, 64'd1, "IRQ_STATUS[4] the cycle after the response");
      `YF_CHECK_EQ(probe_irq - probe_b, 64'd2, "o_irq two cycles after the response");
      wr(A_IRQ_STATUS, 32'h10);
      rd(A_IRQ_STATUS, value);
      `YF_CHECK_EQ(value & 32'h10, 32'h0, "IRQ_STATUS[4] cleared");
    end

    // a source behind a queue, whose event the merge takes one cycle after the offer
    probe_source = HANDOVER_SOURCE;
    probe_event(0);
    $display("queued event offered %0d, AW +%0d, W +%0d", probe_take, probe_aw - probe_take,
             probe_w - probe_take);
    `YF_CHECK_EQ(probe_aw - probe_take, 64'd5, "AW of a queued event 5 cycles after the offer");
    `YF_CHECK_EQ(probe_w - probe_take, 64'd5, "first W beat of a queued event 5 cycles after the offer");
    wr(A_IRQ_STATUS, 32'h10);
    probe_source = 0;

    // timer rule alone
    for (int round = 0; round < 3; round++) begin
      int timer;
      timer = 5 + 37 * round;
      ring_setup(4, 64'h0000_000c_0000_0000, 16, 1, 0, timer);
      wait_cycles(20);
      probe_event(timer);
      $display("timer %0d: status +%0d, irq +%0d after the response", timer,
               probe_status - probe_b, probe_irq - probe_b);
      `YF_CHECK_EQ(probe_status - probe_b, 64'(timer + 1), "IRQ_STATUS[4] by the timer rule");
      `YF_CHECK_EQ(probe_irq - probe_b, 64'(timer + 2), "o_irq by the timer rule");
      wr(A_IRQ_STATUS, 32'h10);
      wr(ring_reg(4, R_CTRL), 32'd0);
    end
  endtask

  // BACKED-UP EVENT PATH
  // Loop unit stand-in, from the loop unit's parameters: a request at most every 16 cycles, and
  // only while the eight-entry event buffer has room for an event from every request in flight.
  // Every request gives a LOCK event a pipeline delay later.
  localparam int LOOP_SOURCE = 2;
  localparam int LOOP_SPACING = 16;
  localparam int LOOP_BUFFER = 8;
  localparam int LOOP_DELAY = 47;

  bit loop_on = 1'b0;
  int loop_waiting = 0;  // update items queued at the scheduler
  int loop_channel = 0;
  longint unsigned loop_last_take = 0;
  longint unsigned loop_due[$];  // cycles at which the events of requests in flight arrive
  longint unsigned loop_takes[$];
  event_t loop_events[$];
  int loop_full_cycles = 0;

  always @(negedge clk) begin
    if (rst_n && loop_on) begin
      #2;
      while (loop_due.size() != 0 && loop_due[0] <= cycle) begin
        event_t item;
        item = '{code: EV_LOCK, channel: 7'(loop_channel), arg: 16'($urandom_range(15)),
                 time_stamp: 64'h7700_0000 + 64'(loop_channel), data0: $urandom, data1: $urandom};
        ev_q[LOOP_SOURCE].push_back(item);
        loop_events.push_back(item);
        loop_channel = (loop_channel + 1) % NUM_CHANNELS;
        void'(loop_due.pop_front());
      end
      if (ev_q[LOOP_SOURCE].size() + loop_due.size() >= LOOP_BUFFER) loop_full_cycles++;
      if (loop_waiting != 0 && (loop_takes.size() == 0 || cycle >= loop_last_take + 64'(LOOP_SPACING)) &&
          ev_q[LOOP_SOURCE].size() + loop_due.size() < LOOP_BUFFER) begin
        loop_takes.push_back(cycle);
        loop_last_take = cycle;
        loop_due.push_back(cycle + 64'(LOOP_DELAY));
        loop_waiting--;
      end
    end
  end

  // Every channel's lock detector changes in one interval while classes 0 to 3 flood the writer.
  // The event class's service interval and the loop unit's A follow the credit rule.
  task automatic lock_round(int credits[4], int first_ids[4]);
    longint unsigned queued_at;
    longint unsigned worst_gap;
    int service;
    int spacing;
    int first_take;
    int first_event;
    service = 2;
    for (int rec_class = 0; rec_class < 4; rec_class++) begin
      wr(ring_reg(rec_class, R_CREDIT), 32'(credits[rec_class]));
      service += rec_beats(rec_class) * credits[rec_class];
      send_records(rec_class, first_ids[rec_class], 128 * credits[rec_class] + 64);
    end
    spacing = (service > LOOP_SPACING) ? service : LOOP_SPACING;
    wait_cycles(200);
    first_take = loop_takes.size();
    first_event = loop_events.size();
    loop_full_cycles = 0;
    queued_at = cycle;
    loop_waiting = NUM_CHANNELS;
    while (loop_waiting != 0 && cycle < queued_at + 600000) @(negedge clk);
    `YF_CHECK_EQ(loop_waiting, 0, "every update item taken by the loop unit");
    worst_gap = 0;
    for (int index = first_take + 1; index < loop_takes.size(); index++) begin
      longint unsigned gap;
      gap = loop_takes[index] - loop_takes[index-1];
      if (gap > worst_gap) worst_gap = gap;
    end
    $display("credits %0d %0d %0d %0d: A %0d, widest gap %0d, last item after %0d of %0d cycles",
             credits[0], credits[1], credits[2], credits[3], spacing, worst_gap,
             loop_takes[loop_takes.size()-1] - queued_at, 128 * spacing + 1);
    `YF_CHECK(worst_gap <= 64'(spacing), $sformatf("loop unit waited %0d cycles, A is %0d", worst_gap, spacing));
    `YF_CHECK(worst_gap > 64'(LOOP_SPACING), "the event path set the pace");
    `YF_CHECK(loop_full_cycles > 0, "the loop unit's event buffer filled");
    `YF_CHECK(loop_takes[loop_takes.size()-1] - queued_at <= 64'(128 * spacing + 1),
              "last update item within 128 A + 1 cycles");
    while (loop_due.size() != 0) @(negedge clk);
    wait_sent(40000);
    `YF_CHECK_EQ(loop_events.size() - first_event, NUM_CHANNELS, "one LOCK event per channel");
    `YF_CHECK(written[4][written[4].size()-1].at < queued_at + 600000,
              "every LOCK event written inside one code period");
  endtask

  task automatic test_lock_burst();
    int ids[$];
    aw_stall = 0;
    w_stall = 0;
    b_stall = 30;
    b_within = 13;
    ring_setup(0, 64'h0000_000d_0000_0000, 20, 1, 0, 0);
    ring_setup(1, 64'h0000_000d_1000_0000, 20, 1, 0, 0);
    ring_setup(2, 64'h0000_000d_2000_0000, 20, 1, 0, 0);
    ring_setup(3, 64'h0000_000d_3000_0000, 20, 1, 0, 0);
    ring_setup(4, 64'h0000_000d_4000_0000, 20, 1, 0, 0);
    loop_on = 1'b1;
    lock_round('{1, 1, 1, 1}, '{0, 0, 0, 0});
    lock_round('{2, 1, 1, 3}, '{192, 192, 192, 192});
    loop_on = 1'b0;

    `YF_CHECK_EQ(written[4].size(), loop_events.size(), "event records");
    for (int index = 0; index < written[4].size() && index < loop_events.size(); index++) begin
      ev_rec_t got;
      check_event_format(written[4][index]);
      got = decode_event(written[4][index]);
      `YF_CHECK_EQ({got.code, got.channel, got.arg, got.stamp, got.data0, got.data1},
                   {loop_events[index].code, loop_events[index].channel, loop_events[index].arg,
                    loop_events[index].time_stamp, loop_events[index].data0,
                    loop_events[index].data1}, $sformatf("LOCK event record %0d", index));
    end
    for (int rec_class = 0; rec_class < 4; rec_class++) begin
      int total;
      total = 192 + 128 * ((rec_class == 0) ? 2 : (rec_class == 3) ? 3 : 1) + 64;
      ids.delete();
      for (int id = 0; id < total; id++) ids.push_back(id);
      check_ring_ids(rec_class, ids, 0);
      expect_reg(ring_reg(rec_class, R_OVERFLOW), 32'd0, "nothing dropped");
    end
    expect_reg(ring_reg(4, R_OVERFLOW), 32'd0, "no event dropped");
  endtask

  // COMMAND TIMING
  // Cycles of the command reads and of the decoder's requests at the ports, from which the two
  // runs of a test are compared.
  longint unsigned mark_at[$];
  string mark_what[$];
  int queued_ready_low = 0;  // cycles out of reset with the ready of a queued source low

  always @(posedge clk) begin
    if (rst_n) begin
      if (ctx_req_valid) begin
        mark_at.push_back(cycle);
        mark_what.push_back("context request");
      end
      if (prm_valid) begin
        mark_at.push_back(cycle);
        mark_what.push_back("parameter write");
      end
      if (unit_valid) begin
        mark_at.push_back(cycle);
        mark_what.push_back("unit command");
      end
      if (restart_valid) begin
        mark_at.push_back(cycle);
        mark_what.push_back("restart");
      end
      if (!ev_ready[HANDOVER_SOURCE] || !ev_ready[ACQUISITION_SOURCE]) queued_ready_low++;
    end
  end

  task automatic timing_setup(int cmd_log2);
    apply_reset(5);
    written[4].delete();
    ar_log.delete();
    ar_id_log.delete();
    ar_cycle_log.delete();
    load_last_beat_log.delete();
    ctx_log.delete();
    unit_log.delete();
    prm_log.delete();
    restart_log.delete();
    mark_at.delete();
    mark_what.delete();
    queued_ready_low = 0;
    ar_stall = 0;
    r_stall = 0;
    r_latency = 4;
    cmd_size_log2 = cmd_log2;
    cmd_queue_setup();
  endtask

  // Marks and command reads after the first command read, in cycles from it.
  task automatic timing_marks(int first_read, output longint unsigned marks[$],
                              output string whats[$]);
    longint unsigned start;
    marks.delete();
    whats.delete();
    start = ar_cycle_log[first_read];
    for (int index = first_read + 1; index < ar_cycle_log.size(); index++) begin
      marks.push_back(ar_cycle_log[index] - start);
      whats.push_back($sformatf("read of burst %0d", index - first_read));
    end
    foreach (mark_at[index]) begin
      if (mark_at[index] < start) continue;
      marks.push_back(mark_at[index] - start);
      whats.push_back(mark_what[index]);
    end
  endtask

  function automatic void compare_marks(longint unsigned quiet[$], longint unsigned busy[$],
                                        string whats[$]);
    `YF_CHECK_EQ(busy.size(), quiet.size(), "command marks in both runs");
    foreach (quiet[index]) begin
      if (index >= busy.size()) break;
      `YF_CHECK_EQ(busy[index], quiet[index], $sformatf("cycle of mark %0d (%s)", index, whats[index]));
    end
  endfunction

  // REJECTS AGAINST A BACKED-UP EVENT PATH
  // The same commands run twice, once with the event path free and once with every write
  // response held and classes 0 to 3 and the timebase filling the ring writer. Every command after
  // a reject must be presented in the same cycle in both runs, and every reject must be written
  // once the responses return.
  localparam int TIMING_COMMANDS = 19;

  task automatic timing_commands();
    logic [31:0] frame_ok;
    push_command('{header(8'h09, 8'd1, 16'd0), 0, 0, 0, 0, 0, 0, 0});
    push_command('{header(8'h01, 8'd9, 16'd2), 32'h0008, 32'h11, 32'h22, 0, 0, 0, 0});
    push_command('{header(8'h07, 8'd0, 16'd1), 0, 32'h55, 32'h1, 32'h1234, 0, 0, 0});
    push_command('{header(8'h08, 8'd3, 16'd0), 0, 0, 0, 0, 0, 0, 0});
    for (int index = 0; index < 10; index++) begin
      if (index % 2 == 0) push_command('{header(8'(8'h0a + index), 8'd2, 16'd0), 0, 0, 0, 0, 0, 0, 0});
      else push_command('{header(8'h01, 8'd200, 16'd1), 32'h0008, 32'h1, 0, 0, 0, 0, 0});
    end
    push_command('{header(8'h02, 8'd12, 16'h0011), 0, 32'h100, 32'h0, 0, 0, 0, 0});
    push_command('{header(8'h04, 8'd44, 16'd0), 32'd2000, 32'hffff_fc00, 0, 32'd900, 0, 0, 0});
    push_command('{header(8'h02, 8'd13, 16'h0001), 0, 0, 0, 0, 0, 0, 0});
    push_command('{header(8'h08, 8'd5, 16'd0), 0, 0, 0, 0, 0, 0, 0});
    push_command('{header(8'h00, 8'd0, 16'd0), 0, 0, 0, 0, 0, 0, 0});
  endtask

  task automatic timing_run(bit backed_up, output longint unsigned marks[$], output string whats[$],
                            output longint unsigned stamps[$]);
    int first_read;
    timing_setup(5);
    aw_stall = 0;
    w_stall = 0;
    b_stall = 0;
    for (int ring = 0; ring < 5; ring++) begin
      ring_setup(ring, 64'h0000_0010_0000_0000 + 64'(ring) * 64'h100_0000, 16, 1, 0, 0);
      written[ring].delete();
    end

    if (backed_up) begin
      b_hold = 1'b1;
      for (int rec_class = 0; rec_class < 4; rec_class++) send_records(rec_class, 0, 4);
      for (int index = 0; index < 12; index++) begin
        ev_q[1].push_back('{code: 8'h07, channel: '0, arg: 16'(index), time_stamp: 64'(index),
                            data0: '0, data1: '0});
      end
      while (aw_outstanding != 8) @(negedge clk);
      wait_cycles(50);
      `YF_CHECK(ev_q[1].size() != 0, "timebase events wait for the event path");
    end

    ctx_script = '{'{ok: 1'b1, reason: 8'h00, bank: 1'b1}, '{ok: 1'b0, reason: REJ_BUSY, bank: 1'b0},
                   '{ok: 1'b1, reason: 8'h00, bank: 1'b0}};
    unit_script = '{'{ok: 1'b1, reason: 8'h00, bank: 1'b0},
                    '{ok: 1'b0, reason: REJ_AID_FULL, bank: 1'b0}};
    timing_commands();
    first_read = ar_cycle_log.size();
    ring_doorbell();
    wait_head(TIMING_COMMANDS, 2000);
    wait_cycles(20);

    // three events from each queued source in three cycles in a row, the third waiting for its
    // queue
    if (backed_up) begin
      queued_watch_start();
      for (int index = 0; index < 3; index++) begin
        ev_q[HANDOVER_SOURCE].push_back('{code: EV_HANDOVER, channel: 7'(index), arg: 16'd0,
                                          time_stamp: 64'(100 + index), data0: 32'(index),
                                          data1: 32'd9});
        ev_q[ACQUISITION_SOURCE].push_back('{code: EV_ACQ_ABORTED, channel: '0,
                                             arg: 16'(index), time_stamp: 64'(200 + index),
                                             data0: 32'd1, data1: '0});
      end
      wait_cycles(20);
      `YF_CHECK_EQ(aw_outstanding, 8, "write path still held");
      `YF_CHECK(queued_waits[HANDOVER_SOURCE] > 0, "third hand-over event waits");
      `YF_CHECK(queued_waits[ACQUISITION_SOURCE] > 0, "third acquisition event waits");
      b_hold = 1'b0;
    end
    wait_sent(40000);
    queued_watch = 1'b0;
    timing_marks(first_read, marks, whats);

    stamps.delete();
    for (int index = 0; index < written[4].size(); index++) begin
      ev_rec_t got;
      got = decode_event(written[4][index]);
      if (got.code == 8'h01) stamps.push_back(got.stamp - ar_cycle_log[first_read]);
    end
  endtask

  task automatic test_cmd_event_queue();
    longint unsigned quiet[$];
    longint unsigned busy[$];
    string whats[$];
    string busy_whats[$];
    longint unsigned quiet_stamps[$];
    longint unsigned busy_stamps[$];
    int rejected[$];
    int kept_handover;
    int kept_acquisition;

    rejected = '{0, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15};

    timing_run(1'b0, quiet, whats, quiet_stamps);
    `YF_CHECK_EQ(quiet_stamps.size(), rejected.size(), "every reject written with a free path");
    expect_reg(ring_reg(4, R_OVERFLOW), 32'd0, "no event dropped with a free path");
    `YF_CHECK_EQ(queued_ready_low, 0, "queued sources ready in every cycle");

    timing_run(1'b1, busy, busy_whats, busy_stamps);
    $display("%0d marks, the last %0d cycles after the first command read", quiet.size(),
             quiet.size() != 0 ? quiet[quiet.size()-1] : 0);
    compare_marks(quiet, busy, whats);

    // every reject with its time, and every event of the queued sources
    `YF_CHECK_EQ(busy_stamps.size(), rejected.size(), "every reject written with a held path");
    foreach (busy_stamps[index]) begin
      if (index >= quiet_stamps.size()) break;
      `YF_CHECK_EQ(busy_stamps[index], quiet_stamps[index], $sformatf("time of reject %0d", index));
    end
    kept_handover = 0;
    kept_acquisition = 0;
    for (int index = 0, reject = 0; index < written[4].size(); index++) begin
      ev_rec_t got;
      got = decode_event(written[4][index]);
      if (got.code == 8'h01) begin
        if (reject < rejected.size()) begin
          `YF_CHECK_EQ(got.data0, 32'(rejected[reject]), $sformatf("ring index of reject %0d", reject));
        end
        reject++;
      end
      if (got.code == EV_HANDOVER) begin
        `YF_CHECK_EQ(got.data0, 32'(kept_handover), "hand-over events in order");
        kept_handover++;
      end
      if (got.code == EV_ACQ_ABORTED) begin
        `YF_CHECK_EQ(got.arg, 16'(kept_acquisition), "acquisition events in order");
        kept_acquisition++;
      end
    end
    `YF_CHECK_EQ(kept_handover, 3, "every hand-over event written");
    `YF_CHECK_EQ(kept_acquisition, 3, "every acquisition event written");
    expect_reg(ring_reg(4, R_OVERFLOW), 32'd0, "no event dropped with a held path");
  endtask

  // CODE LOAD AGAINST BUSY CODE MEMORY
  // One CODE_LOAD and two commands behind it, run once with the code memory always ready and once
  // with the lane and acquisition model above on the load's bank. The bursts, the end of the load,
  // CODE_LOADED and the commands behind it must come in the same cycles in both runs.
  localparam int LOAD_SPACING = 1282;

  task automatic pace_run(bit busy, output longint unsigned marks[$], output string whats[$]);
    longint unsigned source;
    longint unsigned stamp;
    longint unsigned load_start;
    int first_read;
    int count;
    int first;
    int load_bursts;
    ev_rec_t got;
    timing_setup(4);
    ring_setup(4, 64'h0000_0011_0000_0000, 12, 1, 0, 0);
    cm_mem.delete();
    cm_writes = 0;
    cm_stall = 0;
    source = 64'h0000_0003_0004_0040;
    count = 150;
    first = 1000;
    for (int word = 0; word < count; word++) begin
      mem_set_word(source + 64'(4 * word), 32'h7a5e_0000 ^ (32'(word) * 32'h3c6f));
    end
    push_command('{header(8'h06, 8'd0, 16'd0), 32'(first), 32'(count), 0, source[31:0], source[63:32], 0, 0});
    push_command('{header(8'h08, 8'd7, 16'd0), 0, 0, 0, 0, 0, 0, 0});
    push_command('{header(8'h00, 8'd0, 16'd0), 0, 0, 0, 0, 0, 0, 0});
    first_read = ar_cycle_log.size();
    ring_doorbell();
    if (busy) begin
      while (ar_cycle_log.size() < first_read + 2) @(negedge clk);
      load_start = cycle;
      cm_users_start();
    end
    wait_head(3, 20000);
    wait_sent(2000);
    cm_users = 1'b0;

    `YF_CHECK_EQ(cm_writes, count, "code words written");
    for (int word = 0; word < count; word++) begin
      if (cm_mem.exists(first + word)) begin
        `YF_CHECK_EQ(cm_mem[first+word], 32'h7a5e_0000 ^ (32'(word) * 32'h3c6f), "code word");
      end else begin
        `YF_CHECK(0, $sformatf("code word %0d missing", word));
      end
    end
    `YF_CHECK_EQ(written[4].size(), 1, "CODE_LOADED event");
    if (written[4].size() != 1) return;
    got = decode_event(written[4][0]);
    `YF_CHECK_EQ(got.code, 8'h08, "CODE_LOADED code");
    stamp = got.stamp;

    // bursts spaced by LOAD_SPACING, and the end LOAD_SPACING after the last beat
    load_bursts = 0;
    foreach (ar_id_log[index]) begin
      if (ar_id_log[index] != 4'd1) continue;
      if (load_bursts > 0 && load_bursts <= load_last_beat_log.size()) begin
        `YF_CHECK(ar_cycle_log[index] >= load_last_beat_log[load_bursts-1] + 64'(LOAD_SPACING),
                  $sformatf("burst %0d read %0d cycles after the last beat before it", load_bursts,
                            ar_cycle_log[index] - load_last_beat_log[load_bursts-1]));
      end
      load_bursts++;
    end
    `YF_CHECK_EQ(load_bursts, 3, "three bursts for 150 words from byte 0x40 of a 256-byte block");
    `YF_CHECK_EQ(load_last_beat_log.size(), load_bursts, "a last beat for every burst");
    if (load_last_beat_log.size() != 0) begin
      `YF_CHECK_EQ(stamp, load_last_beat_log[load_last_beat_log.size()-1] + 64'(LOAD_SPACING),
                   "CODE_LOADED time LOAD_SPACING after the last beat");
    end
    `YF_CHECK(cm_last_cycle < stamp, "every word written before the end of the load");
    if (busy) begin
      $display("code memory refused the load in %0d of %0d cycles", cm_low_cycles,
               stamp - load_start);
      `YF_CHECK(64'(cm_low_cycles) * 2 > stamp - load_start,
                "code memory refused the load in most cycles");
    end

    timing_marks(first_read, marks, whats);
    marks.push_back(stamp - ar_cycle_log[first_read]);
    whats.push_back("CODE_LOADED time");
  endtask

  task automatic test_code_load_pace();
    longint unsigned quiet[$];
    longint unsigned busy[$];
    string whats[$];
    string busy_whats[$];
    pace_run(1'b0, quiet, whats);
    pace_run(1'b1, busy, busy_whats);
    compare_marks(quiet, busy, whats);
  endtask

  // EVENT FLOOD AGAINST A HELD WRITE PATH
  // Rejected commands and CODE_LOADs run twice beside events of 16 running channels and of the
  // queued sources: once with a free write path, and once with awready, wready or the write
  // responses held from before the doorbell. Every event must be written in both runs, in its
  // source's order, and RING_OVERFLOW must stay zero. The decoder may not wait while fewer than 32
  // of its events wait, so its first 32 events and the commands up to the 32nd keep their cycles of
  // the free run. A flood larger than the host interface holds presents the last command later.
  localparam int CMD_QUEUE_PLACES = 32;

  typedef enum int {
    HOLD_NONE,
    HOLD_AW,
    HOLD_W,
    HOLD_B
  } hold_e;

  int flood_rejects = 12;
  int flood_loads = 0;  // CODE_LOADs, the first ahead of the rejects and the second after 40
  int flood_hold = 3000;  // cycles
  ev_rec_t flood_expected[$];  // the decoder's events in command order
  event_t flood_others[NEV][$];

  function automatic int source_of_code(logic [7:0] code);
    case (code)
      8'h03: return 0;
      8'h05: return LOOP_SOURCE;
      8'h09: return HANDOVER_SOURCE;
      8'h0b: return ACQUISITION_SOURCE;
      default: return -1;
    endcase
  endfunction

  task automatic flood_load(int index, int first);
    longint unsigned source;
    source = 64'h0000_0003_0020_0000 + 64'(4 * first);
    push_command('{header(8'h06, 8'd0, 16'd0), 32'(first), 32'd16, 0, source[31:0], source[63:32], 0, 0});
    flood_expected.push_back('{code: 8'h08, channel: '0, arg: '0, stamp: 0, data0: 32'(first),
                               data1: 32'd16});
  endtask

  task automatic flood_commands(output int count);
    int index;
    flood_expected.delete();
    index = 0;
    if (flood_loads > 0) begin
      flood_load(index, 32'h100);
      index++;
    end
    for (int reject = 0; reject < flood_rejects; reject++) begin
      if (reject == 20) begin
        push_command('{header(8'h02, 8'd5, 16'h0001), 0, 0, 0, 0, 0, 0, 0});
        index++;
      end
      if (flood_loads > 1 && reject == 40) begin
        flood_load(index, 32'h300);
        index++;
      end
      push_command('{header(8'hd0, 8'(reject % 128), 16'd0), 0, 0, 0, 0, 0, 0, 0});
      flood_expected.push_back('{code: 8'h01, channel: 7'(reject % 128), arg: 16'd1, stamp: 0,
                                 data0: 32'(index), data1: 32'hd0});
      index++;
    end
    push_command('{header(8'h02, 8'd6, 16'h0001), 0, 0, 0, 0, 0, 0, 0});
    count = index + 1;
  endtask

  // Every event of the run in its source's order, with the decoder's times from the first command
  // read.
  task automatic flood_check(longint unsigned start, output longint unsigned stamps[$]);
    int next[NEV];
    int decoder;
    foreach (next[source]) next[source] = 0;
    decoder = 0;
    stamps.delete();
    for (int index = 0; index < written[4].size(); index++) begin
      ev_rec_t got;
      int source;
      check_event_format(written[4][index]);
      got = decode_event(written[4][index]);
      if (got.code == 8'h01 || got.code == 8'h08) begin
        if (decoder < flood_expected.size()) begin
          `YF_CHECK_EQ({got.code, got.channel, got.arg, got.data0, got.data1},
                       {flood_expected[decoder].code, flood_expected[decoder].channel,
                        flood_expected[decoder].arg, flood_expected[decoder].data0,
                        flood_expected[decoder].data1}, $sformatf("decoder event %0d", decoder));
        end
        stamps.push_back(got.stamp - start);
        decoder++;
        continue;
      end
      source = source_of_code(got.code);
      if (source < 0) begin
        `YF_CHECK(0, $sformatf("unexpected event code %0h", got.code));
        continue;
      end
      if (next[source] < flood_others[source].size()) begin
        event_t want;
        want = flood_others[source][next[source]];
        `YF_CHECK_EQ({got.code, got.channel, got.arg, got.stamp, got.data0, got.data1},
                     {want.code, want.channel, want.arg, want.time_stamp, want.data0, want.data1},
                     $sformatf("event %0d of source %0d", next[source], source));
      end
      next[source]++;
    end
    `YF_CHECK_EQ(decoder, flood_expected.size(), "decoder events written");
    for (int source = 0; source < NEV; source++) begin
      `YF_CHECK_EQ(next[source], flood_others[source].size(),
                   $sformatf("events of source %0d written", source));
    end
  endtask

  function automatic void flood_others_fill(int per_queued);
    for (int source = 0; source < NEV; source++) flood_others[source].delete();
    for (int channel = 0; channel < 16; channel++) begin
      flood_others[0].push_back('{code: 8'h03, channel: 7'(channel), arg: 16'd0,
                                  time_stamp: 64'h5100 + 64'(channel), data0: 32'(channel),
                                  data1: '0});
      flood_others[LOOP_SOURCE].push_back('{code: 8'h05, channel: 7'(channel), arg: 16'd1,
                                            time_stamp: 64'h5200 + 64'(channel),
                                            data0: ~32'(channel), data1: 32'(channel)});
    end
    for (int index = 0; index < per_queued; index++) begin
      flood_others[HANDOVER_SOURCE].push_back('{code: 8'h09, channel: 7'(index), arg: 16'd0,
                                                time_stamp: 64'h5300 + 64'(index),
                                                data0: 32'(index), data1: 32'd9});
      flood_others[ACQUISITION_SOURCE].push_back('{code: 8'h0b, channel: '0, arg: 16'(index),
                                                   time_stamp: 64'h5400 + 64'(index),
                                                   data0: 32'd1, data1: 32'(index)});
    end
  endfunction

  task automatic flood_run(hold_e hold, output longint unsigned stamps[$],
                           output longint unsigned marks[$], output string whats[$]);
    int commands;
    int first_read;
    longint unsigned hold_start;
    timing_setup(7);
    cm_stall = 0;
    aw_stall = 0;
    w_stall = 0;
    b_stall = 0;
    ring_setup(4, 64'h0000_0012_0000_0000, 16, 1, 0, 0);
    written[4].delete();
    queued_watch_start();

    flood_others_fill(3);
    hold_start = cycle;
    aw_hold = hold == HOLD_AW;
    w_hold = hold == HOLD_W;
    b_hold = hold == HOLD_B;
    for (int source = 0; source < NEV; source++) begin
      for (int index = 0; index < flood_others[source].size(); index++) begin
        ev_q[source].push_back(flood_others[source][index]);
      end
    end
    flood_commands(commands);
    first_read = ar_cycle_log.size();
    ring_doorbell();
    while (cycle < hold_start + 64'(flood_hold)) @(negedge clk);
    if (hold == HOLD_AW || hold == HOLD_W) begin
      `YF_CHECK_EQ(written[4].size(), 0, "no event written while the write path is held");
    end
    if (hold == HOLD_B) `YF_CHECK(last_b_cycle < hold_start, "no write response while held");
    aw_hold = 1'b0;
    w_hold = 1'b0;
    b_hold = 1'b0;
    wait_head(commands, 20000);
    wait_sent(40000);
    queued_watch = 1'b0;

    flood_check(ar_cycle_log[first_read], stamps);
    expect_reg(ring_reg(4, R_OVERFLOW), 32'd0, "no event dropped");
    timing_marks(first_read, marks, whats);
  endtask

  task automatic test_event_flood();
    string hold_name;
    hold_e hold;
    longint unsigned quiet_stamps[$];
    longint unsigned busy_stamps[$];
    longint unsigned quiet[$];
    longint unsigned busy[$];
    string whats[$];
    string busy_whats[$];
    hold_name = "aw";
    void'($value$plusargs("hold=%s", hold_name));
    void'($value$plusargs("rejects=%d", flood_rejects));
    void'($value$plusargs("loads=%d", flood_loads));
    void'($value$plusargs("hold_cycles=%d", flood_hold));
    hold = (hold_name == "w") ? HOLD_W : (hold_name == "b") ? HOLD_B : HOLD_AW;
    $display("%0d rejects and %0d CODE_LOADs, %s held %0d cycles", flood_rejects, flood_loads,
             hold_name, flood_hold);

    flood_run(HOLD_NONE, quiet_stamps, quiet, whats);
    flood_run(hold, busy_stamps, busy, busy_whats);
    `YF_CHECK_EQ(busy.size(), quiet.size(), "command marks in both runs");
    `YF_CHECK_EQ(busy_stamps.size(), quiet_stamps.size(), "decoder events in both runs");
    if (busy.size() != quiet.size() || busy_stamps.size() != quiet_stamps.size()) return;

    if (flood_expected.size() <= CMD_QUEUE_PLACES) begin
      compare_marks(quiet, busy, whats);
      foreach (quiet_stamps[index]) begin
        `YF_CHECK_EQ(busy_stamps[index], quiet_stamps[index], $sformatf("time of decoder event %0d", index));
      end
    end else begin
      longint unsigned limit;
      int last;
      limit = quiet_stamps[CMD_QUEUE_PLACES-1];
      foreach (quiet[index]) begin
        if (quiet[index] > limit) continue;
        `YF_CHECK_EQ(busy[index], quiet[index], $sformatf("cycle of mark %0d (%s)", index, whats[index]));
      end
      for (int index = 0; index < CMD_QUEUE_PLACES; index++) begin
        `YF_CHECK_EQ(busy_stamps[index], quiet_stamps[index], $sformatf("time of decoder event %0d", index));
      end
      last = quiet.size() - 1;
      $display("last command presented %0d cycles after the first read, %0d with the path held",
               quiet[last], busy[last]);
      `YF_CHECK(busy[last] > quiet[last], "the last command waits once the command event queue is full");
    end
  endtask

  // QUEUED SOURCES AGAINST A HELD WRITE PATH
  // The hand-over unit, the acquisition engine and the context store each offer twelve events back
  // to back while awready is held, beside eight rejected commands. Each queued source must have
  // its first two events taken at once and may wait only while its own queue is full. Every event
  // is written once the hold ends.
  task automatic test_queued_hold();
    int commands;
    longint unsigned hold_start;
    longint unsigned stamps[$];
    aw_stall = 0;
    w_stall = 0;
    b_stall = 0;
    cm_stall = 0;
    ring_setup(4, 64'h0000_0013_0000_0000, 16, 1, 0, 0);
    written[4].delete();
    cmd_queue_setup();
    flood_others_fill(12);
    flood_others[LOOP_SOURCE].delete();
    flood_rejects = 8;
    flood_loads = 0;

    queued_watch_start();
    aw_hold = 1'b1;
    hold_start = cycle;
    for (int source = 0; source < NEV; source++) begin
      for (int index = 0; index < flood_others[source].size(); index++) begin
        ev_q[source].push_back(flood_others[source][index]);
      end
    end
    flood_commands(commands);
    wait_cycles(3);
    `YF_CHECK(ev_taken[HANDOVER_SOURCE] >= QUEUED_PLACES, "hand-over queue takes two at once");
    `YF_CHECK(ev_taken[ACQUISITION_SOURCE] >= QUEUED_PLACES, "acquisition queue takes two at once");
    ring_doorbell();
    while (cycle < hold_start + 64'd4000) @(negedge clk);
    `YF_CHECK_EQ(written[4].size(), 0, "no event written while awready is held");
    $display("hand-over unit waited %0d cycles, acquisition engine %0d",
             queued_waits[HANDOVER_SOURCE], queued_waits[ACQUISITION_SOURCE]);
    `YF_CHECK(queued_waits[HANDOVER_SOURCE] > 0, "hand-over unit filled its queue");
    `YF_CHECK(queued_waits[ACQUISITION_SOURCE] > 0, "acquisition engine filled its queue");
    aw_hold = 1'b0;
    wait_head(commands, 5000);
    wait_sent(40000);
    queued_watch = 1'b0;
    flood_check(0, stamps);
    expect_reg(ring_reg(4, R_OVERFLOW), 32'd0, "no event dropped");
  endtask

  // TESTS
  string test_name;

  initial begin
    void'(yf_tb_pkg::seed_from_plusargs());
    if (!$value$plusargs("test=%s", test_name)) test_name = "regs";
    $display("test %s", test_name);
    for (int ring = 0; ring < 5; ring++) begin
      ring_base_tb[ring] = 0;
      ring_bytes_tb[ring] = 0;
    end
    apply_reset(5);
    case (test_name)
      "regs": test_regs();
      "cmd_exec": test_cmd_exec();
      "cmd_read_error": test_cmd_read_error();
      "code_load": test_code_load();
      "ring_full": test_ring_full();
      "write_error": test_write_error();
      "credit": test_credit();
      "coalesce": test_coalesce();
      "backpressure": test_backpressure();
      "reset": test_reset();
      "events": test_events();
      "restart": test_restart();
      "ring_restart": test_ring_restart();
      "overflow_episode": test_overflow_episode();
      "sizes": test_sizes();
      "latency": test_latency();
      "lock_burst": test_lock_burst();
      "reject_reasons": test_reject_reasons();
      "cmd_event_queue": test_cmd_event_queue();
      "code_load_pace": test_code_load_pace();
      "event_flood": test_event_flood();
      "queued_hold": test_queued_hold();
      default: `YF_CHECK(0, {"unknown test ", test_name});
    endcase
    `YF_FINISH
  end

  // REGISTERS, STROBES, WINDOWS, SAME-CYCLE ACCESS
  task automatic test_regs();
    logic [31:0] data;
    logic [1:0] resp;
    expect_reg(A_ID, 32'h5946_0001, "ID");
    expect_reg(A_BUILD, 32'(NUM_LANES) | (32'(MAX_M) << 8) | (32'(ACC_WIDTH) << 12), "BUILD");
    expect_reg(A_CMD_SIZE, 32'd4, "CMD_SIZE reset");
    for (int ring = 0; ring < 5; ring++) begin
      expect_reg(ring_reg(ring, R_SIZE), 32'd12, "RING_SIZE reset");
      expect_reg(ring_reg(ring, R_COAL_COUNT), 32'd1, "RING_COAL_COUNT reset");
      expect_reg(ring_reg(ring, R_CREDIT), 32'd1, "RING_CREDIT reset");
      expect_reg(ring_reg(ring, R_CTRL), 32'd0, "RING_CTRL reset");
    end

    // band enables
    wr(A_CTRL, 32'h3);
    `YF_CHECK_EQ(band_enable, 2'b11, "band enables");
    expect_reg(A_CTRL, 32'h3, "CTRL");
    wr(A_CTRL, 32'h2);
    `YF_CHECK_EQ(band_enable, 2'b10, "band enable L5 only");

    // bad strobe has no effect
    axil_write(A_CTRL, 32'h1, 4'h3, resp);
    `YF_CHECK_EQ(resp, 2'b10, "bad strobe SLVERR");
    expect_reg(A_CTRL, 32'h2, "CTRL unchanged by bad strobe");
    unit_req_log.delete();
    axil_write(16'h5010, 32'h1234, 4'h1, resp);
    `YF_CHECK_EQ(resp, 2'b10, "bad strobe to a unit SLVERR");
    `YF_CHECK_EQ(unit_req_log.size(), 0, "bad strobe sends no request");

    // unmapped windows
    for (int window = 12; window < 16; window++) begin
      axil_read(16'(window << 12), data, resp);
      `YF_CHECK_EQ(resp, 2'b10, "unmapped read SLVERR");
      `YF_CHECK_EQ(data, 32'h0, "unmapped read zero");
      axil_write(16'(window << 12) | 16'h10, 32'hffff_ffff, 4'hf, resp);
      `YF_CHECK_EQ(resp, 2'b10, "unmapped write SLVERR");
    end
    `YF_CHECK_EQ(unit_req_log.size(), 0, "unmapped windows send no request");

    // unit windows
    for (int window = 1; window < 12; window++) begin
      unit_req_log.delete();
      unit_req_window_log.delete();
      wr(16'(window << 12) | 16'h024, 32'hc0de_0000 | 32'(window));
      `YF_CHECK_EQ(unit_req_log.size(), 1, "one request per write");
      if (unit_req_log.size() == 1) begin
        `YF_CHECK_EQ(unit_req_window_log[0], window, "request window");
        `YF_CHECK_EQ(unit_req_log[0].wr, 1'b1, "request write");
        `YF_CHECK_EQ(unit_req_log[0].addr, 12'h024, "request offset");
        `YF_CHECK_EQ(unit_req_log[0].wdata, 32'hc0de_0000 | 32'(window), "request data");
      end
      expect_reg(16'(window << 12) | 16'h024, 32'hc0de_0000 | 32'(window), "unit read back");
      expect_reg(16'(window << 12) | 16'h300, {16'h7e00 | 16'(window), 16'h0300}, "unit default");
    end

    // reserved host offsets
    axil_write(16'h0f00, 32'hffff_ffff, 4'hf, resp);
    `YF_CHECK_EQ(resp, 2'b00, "reserved write OKAY");
    axil_read(16'h0f00, data, resp);
    `YF_CHECK_EQ(resp, 2'b00, "reserved read OKAY");
    `YF_CHECK_EQ(data, 32'h0, "reserved read zero");

    // read and write offered in the same cycle: the read sees the write
    for (int round = 0; round < 4; round++) begin
      logic [31:0] value;
      logic [15:0] addr;
      bit aw_done;
      bit w_done;
      bit ar_done;
      bit b_done;
      bit r_done;
      logic [31:0] read_value;
      value = $urandom;
      addr = (round % 2 == 0) ? ring_reg(round, R_COAL_TIMER) : 16'h7040;
      @(negedge clk);
      s_awaddr = addr;
      s_wdata = value;
      s_wstrb = 4'hf;
      s_araddr = addr;
      s_awvalid = 1'b1;
      s_wvalid = 1'b1;
      s_arvalid = 1'b1;
      s_bready = 1'b1;
      s_rready = 1'b1;
      aw_done = 0;
      w_done = 0;
      ar_done = 0;
      b_done = 0;
      r_done = 0;
      while (!(b_done && r_done)) begin
        #1;
        if (s_awvalid && s_awready) aw_done = 1;
        if (s_wvalid && s_wready) w_done = 1;
        if (s_arvalid && s_arready) ar_done = 1;
        if (s_bvalid) begin
          `YF_CHECK(!r_done, "write response comes first");
          b_done = 1;
        end
        if (s_rvalid) begin
          r_done = 1;
          read_value = s_rdata;
        end
        @(negedge clk);
        if (aw_done) s_awvalid = 0;
        if (w_done) s_wvalid = 0;
        if (ar_done) s_arvalid = 0;
        if (b_done) s_bready = 0;
        if (r_done) s_rready = 0;
      end
      `YF_CHECK_EQ(read_value, value, "same-cycle read returns the written value");
    end

    // IRQ enable and status
    sample_overflow = 2'b01;
    @(negedge clk);
    sample_overflow = 2'b00;
    wait_cycles(3);
    expect_reg(A_IRQ_STATUS, 32'h1 << 17, "L1 overflow status");
    `YF_CHECK_EQ(irq, 1'b0, "irq masked");
    wr(A_IRQ_ENABLE, 32'h1 << 17);
    wait_cycles(2);
    `YF_CHECK_EQ(irq, 1'b1, "irq enabled");
    wr(A_IRQ_STATUS, 32'h1 << 17);
    wait_cycles(2);
    `YF_CHECK_EQ(irq, 1'b0, "irq cleared");
    expect_reg(A_IRQ_STATUS, 32'h0, "status cleared");
  endtask

  // COMMAND EXECUTION AND REJECTS
  typedef struct {
    logic [31:0] words[8];
    ctx_answer_t answer;  // used when the command reaches the context store
  } cmd_case_t;

  function automatic cmd_case_t make_case(logic [31:0] w0, logic [31:0] w1, logic [31:0] w2,
                                          logic [31:0] w3, logic [31:0] w4, logic [31:0] w5,
                                          logic [31:0] w6, logic [31:0] w7, bit ok,
                                          logic [7:0] reason, bit bank);
    cmd_case_t item;
    item.words = '{w0, w1, w2, w3, w4, w5, w6, w7};
    item.answer = '{ok: ok, reason: reason, bank: bank};
    return item;
  endfunction

  task automatic test_cmd_exec();
    cmd_case_t cases[$];
    logic [31:0] frame_ok;
    frame_ok = 32'd5 | (32'd2 << 5) | (32'd10 << 8) | (32'd4 << 15) | (32'd1 << 20) | (32'd9 << 23);

    ring_setup(4, 64'h0000_0002_0000_0000, 16, 1, 1, 0);
    cmd_size_log2 = 7;
    cmd_queue_setup();

    cases.push_back(make_case(header(8'h00, 8'd3, 16'd0), 0, 0, 0, 0, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h09, 8'd3, 16'd0), 0, 0, 0, 0, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'hff, 8'd200, 16'd0), 0, 0, 0, 0, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h01, 8'd128, 16'd1), 32'h0000, 32'd1023, 0, 0, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h02, 8'h85, 16'd1), 0, 0, 0, 0, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h03, 8'd5, 16'd0), 32'd127, 0, 0, 0, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h03, 8'd5, 16'd0), 32'd6, 0, 0, 0, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h04, 8'd130, 16'd0), 0, 0, 0, 0, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h04, 8'd7, 16'd0), 0, 0, 0, 0, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h05, 8'd200, 16'd0), 0, 0, 0, 0, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h07, 8'd0, 16'd1), 0, 32'h55, 32'h1, 32'h1234, 0, 0, 0, 1, 0, 0));
    // malformed LATCH commands, rejected by the timebase
    cases.push_back(make_case(header(8'h07, 8'd0, 16'd3), 0, 0, 0, 0, 0, 0, 0, 0, 8'h04, 0));
    cases.push_back(make_case(header(8'h07, 8'd6, 16'd1), 0, 0, 0, 0, 0, 0, 0, 0, 8'h04, 0));
    cases.push_back(make_case(header(8'h08, 8'd9, 16'd0), 0, 0, 0, 0, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h08, 8'd130, 16'd0), 0, 0, 0, 0, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h08, 8'd1, 16'hffff), 32'hffff_ffff, 0, 0, 0, 0, 0, 0, 1, 0, 0));
    // CFG_WRITE counts and addresses
    cases.push_back(make_case(header(8'h01, 8'd9, 16'd0), 32'h0000, 32'd1, 0, 0, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h01, 8'd9, 16'd7), 32'h0000, 32'd1, 0, 0, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h01, 8'd9, 16'd1), 32'h0400, 32'd1, 0, 0, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h01, 8'd9, 16'd2), 32'h000c, 32'd1, 32'd2, 0, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h01, 8'd9, 16'd1), 32'h0110, 32'd1, 0, 0, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h01, 8'd9, 16'd2), 32'h03fe, 32'd1, 32'd2, 0, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h01, 8'd9, 16'd2), 32'h041f, 32'd1, 32'd2, 0, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h01, 8'd9, 16'd1), 32'h0500, 32'd1, 0, 0, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h01, 8'd10, 16'd2), 32'h0414, 32'h3f80_0000, 32'h4000_0000, 0, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h01, 8'd10, 16'd2), 32'h0415, 32'h3f80_0000, 32'h4000_0000, 0, 0, 0, 0, 1, 0, 0));
    // ends of the extended-integration and composer tables
    cases.push_back(make_case(header(8'h01, 8'd9, 16'd1), 32'h0104, 32'h5, 0, 0, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h01, 8'd9, 16'd1), 32'h0105, 32'h5, 0, 0, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h01, 8'd9, 16'd2), 32'h0104, 32'h5, 32'h6, 0, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h01, 8'd9, 16'd1), 32'h010f, 32'h5, 0, 0, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h01, 8'd9, 16'd1), 32'h030b, 32'd75000, 0, 0, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h01, 8'd9, 16'd1), 32'h030c, 32'd75000, 0, 0, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h01, 8'd9, 16'd6), 32'h0307, 32'h1, 32'h2, 32'h3, 32'h4, 32'h5, 32'h6, 1, 0, 0));
    cases.push_back(make_case(header(8'h01, 8'd9, 16'd6), 32'h0306, 32'h1, 32'h2, 32'h3, 32'h4, 32'h5, 32'h6, 1, 0, 0));
    cases.push_back(make_case(header(8'h01, 8'd9, 16'd1), 32'h030f, 32'h1, 0, 0, 0, 0, 0, 1, 0, 0));
    // lane field ranges
    cases.push_back(make_case(header(8'h01, 8'd9, 16'd1), 32'h0000, 32'd0, 0, 0, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h01, 8'd9, 16'd1), 32'h0000, 32'd10231, 0, 0, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h01, 8'd9, 16'd1), 32'h0000, 32'd10230, 0, 0, 0, 0, 0, 1, 0, 1));
    cases.push_back(make_case(header(8'h01, 8'd9, 16'd1), 32'h0007, frame_ok, 0, 0, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h01, 8'd9, 16'd1), 32'h0007, (frame_ok & ~32'h1f) | 32'd21, 0, 0, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h01, 8'd9, 16'd1), 32'h0007, (frame_ok & ~32'he0) | (32'd6 << 5), 0, 0, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h01, 8'd9, 16'd1), 32'h0007, (frame_ok & ~32'h7f00) | (32'd101 << 8), 0, 0, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h01, 8'd9, 16'd1), 32'h0007, (frame_ok & ~(32'h1f << 15)) | (32'd5 << 15), 0, 0, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h01, 8'd9, 16'd1), 32'h0007, (frame_ok & ~(32'h7 << 20)) | (32'd2 << 20), 0, 0, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h01, 8'd9, 16'd1), 32'h0007, (frame_ok & ~(32'h7f << 23)) | (32'd10 << 23), 0, 0, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h01, 8'd9, 16'd1), 32'h0001, 32'd15 << 14, 0, 0, 0, 0, 0, 1, 0, 0));
    // INTEG_CTRL, whose unused bits are not checked
    cases.push_back(make_case(header(8'h01, 8'd9, 16'd1), 32'h0100, 32'h0003, 0, 0, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h01, 8'd9, 16'd1), 32'h0100, (32'd101 << 8) | 32'h1, 0, 0, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h01, 8'd9, 16'd5), 32'h0100, 32'd127 << 8, 32'h1, 32'h2, 32'h3, 32'h4, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h01, 8'd9, 16'd2), 32'h0100, (32'd100 << 8) | 32'h3, 32'h0, 0, 0, 0, 0, 1, 0, 1));
    cases.push_back(make_case(header(8'h01, 8'd9, 16'd1), 32'h0100, 32'd1 << 8, 0, 0, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h01, 8'd9, 16'd1), 32'h0101, 32'h0000_0000, 0, 0, 0, 0, 0, 1, 0, 0));
    // accepted CFG_WRITEs, one of six words across lane words 8 to 12 and one to the loop unit
    cases.push_back(make_case(header(8'h01, 8'd127, 16'd6), 32'h0007, frame_ok, 32'h11, 32'h22, 32'h33, 32'h44, 32'h55, 1, 0, 1));
    cases.push_back(make_case(header(8'h01, 8'd0, 16'd3), 32'h020d, 32'haa, 32'hbb, 32'hcc, 0, 0, 0, 1, 0, 0));
    // busy from the context store
    cases.push_back(make_case(header(8'h01, 8'd12, 16'd1), 32'h0008, 32'h99, 0, 0, 0, 0, 0, 0, 8'h03, 0));
    cases.push_back(make_case(header(8'h02, 8'd12, 16'h0011), 32'h0, 32'h1234_5678, 32'h9abc, 0, 0, 0, 0, 0, 8'h03, 0));
    // commits accepted and rejected by M above 1
    cases.push_back(make_case(header(8'h02, 8'd12, 16'h001f), 32'h0, 32'h1111_2222, 32'h3333, 0, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h02, 8'd13, 16'h0001), 32'h0, 32'h0, 32'h0, 0, 0, 0, 0, 0, 8'h04, 0));
    // unit commands, answered ok or rejected by their unit
    cases.push_back(make_case(header(8'h05, 8'd0, 16'd0), 32'h0000_0041, 32'hffff_d8f0, 32'd500, 32'd41, 32'd10, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h05, 8'd0, 16'd0), 32'h0000_0003, 32'd0, 32'd500, 32'd41, 32'd10, 0, 0, 0, 8'h0d, 0));
    cases.push_back(make_case(header(8'h05, 8'd0, 16'd0), 32'h0000_0003, 32'd0, 32'd0, 32'd0, 32'd0, 0, 0, 0, 8'h06, 0));
    // CODE_LOAD ranges
    cases.push_back(make_case(header(8'h06, 8'd0, 16'd0), 32'd0, 32'd0, 0, 32'h1000, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h06, 8'd0, 16'd0), 32'd20000, 32'd481, 0, 32'h1000, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h06, 8'd0, 16'd0), 32'd0, 32'd20481, 0, 32'h1000, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h06, 8'd0, 16'd0), 32'd0, 32'd4, 0, 32'h1008, 0, 0, 0, 1, 0, 0));
    cases.push_back(make_case(header(8'h00, 8'd0, 16'd0), 0, 0, 0, 0, 0, 0, 0, 1, 0, 0));
    run_cmd_cases(cases);

    // ring wrap of the command queue: more commands than slots
    for (int round = 0; round < 40; round++) begin
      push_command('{header(8'h09, 8'd1, 16'd0), 0, 0, 0, 0, 0, 0, 0});
    end
    written[4].delete();
    ring_doorbell();
    wait_head(cmd_tail, 2000);
    wait_sent(5000);
    `YF_CHECK(written[4].size() >= 8, "events after wrap");
  endtask

  // Executes the cases from an empty queue and checks every event, context request, parameter
  // write, restart and unit command against the reference rules.
  task automatic run_cmd_cases(cmd_case_t cases[$]);
    ev_rec_t events[$];
    prm_write_t expected_prm_q[$];
    ctx_req_t expected_ctx_q[$];
    ch_t expected_restart_q[$];
    cmd_words_t expected_unit_q[$];

    // expected outcomes from the reference rules
    foreach (cases[index]) begin
      int reason;
      reason = ref_static_reason(cases[index].words);
      if (reason == 0 && cases[index].words[0][7:0] inside {8'h01, 8'h02}) begin
        ctx_script.push_back(cases[index].answer);
        expected_ctx_q.push_back('{commit: cases[index].words[0][7:0] == 8'h02,
                                   channel: cases[index].words[0][14:8],
                                   flags: '{enable: cases[index].words[0][16],
                                            reload_nco: cases[index].words[0][17],
                                            reload_loop: cases[index].words[0][18],
                                            reload_filter: cases[index].words[0][19],
                                            timed: cases[index].words[0][20]},
                                   not_before: {cases[index].words[3], cases[index].words[2]}});
        if (!cases[index].answer.ok) reason = int'(cases[index].answer.reason);
        else if (cases[index].words[0][7:0] == 8'h01) begin
          for (int word = 0; word < int'(cases[index].words[0][18:16]); word++) begin
            expected_prm_q.push_back('{channel: cases[index].words[0][14:8],
                                       bank: cases[index].answer.bank,
                                       addr: cases[index].words[1][15:0] + 16'(word),
                                       data: cases[index].words[2+word]});
          end
        end
      end
      if (reason == 0 && cases[index].words[0][7:0] inside {8'h03, 8'h04, 8'h05, 8'h07}) begin
        cmd_words_t words;
        for (int word = 0; word < 8; word++) words[word] = cases[index].words[word];
        unit_script.push_back(cases[index].answer);
        expected_unit_q.push_back(words);
        if (!cases[index].answer.ok) reason = int'(cases[index].answer.reason);
      end
      if (reason == 0 && cases[index].words[0][7:0] == 8'h08) begin
        expected_restart_q.push_back(cases[index].words[0][14:8]);
      end
      if (reason != 0) begin
        events.push_back('{code: 8'h01, channel: cases[index].words[0][14:8], arg: 16'(reason),
                           stamp: 0, data0: 32'(index), data1: 32'(cases[index].words[0][7:0])});
      end
      push_command(cases[index].words);
    end

    ring_doorbell();
    wait_head(cases.size(), 2000);
    wait_sent(5000);

    // events
    `YF_CHECK_EQ(written[4].size(), events.size(), "reject events");
    for (int index = 0; index < written[4].size(); index++) begin
      ev_rec_t got;
      if (index >= events.size()) break;
      got = decode_event(written[4][index]);
      check_event_format(written[4][index]);
      `YF_CHECK_EQ(got.code, events[index].code, $sformatf("event %0d code", index));
      `YF_CHECK_EQ(got.arg, events[index].arg, $sformatf("event %0d reason (command %0d)", index, events[index].data0));
      `YF_CHECK_EQ(got.channel, events[index].channel, $sformatf("event %0d channel", index));
      `YF_CHECK_EQ(got.data0, events[index].data0, $sformatf("event %0d ring index", index));
      `YF_CHECK_EQ(got.data1, events[index].data1, $sformatf("event %0d opcode", index));
      `YF_CHECK(got.stamp <= cycle && got.stamp > 0, "event time");
      if (index > 0) `YF_CHECK(got.stamp >= decode_event(written[4][index-1]).stamp, "event time order");
    end

    // context requests and parameter writes
    `YF_CHECK_EQ(ctx_log.size(), expected_ctx_q.size(), "context requests");
    foreach (ctx_log[index]) begin
      if (index >= expected_ctx_q.size()) break;
      `YF_CHECK_EQ(ctx_log[index].commit, expected_ctx_q[index].commit, "ctx commit");
      `YF_CHECK_EQ(ctx_log[index].channel, expected_ctx_q[index].channel, "ctx channel");
      if (expected_ctx_q[index].commit) begin
        `YF_CHECK_EQ(ctx_log[index].flags, expected_ctx_q[index].flags, "ctx flags");
        `YF_CHECK_EQ(ctx_log[index].not_before, expected_ctx_q[index].not_before, "ctx not-before");
      end
    end
    `YF_CHECK_EQ(prm_log.size(), expected_prm_q.size(), "parameter writes");
    foreach (prm_log[index]) begin
      if (index >= expected_prm_q.size()) break;
      `YF_CHECK_EQ(prm_log[index], expected_prm_q[index], $sformatf("parameter write %0d", index));
    end
    `YF_CHECK_EQ(restart_log.size(), expected_restart_q.size(), "filter restarts");
    foreach (restart_log[index]) begin
      if (index >= expected_restart_q.size()) break;
      `YF_CHECK_EQ(restart_log[index], expected_restart_q[index], $sformatf("restart %0d channel", index));
    end
    `YF_CHECK_EQ(unit_log.size(), expected_unit_q.size(), "unit commands");
    foreach (unit_log[index]) begin
      if (index >= expected_unit_q.size()) break;
      `YF_CHECK_EQ(unit_log[index], expected_unit_q[index], $sformatf("unit command %0d words", index));
    end
    expect_reg(A_CMD_CTRL, 32'h1, "queue enabled, not halted");
  endtask

  // REJECTS OF THE CONTEXT STORE AND THE UNITS
  // Every reason that a COMMIT check or a unit gives, answered by the stand-ins, each group after
  // an accepted command of its kind.
  task automatic test_reject_reasons();
    cmd_case_t cases[$];
    logic [7:0] commit_reasons[5];
    logic [7:0] handover_reasons[5];
    logic [7:0] aiding_reasons[2];
    logic [7:0] acq_reasons[3];
    commit_reasons = '{REJ_BUSY, REJ_INCOMPLETE, REJ_SHORT_CODE, REJ_MODE, REJ_NONFINITE};
    handover_reasons = '{REJ_HO_ARMED, REJ_RANGE, REJ_HO_SOURCE, REJ_HO_TARGET, REJ_BUSY};
    aiding_reasons = '{REJ_AID_ORDER, REJ_AID_FULL};
    acq_reasons = '{REJ_NOT_RUNNING, REJ_ACQ_BUSY, REJ_RANGE};

    ring_setup(4, 64'h0000_000a_0000_0000, 16, 1, 1, 0);
    cmd_size_log2 = 5;
    cmd_queue_setup();

    // COMMIT, started, then refused by each bank check
    cases.push_back(make_case(header(8'h02, 8'd20, 16'h0001), 0, 0, 0, 0, 0, 0, 0, 1, 0, 1));
    foreach (commit_reasons[index]) begin
      cases.push_back(make_case(header(8'h02, 8'(21 + index), 16'h0003), 0, 32'(index), 0, 0, 0,
                                0, 0, 0, commit_reasons[index], 0));
    end

    // HANDOVER from channel 5 to channel 70
    cases.push_back(make_case(header(8'h03, 8'd5, 16'd0), 32'd70, 0, 0, 32'h1234, 0, 0, 0, 1, 0, 0));
    foreach (handover_reasons[index]) begin
      cases.push_back(make_case(header(8'h03, 8'd5, 16'd0), 32'd70, 0, 0, 32'h1234, 0, 0, 0, 0,
                                handover_reasons[index], 0));
    end

    // AIDING of channel 44
    cases.push_back(make_case(header(8'h04, 8'd44, 16'd0), 32'd2000, 32'hffff_fc00, 0, 32'd900, 0,
                              0, 0, 1, 0, 0));
    foreach (aiding_reasons[index]) begin
      cases.push_back(make_case(header(8'h04, 8'd44, 16'd0), 32'd2000, 32'hffff_fc00, 0,
                                32'(800 - index), 0, 0, 0, 0, aiding_reasons[index], 0));
    end

    // ACQ_START
    cases.push_back(make_case(header(8'h05, 8'd0, 16'd0), 32'h0000_0041, 32'hffff_d8f0, 32'd500,
                              32'd41, 32'd10, 0, 0, 1, 0, 0));
    foreach (acq_reasons[index]) begin
      cases.push_back(make_case(header(8'h05, 8'd0, 16'd0), 32'h0000_0041, 32'hffff_d8f0, 32'd500,
                                32'd41, 32'd10, 0, 0, 0, acq_reasons[index], 0));
    end
    run_cmd_cases(cases);
  endtask

  // COMMAND READ ERROR
  task automatic test_cmd_read_error();
    logic [31:0] data;
    int reads_before;
    ring_setup(4, 64'h0000_0002_0000_0000, 12, 1, 1, 0);
    cmd_queue_setup();
    wr(A_IRQ_ENABLE, 32'h1 << 16);
    for (int index = 0; index < 4; index++) push_command('{header(8'h0a, 8'd0, 16'd0), 0, 0, 0, 0, 0, 0, 0});
    read_errors.push_back('{lo: cmd_base + 64'd64 + 64'd16, hi: cmd_base + 64'd96});
    ring_doorbell();
    wait_cycles(300);
    expect_reg(A_CMD_HEAD, 32'd2, "head stays at the failed command");
    expect_reg(A_CMD_CTRL, 32'h101, "halted");
    expect_bits(A_IRQ_STATUS, 32'h7_ff00, 32'h1 << 16, "read error status");
    `YF_CHECK_EQ(irq, 1'b1, "read error irq");
    reads_before = ar_log.size();
    wait_cycles(100);
    `YF_CHECK_EQ(ar_log.size(), reads_before, "no fetch while halted");
    wait_sent(1000);
    `YF_CHECK_EQ(written[4].size(), 2, "only the first two commands ran");
    read_errors.delete();
    wr(A_IRQ_STATUS, 32'h1 << 16);
    wr(A_CMD_CTRL, 32'h3);
    wait_head(4, 500);
    `YF_CHECK(ar_log.size() > reads_before, "resume fetches again");
    if (ar_log.size() > reads_before) `YF_CHECK_EQ(ar_log[reads_before], cmd_base + 64'd64, "resume reads the failed command");
    expect_reg(A_CMD_CTRL, 32'h1, "running after resume");
    wait_sent(1000);
    `YF_CHECK_EQ(written[4].size(), 4, "every command ran once");
    for (int index = 0; index < written[4].size(); index++) begin
      if (index < 4) `YF_CHECK_EQ(decode_event(written[4][index]).data0, 32'(index), "event order");
    end
  endtask

  // CODE LOAD
  task automatic test_code_load();
    longint unsigned source;
    int count;
    int first;
    int nop_read;
    ring_setup(4, 64'h0000_0002_0000_0000, 12, 1, 1, 0);
    cmd_queue_setup();
    source = 64'h0000_0003_0000_0f40;  // crosses a 4 KB boundary after 12 beats
    count = 157;
    first = 20480 - 157;
    for (int word = 0; word < count + 8; word++) mem_set_word(source + 64'(4 * word), 32'hc0de_0000 ^ (32'(word) * 32'h9e37));
    push_command('{header(8'h06, 8'd0, 16'd0), 32'(first), 32'(count), 0, source[31:0], source[63:32], 0, 0});
    push_command('{header(8'h00, 8'd0, 16'd0), 0, 0, 0, 0, 0, 0, 0});
    ring_doorbell();
    wait_head(2, 5000);
    wait_sent(2000);
    `YF_CHECK_EQ(cm_writes, count, "code words written");
    for (int word = 0; word < count; word++) begin
      `YF_CHECK(cm_mem.exists(first + word), "code word present");
      if (cm_mem.exists(first + word)) `YF_CHECK_EQ(cm_mem[first+word], 32'hc0de_0000 ^ (32'(word) * 32'h9e37), "code word");
    end
    // the NOP after the load is fetched only after the last code word
    nop_read = -1;
    foreach (ar_log[index]) if (ar_log[index] == cmd_base + 64'd32) nop_read = index;
    `YF_CHECK(nop_read >= 0, "next command fetched");
    if (nop_read >= 0) `YF_CHECK(ar_cycle_log[nop_read] > cm_last_cycle, "next command after the load");
    `YF_CHECK_EQ(written[4].size(), 1, "CODE_LOADED event");
    if (written[4].size() == 1) begin
      ev_rec_t got;
      got = decode_event(written[4][0]);
      `YF_CHECK_EQ(got.code, 8'h08, "CODE_LOADED code");
      `YF_CHECK_EQ(got.data0, 32'(first), "CODE_LOADED first word");
      `YF_CHECK_EQ(got.data1, 32'(count), "CODE_LOADED count");
    end

    // a failing data read halts at the command, and resume loads again
    cm_mem.delete();
    cm_writes = 0;
    written[4].delete();
    read_errors.push_back('{lo: source + 64'h100, hi: source + 64'h110});
    wr(A_IRQ_ENABLE, 32'h1 << 16);
    push_command('{header(8'h06, 8'd0, 16'd0), 32'd100, 32'(count), 0, source[31:0], source[63:32], 0, 0});
    ring_doorbell();
    wait_cycles(2000);
    expect_reg(A_CMD_HEAD, 32'd2, "head at the failed load");
    expect_reg(A_CMD_CTRL, 32'h101, "halted by the load");
    `YF_CHECK_EQ(irq, 1'b1, "load error irq");
    wait_sent(1000);
    `YF_CHECK_EQ(written[4].size(), 0, "no CODE_LOADED after a failed load");
    read_errors.delete();
    cm_mem.delete();
    cm_writes = 0;
    wr(A_CMD_CTRL, 32'h3);
    wait_head(3, 5000);
    wait_sent(1000);
    `YF_CHECK_EQ(cm_writes, count, "reload writes every word");
    for (int word = 0; word < count; word++) begin
      if (cm_mem.exists(100 + word)) `YF_CHECK_EQ(cm_mem[100+word], 32'hc0de_0000 ^ (32'(word) * 32'h9e37), "reloaded word");
      else `YF_CHECK(0, "reloaded word missing");
    end
    `YF_CHECK_EQ(written[4].size(), 1, "CODE_LOADED after the resumed load");
  endtask

  // RING WRAP, FULL AND DISABLED
  task automatic test_ring_full();
    int ids[$];
    logic [31:0] data;
    ring_setup(3, 64'h0000_0004_0000_0000, 12, 1, 1, 0);
    send_records(3, 0, 70);
    wait_sent(20000);
    for (int id = 0; id < 63; id++) ids.push_back(id);
    check_ring_ids(3, ids, 0);
    expect_reg(ring_reg(3, R_WR), 32'(63 * 64), "RING_WR at full");
    expect_reg(ring_reg(3, R_OVERFLOW), 32'd7, "overflow count");
    wr(ring_reg(3, R_OVERFLOW), 32'd0);
    expect_reg(ring_reg(3, R_OVERFLOW), 32'd0, "overflow cleared by write");

    // consume and wrap
    written[3].delete();
    wr(ring_reg(3, R_RD), 32'(63 * 64));
    send_records(3, 100, 10);
    wait_sent(20000);
    ids.delete();
    for (int id = 100; id < 110; id++) ids.push_back(id);
    check_ring_ids(3, ids, 63 * 64);
    expect_reg(ring_reg(3, R_WR), 32'(9 * 64), "RING_WR after wrap");
    expect_reg(ring_reg(3, R_OVERFLOW), 32'd0, "no drop with room");
    for (int id = 0; id < 10; id++) begin
      longint unsigned slot;
      int slot_index;
      slot_index = (63 + id) % 64;
      slot = 64'(slot_index) * 64'd64;
      `YF_CHECK_EQ(mem_word(64'h0000_0004_0000_0000 + slot + 64'd4), 32'(100 + id), "ring memory after wrap");
    end

    // a disabled ring drops and counts
    send_records(2, 0, 3);
    wait_sent(5000);
    expect_reg(ring_reg(2, R_OVERFLOW), 32'd3, "disabled ring drops");
    `YF_CHECK_EQ(written[2].size(), 0, "disabled ring writes nothing");
  endtask

  // WRITE ERROR
  task automatic test_write_error();
    int ids[$];
    logic [31:0] data;
    longint unsigned base;
    base = 64'h0000_0005_0001_0000;
    b_stall = 30;
    ring_setup(2, base, 14, 1, 1, 0);
    ring_setup(1, 64'h0000_0005_0100_0000, 14, 1, 1, 0);
    wr(A_IRQ_ENABLE, 32'h1 << 10);
    write_errors.push_back('{lo: base + 64'd128, hi: base + 64'd192});
    send_records(2, 0, 12);
    send_records(1, 0, 12);
    wait_sent(20000);
    expect_reg(ring_reg(2, R_CTRL), 32'h100, "ring disabled with error");
    expect_reg(ring_reg(2, R_WR), 32'd128, "RING_WR stops before the failed record");
    expect_bits(A_IRQ_STATUS, 32'h7_ff00, 32'h1 << 10, "write error status");
    `YF_CHECK_EQ(irq, 1'b1, "write error irq");
    expect_reg(ring_reg(2, R_OVERFLOW), 32'd9, "records after the error dropped");
    expect_reg(ring_reg(1, R_OVERFLOW), 32'd0, "other ring unaffected");
    expect_reg(ring_reg(1, R_WR), 32'(12 * 64), "other ring complete");

    // enabling clears the error and restarts at zero
    write_errors.delete();
    written[2].delete();
    wr(ring_reg(2, R_RD), 32'd0);
    wr(ring_reg(2, R_CTRL), 32'd1);
    expect_reg(ring_reg(2, R_CTRL), 32'h1, "error cleared by enable");
    expect_reg(ring_reg(2, R_WR), 32'd0, "RING_WR zero after enable");
    send_records(2, 50, 5);
    wait_sent(20000);
    for (int id = 50; id < 55; id++) ids.push_back(id);
    check_ring_ids(2, ids, 0);
    expect_reg(ring_reg(2, R_WR), 32'(5 * 64), "RING_WR after restart");
  endtask

  // A response to a record of the old ring, taken in the cycle the ring starts again, belongs to
  // the old ring: it is dropped and counted, and RING_WR and the coalescing count stay at zero.
  task automatic test_ring_restart();
    longint unsigned base;
    base = 64'h0000_0006_0002_0000;
    b_stall = 0;
    ring_setup(2, base, 14, 1, 1, 0);
    wr(A_IRQ_ENABLE, 32'h1 << 2);
    b_hold = 1'b1;
    send_records(2, 0, 1);
    while (bq.size() == 0) @(negedge clk);
    wr(ring_reg(2, R_CTRL), 32'd0);
    expect_reg(ring_reg(2, R_WR), 32'd0, "RING_WR while the response is held");
    b_start_ring = 2;
    wr(ring_reg(2, R_RD), 32'd0);
    wr(ring_reg(2, R_CTRL), 32'd1);
    wait_cycles(20);
    `YF_CHECK_EQ(b_start_ring, -1, "held response released in the start cycle");
    b_hold = 1'b0;
    expect_reg(ring_reg(2, R_WR), 32'd0, "RING_WR after restart");
    expect_reg(ring_reg(2, R_OVERFLOW), 32'd1, "old record counted as dropped");
    expect_bits(A_IRQ_STATUS, 32'h1f, 32'h0, "no coalescing event from the old record");
    `YF_CHECK_EQ(irq, 1'b0, "irq stays low");

    // the restarted ring then works from offset zero
    written[2].delete();
    send_records(2, 10, 3);
    wait_sent(20000);
    check_ring_ids(2, '{10, 11, 12}, 0);
    expect_reg(ring_reg(2, R_WR), 32'(3 * 64), "RING_WR after new records");
  endtask

  // CREDIT FAIRNESS
  task automatic test_credit();
    int credit_flood = 3;
    int grants_after[$];
    int violations = 0;
    ring_setup(1, 64'h0000_0006_0000_0000, 20, credit_flood, 0, 0);
    ring_setup(0, 64'h0000_0006_1000_0000, 16, 2, 0, 0);
    ring_setup(2, 64'h0000_0006_2000_0000, 16, 1, 0, 0);
    ring_setup(3, 64'h0000_0006_3000_0000, 16, 1, 0, 0);
    aw_class_log.delete();
    aw_stall = 10;
    w_stall = 10;
    send_records(1, 0, 400);
    fork
      begin
        for (int round = 0; round < 12; round++) begin
          wait_cycles(80 + $urandom % 60);
          send_records(0, round, 1);
          if (round % 2 == 0) send_records(2, round, 1);
          if (round % 3 == 0) send_records(3, round, 1);
        end
      end
    join
    wait_sent(40000);
    // from each record's staging, count the flooding class's bursts before its own burst
    for (int rec_class = 0; rec_class < 4; rec_class++) begin
      int seen;
      if (rec_class == 1) continue;
      seen = 0;
      for (int index = 0; index < written[rec_class].size(); index++) begin
        longint unsigned staged;
        int flood_bursts;
        staged = staged_at[rec_class][index];
        flood_bursts = 0;
        for (int flood = 0; flood < written[1].size(); flood++) begin
          if (written[1][flood].at > staged && written[1][flood].at < written[rec_class][index].at) flood_bursts++;
        end
        if (flood_bursts > credit_flood + 1) violations++;
        seen++;
      end
      `YF_CHECK(seen > 0, "waiting class was served");
    end
    `YF_CHECK_EQ(violations, 0, "flooding class took more than its credit");
    `YF_CHECK_EQ(written[1].size(), 400, "flooding class complete");
    `YF_CHECK_EQ(written[0].size(), 12, "class 0 complete");
    `YF_CHECK_EQ(written[2].size(), 6, "class 2 complete");
    `YF_CHECK_EQ(written[3].size(), 4, "class 3 complete");
  endtask

  // COALESCING
  task automatic test_coalesce();
    logic [31:0] data;
    longint unsigned advanced_at;
    longint unsigned fired_at;
    ring_setup(0, 64'h0000_0007_0000_0000, 16, 1, 4, 0);
    wr(A_IRQ_ENABLE, 32'h1f);
    send_records(0, 0, 3);
    wait_sent(5000);
    wait_cycles(200);
    expect_reg(A_IRQ_STATUS, 32'h0, "three records, no interrupt");
    send_records(0, 3, 1);
    wait_sent(5000);
    expect_reg(A_IRQ_STATUS, 32'h1, "count reached");
    `YF_CHECK_EQ(irq, 1'b1, "irq by count");
    wr(A_IRQ_STATUS, 32'h1);
    send_records(0, 4, 7);
    wait_sent(5000);
    expect_reg(A_IRQ_STATUS, 32'h1, "count reached again");
    wr(A_IRQ_STATUS, 32'h1);
    send_records(0, 11, 1);  // 8 records since, count restarts after 8
    wait_sent(5000);
    expect_reg(A_IRQ_STATUS, 32'h1, "eighth record reaches four again");
    wr(A_IRQ_STATUS, 32'h1);

    // timer rule
    b_stall = 0;
    wr(ring_reg(0, R_COAL_COUNT), 32'd0);
    wr(ring_reg(0, R_COAL_TIMER), 32'd300);
    expect_reg(A_IRQ_STATUS, 32'h0, "no pending status");
    last_b_cycle = 0;
    send_records(0, 12, 1);
    while (last_b_cycle == 0) @(negedge clk);
    advanced_at = last_b_cycle;
    while (irq !== 1'b1 && cycle < advanced_at + 1000) @(negedge clk);
    fired_at = cycle;
    `YF_CHECK(fired_at >= advanced_at + 300, $sformatf("timer fired early after %0d", fired_at - advanced_at));
    `YF_CHECK(fired_at <= advanced_at + 304, $sformatf("timer fired late after %0d", fired_at - advanced_at));
    wr(A_IRQ_STATUS, 32'h1);
    wait_cycles(500);
    expect_reg(A_IRQ_STATUS, 32'h0, "timer does not fire without records");

    // both rules off
    wr(ring_reg(0, R_COAL_TIMER), 32'd0);
    send_records(0, 13, 5);
    wait_sent(5000);
    wait_cycles(100);
    expect_reg(A_IRQ_STATUS, 32'h0, "no coalescing interrupt with both rules off");
    expect_reg(ring_reg(0, R_WR), 32'(18 * 128), "RING_WR");
  endtask

  // STAGING BACKPRESSURE
  task automatic test_backpressure();
    int ids[$];
    b_stall = 30;
    w_stall = 30;
    aw_stall = 30;
    ring_setup(1, 64'h0000_0008_0000_0000, 16, 1, 0, 0);
    ready_low_seen[1] = 0;
    send_records(1, 0, 128);
    wait_sent(40000);
    `YF_CHECK(ready_low_seen[1] > 0, "producer saw backpressure");
    for (int id = 0; id < 128; id++) ids.push_back(id);
    check_ring_ids(1, ids, 0);
    expect_reg(ring_reg(1, R_OVERFLOW), 32'd0, "nothing dropped while the ring has room");
    expect_reg(ring_reg(1, R_WR), 32'(128 * 64), "RING_WR");
  endtask

  // EVENT MERGING
  task automatic test_events();
    int per_source = 30;
    int seen[WAITING_SOURCES + 2];
    int last_arg[WAITING_SOURCES];
    ring_setup(4, 64'h0000_000a_0000_0000, 16, 1, 1, 0);
    for (int source = 0; source < WAITING_SOURCES; source++) begin
      for (int index = 0; index < per_source; index++) begin
        ev_q[source].push_back('{code: 8'(8'h02 + source), channel: 7'(index), arg: 16'(index),
                                 time_stamp: 64'h1234_0000_0000 + 64'(index),
                                 data0: 32'h5000_0000 | 32'(source << 8) | 32'(index),
                                 data1: ~32'(index)});
      end
    end
    wait_cycles(20);
    sample_overflow = 2'b10;
    @(negedge clk);
    sample_overflow = 2'b00;
    wait_cycles(400);
    sample_overflow = 2'b01;
    @(negedge clk);
    sample_overflow = 2'b00;
    wait_sent(20000);
    foreach (seen[index]) seen[index] = 0;
    foreach (last_arg[index]) last_arg[index] = -1;
    `YF_CHECK_EQ(written[4].size(), WAITING_SOURCES * per_source + 2, "event records");
    for (int index = 0; index < written[4].size(); index++) begin
      ev_rec_t got;
      check_event_format(written[4][index]);
      got = decode_event(written[4][index]);
      if (got.code == 8'h0a) begin
        `YF_CHECK(got.arg == 16'd1 || got.arg == 16'd2, "overflow event source");
        `YF_CHECK_EQ(got.channel, 7'd0, "overflow event channel");
        seen[WAITING_SOURCES + int'(got.arg) - 1]++;
      end else if (int'(got.code) >= 2 && int'(got.code) < 2 + WAITING_SOURCES) begin
        int source;
        source = int'(got.code) - 2;
        `YF_CHECK_EQ(int'(got.arg), last_arg[source] + 1, "events of one source in order");
        last_arg[source] = int'(got.arg);
        `YF_CHECK_EQ(got.channel, 7'(got.arg), "event channel");
        `YF_CHECK_EQ(got.stamp, 64'h1234_0000_0000 + 64'(got.arg), "event time");
        `YF_CHECK_EQ(got.data0, 32'h5000_0000 | 32'(source << 8) | 32'(got.arg), "event data 0");
        `YF_CHECK_EQ(got.data1, ~32'(got.arg), "event data 1");
        seen[source]++;
      end else begin
        `YF_CHECK(0, $sformatf("unexpected event code %0h", got.code));
      end
    end
    for (int source = 0; source < WAITING_SOURCES; source++) begin
      `YF_CHECK_EQ(seen[source], per_source, "events per source");
    end
    `YF_CHECK_EQ(seen[WAITING_SOURCES], 1, "one L1 overflow event");
    `YF_CHECK_EQ(seen[WAITING_SOURCES+1], 1, "one L5 overflow event");
    expect_bits(A_IRQ_STATUS, 32'h6_0000, 32'h6_0000, "overflow status bits");
  endtask

  // UNALIGNED ADDRESSES AND OUT-OF-RANGE SIZES
  // Address bits [1:0] are not decoded. Ring and command sizes outside their ranges act as the
  // nearest legal size and read back as written.
  task automatic ring_enable_raw(int ring, longint unsigned base, int size_field);
    wr(ring_reg(ring, R_CTRL), 32'd0);
    wr(ring_reg(ring, R_BASE_LO), base[31:0]);
    wr(ring_reg(ring, R_BASE_HI), base[63:32]);
    wr(ring_reg(ring, R_SIZE), 32'(size_field));
    wr(ring_reg(ring, R_COAL_COUNT), 32'd0);
    wr(ring_reg(ring, R_RD), 32'd0);
    wr(ring_reg(ring, R_CTRL), 32'd1);
  endtask

  task automatic test_sizes();
    logic [31:0] data;
    logic [1:0] resp;
    int ids[$];
    longint unsigned base;
    logic [31:0] nop[8];

    // unaligned accesses act on the word that holds the address
    axil_write(A_CTRL | 16'h1, 32'h3, 4'hf, resp);
    `YF_CHECK_EQ(resp, 2'b00, "unaligned write OKAY");
    expect_reg(A_CTRL, 32'h3, "unaligned write reaches CTRL");
    axil_read(A_CTRL | 16'h3, data, resp);
    `YF_CHECK_EQ(resp, 2'b00, "unaligned read OKAY");
    `YF_CHECK_EQ(data, 32'h3, "unaligned read of CTRL");
    unit_req_log.delete();
    axil_write(16'h5027, 32'h0bad_cafe, 4'hf, resp);
    `YF_CHECK_EQ(resp, 2'b00, "unaligned unit write OKAY");
    `YF_CHECK_EQ(unit_req_log.size(), 1, "one unit request");
    if (unit_req_log.size() == 1) `YF_CHECK_EQ(unit_req_log[0].addr, 12'h024, "unit request at the word");
    expect_reg(16'h5024, 32'h0bad_cafe, "unit word written");

    // a ring size below 12 acts as 12: 63 of 70 records fit
    base = 64'h0000_000c_0000_0000;
    ring_base_tb[3] = base;
    ring_bytes_tb[3] = 64'd1 << 12;
    ring_enable_raw(3, base, 5);
    expect_reg(ring_reg(3, R_SIZE), 32'd5, "RING_SIZE reads back");
    send_records(3, 0, 70);
    wait_sent(20000);
    for (int id = 0; id < 63; id++) ids.push_back(id);
    check_ring_ids(3, ids, 0);
    expect_reg(ring_reg(3, R_OVERFLOW), 32'd7, "4 KB ring drops seven");

    // a ring size above 24 acts as 24, with the base aligned down to 16 MB
    written[3].delete();
    wr(ring_reg(3, R_OVERFLOW), 32'd0);
    ring_base_tb[3] = 64'h0000_000c_0100_0000;
    ring_bytes_tb[3] = 64'd1 << 24;
    ring_enable_raw(3, 64'h0000_000c_0123_4000, 30);
    expect_reg(ring_reg(3, R_SIZE), 32'd30, "RING_SIZE reads back");
    send_records(3, 100, 70);
    wait_sent(20000);
    ids.delete();
    for (int id = 100; id < 170; id++) ids.push_back(id);
    check_ring_ids(3, ids, 0);
    expect_reg(ring_reg(3, R_OVERFLOW), 32'd0, "16 MB ring drops none");

    // a command size of 0 acts as 1: two slots
    ring_setup(4, 64'h0000_000c_2000_0000, 12, 1, 0, 0);
    cmd_size_log2 = 1;
    cmd_queue_setup();
    wr(A_CMD_SIZE, 32'd0);
    expect_reg(A_CMD_SIZE, 32'd0, "CMD_SIZE reads back");
    nop = '{header(8'h00, 8'd0, 16'd0), 0, 0, 0, 0, 0, 0, 0};
    ar_log.delete();
    for (int index = 0; index < 3; index++) begin
      push_command(nop);
      ring_doorbell();
      wait_head(cmd_tail, 500);
    end
    `YF_CHECK_EQ(ar_log.size(), 3, "three command reads");
    if (ar_log.size() == 3) begin
      `YF_CHECK_EQ(ar_log[1], cmd_base + 64'd32, "second slot");
      `YF_CHECK_EQ(ar_log[2], cmd_base, "wrap after two slots");
    end

    // a command size above 16 acts as 16, with the base aligned down to 2 MB. The queue is
    // enabled again with its old head at 1 and CMD_TAIL at 0, so the first read must be slot 0.
    wr(A_CMD_CTRL, 32'd0);
    cmd_base = 64'h0000_0001_2020_0000;
    cmd_size_log2 = 16;
    cmd_queue_setup();
    wr(A_CMD_BASE_LO, 32'h2034_0000);
    wr(A_CMD_SIZE, 32'd20);
    ar_log.delete();
    push_command(nop);
    ring_doorbell();
    wait_head(1, 500);
    `YF_CHECK_EQ(ar_log.size(), 1, "one command read");
    if (ar_log.size() == 1) `YF_CHECK_EQ(ar_log[0], 64'h0000_0001_2020_0000, "base aligned to 2 MB");
    `YF_CHECK_EQ(written[4].size(), 0, "NOP writes no event");
  endtask

  // SAMPLE OVERFLOW EPISODES
  // A band that drops a beat every window gives one ERROR event per episode, an episode opening
  // when IRQ_STATUS[17] or [18] goes from 0 to 1. An event that cannot be written yet waits.
  task automatic pulse_overflow(int band, int pulses, output longint unsigned first_cycle);
    for (int pulse = 0; pulse < pulses; pulse++) begin
      if (pulse == 0) first_cycle = cycle;
      sample_overflow[band] = 1'b1;
      @(negedge clk);
      sample_overflow[band] = 1'b0;
      wait_cycles(7);
    end
  endtask

  function automatic int count_errors(int band, ref longint unsigned stamps[$]);
    int found = 0;
    stamps.delete();
    for (int index = 0; index < written[4].size(); index++) begin
      ev_rec_t got;
      got = decode_event(written[4][index]);
      if (got.code == 8'h0a && int'(got.arg) == band + 1) begin
        found++;
        stamps.push_back(got.stamp);
        `YF_CHECK_EQ(got.channel, 7'd0, "ERROR channel");
        `YF_CHECK_EQ(written[4][index].words[0][15], 1'b0, "ERROR generation bit");
        `YF_CHECK_EQ(got.data0, 32'd0, "ERROR data 0");
        `YF_CHECK_EQ(got.data1, 32'd0, "ERROR data 1");
        check_event_format(written[4][index]);
      end
    end
    return found;
  endfunction

  task automatic test_overflow_episode();
    longint unsigned first_l1;
    longint unsigned first_l5;
    longint unsigned stamps[$];
    ring_setup(4, 64'h0000_000b_0000_0000, 12, 1, 0, 0);

    // one episode of 250 dropped beats
    pulse_overflow(0, 250, first_l1);
    wait_sent(20000);
    `YF_CHECK_EQ(count_errors(0, stamps), 1, "one L1 ERROR for one episode");
    if (stamps.size() == 1) `YF_CHECK_EQ(stamps[0], first_l1, "ERROR time is the first drop");
    expect_bits(A_IRQ_STATUS, 32'h6_0000, 32'h2_0000, "L1 overflow status");

    // a new episode while the event path is full waits for it
    written[4].delete();
    b_hold = 1'b1;
    for (int index = 0; index < 24; index++) begin
      ev_q[1].push_back('{code: 8'h07, channel: '0, arg: 16'(index), time_stamp: 64'(index),
                          data0: '0, data1: '0});
    end
    wait_cycles(200);
    `YF_CHECK(ev_q[1].size() != 0, "event path held by write responses");
    wr(A_IRQ_STATUS, 32'h2_0000);
    pulse_overflow(0, 40, first_l1);
    pulse_overflow(1, 40, first_l5);
    wait_cycles(100);
    b_hold = 1'b0;
    wait_sent(20000);
    `YF_CHECK_EQ(count_errors(0, stamps), 1, "one L1 ERROR for the second episode");
    if (stamps.size() == 1) `YF_CHECK_EQ(stamps[0], first_l1, "held L1 ERROR keeps its time");
    `YF_CHECK_EQ(count_errors(1, stamps), 1, "one L5 ERROR");
    if (stamps.size() == 1) `YF_CHECK_EQ(stamps[0], first_l5, "held L5 ERROR keeps its time");
    `YF_CHECK_EQ(written[4].size(), 26, "every event written");
    expect_reg(ring_reg(4, R_OVERFLOW), 32'd0, "no event dropped");
  endtask

  // FILTER RESTART
  // Accepted restarts pulse for one cycle each, write no event and send no
  // context request. A channel out of range is rejected.
  task automatic test_restart();
    int channels[$];
    ev_rec_t got;
    channels = '{0, NUM_CHANNELS - 1, 5, 5, NUM_CHANNELS, 3};
    ring_setup(4, 64'h0000_0003_0000_0000, 16, 1, 1, 0);
    cmd_size_log2 = 4;
    cmd_queue_setup();
    restart_log.delete();
    restart_cycle_log.delete();
    foreach (channels[index]) push_command('{header(8'h08, 8'(channels[index]), 16'd0), 0, 0, 0, 0, 0, 0, 0});
    ring_doorbell();
    wait_head(channels.size(), 2000);
    wait_sent(5000);

    `YF_CHECK_EQ(restart_log.size(), channels.size() - 1, "one pulse per accepted restart");
    for (int index = 0, pulse = 0; index < channels.size(); index++) begin
      if (channels[index] >= NUM_CHANNELS || pulse >= restart_log.size()) continue;
      `YF_CHECK_EQ(int'(restart_log[pulse]), channels[index], $sformatf("restart %0d channel", pulse));
      if (pulse > 0) begin
        `YF_CHECK(restart_cycle_log[pulse] > restart_cycle_log[pulse-1] + 1, "pulses are one cycle wide");
      end
      pulse++;
    end
    `YF_CHECK_EQ(ctx_log.size(), 0, "no context request");
    `YF_CHECK_EQ(prm_log.size(), 0, "no parameter write");
    `YF_CHECK_EQ(written[4].size(), 1, "only the rejected restart writes an event");
    if (written[4].size() == 1) begin
      got = decode_event(written[4][0]);
      `YF_CHECK_EQ(got.code, 8'h01, "reject event");
      `YF_CHECK_EQ(got.arg, 16'h02, "reason CHANNEL");
      `YF_CHECK_EQ(got.data0, 32'd4, "ring index of the rejected restart");
      `YF_CHECK_EQ(got.data1, 32'h08, "opcode RESTART");
    end
  endtask

  // RESET IN MID-TRAFFIC
  task automatic test_reset();
    logic [31:0] data;
    logic [1:0] resp;
    bit aw_done;
    bit w_done;
    ring_setup(1, 64'h0000_0009_0000_0000, 16, 1, 1, 0);
    ring_setup(0, 64'h0000_0009_1000_0000, 16, 1, 1, 0);
    cmd_queue_setup();
    for (int index = 0; index < 10; index++) push_command('{header(8'h0b, 8'd0, 16'd0), 0, 0, 0, 0, 0, 0, 0});
    ring_doorbell();
    send_records(1, 0, 40);
    send_records(0, 0, 20);
    wait_cycles(150);
    `YF_CHECK(written[1].size() > 0, "traffic before reset");
    apply_reset(4);
    written[0].delete();
    written[1].delete();
    written[4].delete();

    // access offered in the first cycle after reset
    s_awaddr = A_CTRL;
    s_wdata = 32'h1;
    s_wstrb = 4'hf;
    s_awvalid = 1'b1;
    s_wvalid = 1'b1;
    #1;
    `YF_CHECK(s_awready && s_wready, "ready in the first cycle after reset");
    @(negedge clk);
    s_awvalid = 1'b0;
    s_wvalid = 1'b0;
    s_bready = 1'b1;
    while (1) begin
      #1;
      if (s_bvalid) break;
      @(negedge clk);
    end
    `YF_CHECK_EQ(s_bresp, 2'b00, "first write OKAY");
    @(negedge clk);
    s_bready = 1'b0;
    expect_reg(A_CTRL, 32'h1, "first write took effect");
    expect_reg(A_CMD_CTRL, 32'h0, "queue disabled after reset");
    expect_reg(A_CMD_HEAD, 32'h0, "head zero after reset");
    for (int ring = 0; ring < 5; ring++) begin
      expect_reg(ring_reg(ring, R_CTRL), 32'h0, "ring disabled after reset");
      expect_reg(ring_reg(ring, R_WR), 32'h0, "RING_WR zero after reset");
      expect_reg(ring_reg(ring, R_OVERFLOW), 32'h0, "overflow zero after reset");
    end
    expect_reg(A_IRQ_STATUS, 32'h0, "status zero after reset");

    // normal operation again
    ring_setup(1, 64'h0000_0009_0000_0000, 16, 1, 1, 0);
    send_records(1, 200, 6);
    wait_sent(10000);
    begin
      int ids[$];
      for (int id = 200; id < 206; id++) ids.push_back(id);
      check_ring_ids(1, ids, 0);
    end
  endtask

endmodule
