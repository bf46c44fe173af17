// Command decoder: checks, context store requests, parameter writes, filter restarts and command events.
module yf_host_decoder
  import yf_pkg::*;
  import yf_host_pkg::*;
#(
    parameter int unsigned NUM_LANES = 16,
    parameter int unsigned MAX_M     = 5
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  rx_time_t                            i_time,
    // FETCH
    input  logic                                i_cmd_valid,
    output logic                                o_cmd_ready,
    input  logic          [          7:0][31:0] i_cmd_words,
    input  logic          [         15:0]       i_cmd_index,
    output logic                                o_cmd_done,
    output logic                                o_cmd_advance,
    output logic                                o_load_valid,
    input  logic                                i_load_ready,
    output logic          [CM_ADDR_W-1:0]       o_load_first,
    output logic          [         15:0]       o_load_count,
    output logic          [         63:0]       o_load_addr,
    input  logic                                i_load_done,
    input  logic                                i_load_error,
    // CONTEXT STORE
    output logic                                o_ctx_req_valid,
    output logic                                o_ctx_req_commit,
    output ch_t                                 o_ctx_req_channel,
    output commit_flags_t                       o_ctx_req_flags,
    output rx_time_t                            o_ctx_req_not_before,
    input  logic                                i_ctx_rsp_valid,
    input  logic                                i_ctx_rsp_ok,
    input  logic          [          7:0]       i_ctx_rsp_reason,
    input  logic                                i_ctx_rsp_bank,
    // PARAMETER WRITES
    output logic                                o_prm_valid,
    output prm_write_t                          o_prm,
    // FILTER RESTART
    output logic                                o_restart_valid,
    output ch_t                                 o_restart_channel,

    output logic             o_unit_valid,
    output cmd_words_t       o_unit_words,
    input  logic             i_unit_rsp_valid,
    input  logic             i_unit_rsp_ok,
    input  logic       [7:0] i_unit_rsp_reason,
    // EVENTS
    output logic             o_ev_valid,
    input  logic             i_ev_ready,
    output event_t           o_ev
);

  localparam int unsigned NUM_CHANNELS = 8 * NUM_LANES;
  localparam int unsigned MAX_CFG_WORDS = 6;

  typedef enum logic [3:0] {
    D_IDLE,
    D_CHECK,
    D_DECIDE,
    D_CTX,
    D_UNIT,
    D_WRITE,
    D_LOAD_REQ,
    D_LOAD_WAIT,
    D_EVENT,
    D_DONE
  } state_e;

  state_e              state_r;
  logic   [ 7:0][31:0] words_r;
  logic   [15:0]       index_r;

  // COMMAND FIELDS
  logic   [ 7:0]       opcode;
  logic   [ 7:0]       channel_field;
  logic   [ 4:0]       argument;  // command argument bits in use
  logic   [ 2:0]       cfg_count;

  assign opcode = words_r[0][7:0];
  assign channel_field = words_r[0][15:8];
  assign argument = words_r[0][20:16];
  assign cfg_count = argument[2:0];

  // CHECK STAGE
  logic                     known_r;
  logic                     channel_ok_r;
  logic                     target_ok_r;
  logic [MAX_CFG_WORDS-1:0] word_ok_r;
  logic [MAX_CFG_WORDS-1:0] word_used_r;
  logic [   PRM_ADDR_W-1:0] prm_addr_r   [MAX_CFG_WORDS];
  logic                     count_ok_r;
  logic                     load_ok_r;

  function automatic logic prm_addr_ok(logic [PRM_ADDR_W-1:0] addr);
    logic [7:0] unit;
    logic [7:0] word;
    unit = addr[15:8];
    word = addr[7:0];
    case (unit)
      PRM_UNIT_LANE: return 32'(word) < LANE_WORDS;
      PRM_UNIT_INTEG: return 32'(word) < PRM_INTEG_WORDS;
      PRM_UNIT_LOOP: return 32'(word) < PRM_LOOP_WORDS;
      PRM_UNIT_COMPOSER: return 32'(word) < PRM_COMPOSER_WORDS;
      PRM_UNIT_FILTER: return 32'(word) < PRM_FILTER_WORDS;
      default: return 1'b0;
    endcase
  endfunction

  always_ff @(posedge i_clk) begin
    if (state_r == D_CHECK) begin
      known_r <= opcode <= OP_RESTART;
      channel_ok_r <= 32'(channel_field) < NUM_CHANNELS;
      target_ok_r <= 32'(words_r[1][6:0]) < NUM_CHANNELS;
      count_ok_r <= cfg_count != 3'd0 && cfg_count <= 3'(MAX_CFG_WORDS);
      for (int word = 0; word < MAX_CFG_WORDS; word++) begin
        logic [PRM_ADDR_W-1:0] addr;
        addr = words_r[1][15:0] + 16'(word);
        prm_addr_r[word] <= addr;
        word_used_r[word] <= 3'(word) < cfg_count;
        word_ok_r[word] <= prm_addr_ok(
            addr
        ) && (addr[15:8] != PRM_UNIT_LANE || lane_word_ok(
            addr[7:0], words_r[2+word][29:0], 3'(MAX_M)
        ));
      end
      load_ok_r <= words_r[2] != '0 && words_r[2] <= 32'(CM_WORDS) &&
          (17'(words_r[1][14:0]) + 17'(words_r[2][15:0])) <= 17'(CM_WORDS) &&
          words_r[4][3:0] == 4'd0;
    end
  end

  // DECISION
  logic       needs_channel;
  logic       unit_command;
  logic       static_reject;
  logic [7:0] static_reason;

  assign needs_channel = opcode inside {OP_CFG_WRITE, OP_COMMIT, OP_HANDOVER, OP_AIDING, OP_RESTART};
  assign unit_command = opcode inside {OP_HANDOVER, OP_AIDING, OP_ACQ_START, OP_LATCH};

  always_comb begin
    static_reject = 1'b1;
    static_reason = '0;
    if (!known_r) begin
      static_reason = REJ_OPCODE;
    end else if (needs_channel && (!channel_ok_r || (opcode == OP_HANDOVER && !target_ok_r))) begin
      static_reason = REJ_CHANNEL;
    end else if (opcode == OP_CFG_WRITE && !(count_ok_r && &(word_ok_r | ~word_used_r))) begin
      static_reason = REJ_PARAM;
    end else if (opcode == OP_CODE_LOAD && !load_ok_r) begin
      static_reason = REJ_RANGE;
    end else begin
      static_reject = 1'b0;
    end
  end

  // SEQUENCE
  logic     [2:0] write_index_r;
  logic           bank_r;
  logic           advance_r;
  logic     [7:0] ev_code_r;
  logic     [7:0] ev_reason_r;
  rx_time_t       ev_time_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= D_IDLE;
      write_index_r <= '0;
      advance_r     <= 1'b1;
    end else begin
      case (state_r)
        D_IDLE: begin
          if (i_cmd_valid) begin
            state_r   <= D_CHECK;
            advance_r <= 1'b1;
          end
        end
        D_CHECK: state_r <= D_DECIDE;
        D_DECIDE: begin
          if (static_reject) begin
            state_r <= D_EVENT;
          end else if (opcode == OP_CFG_WRITE || opcode == OP_COMMIT) begin
            state_r <= D_CTX;
          end else if (unit_command) begin
            state_r <= D_UNIT;
          end else if (opcode == OP_CODE_LOAD) begin
            state_r <= D_LOAD_REQ;
          end else begin
            state_r <= D_DONE;
          end
        end
        D_CTX: begin
          write_index_r <= '0;
          if (!i_ctx_rsp_ok) begin
            state_r <= D_EVENT;
          end else if (opcode == OP_CFG_WRITE) begin
            state_r <= D_WRITE;
          end else begin
            state_r <= D_DONE;
          end
        end
        D_UNIT: begin
          if (i_unit_rsp_valid) begin
            state_r <= i_unit_rsp_ok ? D_DONE : D_EVENT;
          end
        end
        D_WRITE: begin
          write_index_r <= write_index_r + 3'd1;
          if (write_index_r + 3'd1 == cfg_count) begin
            state_r <= D_DONE;
          end
        end
        D_LOAD_REQ: begin
          if (i_load_ready) begin
            state_r <= D_LOAD_WAIT;
          end
        end
        D_LOAD_WAIT: begin
          if (i_load_done) begin
            if (i_load_error) begin
              state_r   <= D_DONE;
              advance_r <= 1'b0;
            end else begin
              state_r <= D_EVENT;
            end
          end
        end
        D_EVENT: begin
          if (i_ev_ready) begin
            state_r <= D_DONE;
          end
        end
        default: state_r <= D_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == D_IDLE && i_cmd_valid) begin
      words_r <= i_cmd_words;
      index_r <= i_cmd_index;
    end
    if (state_r == D_DECIDE) begin
      ev_code_r   <= EV_CMD_REJECT;
      ev_reason_r <= static_reason;
      ev_time_r   <= i_time;
    end
    if (state_r == D_CTX) begin
      bank_r      <= i_ctx_rsp_bank;
      ev_reason_r <= i_ctx_rsp_reason;
      ev_time_r   <= i_time;
    end
    if (state_r == D_UNIT && i_unit_rsp_valid) begin
      ev_reason_r <= i_unit_rsp_reason;
      ev_time_r   <= i_time;
    end
    if (state_r == D_LOAD_WAIT) begin
      ev_code_r <= EV_CODE_LOADED;
      ev_time_r <= i_time;
    end
  end

  // OUTPUTS
  assign o_cmd_ready = state_r == D_IDLE;
  assign o_cmd_done = state_r == D_DONE;
  assign o_cmd_advance = advance_r;

  assign o_ctx_req_valid = i_rst_n && state_r == D_DECIDE && !static_reject &&
      (opcode == OP_CFG_WRITE || opcode == OP_COMMIT);
  assign o_ctx_req_commit = opcode == OP_COMMIT;
  assign o_ctx_req_channel = channel_field[CH_W-1:0];
  assign o_ctx_req_flags = '{
          enable: argument[0],
          reload_nco: argument[1],
          reload_loop: argument[2],
          reload_filter: argument[3],
          timed: argument[4]
      };
  assign o_ctx_req_not_before = {words_r[3], words_r[2]};

  assign o_prm_valid = i_rst_n && state_r == D_WRITE;

  // A unit command goes out in the decision cycle, and the unit answers in a later cycle.
  assign o_unit_valid = i_rst_n && state_r == D_DECIDE && !static_reject && unit_command;
  assign o_unit_words = words_r;

  // A restart has no event. It goes out in the decision cycle, which lasts one cycle.
  assign o_restart_valid = i_rst_n && state_r == D_DECIDE && !static_reject && opcode == OP_RESTART;
  assign o_restart_channel = channel_field[CH_W-1:0];

  logic [PRM_ADDR_W-1:0] write_addr;

  always_comb begin
    write_addr = '0;
    for (int word = 0; word < MAX_CFG_WORDS; word++) begin
      if (write_index_r == 3'(word)) begin
        write_addr = prm_addr_r[word];
      end
    end
  end

  assign o_prm = '{
          channel: channel_field[CH_W-1:0],
          bank: bank_r,
          addr: write_addr,
          data: words_r[3'd2+write_index_r]
      };

  assign o_load_valid = i_rst_n && state_r == D_LOAD_REQ;
  assign o_load_first = words_r[1][CM_ADDR_W-1:0];
  assign o_load_count = words_r[2][15:0];
  assign o_load_addr = {words_r[5], words_r[4]};

  assign o_ev_valid = i_rst_n && state_r == D_EVENT;
  assign o_ev = '{
          code: ev_code_r,
          channel: (ev_code_r == EV_CMD_REJECT) ? channel_field[CH_W-1:0] : '0,
          arg: (ev_code_r == EV_CMD_REJECT) ? 16'(ev_reason_r) : '0,
          time_stamp: ev_time_r,
          data0: (ev_code_r == EV_CMD_REJECT) ? 32'(index_r) : 32'(o_load_first),
          data1: (ev_code_r == EV_CMD_REJECT) ? 32'(opcode) : 32'(o_load_count)
      };

  // ASSERTIONS
  a_ctx_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ctx_req_valid |=> i_ctx_rsp_valid);

  a_ctx_no_stray :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ctx_rsp_valid |-> state_r == D_CTX);

  a_ev_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ev_valid && !i_ev_ready |=> o_ev_valid && $stable(
      o_ev
  ));

  a_unit_no_stray :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_unit_rsp_valid |-> state_r == D_UNIT);

  a_prm_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_prm_valid |-> write_index_r < cfg_count);

  a_quiet_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n |-> !o_ctx_req_valid && !o_prm_valid && !o_ev_valid && !o_restart_valid && !o_unit_valid);

  a_restart_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_restart_valid |=> !o_restart_valid);

  a_load_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_load_valid && !i_load_ready |=> o_load_valid);

endmodule
