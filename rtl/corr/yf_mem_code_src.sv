// Two-word code-memory buffer of every slot and its refill requests.
module yf_mem_code_src
  import yf_pkg::*;
  import yf_corr_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    // buffer read for the slot in the source stage
    input  logic [SLOT_W-1:0]                     i_rd_slot,
    input  logic                                  i_rd_entry,
    input  logic [4:0]                            i_rd_bit,
    output logic                                  o_rd_chip,
    output logic                                  o_rd_valid,
    // buffer control from the source stage
    input  logic                                  i_ctl_valid,
    input  logic [SLOT_W-1:0]                     i_ctl_slot,
    input  logic                                  i_ctl_init,   // refill both entries
    input  logic                                  i_ctl_entry,  // entry freed when not init
    input  logic [CM_ADDR_W-1:0]                  i_ctl_addr0,  // word for entry 0, or the freed entry
    input  logic [CM_ADDR_W-1:0]                  i_ctl_addr1,  // word for entry 1 at init
    // code memory
    output logic [SLOTS_PER_LANE-1:0]             o_cm_req,
    output logic [SLOTS_PER_LANE-1:0][14:0]       o_cm_addr,
    input  logic                                  i_cm_gnt_valid,
    input  logic [SLOT_W-1:0]                     i_cm_gnt_slot,
    input  logic                                  i_cm_rsp_valid,
    input  logic [SLOT_W-1:0]                     i_cm_rsp_slot,
    input  logic [31:0]                           i_cm_rsp_data
);

  logic [SLOTS_PER_LANE-1:0][1:0][31:0] word_r;
  logic [SLOTS_PER_LANE-1:0][1:0] word_valid_r;
  logic [SLOTS_PER_LANE-1:0][1:0] need_r;  // entry waits for a read
  logic [SLOTS_PER_LANE-1:0][1:0][CM_ADDR_W-1:0] need_addr_r;
  logic [SLOTS_PER_LANE-1:0] inflight_r;
  logic [SLOTS_PER_LANE-1:0] inflight_entry_r;
  logic [SLOTS_PER_LANE-1:0] stale_r;  // the read in flight was for a code since replaced

  // READ PORT
  assign o_rd_chip  = word_r[i_rd_slot][i_rd_entry][i_rd_bit];
  assign o_rd_valid = word_valid_r[i_rd_slot][i_rd_entry];

  // REQUESTS
  // Entry 0 goes first, so the first word of a start arrives before the second.
  for (genvar s = 0; s < SLOTS_PER_LANE; s++) begin : g_req
    assign o_cm_req[s]  = (need_r[s] != 2'b00) && !inflight_r[s];
    assign o_cm_addr[s] = need_r[s][0] ? need_addr_r[s][0] : need_addr_r[s][1];
  end

  // BUFFER UPDATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_valid_r <= '0;
      need_r <= '0;
      inflight_r <= '0;
      stale_r <= '0;
    end else begin
      if (i_cm_gnt_valid) begin
        inflight_r[i_cm_gnt_slot] <= 1'b1;
        inflight_entry_r[i_cm_gnt_slot] <= !need_r[i_cm_gnt_slot][0];
        need_r[i_cm_gnt_slot][!need_r[i_cm_gnt_slot][0]] <= 1'b0;
      end

      if (i_cm_rsp_valid) begin
        inflight_r[i_cm_rsp_slot] <= 1'b0;
        stale_r[i_cm_rsp_slot] <= 1'b0;
        if (!stale_r[i_cm_rsp_slot]) begin
          word_r[i_cm_rsp_slot][inflight_entry_r[i_cm_rsp_slot]] <= i_cm_rsp_data;
          word_valid_r[i_cm_rsp_slot][inflight_entry_r[i_cm_rsp_slot]] <= 1'b1;
        end
      end

      // A refill replaces whatever is in flight for the slot, so a late word is dropped.
      if (i_ctl_valid && i_ctl_init) begin
        word_valid_r[i_ctl_slot] <= 2'b00;
        need_r[i_ctl_slot] <= 2'b11;
        need_addr_r[i_ctl_slot][0] <= i_ctl_addr0;
        need_addr_r[i_ctl_slot][1] <= i_ctl_addr1;
        if (inflight_r[i_ctl_slot] && !(i_cm_rsp_valid && i_cm_rsp_slot == i_ctl_slot)) begin
          stale_r[i_ctl_slot] <= 1'b1;
        end
        if (i_cm_gnt_valid && i_cm_gnt_slot == i_ctl_slot) begin
          stale_r[i_ctl_slot] <= 1'b1;
        end
      end else if (i_ctl_valid) begin
        word_valid_r[i_ctl_slot][i_ctl_entry] <= 1'b0;
        need_r[i_ctl_slot][i_ctl_entry] <= 1'b1;
        need_addr_r[i_ctl_slot][i_ctl_entry] <= i_ctl_addr0;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cm_gnt_valid |-> o_cm_req[i_cm_gnt_slot]);

  a_response_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cm_rsp_valid |-> inflight_r[i_cm_rsp_slot]);

  a_refill_entry_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ctl_valid && !i_ctl_init |-> !(inflight_r[i_ctl_slot] &&
                                     inflight_entry_r[i_ctl_slot] == i_ctl_entry));
`endif

endmodule
