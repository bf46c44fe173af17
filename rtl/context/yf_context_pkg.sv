// Types of the channel context store.
package yf_context_pkg;

  typedef enum logic [1:0] {
    PEND_NONE     = 2'd0,
    PEND_START    = 2'd1,
    PEND_RECONFIG = 2'd2,
    PEND_STOP     = 2'd3
  } pending_e;

  typedef struct packed {
    logic       running;
    logic       gen;
    logic       busy;  // staging busy, a commit is pending
    pending_e   pending;
    logic       reload_loop;  // flags of the latest commit
    logic       reload_filter;
    logic       reload_nco;
    logic [1:0] data_flag;  // per bank, INTEG_CTRL[0]
    logic [1:0] multi_block;  // per bank, M above 1
  } channel_state_t;

  // REGISTER OFFSETS
  localparam logic [11:0] REG_COMMITS = 12'h000;
  localparam logic [11:0] REG_CFG_WRITES = 12'h004;
  localparam logic [11:0] REG_REJECT_BUSY = 12'h008;
  localparam logic [11:0] REG_REJECT_PARAM = 12'h00C;
  localparam logic [11:0] REG_EVENTS = 12'h010;
  localparam logic [1:0] REG_STATUS_PAGE = 2'b01;  // 0x400 to 0x7FC

endpackage
