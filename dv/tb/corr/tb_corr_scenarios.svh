// Directed lane scenarios, included in tb_corr_lane.

  bit tb_gen[8];  // generation the testbench expects after its own commits

  function automatic void start_slot(int window, int slot, bit [31:0] words[13],
                                     bit timed = 1'b0, bit [63:0] not_before = '0);
    add_words(window, slot, !tb_gen[slot], words);
    add_commit(window, slot, 1'b1, 1'b0, timed, not_before);
    tb_gen[slot] = !tb_gen[slot];
  endfunction

  function automatic void reconfigure(int window, int slot, bit [31:0] words[13], bit reload,
                                      bit timed = 1'b0, bit [63:0] not_before = '0);
    add_words(window, slot, !tb_gen[slot], words);
    add_commit(window, slot, 1'b1, reload, timed, not_before);
    tb_gen[slot] = !tb_gen[slot];
  endfunction

  function automatic void stop_slot(int window, int slot);
    add_commit(window, slot, 1'b0, 1'b0, 1'b0, '0);
    tb_gen[slot] = !tb_gen[slot];
  endfunction

  function automatic void short_gold(output bit [31:0] w[13], input int length, input int prn);
    ca_words(w, prn);
    w[int'(LANE_CODE)][13:0] = 14'(length);
    random_nco(w);
  endfunction

  // GPS C/A, first ten chips of PRN 1 to 32 in octal, first chip in the top bit
  function automatic void check_ca_table();
    int octal[32] = '{'o1440, 'o1620, 'o1710, 'o1744, 'o1133, 'o1455, 'o1131, 'o1454, 'o1626,
                      'o1504, 'o1642, 'o1750, 'o1764, 'o1772, 'o1775, 'o1776, 'o1156, 'o1467,
                      'o1633, 'o1715, 'o1746, 'o1763, 'o1063, 'o1706, 'o1743, 'o1761, 'o1770,
                      'o1774, 'o1127, 'o1453, 'o1625, 'o1712};
    for (int prn = 1; prn <= 32; prn++) begin
      bit [31:0] w[13];
      bit [LANE_WORDS-1:0][31:0] packed_words;
      bit chips[];
      int first = 0;
      ca_words(w, prn);
      foreach (w[a]) packed_words[a] = w[a];
      make_code(packed_words, chips);
      for (int j = 0; j < 10; j++) first = (first << 1) | int'(chips[j]);
      `YF_CHECK_EQ(first, octal[prn-1], $sformatf("C/A PRN %0d first chips", prn));
    end
  endfunction

  function automatic void build_scenario(string name);
    bit [31:0] w[13];
    foreach (tb_gen[s]) tb_gen[s] = 1'b0;
    case (name)

      // C/A codes of PRN 1 to 32, eight at a time, each batch stopped before the next
      "gold_ca": begin
        flag_needed[8] = 32;
        flag_needed[6] = 32;
        flag_needed[5] = 16;
        flag_needed[2] = 8;
        check_ca_table();
        random_samples(4 * 3600);
        for (int batch = 0; batch < 4; batch++) begin
          for (int s = 0; s < 8; s++) begin
            ca_words(w, 8 * batch + s + 1);
            random_nco(w);
            w[int'(LANE_CODE_RATE)] = 32'hf0000000 + $urandom_range(32'h0fffffff);
            start_slot(3600 * batch + 1, s, w);
            stop_slot(3600 * batch + 1400, s);
            compose[s] = (s % 2 == 1) ? COMPOSE_TRACK : COMPOSE_NONE;
          end
        end
      end

      // L5 codes on the L5 band beside C/A codes on L1
      "l5": begin
        flag_needed[8] = 8;
        flag_needed[2] = 10;
        random_samples(23000);
        for (int s = 0; s < 8; s++) begin
          if (s < 3) begin
            gold_words(w, 10230, 13, 14'h1b00, 14'h1fff, 8190, 13, 14'h18ed,
                       14'($urandom_range(1, 14'h1fff)));
            w[int'(LANE_CODE)][22] = 1'b1;
            random_nco(w);
            w[int'(LANE_CODE_RATE)] = 32'hf8000000 + $urandom_range(32'h07ffffff);
          end else begin
            ca_words(w, s + 3);
            random_nco(w);
          end
          start_slot(1 + s, s, w);
          compose[s] = COMPOSE_TRACK;
        end
      end

      // memory codes of several lengths, one with BOC, and on slots 3 to 6 seven more rounds of
      // short codes, each stopped before the next starts
      "mem": begin
        int nums[8] = '{0, 5, 63, 7, 9, 10, 11, 40};
        int lengths[8] = '{1023, 4092, 10230, 100, 31, 64, 33, 700};
        int short_lengths[7][4] = '{'{1, 2, 3, 4}, '{5, 6, 7, 8}, '{15, 16, 32, 34},
                                    '{35, 36, 37, 38}, '{39, 40, 41, 42}, '{43, 44, 45, 46},
                                    '{47, 65, 79, 111}};
        flag_needed[8] = 36;
        flag_needed[6] = 28;
        flag_needed[2] = 50;
        random_samples(12000);
        for (int s = 0; s < 8; s++) begin
          mem_words(w, nums[s], lengths[s], s == 1);
          random_nco(w);
          if (s == 2) w[int'(LANE_CODE_RATE)] = 32'hfc000000;
          start_slot(1, s, w);
          compose[s] = COMPOSE_TRACK;
        end
        for (int round = 1; round < 8; round++) begin
          for (int s = 3; s < 7; s++) begin
            stop_slot(1500 * round - 300, s);
            mem_words(w, 12 + 4 * round + s, short_lengths[round-1][s-3], (round + s) % 3 == 0);
            random_nco(w);
            start_slot(1500 * round, s, w);
          end
        end
      end

      // Flips to memory codes from the shortest codes the specification allows (22 chips), at
      // nearly one chip per sample, run with every code-memory grant at its worst-case wait.
      // Slot 7 flips from the Gold source. A second round flips back to short codes.
      "mem_flip": begin
        int lengths[8] = '{22, 23, 24, 26, 30, 33, 40, 22};
        flag_needed[8] = 8;
        flag_needed[7] = 16;
        random_samples(2600);
        for (int s = 0; s < 8; s++) begin
          if (s == 7) short_gold(w, lengths[s], 3);
          else mem_words(w, 2 * s, lengths[s], s == 2);
          w[int'(LANE_CODE_RATE)] = 32'hfff00000 + $urandom_range(32'h000fffff);
          start_slot(1 + s, s, w);
          compose[s] = COMPOSE_TRACK;
        end
        for (int s = 0; s < 8; s++) begin
          mem_words(w, 20 + s, 70 + 13 * s, s == 5);
          random_nco(w);
          w[int'(LANE_CODE_RATE)] = 32'hfff00000 + $urandom_range(32'h000fffff);
          reconfigure(300 + 37 * s, s, w, 1'b1);
        end
        for (int s = 0; s < 8; s++) begin
          mem_words(w, 40 + s, lengths[7-s], 1'b0);
          random_nco(w);
          w[int'(LANE_CODE_RATE)] = 32'hfff00000 + $urandom_range(32'h000fffff);
          reconfigure(1200 + 41 * s, s, w, 1'b1);
        end
      end

      // tap spacings and BOC on short Gold codes
      "taps_boc": begin
        int taps[8][5] = '{'{-512, -256, 0, 256, 511}, '{-128, -64, 0, 64, 128},
                           '{-1, 0, 1, 2, 3}, '{-300, -200, -100, 100, 200},
                           '{0, 0, 0, 0, 0}, '{511, 300, -5, -300, -512},
                           '{-256, -128, 0, 128, 256}, '{-384, -192, 64, 192, 384}};
        flag_needed[8] = 8;
        flag_needed[2] = 20;
        random_samples(5000);
        for (int s = 0; s < 8; s++) begin
          short_gold(w, 45 + 7 * s, s + 1);
          set_taps(w, taps[s][0], taps[s][1], taps[s][2], taps[s][3], taps[s][4]);
          w[int'(LANE_CODE)][21] = (s % 2 == 0);
          w[int'(LANE_CODE_RATE)] = 32'h40000000 + $urandom_range(32'hb0000000);
          start_slot(1, s, w);
          compose[s] = COMPOSE_TRACK;
        end
      end

      // accumulator saturation: a constant sample on a one-chip code
      "sat": begin
        flag_needed[3] = 8;
        for (int win = 0; win < 40000; win++) begin
          window_samples.push_back('{l5: 8'h88, l1: 8'h88});
          window_ready_low.push_back(1'b0);
        end
        for (int s = 0; s < 8; s++) begin
          gold_words(w, 1, 10, 14'h204, 14'h3ff, 0, 10, 14'h3a6, 14'(s * 77 + 1));
          set_nco(w, '0, '0, 32'(64'h100000000 / (19000 - 100 * s)), '0, '0);
          if (s >= 4) w[int'(LANE_CODE)][22] = 1'b1;
          start_slot(1, s, w);
        end
      end

      // framing: N, M, secondary length and first counters
      "frame": begin
        flag_needed[1] = 100;
        flag_needed[0] = 30;
        flag_needed[2] = 20;
        random_samples(4000);
        for (int s = 0; s < 8; s++) begin
          short_gold(w, 30 + 11 * s, 20 + s);
          begin
            automatic int n = $urandom_range(1, 5);
            automatic int m = $urandom_range(1, 5);
            automatic int sec_len = $urandom_range(1, 20);
            set_frame(w, n, m, sec_len, $urandom_range(n - 1), $urandom_range(m - 1),
                      $urandom_range(sec_len - 1));
          end
          start_slot(1 + 3 * s, s, w);
          compose[s] = COMPOSE_TRACK;
        end
      end

      // commits in mid-interval, code changes, reload, stop and restart
      "commit": begin
        flag_needed[10] = 40;
        flag_needed[9] = 20;
        flag_needed[8] = 10;
        flag_needed[7] = 8;
        flag_needed[6] = 2;
        flag_needed[2] = 20;
        random_samples(3000);
        for (int s = 0; s < 8; s++) begin
          if (s == 3 || s == 4) mem_words(w, 20 + s, 90 + s, 1'b0);
          else short_gold(w, 40 + 3 * s, s + 1);
          random_nco(w);
          set_frame(w, 3, 2, 4, 0, 0, 0);
          compose[s] = COMPOSE_TRACK;
          if (s == 7) start_slot(5, s, w, 1'b1, time_base + 6);
          else start_slot(1, s, w);
        end
        // Gold to Gold, mid-interval, untimed
        short_gold(w, 55, 9);
        set_frame(w, 2, 1, 5, 0, 0, 0);
        set_taps(w, -100, -50, 0, 50, 100);
        reconfigure(130, 0, w, 1'b0);
        // timed far ahead, with reload
        short_gold(w, 61, 10);
        set_frame(w, 2, 2, 3, 0, 0, 0);
        reconfigure(100, 1, w, 1'b1, 1'b1, time_base + 900);
        // Gold to memory
        mem_words(w, 30, 77, 1'b1);
        random_nco(w);
        set_frame(w, 1, 1, 7, 0, 0, 0);
        reconfigure(200, 2, w, 1'b1);
        // memory to Gold
        short_gold(w, 50, 12);
        set_frame(w, 4, 1, 1, 0, 0, 0);
        reconfigure(150, 3, w, 1'b0);
        // memory to memory
        mem_words(w, 31, 130, 1'b0);
        random_nco(w);
        reconfigure(170, 4, w, 1'b1);
        // stop, then a timed start whose time is already close
        stop_slot(210, 5);
        short_gold(w, 47, 13);
        start_slot(1200, 5, w, 1'b1, time_base + 1203);
        // two reconfigurations in a row
        short_gold(w, 44, 14);
        reconfigure(120, 6, w, 1'b0);
        short_gold(w, 66, 15);
        set_frame(w, 1, 2, 3, 1, 1, 2);
        reconfigure(1000, 6, w, 1'b1);
        // stop with a timed not-before, then restart untimed
        add_commit(400, 7, 1'b0, 1'b0, 1'b1, time_base + 800);
        tb_gen[7] = !tb_gen[7];
        short_gold(w, 52, 16);
        start_slot(1500, 7, w);
      end

      // set B stamped at, one after and one before the predicted epoch time
      "stamp": begin
        flag_needed[2] = 100;
        random_samples(3000);
        for (int s = 0; s < 8; s++) begin
          short_gold(w, 40 + 5 * s, s + 3);
          start_slot(1, s, w);
          compose[s] = COMPOSE_STAMP;
        end
      end

      // updates and commits in the slot's load cycle and one cycle before it
      "load_cycle": begin
        flag_needed[10] = 50;
        flag_needed[9] = 30;
        flag_needed[7] = 8;
        flag_needed[5] = 50;
        random_samples(3000);
        for (int s = 0; s < 8; s++) begin
          short_gold(w, 40 + 4 * s, s + 5);
          set_frame(w, 1, 1, 1, 0, 0, 0);
          start_slot(1, s, w);
          compose[s] = COMPOSE_LOAD_CYCLE;
        end
      end

      // dump buffers held full
      "drop": begin
        flag_needed[4] = 8;
        flag_needed[5] = 8;
        random_samples(2500);
        for (int win = 300; win < 900; win++) window_ready_low[win] = 1'b1;
        for (int win = 1500; win < 1520; win++) window_ready_low[win] = 1'b1;
        for (int s = 0; s < 8; s++) begin
          short_gold(w, 30 + 9 * s, s + 7);
          start_slot(1, s, w);
          compose[s] = COMPOSE_TRACK;
        end
      end

      // stops whose flip epoch meets a full dump buffer, then restarts
      "stop_held": begin
        flag_needed[8] = 11;
        flag_needed[6] = 6;
        flag_needed[4] = 6;
        random_samples(2500);
        for (int win = 300; win < 900; win++) window_ready_low[win] = 1'b1;
        for (int s = 0; s < 8; s++) begin
          short_gold(w, 30 + 9 * s, s + 7);
          start_slot(1, s, w);
          compose[s] = COMPOSE_TRACK;
        end
        for (int s = 0; s < 6; s++) stop_slot(350 + 20 * s, s);
        for (int s = 0; s < 3; s++) begin
          short_gold(w, 40 + 5 * s, s + 20);
          start_slot(1200 + 10 * s, s, w);
        end
      end

      // Runs of late sets at the start of intervals of one to eight periods, and dump buffers
      // held full for two to four periods at a time, so that the first dump of some intervals is
      // dropped. Every dump's load report is compared with the model's.
      "load_report": begin
        int n[8] = '{4, 3, 2, 5, 2, 1, 3, 1};
        int m[8] = '{2, 1, 3, 1, 2, 3, 2, 1};
        flag_needed[4] = 20;
        flag_needed[5] = 40;
        report_needed = '{4, 20, 5, 5, 5, 5, 3, 3};
        random_samples(7000);
        for (int start = 200; start < 6600; start += 250 + $urandom_range(200)) begin
          for (int win = start; win < start + 100 + $urandom_range(60); win++) begin
            window_ready_low[win] = 1'b1;
          end
        end
        for (int s = 0; s < 8; s++) begin
          short_gold(w, 28 + 3 * s, s + 2);
          set_frame(w, n[s], m[s], 1, 0, 0, 0);
          start_slot(1 + s, s, w);
          compose[s] = COMPOSE_LATE;
        end
      end

      // Starts taken in every cycle of a window by every slot, with memory codes in rounds 0 to
      // 7, Gold codes in rounds 8 to 15, and both timed in rounds 16 and 17, with the not-before
      // time before and then after the earliest start window. Every window before a start commit
      // follows the one before it directly, so the passes of slots 6 and 7 from that window are
      // still in the pipeline when a commit in the first cycles is taken.
      "start_phase": begin
        int rounds = 18;
        int round_windows = 500;
        flag_needed[8] = 8 * rounds;
        flag_needed[6] = 8 * (rounds - 1);
        start_points_needed = 8 * 8 * 2;
        random_samples(round_windows * rounds + 100);
        for (int round = 0; round < rounds; round++) begin
          automatic int base = 1 + round_windows * round;
          automatic int take = base + 210;
          for (int s = 0; s < 8; s++) begin
            automatic bit mem = round < 8 || (round >= 16 && s % 2 == 0);
            automatic bit timed = round >= 16;
            automatic int offset = (s + round) % 8;
            automatic bit [63:0] due = time_base + 64'(take) + (mem ? 64'd64 : 64'd8);
            automatic bit [63:0] not_before = '0;
            if (round > 0) stop_slot(base, s);
            if (mem) mem_words(w, (8 * round + s) % 64, 40 + (3 * s + round) % 25, 1'b0);
            else short_gold(w, 40 + (3 * s + round) % 25, 1 + (8 * round + s) % 32);
            random_nco(w);
            w[int'(LANE_CODE_RATE)] = 32'hf0000000 + $urandom_range(32'h0fffffff);
            if (timed) begin
              not_before = time_base + 64'(take) + ((round == 16) ? 64'(mem ? 40 : 4) :
                                                    64'(mem ? 70 : 13));
              if (not_before > due) due = not_before;
            end
            add_words(base + 200, s, !tb_gen[s], w);
            add_commit(take, s, 1'b1, 1'b0, timed, not_before, offset);
            tb_gen[s] = !tb_gen[s];
            start_due[s].push_back(due);
            start_point[s].push_back({mem, 3'(offset)});
          end
        end
      end

      default: `YF_CHECK(0, {"unknown test ", name});
    endcase
  endfunction
