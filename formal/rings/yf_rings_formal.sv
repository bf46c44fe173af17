// Record-ring pointer proof harness around the ring writer.
module yf_rings_formal
  import yf_pkg::*;
  import yf_host_pkg::*;
#(
    parameter int unsigned SIZE_MIN = 12,  // log2 ring size in bytes
    parameter int unsigned SIZE_MAX = 24
) (
    input logic                                           i_clk,
    input logic                                           i_rst_n,
    input logic                                           i_grant_valid,
    input logic [                  2:0]                   i_grant_class,
    input logic [      NUM_CLASSES-1:0]                   i_beat_valid,
    input logic [      NUM_CLASSES-1:0]                   i_beat_last,
    input logic [      NUM_CLASSES-1:0][            63:0] i_ring_base,
    input logic [      NUM_CLASSES-1:0][             4:0] i_ring_size,
    input logic [      NUM_CLASSES-1:0]                   i_ctrl_write,
    input logic [      NUM_CLASSES-1:0]                   i_ctrl_enable,
    input logic [      NUM_CLASSES-1:0]                   i_rd_write,
    input logic [      NUM_CLASSES-1:0][RING_OFFSET_W-1:0] i_rd_value,
    input logic                                           i_m_awready,
    input logic                                           i_m_wready,
    input logic                                           i_m_bvalid,
    input logic [                  1:0]                   i_m_bresp
);

  localparam int unsigned DEPTH = 8;  // outstanding bursts allowed by the spec
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned CNT_W = 5;

  typedef logic [RING_OFFSET_W-1:0] offset_t;

  function automatic offset_t rec_bytes(int unsigned rec_class);
    return offset_t'(16 * record_beats(rec_class));
  endfunction

  function automatic int unsigned rec_shift(int unsigned rec_class);
    return $clog2(16 * record_beats(rec_class));
  endfunction

  // DUT
  rec_beat_t                  beat               [NUM_CLASSES];
  logic      [          63:0] ring_base          [NUM_CLASSES];
  logic      [           4:0] ring_size          [NUM_CLASSES];
  offset_t                    ring_rd            [NUM_CLASSES];
  offset_t                    ring_wr            [NUM_CLASSES];
  logic      [           1:0] drops              [NUM_CLASSES];
  logic      [NUM_CLASSES-1:0] enable_r;
  logic      [NUM_CLASSES-1:0] start_r;
  logic      [NUM_CLASSES-1:0] write_error;
  logic      [NUM_CLASSES-1:0] advance;
  logic      [NUM_CLASSES-1:0] beat_pop;
  logic                       take;
  logic      [  AXI_ID_W-1:0] awid;
  logic      [AXI_ADDR_W-1:0] awaddr;
  logic      [           7:0] awlen;
  logic      [           2:0] awsize;
  logic      [           1:0] awburst;
  logic                       awvalid;
  logic                       wlast;
  logic                       wvalid;
  logic                       bready;

  for (genvar k = 0; k < NUM_CLASSES; k++) begin : g_ports
    assign beat[k]      = '{last: i_beat_last[k], data: '0};
    assign ring_base[k] = i_ring_base[k];
    assign ring_size[k] = i_ring_size[k];
  end

  yf_host_rec_wr u_dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_grant_valid(i_grant_valid),
      .i_grant_class(i_grant_class),
      .o_grant_take(take),
      .i_beat_valid(i_beat_valid),
      .i_beat(beat),
      .o_beat_pop(beat_pop),
      .i_ring_base(ring_base),
      .i_ring_size(ring_size),
      .i_ring_enable(enable_r),
      .i_ring_start(start_r),
      .i_ring_rd(ring_rd),
      .o_ring_wr(ring_wr),
      .o_write_error(write_error),
      .o_advance(advance),
      .o_drops(drops),
      .o_m_awid(awid),
      .o_m_awaddr(awaddr),
      .o_m_awlen(awlen),
      .o_m_awsize(awsize),
      .o_m_awburst(awburst),
      .o_m_awcache(),
      .o_m_awprot(),
      .o_m_awvalid(awvalid),
      .i_m_awready(i_m_awready),
      .o_m_wdata(),
      .o_m_wstrb(),
      .o_m_wlast(wlast),
      .o_m_wvalid(wvalid),
      .i_m_wready(i_m_wready),
      .i_m_bid('0),
      .i_m_bresp(i_m_bresp),
      .i_m_bvalid(i_m_bvalid),
      .o_m_bready(bready)
  );

  // RESET SEQUENCE
  logic init_r = 1'b1;
  logic live_r = 1'b0;  // out of reset in the previous cycle
  logic check;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    live_r <= i_rst_n;
  end

  assign check = i_rst_n && !init_r;

  // RING REGISTERS
  // Enable, start and RING_RD follow the register file. A write error clears
  // enable and wins over a RING_CTRL write in the same cycle.
  logic [NUM_CLASSES-1:0] enabling;
  logic [NUM_CLASSES-1:0] start_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r     <= '0;
      start_r      <= '0;
      start_last_r <= '0;
      for (int k = 0; k < NUM_CLASSES; k++) ring_rd[k] <= '0;
    end else begin
      start_r      <= '0;
      start_last_r <= start_r;
      for (int k = 0; k < NUM_CLASSES; k++) begin
        if (write_error[k]) begin
          enable_r[k] <= 1'b0;
        end else if (i_ctrl_write[k]) begin
          enable_r[k] <= i_ctrl_enable[k];
          start_r[k]  <= enabling[k];
        end
        if (i_rd_write[k]) begin
          ring_rd[k] <= i_rd_value[k];
        end
      end
    end
  end

  assign enabling = i_ctrl_write & i_ctrl_enable & ~enable_r & ~write_error;

  // ISSUE TRACKING
  // An AW offered in the cycle after a take belongs to that take, unless an
  // earlier AW was still held.
  logic       take_r;
  logic [2:0] take_class_r;
  offset_t    take_offset_r;
  logic       take_allowed_r;
  logic [63:0] take_base_r;
  offset_t    take_mask_r;
  logic       aw_held_r;
  logic       kept;
  logic       pend_valid_r;
  logic [2:0] pend_class_r;
  offset_t    pend_offset_r;
  logic [63:0] pend_base_r;
  offset_t    pend_mask_r;
  logic [2:0] aw_class;
  offset_t    aw_offset;
  logic [63:0] aw_base;
  offset_t    aw_mask;
  logic [AXI_ADDR_W-1:0] awaddr_r;
  logic [7:0] awlen_r;

  assign kept      = take_r && awvalid && !aw_held_r;
  assign aw_class  = kept ? take_class_r : pend_class_r;
  assign aw_offset = kept ? take_offset_r : pend_offset_r;
  assign aw_base   = kept ? take_base_r : pend_base_r;
  assign aw_mask   = kept ? take_mask_r : pend_mask_r;

  // SHADOW RINGS
  offset_t                mask_s [NUM_CLASSES];
  logic    [63:0]         base_s [NUM_CLASSES];
  offset_t                wr_s   [NUM_CLASSES];
  offset_t                alloc_s[NUM_CLASSES];
  offset_t                fill_s [NUM_CLASSES];  // records allocated and not yet consumed
  logic    [NUM_CLASSES-1:0] failed_s;
  logic    [NUM_CLASSES-1:0] sane_s;  // RING_RD has only passed written records
  logic    [CNT_W-1:0]    open_s [NUM_CLASSES];  // records taken and not yet accounted
  logic    [NUM_CLASSES-1:0] allowed;
  logic    [NUM_CLASSES-1:0] fits;

  // OUTSTANDING BURSTS
  logic [2:0] q_class [DEPTH];
  offset_t    q_offset[DEPTH];
  logic [DEPTH-1:0] q_stale;
  logic [PTR_W-1:0] q_head_r;
  logic [PTR_W-1:0] q_tail_r;
  logic [PTR_W:0]   q_count_r;
  logic [CNT_W-1:0] aw_out_r;  // bursts with AW accepted and no response yet
  logic [CNT_W-1:0] wlast_out_r;  // bursts with all W accepted and no response yet
  logic             b_fire;
  logic             b_okay;
  logic [2:0]       head_class;
  offset_t          head_offset;
  logic             head_stale;
  logic [NUM_CLASSES-1:0] exp_advance;
  logic [NUM_CLASSES-1:0] exp_error;
  logic [NUM_CLASSES-1:0] exp_old_drop;
  logic [NUM_CLASSES-1:0] old_drop_r;
  logic [NUM_CLASSES-1:0] kill;
  logic [1:0]       drops_r[NUM_CLASSES];
  logic [CNT_W-1:0] q_per_class[NUM_CLASSES];

  assign b_fire      = i_rst_n && i_m_bvalid;
  assign b_okay      = i_m_bresp == AXI_OKAY;
  assign head_class  = q_class[q_head_r];
  assign head_offset = q_offset[q_head_r];
  // A response taken in the cycle its ring starts again belongs to the old ring.
  logic [7:0] start_pad;
  assign start_pad   = 8'(start_r);
  assign head_stale  = q_stale[q_head_r] || start_pad[head_class];

  // DATA BURSTS
  logic       w_due_r;  // a kept record still owes its last beat
  logic [2:0] w_class_r;
  logic [3:0] w_beats_r;
  logic       w_fire;
  logic [2:0] w_class;
  logic [3:0] w_beats;

  assign w_fire  = wvalid && i_m_wready;
  assign w_class = kept ? take_class_r : w_class_r;
  assign w_beats = kept ? 4'd0 : w_beats_r;

  for (genvar k = 0; k < NUM_CLASSES; k++) begin : g_ring

    localparam offset_t BYTES = rec_bytes(k);
    localparam int unsigned SHIFT = rec_shift(k);

    offset_t consumed;
    offset_t written;
    offset_t new_mask;
    logic    kept_here;

    assign exp_advance[k]  = b_fire && head_class == 3'(k) && !head_stale && b_okay;
    assign exp_error[k]    = b_fire && head_class == 3'(k) && !head_stale && !b_okay;
    assign exp_old_drop[k] = b_fire && head_class == 3'(k) && head_stale;
    assign kill[k]         = start_r[k] || exp_error[k];
    assign kept_here       = kept && take_class_r == 3'(k);
    assign fits[k]         = ((alloc_s[k] + BYTES) & mask_s[k]) != ring_rd[k];
    assign allowed[k]      = enable_r[k] && !failed_s[k] && !kill[k] && fits[k];
    assign consumed        = (i_rd_value[k] - ring_rd[k]) & mask_s[k];
    assign written         = (wr_s[k] - ring_rd[k]) & mask_s[k];
    assign new_mask        = offset_t'((25'd1 << i_ring_size[k]) - 25'd1);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        mask_s[k]   <= '0;
        base_s[k]   <= '0;
        wr_s[k]     <= '0;
        alloc_s[k]  <= '0;
        fill_s[k]   <= '0;
        failed_s[k] <= 1'b0;
        sane_s[k]   <= 1'b0;
        open_s[k]   <= '0;
        drops_r[k]  <= '0;
      end else begin
        drops_r[k] <= drops[k];
        open_s[k] <= open_s[k] + CNT_W'(take && i_grant_class == 3'(k)) - CNT_W'(advance[k]) -
            CNT_W'(drops[k]) - CNT_W'(write_error[k]);

        if (exp_error[k]) begin
          failed_s[k] <= 1'b1;
        end else if (start_r[k]) begin
          failed_s[k] <= 1'b0;
        end

        if (start_r[k]) begin
          mask_s[k]  <= new_mask;
          base_s[k]  <= i_ring_base[k];
          wr_s[k]    <= '0;
          alloc_s[k] <= '0;
          fill_s[k]  <= '0;
          sane_s[k]  <= 1'b1;
        end else begin
          if (exp_advance[k]) begin
            wr_s[k] <= (wr_s[k] + BYTES) & mask_s[k];
          end
          if (kept_here) begin
            alloc_s[k] <= (take_offset_r + BYTES) & mask_s[k];
          end
          if (i_rd_write[k] && consumed > written) begin
            sane_s[k] <= 1'b0;
          end
          fill_s[k] <= fill_s[k] + offset_t'(kept_here) -
              ((i_rd_write[k] && consumed <= written) ? (consumed >> SHIFT) : '0);
        end
      end
    end

    always_comb begin
      q_per_class[k] = '0;
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (PTR_W'(entry - 32'(q_head_r)) < PTR_W'(q_count_r) || q_count_r == (PTR_W + 1)'(DEPTH)) begin
          if (q_class[entry] == 3'(k)) q_per_class[k] = q_per_class[k] + 1'b1;
        end
      end
    end

    // ENVIRONMENT OF THIS RING
    // RING_RD is record aligned and inside the ring. The host clears it and
    // aligns RING_BASE to the ring size before it enables the ring.
    always_comb begin
      if (!init_r) begin
        assume (32'(i_ring_size[k]) >= SIZE_MIN && 32'(i_ring_size[k]) <= SIZE_MAX);
        if (i_rd_write[k]) begin
          assume ((i_rd_value[k] & (BYTES - 1'b1)) == '0);
          assume ((i_rd_value[k] & ~mask_s[k]) == '0);
        end
        if (enabling[k]) begin
          assume (ring_rd[k] == '0);
        end
        if (start_r[k]) begin
          assume ((i_ring_base[k][31:0] & 32'(new_mask)) == '0);
        end
        if ((enabling[k] || start_r[k]) && i_rd_write[k]) begin
          assume (i_rd_value[k] == '0);
        end
      end
    end

    // PROPERTIES OF THIS RING
    always_comb begin
      if (check) begin
        // RING_WR aligned, inside the ring and as the spec moves it
        assert ((ring_wr[k] & (BYTES - 1'b1)) == '0);
        assert ((ring_wr[k] & ~mask_s[k]) == '0);
        assert (ring_wr[k] == wr_s[k]);

        // completion in record order, OKAY only; an error disables the ring
        if (exp_advance[k]) assert (head_offset == wr_s[k]);
        assert (advance[k] == exp_advance[k]);
        assert (write_error[k] == exp_error[k]);
        if (kept_here) assert (take_allowed_r);
        if (kept_here) assert (take_offset_r == alloc_s[k]);

        // occupancy while the host reads only written records
        if (sane_s[k]) begin
          assert (fill_s[k] <= (mask_s[k] >> SHIFT));
          assert (((alloc_s[k] - ring_rd[k]) & mask_s[k]) == ((fill_s[k] << SHIFT) & mask_s[k]));
          assert ((written >> SHIFT) <= fill_s[k]);
        end

        // every record taken is written, dropped or failed exactly once
        assert (drops_r[k] == 2'(old_drop_r[k]) + 2'(take_r && take_class_r == 3'(k) && !kept));
        assert (open_s[k] == q_per_class[k] + CNT_W'(kept_here));
        assert (open_s[k] <= CNT_W'(DEPTH));
      end
    end

    // INVARIANTS OF THIS RING
    // They tie the writer's registers to the shadow ring by hierarchical name, so that
    // induction starts from reachable states only. The live records of the ring in the
    // outstanding table follow each other from RING_WR up to the next allocation. They hold
    // from the first cycle after reset.
    offset_t          walk       [DEPTH+1];  // offset that the next live record must have
    logic [DEPTH-1:0] walk_live;
    logic [PTR_W-1:0] walk_entry [DEPTH];
    logic [31:0]      walk_span  [DEPTH+1];  // bytes of the live records, without the wrap

    always_comb begin
      walk[0]      = wr_s[k];
      walk_span[0] = '0;
      for (int i = 0; i < DEPTH; i++) begin
        walk_entry[i] = PTR_W'(32'(q_head_r) + i);
        walk_live[i]  = i < 32'(q_count_r) && q_class[walk_entry[i]] == 3'(k) && !q_stale[walk_entry[i]];
        walk[i+1]     = walk_live[i] ? ((walk[i] + BYTES) & mask_s[k]) : walk[i];
        walk_span[i+1] = walk_span[i] + (walk_live[i] ? 32'(BYTES) : 32'd0);
      end
    end

    always_comb begin
      if (i_rst_n && !init_r) begin
        for (int i = 0; i < DEPTH; i++) begin
          if (walk_live[i]) begin
            assert (!failed_s[k]);
            assert (q_offset[walk_entry[i]] == walk[i]);
          end
        end
        if (!failed_s[k]) assert (walk[DEPTH] == alloc_s[k]);
        if (kept_here) assert (!failed_s[k]);
        if (sane_s[k]) begin
          assert (32'(written >> SHIFT) + 32'(((alloc_s[k] - wr_s[k]) & mask_s[k]) >> SHIFT) ==
                  32'(fill_s[k]));
          if (!failed_s[k]) assert (walk_span[DEPTH] == 32'((alloc_s[k] - wr_s[k]) & mask_s[k]));
        end

        assert ((mask_s[k] & (mask_s[k] + 1'b1)) == '0);
        assert (mask_s[k] == '0 || (32'(mask_s[k]) >= (1 << SIZE_MIN) - 1 &&
                                    32'(mask_s[k]) <= (1 << SIZE_MAX) - 1));
        assert ((base_s[k][31:0] & 32'(mask_s[k])) == '0);
        assert ((alloc_s[k] & (BYTES - 1'b1)) == '0);
        assert ((alloc_s[k] & ~mask_s[k]) == '0);
        assert ((ring_rd[k] & (BYTES - 1'b1)) == '0);
        assert ((ring_rd[k] & ~mask_s[k]) == '0);

        assert (u_dut.mask_r[k] == mask_s[k]);
        assert (u_dut.base_r[k] == base_s[k]);
        assert (u_dut.settle_r[k] == start_last_r[k]);
        assert (u_dut.alloc_r[k] == (kept_here ? ((take_offset_r + BYTES) & mask_s[k]) : alloc_s[k]));
        if (!u_dut.settle_r[k] && !kept_here) begin
          assert (u_dut.alloc_next_r[k] == ((alloc_s[k] + BYTES) & mask_s[k]));
        end
        if (u_dut.ring_on_r[k]) assert (!failed_s[k] && !start_r[k] && !u_dut.settle_r[k]);
      end
    end

    // REACHABILITY OF THIS RING
    // A record that takes RING_WR back to the start of the ring.
    always_comb begin
      if (check && k == 4) begin
        cover (exp_advance[k] && wr_s[k] != '0 && ((wr_s[k] + BYTES) & mask_s[k]) == '0);
      end
    end

  end

  // SHARED STATE
  always_ff @(posedge i_clk) begin
    awaddr_r <= awaddr;
    awlen_r  <= awlen;
    if (!i_rst_n) begin
      take_r         <= 1'b0;
      take_allowed_r <= 1'b0;
      aw_held_r      <= 1'b0;
      pend_valid_r   <= 1'b0;
      q_head_r       <= '0;
      q_tail_r       <= '0;
      q_count_r      <= '0;
      aw_out_r       <= '0;
      wlast_out_r    <= '0;
      old_drop_r     <= '0;
      w_due_r        <= 1'b0;
      w_beats_r      <= '0;
    end else begin
      take_r         <= take;
      take_class_r   <= i_grant_class;
      take_offset_r  <= alloc_s[i_grant_class];
      take_allowed_r <= allowed[i_grant_class];
      take_base_r    <= base_s[i_grant_class];
      take_mask_r    <= mask_s[i_grant_class];
      aw_held_r      <= awvalid && !i_m_awready;
      old_drop_r     <= exp_old_drop;

      if (kept) begin
        pend_valid_r  <= !i_m_awready;
        pend_class_r  <= take_class_r;
        pend_offset_r <= take_offset_r;
        pend_base_r   <= take_base_r;
        pend_mask_r   <= take_mask_r;
      end else if (awvalid && i_m_awready) begin
        pend_valid_r <= 1'b0;
      end

      for (int entry = 0; entry < DEPTH; entry++) begin
        if (kill[q_class[entry]]) q_stale[entry] <= 1'b1;
      end
      if (kept) begin
        q_class[q_tail_r]  <= take_class_r;
        q_offset[q_tail_r] <= take_offset_r;
        q_stale[q_tail_r]  <= kill[take_class_r];
        q_tail_r           <= q_tail_r + 1'b1;
      end
      if (b_fire) begin
        q_head_r <= q_head_r + 1'b1;
      end
      q_count_r   <= q_count_r + (PTR_W + 1)'(kept) - (PTR_W + 1)'(b_fire);
      aw_out_r    <= aw_out_r + CNT_W'(awvalid && i_m_awready) - CNT_W'(b_fire);
      wlast_out_r <= wlast_out_r + CNT_W'(w_fire && wlast) - CNT_W'(b_fire);

      if (w_fire && wlast) begin
        w_due_r   <= 1'b0;
        w_beats_r <= '0;
      end else if (w_fire) begin
        w_due_r   <= 1'b1;
        w_class_r <= w_class;
        w_beats_r <= w_beats + 1'b1;
      end else if (kept) begin
        w_due_r   <= 1'b1;
        w_class_r <= take_class_r;
        w_beats_r <= '0;
      end
    end
  end

  // BUS ENVIRONMENT
  // A response comes only for a burst whose address and last beat were
  // accepted, in issue order because every burst carries ID 0.
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end else begin
      assume (32'(i_grant_class) < NUM_CLASSES);
      if (b_fire) begin
        assume (aw_out_r != '0);
        assume (wlast_out_r != '0);
      end
    end
  end

  // SHARED PROPERTIES
  always_comb begin
    if (check) begin
      // outstanding bound
      assert (32'(q_count_r) + 32'(kept) <= DEPTH);
      assert (aw_out_r <= CNT_W'(q_count_r));
      assert (!(take_r && aw_held_r));
      assert (bready);

      // every burst inside its ring and inside one 4 KB page
      if (awvalid) begin
        assert (kept || pend_valid_r);
        assert (!(kept && pend_valid_r));
        assert (awid == '0);
        assert (awsize == AXI_SIZE_16);
        assert (awburst == AXI_BURST_INCR);
        assert (32'(awlen) == record_beats(32'(aw_class)) - 1);
        assert (awaddr == aw_base + 64'(aw_offset));
        assert (awaddr >= aw_base);
        assert (awaddr - aw_base + 64'(rec_bytes(32'(aw_class))) <= 64'(aw_mask) + 64'd1);
        assert (13'(awaddr[11:0]) + 13'(rec_bytes(32'(aw_class))) <= 13'h1000);
      end
      if (aw_held_r) begin
        assert (awvalid && awaddr == awaddr_r && awlen == awlen_r);
      end

      // data bursts of kept records only, each with its own length
      if (w_fire) begin
        assert (w_due_r || kept);
        assert (wlast == (w_beats + 1'b1 == 4'(record_beats(32'(w_class)))));
      end
      assert (!(w_due_r && kept));
    end
  end

  // SHARED INVARIANTS
  // The writer's outstanding table holds the shadow's entries and, for one cycle, the record
  // just kept. Its current record and AW register follow the shadow's record and burst.
  always_comb begin
    if (i_rst_n && !init_r) begin
      assert (u_dut.out_head_r == q_head_r);
      assert (u_dut.out_tail_r == q_tail_r + PTR_W'(kept));
      assert (u_dut.out_count_r == q_count_r + (PTR_W + 1)'(kept));
      assert (PTR_W'(q_tail_r - q_head_r) == PTR_W'(q_count_r));
      assert (q_count_r <= (PTR_W + 1)'(DEPTH));
      for (int i = 0; i < DEPTH; i++) begin
        logic [PTR_W-1:0] entry;
        entry = PTR_W'(32'(q_head_r) + i);
        if (i < 32'(q_count_r)) begin
          assert (32'(q_class[entry]) < NUM_CLASSES);
          assert (u_dut.out_class_r[entry] == q_class[entry]);
          assert (u_dut.out_offset_r[entry] == q_offset[entry]);
          assert (u_dut.out_stale_r[entry] == q_stale[entry]);
        end
      end
      if (kept) begin
        assert (u_dut.out_class_r[q_tail_r] == take_class_r);
        assert (u_dut.out_offset_r[q_tail_r] == take_offset_r);
        assert (!u_dut.out_stale_r[q_tail_r]);
        assert (take_base_r == base_s[take_class_r]);
        assert (take_mask_r == mask_s[take_class_r]);
      end

      if (take_r) begin
        assert (32'(take_class_r) < NUM_CLASSES);
        assert (u_dut.cur_valid_r && u_dut.cur_class_r == take_class_r);
        assert (32'(u_dut.cur_left_r) == record_beats(32'(take_class_r)));
        assert (u_dut.cur_drop_r == !u_dut.aw_valid_r);
      end
      if (w_due_r) begin
        assert (32'(w_class_r) < NUM_CLASSES);
        assert (u_dut.cur_valid_r && !u_dut.cur_drop_r && u_dut.cur_class_r == w_class_r);
        assert (32'(u_dut.cur_left_r) + 32'(w_beats_r) == record_beats(32'(w_class_r)));
      end
      if (!w_due_r && !take_r) assert (!(u_dut.cur_valid_r && !u_dut.cur_drop_r));
      if (u_dut.cur_valid_r) begin
        assert (32'(u_dut.cur_class_r) < NUM_CLASSES);
        assert (u_dut.cur_left_r != '0);
        assert (32'(u_dut.cur_left_r) <= record_beats(32'(u_dut.cur_class_r)));
      end

      assert (u_dut.aw_valid_r == (kept || pend_valid_r));
      if (pend_valid_r) begin
        assert (q_count_r != '0);
        assert (q_class[q_tail_r-1'b1] == pend_class_r);
        assert (q_offset[q_tail_r-1'b1] == pend_offset_r);
        assert (32'(pend_class_r) < NUM_CLASSES);
        assert ((pend_mask_r & (pend_mask_r + 1'b1)) == '0);
        assert (32'(pend_mask_r) >= (1 << SIZE_MIN) - 1 && 32'(pend_mask_r) <= (1 << SIZE_MAX) - 1);
        assert ((pend_base_r[31:0] & 32'(pend_mask_r)) == '0);
        assert ((pend_offset_r & ~pend_mask_r) == '0);
        assert ((pend_offset_r & (rec_bytes(32'(pend_class_r)) - 1'b1)) == '0);
      end
      assert (aw_out_r == CNT_W'(q_count_r) - CNT_W'(pend_valid_r));
      assert (wlast_out_r == CNT_W'(q_count_r) - CNT_W'(w_due_r));
    end
  end

endmodule
