  // COMMAND TIMING UNDER LOAD
  // Runs that compare a command's timing with and without other channels or a held event path.
  // A probe channel is started by an untimed COMMIT, whose start window the model cannot give, so
  // its records are compared between the two runs of a pair and not with the model.

  int unsigned b_delay_default;  // from +b_delay
  int unsigned free_channels[$];
  int unsigned compare_channels[$];  // "compare_run_events" gives a channel mask
  int unsigned timing_run;
  bit doorbells_on;  // set once the players start
  longint unsigned traffic_cycle;
  longint unsigned doorbells[MAX_RUNS][$];  // cycles from the players' start to each CMD_TAIL write

  function automatic void timing_defaults();
    memory.b_delay = b_delay_default;
    axil.fixed = 0;
    free_channels.delete();
    compare_channels.delete();
    doorbells_on = 0;
  endfunction

  function automatic void timing_start();
    doorbells_on = 1;
    traffic_cycle = cycle;
  endfunction

  function automatic void timing_doorbell();
    if (doorbells_on) doorbells[timing_run].push_back(cycle - traffic_cycle);
  endfunction

  function automatic bit timing_config(string key, int unsigned value, int fd);
    case (key)
      "b_delay": memory.b_delay = value;
      "axil_fixed": axil.fixed = value != 0;
      "free_channel": free_channels.push_back(value);
      "compare_run_events": begin
        for (int channel = 0; channel < 32; channel++) begin
          if (value[channel]) compare_channels.push_back(channel);
        end
      end
      default: return 0;
    endcase
    return 1;
  endfunction

  // The start window of a probe channel follows the take of its COMMIT, so its event times are
  // left out of the comparison with the model.
  function automatic void timing_expect(int unsigned run);
    record_queue_t queue;
    int unsigned channel;
    timing_run = run;
    doorbells[run].delete();
    foreach (free_channels[i]) begin
      channel = free_channels[i];
      checkers[run].free[channel] = 1;
      for (int k = 0; k < 2; k++) begin
        if (!checkers[run].expected[k].exists(channel)) continue;
        checkers[run].expected_count[k] -= checkers[run].expected[k][channel].size();
        checkers[run].expected[k].delete(channel);
      end
      if (!checkers[run].expected[4].exists(channel)) continue;
      queue = checkers[run].expected[4][channel];
      foreach (queue[j]) begin
        queue[j].mask[2] = '0;
        queue[j].mask[3] = '0;
      end
      checkers[run].expected[4][channel] = queue;
    end
  endfunction

  task automatic timing_checks(int unsigned run);
    foreach (free_channels[i]) begin
      `YF_CHECK(checkers[run].received[0].exists(free_channels[i])
                && checkers[run].received[0][free_channels[i]].size() != 0, $sformatf(
                "probe channel %0d has tracking records", free_channels[i]));
    end
  endtask

  function automatic string record_text(record_t record);
    string text;
    text = "";
    foreach (record.words[i]) text = {text, $sformatf(" %08h", record.words[i])};
    return text;
  endfunction

  // Events of one channel come from several sources, so each run's are compared as a sorted list.
  // With AXI4-Lite address and data together, the host must post every command of the pair in
  // the same cycle from the players' start, or the comparison would show the testbench's timing.
  function automatic void timing_compare(int unsigned base);
    string first[$];
    string second[$];
    record_queue_t queue;
    int unsigned channel;
    if (axil.fixed) begin
      `YF_CHECK_EQ(doorbells[base+1].size(), doorbells[base].size(), $sformatf(
                   "commands posted at run time in runs %0d and %0d", base, base + 1));
      for (int i = 0; i < doorbells[base].size() && i < doorbells[base+1].size(); i++) begin
        `YF_CHECK_EQ(doorbells[base+1][i], doorbells[base][i], $sformatf(
                     "cycle of the doorbell of run-time command %0d in run %0d", i, base + 1));
      end
      $display("doorbells: %0d run-time commands posted in the same cycles in runs %0d and %0d",
               doorbells[base].size(), base, base + 1);
    end
    foreach (compare_channels[i]) begin
      channel = compare_channels[i];
      first.delete();
      second.delete();
      if (checkers[base].received[4].exists(channel)) begin
        queue = checkers[base].received[4][channel];
        foreach (queue[j]) first.push_back(record_text(queue[j]));
      end
      if (checkers[base+1].received[4].exists(channel)) begin
        queue = checkers[base+1].received[4][channel];
        foreach (queue[j]) second.push_back(record_text(queue[j]));
      end
      first.sort();
      second.sort();
      `YF_CHECK_EQ(second.size(), first.size(), $sformatf(
                   "events of channel %0d in runs %0d and %0d", channel, base, base + 1));
      for (int j = 0; j < first.size() && j < second.size(); j++) begin
        `YF_CHECK(first[j] == second[j], $sformatf(
                  "event of channel %0d differs between runs %0d and %0d:%s against%s", channel,
                  base, base + 1, first[j], second[j]));
      end
      $display("events: %0d of channel %0d compared between runs %0d and %0d", first.size(),
               channel, base, base + 1);
    end
  endfunction
