// Code memory with the lanes' refill arbiter, the host load port and the acquisition read port.
module yf_code_mem #(
    parameter  int unsigned NUM_LANES = 16,
    localparam int unsigned LANE_W    = $clog2(NUM_LANES),
    localparam int unsigned CM_ADDR_W = 15
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    // lane refill
    input  logic [NUM_LANES-1:0][7:0]                i_cm_req,
    input  logic [NUM_LANES-1:0][7:0][CM_ADDR_W-1:0] i_cm_addr,
    output logic [NUM_LANES-1:0]                     o_cm_gnt_valid,
    output logic [          2:0]                     o_cm_gnt_slot,
    output logic [NUM_LANES-1:0]                     o_cm_rsp_valid,
    output logic [          2:0]                     o_cm_rsp_slot,
    output logic [         31:0]                     o_cm_rsp_data,
    // host load
    input  logic                                     i_load_valid,
    output logic                                     o_load_ready,
    input  logic [CM_ADDR_W-1:0]                     i_load_addr,
    input  logic [         31:0]                     i_load_data,
    // acquisition replica reads
    input  logic                                     i_acq_valid,
    output logic                                     o_acq_ready,
    input  logic [CM_ADDR_W-1:0]                     i_acq_addr,
    output logic                                     o_acq_rvalid,
    output logic [         31:0]                     o_acq_rdata
);

  localparam int unsigned CM_WORDS = 20480;
  localparam int unsigned BANK_WORDS = 2048;
  localparam int unsigned BANK_ADDR_W = 11;
  localparam int unsigned NUM_BANKS = 10;
  localparam int unsigned PART_WORDS = 256;  // one macro
  localparam int unsigned PART_ADDR_W = 8;
  localparam int unsigned PARTS = BANK_WORDS / PART_WORDS;
  localparam int unsigned BANK_SEL_W = CM_ADDR_W - BANK_ADDR_W;
  localparam int unsigned GRANT_BOUND = 8 * NUM_LANES;  // cycles a request may wait

  typedef logic [BANK_SEL_W-1:0] bank_t;
  typedef logic [BANK_ADDR_W-1:0] word_t;

  // LANE ARBITER
  // Lanes take turns, and inside a lane the slots take turns. A slot that
  // requests waits for at most eight turns of its lane, so for at most
  // 8 * NUM_LANES grants.
  // The pointers are kept as masks of the lanes and slots at or after them and
  // the picks as one-hot vectors, so no index is encoded and decoded between
  // the requests and the grant. A mask of none picks like a pointer at 0.
  // The grant is registered, so no path runs from i_cm_req to a port, and it
  // comes one cycle after its request at the earliest. The lane still requests
  // in the cycle it sees its grant, so that request is masked out.
  logic [NUM_LANES-1:0][7:0] lane_req;
  logic [NUM_LANES-1:0]      lane_any;
  logic [NUM_LANES-1:0]      lane_after_r;
  logic [NUM_LANES-1:0]      lane_pool;
  logic [NUM_LANES-1:0]      lane_onehot;
  logic [NUM_LANES-1:0][7:0] slot_after_r;
  logic [NUM_LANES-1:0][7:0] slot_onehot;
  logic [NUM_LANES-1:0][2:0] slot_pick;
  logic                      pick_any;
  logic [   LANE_W-1:0]      pick_lane;
  logic [          2:0]      pick_slot;
  logic [NUM_LANES-1:0]      gnt_valid_r;
  logic [   LANE_W-1:0]      gnt_lane_r;
  logic [          2:0]      gnt_slot_r;
  logic                      gnt_any;
  logic [CM_ADDR_W-1:0]      gnt_addr;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_slot_pick
    logic [7:0] granted;
    logic [7:0] masked;
    logic [7:0] pool;

    assign granted           = gnt_valid_r[lane] ? 8'(1) << gnt_slot_r : 8'd0;
    assign lane_req[lane]    = i_cm_req[lane] & ~granted;
    assign masked            = lane_req[lane] & slot_after_r[lane];
    assign pool              = (masked != '0) ? masked : lane_req[lane];
    assign slot_onehot[lane] = pool & ~(pool - 8'd1);
    assign lane_any[lane]    = |lane_req[lane];

    always_comb begin
      slot_pick[lane] = '0;
      for (int slot = 0; slot < 8; slot++) begin
        if (slot_onehot[lane][slot]) begin
          slot_pick[lane] = slot_pick[lane] | 3'(slot);
        end
      end
    end
  end

  // LANE PICK
  assign lane_pool   = ((lane_any & lane_after_r) != '0) ? lane_any & lane_after_r : lane_any;
  assign lane_onehot = lane_pool & ~(lane_pool - NUM_LANES'(1));
  assign pick_any    = |lane_any;

  always_comb begin
    pick_lane = '0;
    pick_slot = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (lane_onehot[lane]) begin
        pick_lane = pick_lane | LANE_W'(lane);
        pick_slot = pick_slot | slot_pick[lane];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gnt_valid_r  <= '0;
      lane_after_r <= '1;
      slot_after_r <= '1;
    end else begin
      gnt_valid_r <= lane_onehot;
      if (pick_any) begin
        lane_after_r <= ~(lane_onehot | (lane_onehot - NUM_LANES'(1)));
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (lane_onehot[lane]) begin
            slot_after_r[lane] <= ~(slot_onehot[lane] | (slot_onehot[lane] - 8'd1));
          end
        end
      end
    end
    gnt_lane_r <= pick_lane;
    gnt_slot_r <= pick_slot;
  end

  // The lane may change a waiting request's address, so the address is taken
  // in the cycle the lane sees its grant.
  assign gnt_any        = |gnt_valid_r;
  assign gnt_addr       = i_cm_addr[gnt_lane_r][gnt_slot_r];
  assign o_cm_gnt_valid = gnt_valid_r;
  assign o_cm_gnt_slot  = gnt_slot_r;

  // READ STAGE
  logic               rd_valid_r;
  logic  [LANE_W-1:0] rd_lane_r;
  logic  [       2:0] rd_slot_r;
  bank_t              rd_bank_r;
  word_t              rd_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= gnt_any;
    end
    rd_lane_r <= gnt_lane_r;
    rd_slot_r <= gnt_slot_r;
    rd_bank_r <= gnt_addr[CM_ADDR_W-1:BANK_ADDR_W];
    rd_word_r <= gnt_addr[BANK_ADDR_W-1:0];
  end

  // HOST AND ACQUISITION ACCESS
  // Both use a bank only in a cycle in which no lane read uses it. When they
  // want the same free bank, the one that lost the last such conflict goes first.
  bank_t load_bank;
  bank_t acq_bank;
  logic  load_free;
  logic  acq_free;
  logic  same_bank;
  logic  acq_first_r;
  logic  load_go;
  logic  acq_go;

  assign load_bank = i_load_addr[CM_ADDR_W-1:BANK_ADDR_W];
  assign acq_bank = i_acq_addr[CM_ADDR_W-1:BANK_ADDR_W];
  assign load_free = !(rd_valid_r && rd_bank_r == load_bank);
  assign acq_free = !(rd_valid_r && rd_bank_r == acq_bank);
  assign same_bank = load_bank == acq_bank;

  assign load_go = i_rst_n && i_load_valid && load_free &&
      !(same_bank && i_acq_valid && acq_free && acq_first_r);
  assign acq_go = i_rst_n && i_acq_valid && acq_free &&
      !(same_bank && i_load_valid && load_free && !acq_first_r);

  assign o_load_ready = i_rst_n && load_free && !(same_bank && i_acq_valid && acq_free && acq_first_r);
  assign o_acq_ready = i_rst_n && acq_free && !(same_bank && i_load_valid && load_free && !acq_first_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acq_first_r <= 1'b0;
    end else if (i_load_valid && i_acq_valid && load_free && acq_free && same_bank) begin
      acq_first_r <= !acq_first_r;
    end
  end

  // BANKS
  // Each bank is built of parts of one macro each, so that the read data of
  // every part goes through a single AND-OR with a registered one-hot select on
  // its way to the ports.
  typedef logic [PART_ADDR_W-1:0] row_t;

  localparam int unsigned PART_COUNT = NUM_BANKS * PARTS;
  localparam int unsigned PART_SPAN = 2 ** (CM_ADDR_W - PART_ADDR_W);  // bank and part fields

  logic [NUM_BANKS-1:0][PARTS-1:0][31:0] part_rdata;
  logic [NUM_BANKS-1:0][PARTS-1:0]       lane_read;
  logic [NUM_BANKS-1:0][PARTS-1:0]       load_write;
  logic [NUM_BANKS-1:0][PARTS-1:0]       acq_read;

  // PART DECODE
  // Each access picks its part with one shift of the bank and part fields. A bank number past
  // the last bank shifts the bit out, as it matches no bank.
  assign lane_read = rd_valid_r ?
      PART_COUNT'(PART_SPAN'(1) << {rd_bank_r, rd_word_r[BANK_ADDR_W-1:PART_ADDR_W]}) : '0;
  assign load_write = load_go ?
      PART_COUNT'(PART_SPAN'(1) << i_load_addr[CM_ADDR_W-1:PART_ADDR_W]) : '0;
  assign acq_read = acq_go ? PART_COUNT'(PART_SPAN'(1) << i_acq_addr[CM_ADDR_W-1:PART_ADDR_W]) : '0;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    for (genvar part = 0; part < PARTS; part++) begin : g_part
      logic lane_hit;
      logic load_hit;
      logic acq_hit;
      logic req;
      row_t addr;

      assign lane_hit = lane_read[bank][part];
      assign load_hit = load_write[bank][part];
      assign acq_hit = acq_read[bank][part];
      assign req = lane_hit || load_hit || acq_hit;
      assign addr     = lane_hit ? rd_word_r[PART_ADDR_W-1:0] :
                        load_hit ? i_load_addr[PART_ADDR_W-1:0] : i_acq_addr[PART_ADDR_W-1:0];

      yf_ram_sp #(
          .DEPTH(PART_WORDS),
          .WIDTH(32)
      ) u_ram (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_req  (req),
          .i_write(load_hit && !lane_hit),
          .i_addr (addr),
          .i_wdata(i_load_data),
          .o_rdata(part_rdata[bank][part])
      );
    end
  end

  // RESPONSE STAGE
  logic                            rsp_valid_r;
  logic [   LANE_W-1:0]            rsp_lane_r;
  logic [NUM_BANKS-1:0][PARTS-1:0] rsp_select_r;
  logic                            acq_rvalid_r;
  logic [NUM_BANKS-1:0][PARTS-1:0] acq_select_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r  <= 1'b0;
      acq_rvalid_r <= 1'b0;
    end else begin
      rsp_valid_r  <= rd_valid_r;
      acq_rvalid_r <= acq_go;
    end
    rsp_lane_r    <= rd_lane_r;
    o_cm_rsp_slot <= rd_slot_r;
    rsp_select_r  <= lane_read;
    acq_select_r  <= acq_read;
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_response
    assign o_cm_rsp_valid[lane] = rsp_valid_r && rsp_lane_r == LANE_W'(lane);
  end

  always_comb begin
    o_cm_rsp_data = '0;
    o_acq_rdata   = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int part = 0; part < PARTS; part++) begin
        o_cm_rsp_data = o_cm_rsp_data | (rsp_select_r[bank][part] ? part_rdata[bank][part] : '0);
        o_acq_rdata   = o_acq_rdata | (acq_select_r[bank][part] ? part_rdata[bank][part] : '0);
      end
    end
  end

  assign o_acq_rvalid = acq_rvalid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int unsigned WAIT_W = $clog2(GRANT_BOUND + 2);

  logic [NUM_LANES-1:0][7:0][WAIT_W-1:0] wait_r;  // cycles a request has waited

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        for (int slot = 0; slot < 8; slot++) begin
          if (!i_cm_req[lane][slot] || (o_cm_gnt_valid[lane] && o_cm_gnt_slot == 3'(slot))) begin
            wait_r[lane][slot] <= '0;
          end else if (wait_r[lane][slot] != '1) begin
            wait_r[lane][slot] <= wait_r[lane][slot] + 1'b1;
          end
        end
      end
    end
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane_checks
    for (genvar slot = 0; slot < 8; slot++) begin : g_slot_checks
      a_grant_bound :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_cm_req[lane][slot] |-> 32'(wait_r[lane][slot]) <= GRANT_BOUND);

      a_request_dropped :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_cm_gnt_valid[lane] && o_cm_gnt_slot == 3'(slot) |=> !i_cm_req[lane][slot]);

      a_lane_addr_range :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_cm_req[lane][slot] |-> 32'(i_cm_addr[lane][slot]) < CM_WORDS);
    end
  end
`endif

  // grant and read checks
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_cm_gnt_valid));

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    gnt_any |-> i_cm_req[gnt_lane_r][gnt_slot_r]);

  a_load_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load_valid |-> 32'(i_load_addr) < CM_WORDS);

  a_acq_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_acq_valid |-> 32'(i_acq_addr) < CM_WORDS);

  a_one_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      rsp_select_r
  ) && $onehot0(
      acq_select_r
  ));

  a_no_shared_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(load_go && acq_go && same_bank));

`ifndef SYNTHESIS
`ifdef VERILATOR
  // Under Verilator the check reads a shift register of the grants instead of a delay in a
  // sequence, which it runs as a state machine at a high cost every cycle. Like its own sequences,
  // the register takes the reset as sampled at the clock edge.
  logic [1:0] grant_history_r;  // grants of the last two cycles

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_history_r <= '0;
    end else begin
      grant_history_r <= {grant_history_r[0:0], gnt_any};
    end
  end

  a_response_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && grant_history_r[1] |-> o_cm_rsp_valid[$past(
      gnt_lane_r, 2
  )] && o_cm_rsp_slot == $past(
      gnt_slot_r, 2
  ));
`else
  a_response_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gnt_any |-> ##2 o_cm_rsp_valid[$past(
      gnt_lane_r, 2
  )] && o_cm_rsp_slot == $past(
      gnt_slot_r, 2
  ));
`endif
`endif

endmodule
