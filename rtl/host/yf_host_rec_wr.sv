// Ring writer: one AXI4 burst per record, ring pointers, drops and write errors.
module yf_host_rec_wr
  import yf_pkg::*;
  import yf_host_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // ARBITER
    input  logic                          i_grant_valid,
    input  logic      [              2:0] i_grant_class,
    output logic                          o_grant_take,
    input  logic      [  NUM_CLASSES-1:0] i_beat_valid,
    input  rec_beat_t                     i_beat       [NUM_CLASSES],
    output logic      [  NUM_CLASSES-1:0] o_beat_pop,
    // RING REGISTERS
    input  logic      [             63:0] i_ring_base  [NUM_CLASSES],
    input  logic      [              4:0] i_ring_size  [NUM_CLASSES],
    input  logic      [  NUM_CLASSES-1:0] i_ring_enable,
    input  logic      [  NUM_CLASSES-1:0] i_ring_start,
    input  logic      [RING_OFFSET_W-1:0] i_ring_rd    [NUM_CLASSES],
    output logic      [RING_OFFSET_W-1:0] o_ring_wr    [NUM_CLASSES],
    output logic      [  NUM_CLASSES-1:0] o_write_error,
    output logic      [  NUM_CLASSES-1:0] o_advance,
    output logic      [              1:0] o_drops      [NUM_CLASSES],
    // AXI4 WRITE MASTER
    output logic      [     AXI_ID_W-1:0] o_m_awid,
    output logic      [   AXI_ADDR_W-1:0] o_m_awaddr,
    output logic      [              7:0] o_m_awlen,
    output logic      [              2:0] o_m_awsize,
    output logic      [              1:0] o_m_awburst,
    output logic      [              3:0] o_m_awcache,
    output logic      [              2:0] o_m_awprot,
    output logic                          o_m_awvalid,
    input  logic                          i_m_awready,
    output logic      [   AXI_DATA_W-1:0] o_m_wdata,
    output logic      [ AXI_DATA_W/8-1:0] o_m_wstrb,
    output logic                          o_m_wlast,
    output logic                          o_m_wvalid,
    input  logic                          i_m_wready,
    input  logic      [     AXI_ID_W-1:0] i_m_bid,
    input  logic      [              1:0] i_m_bresp,
    input  logic                          i_m_bvalid,
    output logic                          o_m_bready
);

  localparam int unsigned MAX_OUTSTANDING = 8;
  localparam int unsigned OUT_W = $clog2(MAX_OUTSTANDING);

  function automatic logic [RING_OFFSET_W-1:0] record_bytes(int unsigned rec_class);
    return RING_OFFSET_W'(16 * record_beats(rec_class));
  endfunction

  // RING STATE
  logic [NUM_CLASSES-1:0] ring_on_r;  // enabled and free of write errors
  logic [NUM_CLASSES-1:0] settle_r;  // started last cycle, alloc_next_r not yet valid
  logic [RING_OFFSET_W-1:0] mask_r[NUM_CLASSES];  // ring size minus one
  logic [63:0] base_r[NUM_CLASSES];  // base with the offset bits cleared
  logic [RING_OFFSET_W-1:0] alloc_r[NUM_CLASSES];  // offset of the next record to issue
  logic [RING_OFFSET_W-1:0] alloc_next_r[NUM_CLASSES];  // alloc_r plus one record, wrapped
  logic [RING_OFFSET_W-1:0] wr_r[NUM_CLASSES];
  logic [RING_OFFSET_W-1:0] ring_mask[NUM_CLASSES];

  // OUTSTANDING BURSTS
  // Every burst carries ID 0, so write responses return in issue order.
  logic [2:0] out_class_r[MAX_OUTSTANDING];
  logic [RING_OFFSET_W-1:0] out_offset_r[MAX_OUTSTANDING];
  logic [MAX_OUTSTANDING-1:0] out_stale_r;  // ring restarted or failed since issue
  logic [OUT_W-1:0] out_head_r;
  logic [OUT_W-1:0] out_tail_r;
  logic [OUT_W:0] out_count_r;

  // CURRENT RECORD
  logic cur_valid_r;
  logic [2:0] cur_class_r;
  logic cur_drop_r;
  logic [3:0] cur_left_r;  // beats still to pop
  logic cur_pop;
  logic cur_finishing;

  // AW REGISTER
  logic aw_valid_r;
  logic [AXI_ADDR_W-1:0] aw_addr_r;
  logic [7:0] aw_len_r;

  // DECISION
  logic take;
  logic keep;
  logic [2:0] grant_class;
  logic b_take;
  logic [2:0] b_class;
  logic b_stale;
  logic b_error;
  logic [NUM_CLASSES-1:0] error_now;

  // Class-indexed state is read through eight-entry copies, so a 3-bit class
  // never reads past the end of a five-entry array.
  logic [7:0] beat_valid_pad;
  logic [7:0] ring_on_pad;
  logic [7:0] enable_pad;
  logic [7:0] error_pad;
  logic [7:0] start_pad;
  rec_beat_t beat_pad[8];
  logic [RING_OFFSET_W-1:0] alloc_pad[8];
  logic [RING_OFFSET_W-1:0] alloc_next_pad[8];
  logic [RING_OFFSET_W-1:0] rd_pad[8];
  logic [63:0] base_pad[8];

  always_comb begin
    beat_valid_pad = '0;
    ring_on_pad = '0;
    enable_pad = '0;
    error_pad = '0;
    start_pad = '0;
    for (int slot = 0; slot < 8; slot++) begin
      beat_pad[slot] = '0;
      alloc_pad[slot] = '0;
      alloc_next_pad[slot] = '0;
      rd_pad[slot] = '0;
      base_pad[slot] = '0;
    end
    for (int rec_class = 0; rec_class < NUM_CLASSES; rec_class++) begin
      beat_valid_pad[rec_class] = i_beat_valid[rec_class];
      ring_on_pad[rec_class] = ring_on_r[rec_class];
      enable_pad[rec_class] = i_ring_enable[rec_class];
      error_pad[rec_class] = error_now[rec_class];
      start_pad[rec_class] = i_ring_start[rec_class];
      beat_pad[rec_class] = i_beat[rec_class];
      alloc_pad[rec_class] = alloc_r[rec_class];
      alloc_next_pad[rec_class] = alloc_next_r[rec_class];
      rd_pad[rec_class] = i_ring_rd[rec_class];
      base_pad[rec_class] = base_r[rec_class];
    end
  end

  assign grant_class = i_grant_class;
  assign cur_pop = cur_valid_r && beat_valid_pad[cur_class_r] && (cur_drop_r || i_m_wready);
  assign cur_finishing = cur_pop && cur_left_r == 4'd1;
  assign take = i_grant_valid && (!cur_valid_r || cur_finishing) && (!aw_valid_r || i_m_awready) &&
      32'(out_count_r) < MAX_OUTSTANDING;
  assign keep = ring_on_pad[grant_class] && enable_pad[grant_class] && !error_pad[grant_class] &&
      alloc_next_pad[grant_class] != rd_pad[grant_class];
  assign o_grant_take = take;

  assign b_take = i_m_bvalid && o_m_bready;
  assign b_class = out_class_r[out_head_r];
  // A response taken in the cycle its ring starts again belongs to the old ring, like one taken later.
  assign b_stale = out_stale_r[out_head_r] || start_pad[b_class];
  assign b_error = b_take && !b_stale && i_m_bresp != AXI_OKAY;

  always_comb begin
    for (int rec_class = 0; rec_class < NUM_CLASSES; rec_class++) begin
      error_now[rec_class] = b_error && b_class == 3'(rec_class);
    end
  end

  for (genvar rec_class = 0; rec_class < NUM_CLASSES; rec_class++) begin : g_ring

    logic issued;
    logic advanced;
    logic dropped_new;
    logic dropped_old;

    assign ring_mask[rec_class] = RING_OFFSET_W'((25'd1 << i_ring_size[rec_class]) - 25'd1);
    assign issued = take && keep && grant_class == 3'(rec_class);
    assign dropped_new = take && !keep && grant_class == 3'(rec_class);
    assign dropped_old = b_take && b_stale && b_class == 3'(rec_class);
    assign advanced = b_take && !b_stale && i_m_bresp == AXI_OKAY && b_class == 3'(rec_class);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ring_on_r[rec_class]    <= 1'b0;
        settle_r[rec_class]     <= 1'b0;
        mask_r[rec_class]       <= '0;
        base_r[rec_class]       <= '0;
        alloc_r[rec_class]      <= '0;
        alloc_next_r[rec_class] <= '0;
        wr_r[rec_class]         <= '0;
      end else begin
        settle_r[rec_class] <= i_ring_start[rec_class];
        if (i_ring_start[rec_class]) begin
          ring_on_r[rec_class] <= 1'b0;
          mask_r[rec_class] <= ring_mask[rec_class];
          base_r[rec_class] <= {
            i_ring_base[rec_class][63:32], i_ring_base[rec_class][31:0] & ~32'(ring_mask[rec_class])
          };
          alloc_r[rec_class] <= '0;
          wr_r[rec_class] <= '0;
        end else begin
          if (error_now[rec_class] || !i_ring_enable[rec_class]) begin
            ring_on_r[rec_class] <= 1'b0;
          end else if (settle_r[rec_class]) begin
            ring_on_r[rec_class] <= 1'b1;
          end
          if (issued) begin
            alloc_r[rec_class] <= alloc_next_r[rec_class];
          end
          if (advanced) begin
            wr_r[rec_class] <= (wr_r[rec_class] + record_bytes(rec_class)) & mask_r[rec_class];
          end
        end
        alloc_next_r[rec_class] <= (alloc_r[rec_class] + record_bytes(
            rec_class
        )) & mask_r[rec_class];
      end
    end

    assign o_ring_wr[rec_class] = wr_r[rec_class];
    assign o_advance[rec_class] = advanced;
    assign o_write_error[rec_class] = error_now[rec_class];
    assign o_drops[rec_class] = 2'(dropped_new) + 2'(dropped_old);

    a_wr_in_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      advanced |-> out_offset_r[out_head_r] == wr_r[rec_class]);

    a_alloc_aligned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (alloc_r[rec_class] & (record_bytes(
        rec_class
    ) - 1'b1)) == '0);

    // The decision reads alloc_next_r, which trails alloc_r by one cycle.
    a_alloc_settled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) issued |=> !issued);

  end

  // CURRENT RECORD AND AW
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r <= 1'b0;
      cur_drop_r  <= 1'b0;
      cur_left_r  <= '0;
      aw_valid_r  <= 1'b0;
    end else begin
      if (take) begin
        cur_valid_r <= 1'b1;
        cur_class_r <= grant_class;
        cur_drop_r  <= !keep;
        cur_left_r  <= 4'(record_beats(32'(grant_class)));
      end else if (cur_finishing) begin
        cur_valid_r <= 1'b0;
      end else if (cur_pop) begin
        cur_left_r <= cur_left_r - 4'd1;
      end

      if (take && keep) begin
        aw_valid_r <= 1'b1;
      end else if (i_m_awready) begin
        aw_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take && keep) begin
      aw_addr_r <= {
        base_pad[grant_class][63:32], base_pad[grant_class][31:0] | 32'(alloc_pad[grant_class])
      };
      aw_len_r <= 8'(record_beats(32'(grant_class)) - 1);
    end
  end

  // OUTSTANDING TABLE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_head_r  <= '0;
      out_tail_r  <= '0;
      out_count_r <= '0;
      out_stale_r <= '0;
    end else begin
      if (take && keep) begin
        out_tail_r <= out_tail_r + 1'b1;
      end
      if (b_take) begin
        out_head_r <= out_head_r + 1'b1;
      end
      out_count_r <= out_count_r + (OUT_W + 1)'(take && keep) - (OUT_W + 1)'(b_take);

      for (int entry = 0; entry < MAX_OUTSTANDING; entry++) begin
        if (start_pad[out_class_r[entry]] || error_pad[out_class_r[entry]]) begin
          out_stale_r[entry] <= 1'b1;
        end
      end
      if (take && keep) begin
        out_stale_r[out_tail_r] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take && keep) begin
      out_class_r[out_tail_r]  <= grant_class;
      out_offset_r[out_tail_r] <= alloc_pad[grant_class];
    end
  end

  // AXI OUTPUTS
  assign o_m_awvalid = i_rst_n && aw_valid_r;
  assign o_m_awid = '0;
  assign o_m_awaddr = aw_addr_r;
  assign o_m_awlen = aw_len_r;
  assign o_m_awsize = AXI_SIZE_16;
  assign o_m_awburst = AXI_BURST_INCR;
  assign o_m_awcache = AXI_CACHE;
  assign o_m_awprot = AXI_PROT;

  assign o_m_wvalid = i_rst_n && cur_valid_r && !cur_drop_r && beat_valid_pad[cur_class_r];
  assign o_m_wdata = beat_pad[cur_class_r].data;
  assign o_m_wstrb = '1;
  assign o_m_wlast = cur_left_r == 4'd1;
  assign o_m_bready = i_rst_n;

  always_comb begin
    for (int rec_class = 0; rec_class < NUM_CLASSES; rec_class++) begin
      o_beat_pop[rec_class] = cur_pop && cur_class_r == 3'(rec_class);
    end
  end

  // ASSERTIONS
  a_aw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_awvalid && !i_m_awready |=> o_m_awvalid && $stable(
      o_m_awaddr
  ) && $stable(
      o_m_awlen
  ));

  a_w_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_wvalid && !i_m_wready |=> o_m_wvalid && $stable(
      o_m_wdata
  ) && $stable(
      o_m_wlast
  ));

  a_outstanding_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(out_count_r) <= MAX_OUTSTANDING);

  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_m_bvalid |-> out_count_r != '0);

  a_aw_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_awvalid |-> 13'(o_m_awaddr[11:0]) + (13'(o_m_awlen) + 13'd1) * 13'd16 <= 13'h1000);

  a_last_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cur_pop |-> beat_pad[cur_class_r].last == (cur_left_r == 4'd1));

  a_bid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_m_bvalid |-> i_m_bid == '0);

  a_aw_fixed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_awvalid |-> o_m_awid == '0 && o_m_awsize == AXI_SIZE_16 && o_m_awburst == AXI_BURST_INCR);

  // Implied by the sampled reset, because a disable on the reset races its sampled value.
  a_b_always_ready :
  assert property (@(posedge i_clk) i_rst_n |-> o_m_bready);

  // RING POINTERS
  // An AW still offered belongs to the newest table entry. Unless that entry
  // went stale, base_r and mask_r still hold the values it was issued with.
  // A $past of one wr_r element does not build in Verilator, so a step of
  // RING_WR is checked against the table entry that has just been answered.
  for (genvar rec_class = 0; rec_class < NUM_CLASSES; rec_class++) begin : g_ring_check

    a_wr_in_ring :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (wr_r[rec_class] & (record_bytes(
        rec_class
    ) - 1'b1)) == '0 && (wr_r[rec_class] & ~mask_r[rec_class]) == '0);

    a_issue_fits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take && keep && grant_class == 3'(rec_class) |-> ring_on_r[rec_class] && i_ring_enable[rec_class] &&
      ((alloc_r[rec_class] + record_bytes(
        rec_class
    )) & mask_r[rec_class]) != i_ring_rd[rec_class]);

    a_wr_one_record :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_advance[rec_class] && !i_ring_start[rec_class] |=>
      wr_r[rec_class] == ((out_offset_r[out_head_r-1'b1] + record_bytes(
        rec_class
    )) & mask_r[rec_class]));

    a_error_disables :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      error_now[rec_class] |=> !ring_on_r[rec_class]);

    a_on_after_start :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !ring_on_r[rec_class] && !settle_r[rec_class] |=> !ring_on_r[rec_class]);

    a_aw_in_ring :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_awvalid && out_class_r[out_tail_r-1'b1] == 3'(rec_class) && !out_stale_r[out_tail_r-1'b1] |->
      o_m_awaddr[63:32] == base_r[rec_class][63:32] &&
      (o_m_awaddr[31:0] & ~32'(mask_r[rec_class])) == base_r[rec_class][31:0] &&
      (o_m_awaddr[RING_OFFSET_W-1:0] & (record_bytes(
        rec_class
    ) - 1'b1)) == '0 && 32'(o_m_awlen) == record_beats(
        rec_class
    ) - 1);

  end

  a_out_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    OUT_W'(out_count_r) == out_tail_r - out_head_r);

  a_aw_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_m_awvalid |-> out_count_r != '0);

  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_take |-> $onehot(
      {|o_advance, b_stale, b_error}
  ));

  c_ring_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    take && ring_on_pad[grant_class] && enable_pad[grant_class] && !error_pad[grant_class] &&
    alloc_next_pad[grant_class] == rd_pad[grant_class]);

`ifndef SYNTHESIS
`ifndef FORMAL
  // RECORD ACCOUNTING
  // Every record taken is written, dropped or failed exactly once, so the records of a class
  // taken and not yet counted are its entries in the outstanding table.
  int unsigned open_records_r[NUM_CLASSES];
  int unsigned table_records [NUM_CLASSES];

  always_comb begin
    for (int rec_class = 0; rec_class < NUM_CLASSES; rec_class++) begin
      table_records[rec_class] = 0;
      for (int entry = 0; entry < MAX_OUTSTANDING; entry++) begin
        if (OUT_W'(entry) - out_head_r < OUT_W'(out_count_r) || 32'(out_count_r) == MAX_OUTSTANDING) begin
          if (out_class_r[entry] == 3'(rec_class)) begin
            table_records[rec_class] = table_records[rec_class] + 1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int rec_class = 0; rec_class < NUM_CLASSES; rec_class++) begin
      if (!i_rst_n) begin
        open_records_r[rec_class] <= 0;
      end else begin
        open_records_r[rec_class] <= open_records_r[rec_class] +
            32'(take && grant_class == 3'(rec_class)) - 32'(o_advance[rec_class]) -
            32'(o_drops[rec_class]) - 32'(o_write_error[rec_class]);
      end
    end
  end

  for (genvar rec_class = 0; rec_class < NUM_CLASSES; rec_class++) begin : g_count_check
    a_records_counted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_records_r[rec_class] == table_records[rec_class]);
  end

  // COMPLETION IN RECORD ORDER
  // A response answers the oldest record issued. It advances RING_WR from that record when it is
  // OKAY and fails the ring otherwise, unless the ring has started again or failed since the
  // issue, and then it only counts as a drop.
  logic [7:0] run_r[8];  // bumped at every start and write error of the ring
  logic [2:0] issue_class_r[MAX_OUTSTANDING];
  logic [RING_OFFSET_W-1:0] issue_offset_r[MAX_OUTSTANDING];
  logic [7:0] issue_run_r[MAX_OUTSTANDING];
  logic [OUT_W-1:0] issue_head_r;
  logic [OUT_W-1:0] issue_tail_r;
  logic [2:0] answer_class;
  logic answer_live;
  logic [7:0] advance_pad;
  logic [7:0] drops_pad;
  logic [RING_OFFSET_W-1:0] wr_pad[8];

  always_comb begin
    advance_pad = '0;
    drops_pad   = '0;
    for (int slot = 0; slot < 8; slot++) begin
      wr_pad[slot] = '0;
    end
    for (int rec_class = 0; rec_class < NUM_CLASSES; rec_class++) begin
      advance_pad[rec_class] = o_advance[rec_class];
      drops_pad[rec_class] = o_drops[rec_class] != '0;
      wr_pad[rec_class] = wr_r[rec_class];
    end
  end

  assign answer_class = issue_class_r[issue_head_r];
  assign answer_live = issue_run_r[issue_head_r] == run_r[answer_class] && !start_pad[answer_class];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_head_r <= '0;
      issue_tail_r <= '0;
      for (int slot = 0; slot < 8; slot++) begin
        run_r[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < 8; slot++) begin
        if (start_pad[slot] || error_pad[slot]) begin
          run_r[slot] <= run_r[slot] + 1'b1;
        end
      end
      if (take && keep) begin
        issue_class_r[issue_tail_r] <= grant_class;
        issue_offset_r[issue_tail_r] <= alloc_pad[grant_class];
        issue_run_r[issue_tail_r] <= run_r[grant_class];
        issue_tail_r <= issue_tail_r + 1'b1;
      end
      if (b_take) begin
        issue_head_r <= issue_head_r + 1'b1;
      end
    end
  end

  a_answer_advances :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_take |-> (o_advance != '0) == (answer_live && i_m_bresp == AXI_OKAY) &&
               advance_pad[answer_class] == (answer_live && i_m_bresp == AXI_OKAY));

  a_answer_fails :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_take |-> (o_write_error != '0) == (answer_live && i_m_bresp != AXI_OKAY) &&
               error_pad[answer_class] == (answer_live && i_m_bresp != AXI_OKAY));

  a_answer_drops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_take && !answer_live |-> drops_pad[answer_class]);

  a_answer_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_take && answer_live && i_m_bresp == AXI_OKAY |->
        wr_pad[answer_class] == issue_offset_r[issue_head_r]);

  a_no_answer_no_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !b_take |-> o_advance == '0 && o_write_error == '0);

  // RING OCCUPANCY
  // While RING_RD stays aligned and passes written records only, the records issued since the
  // start and not yet passed fit in the ring less one record, reach from RING_RD to the next
  // allocation, and include every record written.
  for (genvar rec_class = 0; rec_class < NUM_CLASSES; rec_class++) begin : g_fill_check
    localparam int unsigned SHIFT = $clog2(16 * record_beats(rec_class));
    localparam logic [RING_OFFSET_W-1:0] LOW_BITS = RING_OFFSET_W'(16 * record_beats(
        rec_class
    ) - 1);

    logic [RING_OFFSET_W-1:0] rd_last_r;
    logic [RING_OFFSET_W-1:0] fill_r;  // records issued and not yet passed by RING_RD
    logic [RING_OFFSET_W-1:0] fill;
    logic [RING_OFFSET_W-1:0] consumed;
    logic [RING_OFFSET_W-1:0] written;
    logic host_sane_r;
    logic host_sane;
    logic issued_here;

    assign consumed = (i_ring_rd[rec_class] - rd_last_r) & mask_r[rec_class];
    assign written = (wr_r[rec_class] - rd_last_r) & mask_r[rec_class];
    assign fill = fill_r - (consumed >> SHIFT);
    assign host_sane = host_sane_r && consumed <= written && (i_ring_rd[rec_class] & LOW_BITS) == '0 &&
        (i_ring_rd[rec_class] & ~mask_r[rec_class]) == '0;
    assign issued_here = take && keep && grant_class == 3'(rec_class);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rd_last_r <= '0;
        fill_r <= '0;
        host_sane_r <= 1'b1;
      end else begin
        rd_last_r <= i_ring_rd[rec_class];
        if (i_ring_start[rec_class]) begin
          fill_r <= '0;
          host_sane_r <= i_ring_rd[rec_class] == '0;
        end else begin
          fill_r <= fill + RING_OFFSET_W'(issued_here);
          host_sane_r <= host_sane;
        end
      end
    end

    a_fill_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      host_sane |-> fill <= (mask_r[rec_class] >> SHIFT));

    a_fill_to_alloc :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      host_sane |-> ((alloc_r[rec_class] - i_ring_rd[rec_class]) & mask_r[rec_class]) ==
          ((fill << SHIFT) & mask_r[rec_class]));

    a_fill_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      host_sane |-> (((wr_r[rec_class] - i_ring_rd[rec_class]) & mask_r[rec_class]) >> SHIFT) <= fill);

    c_fill_checked :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) host_sane && fill > 1 && consumed != '0);
  end
`endif
`endif

endmodule
