// Host interface constants, register offsets and the parameter range checks.
package yf_host_pkg;

  import yf_pkg::*;

  // IDENTIFICATION
  localparam logic [31:0] HOST_ID = 32'h5946_0001;

  // HOST REGISTER OFFSETS
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_BUILD = 12'h004;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] REG_CMD_BASE_LO = 12'h040;
  localparam logic [11:0] REG_CMD_BASE_HI = 12'h044;
  localparam logic [11:0] REG_CMD_SIZE = 12'h048;
  localparam logic [11:0] REG_CMD_CTRL = 12'h04c;
  localparam logic [11:0] REG_CMD_TAIL = 12'h050;
  localparam logic [11:0] REG_CMD_HEAD = 12'h054;

  // offsets inside one ring's 0x40 block
  localparam logic [5:0] RING_BASE_LO = 6'h00;
  localparam logic [5:0] RING_BASE_HI = 6'h04;
  localparam logic [5:0] RING_SIZE = 6'h08;
  localparam logic [5:0] RING_CTRL = 6'h0c;
  localparam logic [5:0] RING_WR = 6'h10;
  localparam logic [5:0] RING_RD = 6'h14;
  localparam logic [5:0] RING_OVERFLOW = 6'h18;
  localparam logic [5:0] RING_COAL_COUNT = 6'h1c;
  localparam logic [5:0] RING_COAL_TIMER = 6'h20;
  localparam logic [5:0] RING_CREDIT = 6'h24;

  // IRQ_STATUS BITS
  localparam int unsigned IRQ_COAL_LSB = 0;
  localparam int unsigned IRQ_WERR_LSB = 8;
  localparam int unsigned IRQ_CMD_RERR = 16;
  localparam int unsigned IRQ_L1_OVERFLOW = 17;
  localparam int unsigned IRQ_L5_OVERFLOW = 18;
  localparam int unsigned IRQ_W = 19;
  localparam logic [IRQ_W-1:0] IRQ_MASK = 19'h7_1f1f;

  // RING SIZES
  localparam logic [4:0] RING_LOG2_MIN = 5'd12;
  localparam logic [4:0] RING_LOG2_MAX = 5'd24;
  localparam int unsigned RING_OFFSET_W = 24;

  // record length in 16-byte beats per class
  function automatic int unsigned record_beats(int unsigned rec_class);
    case (rec_class)
      0: return 8;
      4: return 2;
      default: return 4;
    endcase
  endfunction

  // AXI CONSTANTS
  localparam logic [1:0] AXI_OKAY = 2'b00;
  localparam logic [1:0] AXI_SLVERR = 2'b10;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_16 = 3'b100;
  localparam logic [3:0] AXI_CACHE = 4'b0011;  // normal, bufferable
  localparam logic [2:0] AXI_PROT = 3'b000;

  // CODE MEMORY
  localparam int unsigned CM_WORDS = 20480;
  localparam int unsigned CM_ADDR_W = 15;
  localparam int unsigned LOAD_SPACING = 1282;  // cycles from a load burst's last beat

  // EVENT QUEUES
  localparam int unsigned CMD_EVENT_DEPTH = 32;
  localparam int unsigned SOURCE_EVENT_DEPTH = 2;

  // The command event queue keeps only the fields that CMD_REJECT and CODE_LOADED fill, which
  // keeps its 32 entries in flops and its one-cycle latency.
  typedef struct packed {
    logic        loaded;      // CODE_LOADED, else CMD_REJECT
    ch_t         channel;
    logic [7:0]  reason;
    rx_time_t    time_stamp;
    logic [15:0] data0;
    logic [15:0] data1;
  } cmd_event_t;

  function automatic cmd_event_t cmd_event_pack(event_t event_in);
    cmd_event_t entry;
    entry.loaded = event_in.code == EV_CODE_LOADED;
    entry.channel = event_in.channel;
    entry.reason = event_in.arg[7:0];
    entry.time_stamp = event_in.time_stamp;
    entry.data0 = event_in.data0[15:0];
    entry.data1 = event_in.data1[15:0];
    return entry;
  endfunction

  function automatic event_t cmd_event_unpack(cmd_event_t entry);
    event_t event_out;
    event_out.code = entry.loaded ? EV_CODE_LOADED : EV_CMD_REJECT;
    event_out.channel = entry.channel;
    event_out.arg = 16'(entry.reason);
    event_out.time_stamp = entry.time_stamp;
    event_out.data0 = 32'(entry.data0);
    event_out.data1 = 32'(entry.data1);
    return event_out;
  endfunction

  // LANE PARAMETER RANGE CHECK
  // True when a data word is legal for the lane parameter at word index.
  function automatic logic lane_word_ok(logic [7:0] word, logic [29:0] data, logic [2:0] max_m);
    logic [13:0] code_len;
    logic [3:0] lfsr_len;
    logic [4:0] blocks_n;
    logic [2:0] blocks_m;
    logic [6:0] sec_len;
    logic [4:0] first_period;
    logic [2:0] first_block;
    logic [6:0] first_sec;
    logic ok;

    code_len = data[13:0];
    lfsr_len = data[17:14];
    blocks_n = data[4:0];
    blocks_m = data[7:5];
    sec_len = data[14:8];
    first_period = data[19:15];
    first_block = data[22:20];
    first_sec = data[29:23];

    ok = 1'b1;
    case (word)
      LANE_CODE: ok = code_len != '0 && code_len <= 14'd10230;
      LANE_G1_CTRL, LANE_G2_CTRL: ok = lfsr_len <= 4'd14;
      LANE_FRAME: begin
        ok = blocks_n != '0 && blocks_n <= 5'd20 && blocks_m != '0 && blocks_m <= max_m &&
             sec_len != '0 && sec_len <= 7'd100 && first_period < blocks_n &&
             first_block < blocks_m && first_sec < sec_len;
      end
      default: ok = 1'b1;
    endcase
    return ok;
  endfunction

endpackage
