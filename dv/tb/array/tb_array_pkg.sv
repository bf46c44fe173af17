// Shared state between the array testbench and its lane models.
package tb_array_pkg;
  import yf_pkg::*;

  localparam int unsigned CHANNELS = 128;

  // EPOCH SCRIPT
  // A channel with a non-zero period has an epoch at every window whose time
  // modulo the period equals its phase.
  int unsigned epoch_period[CHANNELS];
  int unsigned epoch_phase[CHANNELS];
  logic [15:0] late_value[CHANNELS];
  logic [7:0] running_value[16];
  logic [7:0] gen_value[16];

  // DUMPS HANDED TO THE ARRAY, PER CHANNEL
  dump_t handed[CHANNELS][$];
  int unsigned drops[CHANNELS];

  // CODE MEMORY SCRIPT AND RECORDS
  typedef struct {
    logic [14:0] addr;
    longint      not_before;  // cycle
  } cm_ask_t;

  typedef struct {
    int unsigned lane;
    int unsigned slot;
    logic [14:0] addr;
    longint      req_cycle;
    longint      gnt_cycle;
    longint      rsp_cycle;
    logic [31:0] data;
  } cm_record_t;

  cm_ask_t cm_script[CHANNELS][$];
  cm_record_t cm_done[$];
  int unsigned cm_stray_responses;

  // CONFIGURATION SEEN BY THE LANES
  typedef struct {
    int unsigned lane;
    prm_write_t  prm;
  } prm_seen_t;
  typedef struct {
    int unsigned lane;
    commit_req_t commit;
  } commit_seen_t;
  typedef struct {
    int unsigned lane;
    pending_t    pend;
  } pend_seen_t;

  prm_seen_t prm_seen[$];
  commit_seen_t commit_seen[$];
  pend_seen_t pend_seen[$];

  // DUMP CONTENT
  // Every field follows from the channel, generation, epoch number and time,
  // so the scoreboard can compare whole dumps.
  function automatic dump_t make_dump(int unsigned channel, logic gen, seq_t seq, rx_time_t time_stamp,
                                      logic dropped);
    dump_t dump;
    dump = '0;
    dump.channel = ch_t'(channel);
    dump.gen = gen;
    dump.flags.dropped = dropped;
    dump.flags.start = seq == 16'd1;
    dump.seq = seq;
    dump.epoch_time = time_stamp;
    dump.samples = NSAMP_W'(channel * 977 + 32'(seq));
    dump.frame.period = 5'(seq);
    dump.car_freq = {channel[7:0], 8'h5a, seq};
    dump.code_rate = {seq, channel[7:0], 8'ha5};
    dump.car_phase = {time_stamp[31:0], seq, 9'(channel), 7'h11};
    dump.code_frac = 32'(channel) * 32'h9e37_79b9 + 32'(seq);
    for (int corr = 0; corr < NUM_CORR; corr++) begin
      dump.sums[corr].i = $signed(32'(corr * 7 + 1) * 32'(seq) - 32'(channel));
      dump.sums[corr].q = $signed(32'(channel) * 32'(corr + 3) ^ {seq, seq});
    end
    return dump;
  endfunction

  function automatic void clear_all();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      epoch_period[channel] = 0;
      epoch_phase[channel] = 0;
      late_value[channel] = '0;
      handed[channel].delete();
      drops[channel] = 0;
      cm_script[channel].delete();
    end
    for (int lane = 0; lane < 16; lane++) begin
      running_value[lane] = '0;
      gen_value[lane] = '0;
    end
    cm_done.delete();
    cm_stray_responses = 0;
    prm_seen.delete();
    commit_seen.delete();
    pend_seen.delete();
  endfunction

endpackage
