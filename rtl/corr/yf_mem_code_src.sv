// Three-word code-memory buffer of every slot and its refill requests.
module yf_mem_code_src
  import yf_pkg::*;
  import yf_corr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // buffer read for the slot in the source stage
    input logic [SLOT_W-1:0] i_rd_slot,
    input logic [1:0] i_rd_entry,
    output logic [31:0] o_rd_word,
    output logic o_rd_valid,
    // buffer control from the source stage
    input logic i_ctl_valid,
    input logic [SLOT_W-1:0] i_ctl_slot,
    input logic [MEM_ENTRIES-1:0] i_ctl_mask,  // entries to refill
    input logic [MEM_ENTRIES-1:0][CM_ADDR_W-1:0] i_ctl_addr,
    input logic [1:0] i_ctl_first,  // masked entry that is read first
    // code memory
    output logic [SLOTS_PER_LANE-1:0] o_cm_req,
    output logic [SLOTS_PER_LANE-1:0][14:0] o_cm_addr,
    input logic i_cm_gnt_valid,
    input logic [SLOT_W-1:0] i_cm_gnt_slot,
    input logic i_cm_rsp_valid,
    input logic [SLOT_W-1:0] i_cm_rsp_slot,
    input logic [31:0] i_cm_rsp_data
);

  logic [SLOTS_PER_LANE-1:0][MEM_ENTRIES-1:0][31:0] word_r;
  logic [SLOTS_PER_LANE-1:0][MEM_ENTRIES-1:0] word_valid_r;
  logic [SLOTS_PER_LANE-1:0][MEM_ENTRIES-1:0] need_r;  // entry waits for a read
  logic [SLOTS_PER_LANE-1:0][MEM_ENTRIES-1:0][CM_ADDR_W-1:0] need_addr_r;
  logic [SLOTS_PER_LANE-1:0][1:0] first_r;  // entry to read first when several wait
  logic [SLOTS_PER_LANE-1:0] inflight_r;
  logic [SLOTS_PER_LANE-1:0][1:0] inflight_entry_r;
  logic [SLOTS_PER_LANE-1:0] stale_r;  // the entry of the read in flight was refilled since
  logic [SLOTS_PER_LANE-1:0][1:0] req_entry;

  // Entry indices are two bits wide for three entries, so reads select by compare, and the unused
  // index 3 reads nothing.
  function automatic logic [MEM_ENTRIES-1:0] entry_mask(input logic [1:0] entry);
    logic [MEM_ENTRIES-1:0] mask;
    mask = '0;
    for (int k = 0; k < MEM_ENTRIES; k++) begin
      if (entry == 2'(k)) begin
        mask[k] = 1'b1;
      end
    end
    return mask;
  endfunction

  // READ PORT
  always_comb begin
    o_rd_word  = '0;
    o_rd_valid = 1'b0;
    for (int k = 0; k < MEM_ENTRIES; k++) begin
      if (i_rd_entry == 2'(k)) begin
        o_rd_word  = word_r[i_rd_slot][k];
        o_rd_valid = word_valid_r[i_rd_slot][k];
      end
    end
  end

  // REQUESTS
  // Waiting entries are read in their order of use, starting at the first one.
  for (genvar s = 0; s < SLOTS_PER_LANE; s++) begin : g_req
    always_comb begin
      logic [1:0] entry;
      logic found;
      req_entry[s] = first_r[s];
      entry = first_r[s];
      found = 1'b0;
      for (int k = 0; k < MEM_ENTRIES; k++) begin
        if (!found && (need_r[s] & entry_mask(entry)) != '0) begin
          req_entry[s] = entry;
          found = 1'b1;
        end
        entry = next_entry(entry);
      end
      o_cm_addr[s] = need_addr_r[s][0];
      for (int k = 1; k < MEM_ENTRIES; k++) begin
        if (req_entry[s] == 2'(k)) begin
          o_cm_addr[s] = need_addr_r[s][k];
        end
      end
    end
    assign o_cm_req[s] = (need_r[s] != '0) && !inflight_r[s];
  end

  // BUFFER UPDATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_valid_r <= '0;
      need_r <= '0;
      first_r <= '0;
      inflight_r <= '0;
      inflight_entry_r <= '0;
      stale_r <= '0;
    end else begin
      if (i_cm_gnt_valid) begin
        inflight_r[i_cm_gnt_slot] <= 1'b1;
        inflight_entry_r[i_cm_gnt_slot] <= req_entry[i_cm_gnt_slot];
        need_r[i_cm_gnt_slot][req_entry[i_cm_gnt_slot]] <= 1'b0;
      end

      if (i_cm_rsp_valid) begin
        inflight_r[i_cm_rsp_slot] <= 1'b0;
        stale_r[i_cm_rsp_slot] <= 1'b0;
        if (!stale_r[i_cm_rsp_slot]) begin
          word_r[i_cm_rsp_slot][inflight_entry_r[i_cm_rsp_slot]] <= i_cm_rsp_data;
          word_valid_r[i_cm_rsp_slot][inflight_entry_r[i_cm_rsp_slot]] <= 1'b1;
        end
      end

      // A refill replaces the read in flight for the same entry, so that late word is dropped.
      if (i_ctl_valid) begin
        first_r[i_ctl_slot] <= i_ctl_first;
        for (int k = 0; k < MEM_ENTRIES; k++) begin
          if (i_ctl_mask[k]) begin
            word_valid_r[i_ctl_slot][k] <= 1'b0;
            need_r[i_ctl_slot][k] <= 1'b1;
            need_addr_r[i_ctl_slot][k] <= i_ctl_addr[k];
          end
        end
        if (inflight_r[i_ctl_slot] && (i_ctl_mask & entry_mask(
                inflight_entry_r[i_ctl_slot]
            )) != '0 && !(i_cm_rsp_valid && i_cm_rsp_slot == i_ctl_slot)) begin
          stale_r[i_ctl_slot] <= 1'b1;
        end
        if (i_cm_gnt_valid && i_cm_gnt_slot == i_ctl_slot && (i_ctl_mask & entry_mask(
                req_entry[i_ctl_slot]
            )) != '0) begin
          stale_r[i_ctl_slot] <= 1'b1;
        end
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

  a_entry_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ctl_valid |-> 32'(i_ctl_first) < MEM_ENTRIES && i_ctl_mask[i_ctl_first]);
`endif

endmodule
