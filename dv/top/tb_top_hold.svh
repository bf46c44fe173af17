  // WRITE CHANNEL HOLDS
  // A run can hold awready or wready of the memory low for spans of cycles, each from the cycle
  // the players reach a window, or hold awready for part of every period from the players' start.
  // No event may then be lost, so the event ring's RING_OVERFLOW is checked as 0 unless the
  // configuration names another count. Immediate stops of the channels in busy_stops may be
  // refused with BUSY, because a channel's own events can fill its two places in the context
  // store while the event path is held.

  int unsigned aw_hold_window[$];
  int unsigned aw_hold_cycles[$];
  int unsigned w_hold_window[$];
  int unsigned w_hold_cycles[$];
  int unsigned aw_every_period;
  int unsigned aw_every_cycles;
  int unsigned busy_stop_mask;
  int unsigned stops_kept;
  int unsigned probe_window[$];  // registers read at a window, with their expected values
  int unsigned probe_addr[$];
  int unsigned probe_value[$];

  function automatic void hold_defaults();
    aw_hold_window.delete();
    aw_hold_cycles.delete();
    w_hold_window.delete();
    w_hold_cycles.delete();
    aw_every_period = 0;
    aw_every_cycles = 0;
    busy_stop_mask = 0;
    stops_kept = 0;
    probe_window.delete();
    probe_addr.delete();
    probe_value.delete();
    memory.clear_holds();
  endfunction

  function automatic bit hold_config(string key, int unsigned value, int fd);
    int unsigned a;
    int unsigned b;
    case (key)
      "aw_hold": begin
        `YF_CHECK($fscanf(fd, "%d", a) == 1, "aw_hold: window and cycles");
        aw_hold_window.push_back(value);
        aw_hold_cycles.push_back(a);
      end
      "w_hold": begin
        `YF_CHECK($fscanf(fd, "%d", a) == 1, "w_hold: window and cycles");
        w_hold_window.push_back(value);
        w_hold_cycles.push_back(a);
      end
      "aw_hold_every": begin
        `YF_CHECK($fscanf(fd, "%d", a) == 1, "aw_hold_every: period and cycles");
        `YF_CHECK(value > a && a > 0, "aw_hold_every: cycles held below the period");
        aw_every_period = value;
        aw_every_cycles = a;
      end
      "busy_stops": busy_stop_mask = value;
      "stops_kept": stops_kept = value;
      "expect_reg_at": begin
        `YF_CHECK($fscanf(fd, "%d %d", a, b) == 2, "expect_reg_at: window, address and value");
        probe_window.push_back(value);
        probe_addr.push_back(a);
        probe_value.push_back(b);
      end
      default: return 0;
    endcase
    return 1;
  endfunction

  function automatic bit holds_on();
    return aw_hold_window.size() != 0 || w_hold_window.size() != 0 || aw_every_period != 0;
  endfunction

  function automatic void hold_expect(int unsigned run);
    for (int channel = 0; channel < 32; channel++) begin
      if (busy_stop_mask[channel]) checkers[run].busy_stop[channel] = 1;
    end
    checkers[run].stops_kept = stops_kept;
    if ((holds_on() || busy_stop_mask != 0) && expect_overflow[4] == '1) expect_overflow[4] = 0;
  endfunction

  function automatic void hold_posted(logic [31:0] words[CMD_WORDS], int unsigned slot);
    if (words[0][7:0] == 8'h02 && !words[0][16]) host.records.add_stop(words[0][14:8], slot);
  endfunction

  task automatic hold_span(bit aw, int unsigned window, int unsigned cycles);
    wait_windows(window);
    if (aw) memory.aw_holds++;
    else memory.w_holds++;
    $display("%s held from window %0d for %0d cycles, cycle %0d", aw ? "awready" : "wready",
             windows_played(), cycles, memory.cycle);
    wait_edges(cycles);
    if (aw) memory.aw_holds--;
    else memory.w_holds--;
  endtask

  task automatic probe_register(int unsigned index);
    logic [31:0] data;
    wait_windows(probe_window[index]);
    host.read_reg(16'(probe_addr[index]), data);
    `YF_CHECK_EQ(data, probe_value[index], $sformatf("register 0x%04h at window %0d",
                                                    probe_addr[index], probe_window[index]));
  endtask

  task automatic hold_traffic();
    if (aw_every_period != 0) begin
      memory.aw_period_origin = memory.cycle;
      memory.aw_period_held = aw_every_cycles;
      memory.aw_period = aw_every_period;
    end
    foreach (aw_hold_window[i]) begin
      fork
        automatic int unsigned index = i;
        hold_span(1, aw_hold_window[index], aw_hold_cycles[index]);
      join_none
    end
    foreach (w_hold_window[i]) begin
      fork
        automatic int unsigned index = i;
        hold_span(0, w_hold_window[index], w_hold_cycles[index]);
      join_none
    end
    foreach (probe_window[i]) begin
      fork
        automatic int unsigned index = i;
        probe_register(index);
      join_none
    end
    wait fork;
  endtask

  function automatic void hold_checks(int unsigned run);
    int channel;
    int unsigned total;
    int unsigned answered;
    record_queue_t queue;
    if (busy_stop_mask == 0) return;
    total = 0;
    for (channel = 0; channel < 32; channel++) begin
      if (!busy_stop_mask[channel]) continue;
      answered = 0;
      if (checkers[run].received[4].exists(channel)) begin
        queue = checkers[run].received[4][channel];
        foreach (queue[i]) if (checkers[run].immediate_stop(queue[i])) answered++;
      end
      if (checkers[run].refused.exists(channel)) total += checkers[run].refused[channel];
      if (stops_kept == 0) continue;
      `YF_CHECK(answered >= stops_kept, $sformatf(
                "channel %0d: %0d immediate stops answered with STOP_DONE, at least %0d expected",
                channel, answered, stops_kept));
    end
    $display("busy stops: %0d immediate stops refused with BUSY in run %0d", total, run);
  endfunction
