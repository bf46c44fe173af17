// Stream players, bus models, host model and record checker of the top-level testbench.
`include "yf_tb_pkg.svh"

package tb_top_pkg;

  localparam int unsigned NUM_CLASSES = 5;
  localparam int unsigned CMD_WORDS = 8;
  localparam int unsigned CLOCK_PERIOD = 10;  // ns
  localparam int unsigned WINDOW_EDGES = 8;  // clock cycles per stream beat

  // record size in 32-bit words, per class
  function automatic int unsigned record_words(int unsigned record_class);
    case (record_class)
      0: return 32;
      4: return 8;
      default: return 16;
    endcase
  endfunction

  // RANDOM STALLS
  // Each model draws from its own generator, so a change in one never moves the others.
  class stall_gen;
    int unsigned percent;
    int unsigned state;

    function new(int unsigned percent, int unsigned seed);
      this.percent = percent;
      state = seed * 32'h9E3779B1 + 1;
    endfunction

    function automatic int unsigned next();
      state = state * 1664525 + 1013904223;
      return state >> 8;
    endfunction

    function automatic bit stall();
      return percent != 0 && next() % 100 < percent;
    endfunction
  endclass

  // STREAM PLAYER
  // One beat per window of eight cycles, with optional idle gaps. Both players use the
  // same gap seed, so the bands stay in step and no FIFO overflows.
  class stream_player;
    virtual tb_stream_if vif;
    byte unsigned samples[$];
    int unsigned sent;
    int unsigned gap_percent;
    stall_gen gaps;
    bit hold;  // stop after the next beat until released

    function new(virtual tb_stream_if vif);
      this.vif = vif;
    endfunction

    function void reset_state();
      sent = 0;
      hold = 0;
      vif.tvalid = 1'b0;
      vif.tdata = '0;
    endfunction

    // sixteen samples a line as one 128-bit hex word, sample 0 in the low byte
    function automatic int load(string path, int unsigned count, int unsigned gap_percent,
                                int unsigned seed);
      int fd;
      logic [127:0] line;
      samples.delete();
      this.gap_percent = gap_percent;
      gaps = new(gap_percent, seed);
      fd = $fopen(path, "r");
      if (fd == 0) return 0;
      while (samples.size() < count && $fscanf(fd, "%h", line) == 1) begin
        for (int i = 0; i < 16 && samples.size() < count; i++) begin
          samples.push_back(line[8*i+:8]);
        end
      end
      $fclose(fd);
      return samples.size() == count;
    endfunction

    task automatic play_one();
      vif.tvalid <= 1'b1;
      vif.tdata  <= samples[sent];
      @(posedge vif.clk);
      while (!vif.tready) @(posedge vif.clk);
      vif.tvalid <= 1'b0;
      sent++;
    endtask

    // From just after a rising edge, a delay to a quarter period past the edge before the n-th
    // one and a wait for that edge stand in for n waits, so the player is resumed twice a window.
    task automatic wait_edges(int unsigned n);
      if (n > 1 && vif.clk === 1'b1 && $time % CLOCK_PERIOD == CLOCK_PERIOD / 2) begin
        #((n - 1) * CLOCK_PERIOD + CLOCK_PERIOD / 4);
        @(posedge vif.clk);
      end else begin
        repeat (n) @(posedge vif.clk);
      end
    endtask

    task automatic play();
      while (sent < samples.size()) begin
        while (hold) @(posedge vif.clk);
        play_one();
        wait_edges(WINDOW_EDGES - 1);
        while (gaps.stall()) wait_edges(WINDOW_EDGES);
      end
    endtask
  endclass

  // AXI4-LITE DRIVER
  class axil_driver;
    virtual tb_axil_if vif;
    stall_gen order;
    int fixed_order;  // 0 to 2 to offer every write in that order, -1 for a random one
    bit fixed;  // address and data always together

    function new(virtual tb_axil_if vif, int unsigned seed);
      this.vif = vif;
      order = new(50, seed);
      fixed_order = -1;
    endfunction

    function void reset_state();
      vif.awvalid = 1'b0;
      vif.wvalid = 1'b0;
      vif.bready = 1'b0;
      vif.arvalid = 1'b0;
      vif.rready = 1'b0;
      vif.awaddr = '0;
      vif.awprot = '0;
      vif.wdata = '0;
      vif.wstrb = '0;
      vif.araddr = '0;
      vif.arprot = '0;
    endfunction

    // Address and data go out together, address first or data first, picked at random.
    task automatic write(input logic [15:0] addr, input logic [31:0] data,
                         output logic [1:0] resp, input logic [3:0] strb = 4'hF);
      bit aw_done;
      bit w_done;
      int unsigned pick;
      pick = order.next() % 3;
      if (fixed_order >= 0) pick = fixed_order;
      if (fixed) pick = 0;
      aw_done = 0;
      w_done = 0;
      vif.awaddr <= addr;
      vif.awprot <= '0;
      vif.wdata <= data;
      vif.wstrb <= strb;
      vif.bready <= 1'b1;
      if (pick != 2) vif.awvalid <= 1'b1;
      if (pick != 1) vif.wvalid <= 1'b1;
      while (!(aw_done && w_done)) begin
        @(posedge vif.clk);
        if (vif.awvalid && vif.awready) begin
          aw_done = 1;
          vif.awvalid <= 1'b0;
        end
        if (vif.wvalid && vif.wready) begin
          w_done = 1;
          vif.wvalid <= 1'b0;
        end
        if (pick == 1 && aw_done && !w_done) vif.wvalid <= 1'b1;
        if (pick == 2 && w_done && !aw_done) vif.awvalid <= 1'b1;
      end
      while (!vif.bvalid) @(posedge vif.clk);
      resp = vif.bresp;
      @(posedge vif.clk);
      vif.bready <= 1'b0;
    endtask

    task automatic read(input logic [15:0] addr, output logic [31:0] data,
                        output logic [1:0] resp);
      vif.araddr <= addr;
      vif.arprot <= '0;
      vif.arvalid <= 1'b1;
      vif.rready <= 1'b1;
      @(posedge vif.clk);
      while (!vif.arready) @(posedge vif.clk);
      vif.arvalid <= 1'b0;
      while (!vif.rvalid) @(posedge vif.clk);
      data = vif.rdata;
      resp = vif.rresp;
      @(posedge vif.clk);
      vif.rready <= 1'b0;
    endtask
  endclass

  // AXI4 MEMORY SLAVE
  // Sparse 128-bit memory with random stalls on every channel and error ranges. Write data
  // may lead its address, bursts are taken in address order, and responses return in order.
  typedef struct {
    logic         rst_n;
    logic [3:0]   awid;
    logic [63:0]  awaddr;
    logic [7:0]   awlen;
    logic [2:0]   awsize;
    logic [1:0]   awburst;
    logic         awvalid;
    logic         awready;
    logic [127:0] wdata;
    logic [15:0]  wstrb;
    logic         wlast;
    logic         wvalid;
    logic         wready;
    logic         bvalid;
    logic         bready;
    logic [3:0]   arid;
    logic [63:0]  araddr;
    logic [7:0]   arlen;
    logic         arvalid;
    logic         arready;
    logic         rvalid;
    logic         rready;
  } axi_sample_t;

  typedef struct {
    logic         awready;
    logic         wready;
    logic         bvalid;
    logic [3:0]   bid;
    logic [1:0]   bresp;
    logic         arready;
    logic         rvalid;
    logic [3:0]   rid;
    logic [127:0] rdata;
    logic [1:0]   rresp;
    logic         rlast;
  } axi_drive_t;

  typedef struct {
    logic [3:0]  id;
    logic [63:0] addr;
    int unsigned beats;
    bit          error;
  } burst_t;

  typedef struct {
    logic [127:0] data;
    logic [15:0]  strb;
    logic         last;
  } write_beat_t;

  class axi_memory;
    virtual tb_axi_if vif;
    logic [127:0] mem[logic [59:0]];
    write_beat_t w_queue[$];
    burst_t aw_queue[$];
    burst_t b_queue[$];
    burst_t r_queue[$];
    stall_gen aw_stall;
    stall_gen w_stall;
    stall_gen b_stall;
    stall_gen ar_stall;
    stall_gen r_stall;
    logic [63:0] write_error_low;
    logic [63:0] write_error_high;
    logic [63:0] read_error_low;
    logic [63:0] read_error_high;
    int unsigned write_bursts;
    int unsigned read_bursts;
    int unsigned protocol_errors;
    int unsigned max_outstanding;
    int unsigned w_beat;  // beats taken of the oldest write burst
    int unsigned r_beat;  // beats sent of the oldest read burst
    int unsigned b_delay;  // cycles from a burst's last beat to its response, at least
    longint unsigned cycle;
    longint unsigned b_due[$];  // first cycle of each queued response
    int unsigned aw_holds;  // holds of awready in force
    int unsigned w_holds;  // holds of wready in force
    int unsigned aw_period;  // periodic awready hold, 0 for none
    int unsigned aw_period_held;  // cycles held at the start of each period
    longint unsigned aw_period_origin;

    function new(virtual tb_axi_if vif, int unsigned stall_percent, int unsigned b_percent,
                 int unsigned seed);
      this.vif = vif;
      aw_stall = new(stall_percent, seed + 1);
      w_stall = new(stall_percent, seed + 2);
      b_stall = new(b_percent, seed + 3);
      ar_stall = new(stall_percent, seed + 4);
      r_stall = new(stall_percent, seed + 5);
      write_error_low = '1;
      write_error_high = '0;
      read_error_low = '1;
      read_error_high = '0;
      b_delay = 0;
      cycle = 0;
      clear_holds();
    endfunction

    function void clear_holds();
      aw_holds = 0;
      w_holds = 0;
      aw_period = 0;
      aw_period_held = 0;
      aw_period_origin = 0;
    endfunction

    function automatic bit aw_held();
      if (aw_holds != 0) return 1;
      return aw_period != 0 && cycle >= aw_period_origin
          && (cycle - aw_period_origin) % aw_period < aw_period_held;
    endfunction

    function void clear_queues();
      w_queue.delete();
      aw_queue.delete();
      b_queue.delete();
      b_due.delete();
      r_queue.delete();
      w_beat = 0;
      r_beat = 0;
    endfunction

    function void reset_state();
      clear_queues();
      vif.awready = 1'b0;
      vif.wready = 1'b0;
      vif.bvalid = 1'b0;
      vif.bid = '0;
      vif.bresp = '0;
      vif.arready = 1'b0;
      vif.rvalid = 1'b0;
      vif.rid = '0;
      vif.rdata = '0;
      vif.rresp = '0;
      vif.rlast = 1'b0;
    endfunction

    function automatic logic [127:0] read_beat(logic [63:0] addr);
      return mem.exists(addr[63:4]) ? mem[addr[63:4]] : '0;
    endfunction

    function automatic void write_beat(logic [63:0] addr, logic [127:0] data,
                                       logic [15:0] strb);
      logic [127:0] old;
      old = read_beat(addr);
      for (int i = 0; i < 16; i++) begin
        if (strb[i]) old[8*i+:8] = data[8*i+:8];
      end
      mem[addr[63:4]] = old;
    endfunction

    function automatic logic [31:0] read_word(logic [63:0] addr);
      logic [127:0] beat;
      beat = read_beat(addr);
      return beat[32*addr[3:2]+:32];
    endfunction

    function automatic void write_word(logic [63:0] addr, logic [31:0] data);
      logic [127:0] beat;
      beat = read_beat(addr);
      beat[32*addr[3:2]+:32] = data;
      mem[addr[63:4]] = beat;
    endfunction

    function automatic bit in_range(logic [63:0] addr, logic [63:0] low, logic [63:0] high);
      return addr >= low && addr <= high;
    endfunction

    // One clock edge of every channel, from the bus as sampled at the edge, and what the memory
    // drives next. The testbench calls it from an always block and drives the result, because a
    // class process that assigns through a virtual interface costs Verilator a forked process for
    // every assignment.
    function automatic axi_drive_t step(axi_sample_t bus, axi_drive_t drive);
      burst_t burst;
      write_beat_t beat;
      cycle++;
      if (!bus.rst_n) begin
        clear_queues();
        drive = '{default: '0};
        return drive;
      end

      // write address
      if (bus.awvalid && bus.awready) begin
        burst.id = bus.awid;
        burst.addr = bus.awaddr;
        burst.beats = bus.awlen + 1;
        burst.error = in_range(bus.awaddr, write_error_low, write_error_high);
        if (bus.awsize != 3'd4 || bus.awburst != 2'b01
            || bus.awaddr[11:0] + 16 * (bus.awlen + 1) > 4096) protocol_errors++;
        aw_queue.push_back(burst);
      end

      // write data, which may come ahead of its address
      if (bus.wvalid && bus.wready) begin
        w_queue.push_back('{data: bus.wdata, strb: bus.wstrb, last: bus.wlast});
      end
      while (aw_queue.size() != 0 && w_queue.size() != 0) begin
        beat = w_queue.pop_front();
        if (!aw_queue[0].error) write_beat(aw_queue[0].addr + 16 * w_beat, beat.data, beat.strb);
        if (beat.strb != '1) protocol_errors++;
        w_beat++;
        if (beat.last != (w_beat == aw_queue[0].beats)) protocol_errors++;
        if (w_beat == aw_queue[0].beats) begin
          b_queue.push_back(aw_queue.pop_front());
          b_due.push_back(cycle + b_delay);
          write_bursts++;
          w_beat = 0;
        end
      end

      // write response
      if (bus.bvalid && bus.bready) begin
        void'(b_queue.pop_front());
        void'(b_due.pop_front());
      end
      if (aw_queue.size() + b_queue.size() > max_outstanding) begin
        max_outstanding = aw_queue.size() + b_queue.size();
      end
      if (b_queue.size() != 0 && !(bus.bvalid && !bus.bready) && cycle >= b_due[0]
          && !b_stall.stall()) begin
        drive.bvalid = 1'b1;
        drive.bid = b_queue[0].id;
        drive.bresp = b_queue[0].error ? 2'b10 : 2'b00;
      end else if (!(bus.bvalid && !bus.bready)) begin
        drive.bvalid = 1'b0;
      end

      // read address
      if (bus.arvalid && bus.arready) begin
        burst.id = bus.arid;
        burst.addr = bus.araddr;
        burst.beats = bus.arlen + 1;
        burst.error = in_range(bus.araddr, read_error_low, read_error_high);
        r_queue.push_back(burst);
        read_bursts++;
      end

      // read data
      if (bus.rvalid && bus.rready) begin
        r_beat++;
        if (r_beat == r_queue[0].beats) begin
          void'(r_queue.pop_front());
          r_beat = 0;
        end
      end
      if (r_queue.size() != 0 && !(bus.rvalid && !bus.rready) && !r_stall.stall()) begin
        drive.rvalid = 1'b1;
        drive.rid = r_queue[0].id;
        drive.rdata = read_beat(r_queue[0].addr + 16 * r_beat);
        drive.rresp = r_queue[0].error ? 2'b10 : 2'b00;
        drive.rlast = r_beat + 1 == r_queue[0].beats;
      end else if (!(bus.rvalid && !bus.rready)) begin
        drive.rvalid = 1'b0;
      end

      // A hold only lowers a ready, and the stall draws stay in step with a run without holds.
      drive.awready = !aw_stall.stall() && aw_queue.size() < 16;
      drive.wready = !w_stall.stall() && w_queue.size() < 64;
      if (aw_held()) drive.awready = 1'b0;
      if (w_holds != 0) drive.wready = 1'b0;
      drive.arready = !ar_stall.stall() && r_queue.size() < 8;
      return drive;
    endfunction
  endclass

  // RECORD CHECKER
  // Tracking and raw dump records are compared per channel in ring order. Events of one
  // channel come from several sources whose order the block leaves free, so each one is
  // matched against any expected event of its channel.
  class record_t;
    logic [31:0] words[];
    logic [31:0] mask[];

    function new(int unsigned count);
      words = new[count];
      mask = new[count];
    endfunction
  endclass

  typedef record_t record_queue_t[$];

  function automatic bit same_words(record_t a, record_t b);
    if (a.words.size() != b.words.size()) return 0;
    foreach (a.words[i]) if (a.words[i] !== b.words[i]) return 0;
    return 1;
  endfunction

  class record_checker;
    record_queue_t expected[NUM_CLASSES][int];
    record_queue_t received[NUM_CLASSES][int];
    int unsigned expected_count[NUM_CLASSES];
    int unsigned received_count[NUM_CLASSES];
    int unsigned mismatches;
    bit free[int];  // channels whose tracking and raw dump records are not compared here
    int log_fd[NUM_CLASSES];
    int unsigned run;
    bit busy_stop[int];  // channels whose immediate stops may be refused with BUSY
    int unsigned stop_slots[int][$];  // ring indices of their stops not yet refused
    int unsigned stop_order[int][$];  // ring indices of all their stops, in ring order
    int unsigned stops_kept;  // leading stops of each such channel that must be accepted
    int unsigned refused[int];

    function automatic int load(string dir, int unsigned run);
      int fd;
      int channel;
      int count;
      record_t record;
      this.run = run;
      for (int k = 0; k < NUM_CLASSES; k++) begin
        expected[k].delete();
        received[k].delete();
        expected_count[k] = 0;
        received_count[k] = 0;
        fd = $fopen($sformatf("%s/expect_%0d_%0d.txt", dir, run, k), "r");
        if (fd == 0) return 0;
        while ($fscanf(fd, "%d %d", channel, count) == 2) begin
          record = new(count);
          for (int i = 0; i < count; i++) void'($fscanf(fd, "%h", record.words[i]));
          for (int i = 0; i < count; i++) void'($fscanf(fd, "%h", record.mask[i]));
          expected[k][channel].push_back(record);
          expected_count[k]++;
        end
        $fclose(fd);
      end
      return 1;
    endfunction

    function automatic void open_logs(string dir);
      for (int k = 0; k < NUM_CLASSES; k++) begin
        log_fd[k] = $fopen($sformatf("%s/records_%0d_%0d.txt", dir, run, k), "w");
      end
    endfunction

    function automatic void close_logs();
      for (int k = 0; k < NUM_CLASSES; k++) if (log_fd[k] != 0) $fclose(log_fd[k]);
    endfunction

    // REFUSED STOPS
    // An immediate stop of a listed channel may be answered by a CMD_REJECT with reason BUSY in
    // place of its STOP_DONE. The stops are the COMMITs with enable clear that the model does not
    // reject, so a refusal must carry the ring index of one of them, and it stands for one of the
    // channel's expected STOP_DONE events with time 0.
    function automatic bit model_rejects(int channel, int unsigned slot);
      if (!expected[4].exists(channel)) return 0;
      for (int i = 0; i < expected[4][channel].size(); i++) begin
        if (expected[4][channel][i].words[0][23:16] == 8'h01
            && expected[4][channel][i].words[4] == slot
            && expected[4][channel][i].words[5] == 32'h2) begin
          return 1;
        end
      end
      return 0;
    endfunction

    function automatic void add_stop(int channel, int unsigned slot);
      if (!busy_stop.exists(channel) || model_rejects(channel, slot)) return;
      stop_slots[channel].push_back(slot);
      stop_order[channel].push_back(slot);
    endfunction

    function automatic bit immediate_stop(record_t record);
      return record.words[0][23:16] == 8'h04 && record.words[2] == 0 && record.words[3] == 0;
    endfunction

    function automatic bit refused_stop(int channel, logic [31:0] words[]);
      int slot;
      int order;
      if (!busy_stop.exists(channel) || words.size() != 8) return 0;
      if (words[0] !== {8'h00, 8'h01, 1'b0, 7'(channel), 8'h04} || words[1] !== 32'h3
          || words[5] !== 32'h2 || words[6] !== '0 || words[7] !== '0) begin
        return 0;
      end
      slot = -1;
      for (int i = 0; i < stop_slots[channel].size(); i++) begin
        if (slot < 0 && stop_slots[channel][i] == words[4]) slot = i;
      end
      if (slot < 0) return 0;
      order = -1;
      for (int i = 0; i < stop_order[channel].size(); i++) begin
        if (order < 0 && stop_order[channel][i] == words[4]) order = i;
      end
      `YF_CHECK(order >= stops_kept, $sformatf(
                "channel %0d: stop %0d (ring index %0d) refused, the first %0d must be accepted",
                channel, order, words[4], stops_kept));
      stop_slots[channel].delete(slot);
      for (int i = 0; i < expected[4][channel].size(); i++) begin
        if (immediate_stop(expected[4][channel][i])) begin
          expected[4][channel].delete(i);
          if (!refused.exists(channel)) refused[channel] = 0;
          refused[channel]++;
          return 1;
        end
      end
      `YF_CHECK(0, $sformatf("channel %0d: stop at ring index %0d refused with BUSY and answered",
                             channel, words[4]));
      return 1;
    endfunction

    function automatic int first_difference(record_t want, logic [31:0] words[]);
      if (want.words.size() != words.size()) return 0;
      for (int i = 0; i < words.size(); i++) begin
        if (((words[i] ^ want.words[i]) & want.mask[i]) != 0) return i;
      end
      return -1;
    endfunction

    function automatic void got(int unsigned k, logic [31:0] words[]);
      int channel;
      int index;
      int found;
      record_t record;
      string line;
      channel = words[0][14:8];
      record = new(words.size());
      record.words = words;
      received[k][channel].push_back(record);
      received_count[k]++;
      line = $sformatf("%0d %0d", channel, words.size());
      foreach (words[i]) line = {line, $sformatf(" %08h", words[i])};
      if (log_fd[k] != 0) $fdisplay(log_fd[k], "%s", line);

      if (words[0][2:0] != k[2:0]) begin
        `YF_CHECK(0, $sformatf("class %0d ring holds a record of class %0d", k, words[0][2:0]));
        return;
      end
      if (k < 2 && free.exists(channel)) return;
      if (!expected[k].exists(channel) || expected[k][channel].size() == 0) begin
        `YF_CHECK(0, $sformatf("class %0d channel %0d: unexpected record %s", k, channel, line));
        mismatches++;
        return;
      end
      found = -1;
      if (k == 3) begin
        // The model gives one acquisition record for each first window that the block may
        // capture from, so the first that matches stands for its search and the rest go.
        for (int i = 0; i < expected[k][channel].size(); i++) begin
          if (first_difference(expected[k][channel][i], words) < 0) begin
            found = i;
            break;
          end
        end
        if (found < 0) begin
          // report against the search's record for the same capture window, if there is one
          found = 0;
          for (int i = 0; i < expected[k][channel].size(); i++) begin
            if (expected[k][channel][i].words[1] == words[1]
                && expected[k][channel][i].words[2] == words[2]
                && expected[k][channel][i].words[3] == words[3]) begin
              found = i;
              break;
            end
          end
          index = first_difference(expected[k][channel][found], words);
          mismatches++;
          `YF_CHECK(0, $sformatf(
                    "class 3 search %0d: word %0d is %08h, expected %08h (mask %08h) for capture window %0d",
                    words[1], index, words[index], expected[k][channel][found].words[index],
                    expected[k][channel][found].mask[index], words[2]));
        end else begin
          `YF_CHECK(1, "record");
        end
        for (int i = expected[k][channel].size() - 1; i >= 0; i--) begin
          if (expected[k][channel][i].words[1] == words[1]) expected[k][channel].delete(i);
        end
        return;
      end else if (k == 4) begin
        for (int i = 0; i < expected[k][channel].size(); i++) begin
          if (first_difference(expected[k][channel][i], words) < 0) begin
            found = i;
            break;
          end
        end
      end else if (first_difference(expected[k][channel][0], words) < 0) begin
        found = 0;
      end
      if (found >= 0) begin
        expected[k][channel].delete(found);
        `YF_CHECK(1, "record");
        return;
      end
      if (k == 4 && refused_stop(channel, words)) begin
        `YF_CHECK(1, "record");
        return;
      end
      index = first_difference(expected[k][channel][0], words);
      mismatches++;
      `YF_CHECK(0, $sformatf(
                "class %0d channel %0d record %0d: word %0d is %08h, expected %08h (mask %08h)",
                k, channel, received[k][channel].size() - 1, index, words[index],
                expected[k][channel][0].words[index], expected[k][channel][0].mask[index]));
      void'(expected[k][channel].pop_front());
    endfunction

    function automatic void final_check();
      int channel;
      for (int k = 0; k < NUM_CLASSES; k++) begin
        if (expected[k].first(channel)) begin
          do begin
            `YF_CHECK(expected[k][channel].size() == 0, $sformatf(
                      "run %0d class %0d channel %0d: %0d expected records never arrived",
                      run, k, channel, expected[k][channel].size()));
          end while (expected[k].next(channel));
        end
        $display("run %0d class %0d: %0d records received, %0d expected", run, k,
                 received_count[k], expected_count[k]);
      end
    endfunction
  endclass

  // HOST MODEL
  // Sets up the rings, posts commands at their windows, drains the record rings and hands
  // every record to the checker. One register access runs at a time.
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_BUILD = 16'h0004;
  localparam logic [15:0] REG_CTRL = 16'h0008;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0010;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0014;
  localparam logic [15:0] REG_CMD_BASE_LO = 16'h0040;
  localparam logic [15:0] REG_CMD_BASE_HI = 16'h0044;
  localparam logic [15:0] REG_CMD_SIZE = 16'h0048;
  localparam logic [15:0] REG_CMD_CTRL = 16'h004C;
  localparam logic [15:0] REG_CMD_TAIL = 16'h0050;
  localparam logic [15:0] REG_CMD_HEAD = 16'h0054;
  localparam logic [15:0] RING_BASE_LO = 16'h0100;
  localparam logic [15:0] RING_BASE_HI = 16'h0104;
  localparam logic [15:0] RING_SIZE = 16'h0108;
  localparam logic [15:0] RING_CTRL = 16'h010C;
  localparam logic [15:0] RING_WR = 16'h0110;
  localparam logic [15:0] RING_RD = 16'h0114;
  localparam logic [15:0] RING_OVERFLOW = 16'h0118;
  localparam logic [15:0] RING_COAL_COUNT = 16'h011C;
  localparam logic [15:0] RING_CREDIT = 16'h0124;

  function automatic logic [15:0] ring_reg(int unsigned k, logic [15:0] offset);
    return offset + 16'(k * 'h40);
  endfunction

  class host_model;
    axil_driver axil;
    axi_memory memory;
    record_checker records;
    bit lock;
    logic [63:0] ring_base[NUM_CLASSES];
    int unsigned ring_size_log;
    int unsigned ring_rd[NUM_CLASSES];
    bit drain_class[NUM_CLASSES];
    logic [63:0] cmd_base;
    int unsigned cmd_size_log;
    int unsigned cmd_tail;
    int unsigned posted;
    int unsigned register_errors;

    function new(axil_driver axil, axi_memory memory, record_checker records);
      this.axil = axil;
      this.memory = memory;
      this.records = records;
      ring_size_log = 16;
      cmd_size_log = 8;
      cmd_base = 64'h0000_0002_0000_0000;
      for (int k = 0; k < NUM_CLASSES; k++) begin
        ring_base[k] = 64'h0000_0001_0000_0000 + 64'(k) * 64'h0100_0000;
      end
    endfunction

    function void reset_state();
      lock = 0;
      cmd_tail = 0;
      posted = 0;
      for (int k = 0; k < NUM_CLASSES; k++) begin
        ring_rd[k] = 0;
        drain_class[k] = 1;
      end
    endfunction

    task automatic access(bit write, logic [15:0] addr, inout logic [31:0] data,
                          output logic [1:0] resp);
      while (lock) @(posedge axil.vif.clk);
      lock = 1;
      if (write) axil.write(addr, data, resp);
      else axil.read(addr, data, resp);
      lock = 0;
    endtask

    task automatic write_reg(logic [15:0] addr, logic [31:0] data);
      logic [1:0] resp;
      access(1, addr, data, resp);
      if (resp != 2'b00) register_errors++;
    endtask

    task automatic read_reg(logic [15:0] addr, output logic [31:0] data);
      logic [1:0] resp;
      access(0, addr, data, resp);
      if (resp != 2'b00) register_errors++;
    endtask

    task automatic setup_rings(int unsigned credit);
      for (int k = 0; k < NUM_CLASSES; k++) begin
        write_reg(ring_reg(k, RING_BASE_LO), ring_base[k][31:0]);
        write_reg(ring_reg(k, RING_BASE_HI), ring_base[k][63:32]);
        write_reg(ring_reg(k, RING_SIZE), ring_size_log);
        write_reg(ring_reg(k, RING_RD), 0);
        write_reg(ring_reg(k, RING_CREDIT), credit);
        write_reg(ring_reg(k, RING_CTRL), 1);
      end
      write_reg(REG_CMD_BASE_LO, cmd_base[31:0]);
      write_reg(REG_CMD_BASE_HI, cmd_base[63:32]);
      write_reg(REG_CMD_SIZE, cmd_size_log);
      write_reg(REG_CMD_TAIL, 0);
      write_reg(REG_CMD_CTRL, 1);
    endtask

    // Waits for a free slot, so the ring never overruns the block's head.
    task automatic post(logic [31:0] words[CMD_WORDS]);
      logic [31:0] head;
      int unsigned size;
      size = 1 << cmd_size_log;
      forever begin
        read_reg(REG_CMD_HEAD, head);
        if ((cmd_tail + 1) % size != head[15:0] % size) break;
        repeat (64) @(posedge axil.vif.clk);
      end
      for (int i = 0; i < CMD_WORDS; i++) begin
        memory.write_word(cmd_base + 64'(32 * cmd_tail + 4 * i), words[i]);
      end
      cmd_tail = (cmd_tail + 1) % size;
      posted++;
      write_reg(REG_CMD_TAIL, cmd_tail);
    endtask

    function automatic logic [63:0] command_address(int unsigned index);
      return cmd_base + 64'(32 * (index % (1 << cmd_size_log)));
    endfunction

    task automatic wait_commands_done(int unsigned limit);
      logic [31:0] head;
      for (int i = 0; i < limit; i++) begin
        read_reg(REG_CMD_HEAD, head);
        if (head[15:0] == cmd_tail) return;
        repeat (32) @(posedge axil.vif.clk);
      end
    endtask

    task automatic drain_one(int unsigned k);
      logic [31:0] wr;
      logic [31:0] words[];
      int unsigned bytes;
      int unsigned mask;
      read_reg(ring_reg(k, RING_WR), wr);
      if (wr == ring_rd[k]) return;
      mask = (1 << ring_size_log) - 1;
      bytes = 4 * record_words(k);
      while (ring_rd[k] != wr) begin
        words = new[record_words(k)];
        foreach (words[i]) words[i] = memory.read_word(ring_base[k] + 64'(ring_rd[k] + 4 * i));
        records.got(k, words);
        ring_rd[k] = (ring_rd[k] + bytes) & mask;
      end
      write_reg(ring_reg(k, RING_RD), ring_rd[k]);
    endtask

    task automatic drain();
      for (int k = 0; k < NUM_CLASSES; k++) if (drain_class[k]) drain_one(k);
    endtask
  endclass

endpackage
