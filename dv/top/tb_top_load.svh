  // UPDATE LATENCY MONITOR
  // A tracking record is taken as complete at the write response of the burst that carries its
  // last beat. Its dump cannot come before the stream beat of the period's last sample, stream
  // sample E - 2 for an epoch time E, so the monitor measures from the cycle that beat was
  // accepted. The update composed from that dump must be in the lane before the channel's next
  // epoch, and the record leaves the composer after the update, so the record must be complete
  // before the beat of the next period's last sample is accepted.

  localparam int unsigned TRACKING_BEATS = 8;
  localparam int unsigned WINDOW_CYCLES = 8;

  // Nothing below runs while the monitor is off, and while it is on a cycle costs a counter and
  // the handshake tests. Beat cycles go into an array sized once from the span.
  bit load_on;
  longint unsigned load_cycle;
  int unsigned load_beats;
  longint unsigned beat_cycles[];
  logic [63:0] load_burst_addr[$];
  int unsigned load_burst_beats[$];
  int unsigned done_channel[$];
  longint unsigned done_epoch[$];
  longint unsigned done_cycle[$];
  logic [31:0] done_header[$];

  function automatic void load_defaults();
    load_on = 0;
    load_cycle = 0;
    load_beats = 0;
    beat_cycles.delete();
    load_burst_addr.delete();
    load_burst_beats.delete();
    done_channel.delete();
    done_epoch.delete();
    done_cycle.delete();
    done_header.delete();
  endfunction

  // The span is the first line of the run's configuration, so it is known here.
  function automatic bit load_config(string key, int unsigned value);
    if (key != "load_monitor") return 0;
    load_on = value != 0;
    `YF_CHECK(!load_on || windows != 0, "load monitor configured before the span");
    if (load_on) beat_cycles = new[windows];
    return 1;
  endfunction

  function automatic void load_record_done(logic [63:0] addr);
    logic [31:0] words[4];
    for (int i = 0; i < 4; i++) words[i] = memory.read_word(addr + 64'(4 * i));
    done_header.push_back(words[0]);
    done_channel.push_back(words[0][14:8]);
    done_epoch.push_back({words[3], words[2]});
    done_cycle.push_back(load_cycle);
  endfunction

  // Responses come back in burst order, so every burst is queued, and only those inside the
  // tracking ring keep their address.
  function automatic void load_sample();
    logic [63:0] addr;
    logic [63:0] offset;
    int unsigned beats;
    load_cycle++;
    if (l1_if.tvalid && l1_if.tready && load_beats < beat_cycles.size()) begin
      beat_cycles[load_beats] = load_cycle;
      load_beats++;
    end
    if (m_if.awvalid && m_if.awready) begin
      offset = m_if.awaddr - host.ring_base[0];
      load_burst_addr.push_back(offset < (64'd1 << ring_log) ? m_if.awaddr : '1);
      load_burst_beats.push_back(m_if.awlen + 1);
    end
    if (m_if.bvalid && m_if.bready && load_burst_addr.size() != 0) begin
      addr = load_burst_addr.pop_front();
      beats = load_burst_beats.pop_front();
      if (addr != '1 && m_if.bresp == 2'b00) begin
        for (int i = 0; i < beats; i++) begin
          offset = addr + 64'(16 * i) - host.ring_base[0];
          if (offset % (16 * TRACKING_BEATS) == 16 * (TRACKING_BEATS - 1)) begin
            load_record_done(addr + 64'(16 * i) - 64'(16 * (TRACKING_BEATS - 1)));
          end
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    if (load_on && rst_n === 1'b1) load_sample();
  end

  // cycle at which the stream beat of a sample was accepted, past the stream's end by the
  // window spacing
  function automatic longint unsigned beat_cycle(longint unsigned sample);
    if (sample < load_beats) return beat_cycles[sample];
    return beat_cycles[load_beats - 1] + WINDOW_CYCLES * (sample - (load_beats - 1));
  endfunction

  task automatic load_checks();
    logic [31:0] data;
    int unsigned channels;
    int unsigned measured;
    int unsigned late_flags;
    int unsigned missed;
    longint unsigned worst;
    longint unsigned latency;
    longint unsigned deadline;
    longint unsigned next_epoch;
    longint unsigned period;
    real fraction;
    real worst_fraction;
    real worst_share;
    int worst_channel;
    longint unsigned worst_epoch;
    int last[int];
    int count[int];
    if (!load_on) return;
    channels = 8 * NUM_LANES;
    measured = 0;
    late_flags = 0;
    missed = 0;
    worst = 0;
    worst_fraction = 0.0;
    worst_share = 0.0;
    worst_channel = -1;
    worst_epoch = 0;
    `YF_CHECK(load_beats == windows, $sformatf("%0d L1 beats accepted, %0d played", load_beats,
                                              windows));

    // every record against its own dump and the channel's next dump
    foreach (done_channel[i]) begin
      next_epoch = 0;
      for (int j = i + 1; j < done_channel.size(); j++) begin
        if (done_channel[j] == done_channel[i]) begin
          next_epoch = done_epoch[j];
          break;
        end
      end
      if (next_epoch == 0) begin
        // the last record of a channel: its next epoch follows the previous interval
        next_epoch = last.exists(done_channel[i])
            ? 2 * done_epoch[i] - done_epoch[last[done_channel[i]]] : done_epoch[i] + 75000;
      end
      period = WINDOW_CYCLES * (next_epoch - done_epoch[i]);
      latency = done_cycle[i] - beat_cycle(done_epoch[i] - 2);
      deadline = beat_cycle(next_epoch - 2);
      fraction = real'(latency) / real'(period);
      if (latency > worst) begin
        worst = latency;
        worst_channel = done_channel[i];
        worst_epoch = done_epoch[i];
        worst_share = fraction;
      end
      if (fraction > worst_fraction) worst_fraction = fraction;
      if (done_cycle[i] >= deadline) begin
        missed++;
        if (missed <= 5) begin
          `YF_CHECK(0, $sformatf(
                    "channel %0d epoch %0d: record complete at cycle %0d, next dump due at %0d",
                    done_channel[i], done_epoch[i], done_cycle[i], deadline));
        end
      end
      // late [19], dropped [20], scheduler late [26], merged [28]
      if ((done_header[i] & 32'h1418_0000) != 0) begin
        late_flags++;
        if (late_flags <= 5) begin
          `YF_CHECK(0, $sformatf("channel %0d epoch %0d: header %08h flags a late or merged item",
                                 done_channel[i], done_epoch[i], done_header[i]));
        end
      end
      last[done_channel[i]] = i;
      count[done_channel[i]] = count.exists(done_channel[i]) ? count[done_channel[i]] + 1 : 1;
      measured++;
    end
    `YF_CHECK_EQ(missed, 0, "tracking records complete after their channel's next dump");
    `YF_CHECK_EQ(late_flags, 0, "tracking records with a late, dropped or merged flag");
    `YF_CHECK_EQ(measured, checkers[0].expected_count[0], "tracking records measured");
    for (int channel = 0; channel < channels; channel++) begin
      `YF_CHECK(count.exists(channel), $sformatf("channel %0d has no tracking record", channel));
    end

    // per-channel late and drop counters, scheduler and queue counters
    for (int channel = 0; channel < channels; channel++) begin
      host.write_reg(16'h4000, channel);
      host.read_reg(16'h4004, data);
      `YF_CHECK_EQ(data[15:0], 0, $sformatf("LATE_COUNT of channel %0d", channel));
      host.read_reg(16'h4008, data);
      `YF_CHECK_EQ(data[15:0], 0, $sformatf("DROP_COUNT of channel %0d", channel));
    end
    host.read_reg(16'h6000, data);
    `YF_CHECK_EQ(data, 0, "scheduler LATE");
    host.read_reg(16'h6004, data);
    `YF_CHECK_EQ(data, 0, "scheduler MERGED");
    host.read_reg(16'h6008, data);
    $display("load: scheduler MAX_LATENCY %0d cycles", data);
    $display("load: first L1 beat %0d cycles after reset, last %0d", beat_cycles[0],
             beat_cycles[load_beats - 1]);
    host.read_reg(16'h4010, data);
    $display("load: dump queue high water %0d", data[4:0]);
    $display("load: %0d tracking records of %0d channels, worst latency %0d cycles (channel %0d, epoch %0d), %.4f of its code period",
             measured, count.num(), worst, worst_channel, worst_epoch, worst_share);
    $display("load: largest latency as a share of the channel's code period %.4f", worst_fraction);
  endtask
