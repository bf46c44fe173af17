// Host register file, interrupt status and ring interrupt coalescing.
module yf_host_regs
  import yf_pkg::*;
  import yf_host_pkg::*;
#(
    parameter int unsigned NUM_LANES = 16,
    parameter int unsigned MAX_M     = 5,
    parameter int unsigned ACC_WIDTH = 24
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // REGISTER BUS
    input  reg_req_t                     i_req,
    output logic     [             31:0] o_rdata,
    // GLOBAL
    output logic     [              1:0] o_band_enable,
    input  logic     [              1:0] i_sample_overflow,
    output logic     [              1:0] o_overflow_episode,
    output logic                         o_irq,
    // COMMAND QUEUE
    output logic     [             63:0] o_cmd_base,
    output logic     [              4:0] o_cmd_size,
    output logic                         o_cmd_enable,
    output logic                         o_cmd_start,
    output logic                         o_cmd_resume,
    output logic     [             15:0] o_cmd_tail,
    input  logic     [             15:0] i_cmd_head,
    input  logic                         i_cmd_halted,
    input  logic                         i_cmd_read_error,
    // RECORD RINGS
    output logic     [             63:0] o_ring_base       [NUM_CLASSES],
    output logic     [              4:0] o_ring_size       [NUM_CLASSES],
    output logic     [  NUM_CLASSES-1:0] o_ring_enable,
    output logic     [  NUM_CLASSES-1:0] o_ring_start,
    output logic     [RING_OFFSET_W-1:0] o_ring_rd         [NUM_CLASSES],
    output logic     [              3:0] o_ring_credit     [NUM_CLASSES],
    input  logic     [RING_OFFSET_W-1:0] i_ring_wr         [NUM_CLASSES],
    input  logic     [  NUM_CLASSES-1:0] i_ring_write_error,
    input  logic     [  NUM_CLASSES-1:0] i_ring_advance,
    input  logic     [              1:0] i_ring_drops      [NUM_CLASSES]
);

  // DECODE
  logic       write;
  logic       ring_hit;
  logic [3:0] ring_slot;
  logic [2:0] ring_index;
  logic [5:0] ring_offset;

  assign write = i_req.req && i_req.wr;
  assign ring_slot = i_req.addr[9:6];
  assign ring_hit = i_req.addr[11:10] == 2'b00 && ring_slot >= 4'd4 && ring_slot <= 4'd8;
  assign ring_index = 3'(ring_slot - 4'd4);
  assign ring_offset = i_req.addr[5:0];

  logic [11:0] word_addr;  // address of a request, zero without one
  logic [ 5:0] ring_word;  // offset inside the addressed ring block
  logic [ 7:0] ring_select;  // one-hot ring of a request

  assign word_addr   = i_req.req ? i_req.addr : 12'hfff;
  assign ring_word   = ring_offset;
  assign ring_select = (i_req.req && ring_hit) ? 8'(1) << ring_index : '0;

  function automatic logic hit(logic [11:0] addr, logic [11:0] offset);
    return addr == offset;
  endfunction

  function automatic logic ring_reg_hit(logic [7:0] select, logic [5:0] word, logic [2:0] ring,
                                        logic [5:0] offset);
    return select[ring] && word == offset;
  endfunction

  // GLOBAL REGISTERS
  logic [1:0] band_enable_r;
  logic [IRQ_W-1:0] irq_status_r;
  logic [IRQ_W-1:0] irq_enable_r;
  logic [IRQ_W-1:0] irq_set;
  logic irq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      band_enable_r <= '0;
      irq_enable_r  <= '0;
      irq_status_r  <= '0;
      irq_r         <= 1'b0;
    end else begin
      if (write && hit(word_addr, REG_CTRL)) begin
        band_enable_r <= i_req.wdata[1:0];
      end
      if (write && hit(word_addr, REG_IRQ_ENABLE)) begin
        irq_enable_r <= i_req.wdata[IRQ_W-1:0] & IRQ_MASK;
      end
      irq_status_r <= (irq_status_r & ~((write && hit(
          word_addr, REG_IRQ_STATUS
      )) ? i_req.wdata[IRQ_W-1:0] : '0)) | irq_set;
      irq_r <= |(irq_status_r & irq_enable_r);
    end
  end

  assign o_band_enable = band_enable_r;
  assign o_irq = i_rst_n && irq_r;

  // An overflow episode opens when a band's status bit goes from 0 to 1. A drop in the cycle of
  // a clearing write keeps the bit set, so it continues the episode.
  assign o_overflow_episode = i_sample_overflow &
      ~{irq_status_r[IRQ_L5_OVERFLOW], irq_status_r[IRQ_L1_OVERFLOW]};

  // COMMAND QUEUE REGISTERS
  logic [63:0] cmd_base_r;
  logic [ 4:0] cmd_size_r;
  logic        cmd_enable_r;
  logic        cmd_start_r;
  logic        cmd_resume_r;
  logic [15:0] cmd_tail_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_base_r   <= '0;
      cmd_size_r   <= 5'd4;
      cmd_enable_r <= 1'b0;
      cmd_start_r  <= 1'b0;
      cmd_resume_r <= 1'b0;
      cmd_tail_r   <= '0;
    end else begin
      cmd_start_r  <= 1'b0;
      cmd_resume_r <= 1'b0;
      if (write && hit(word_addr, REG_CMD_BASE_LO)) begin
        cmd_base_r[31:0] <= i_req.wdata;
      end
      if (write && hit(word_addr, REG_CMD_BASE_HI)) begin
        cmd_base_r[63:32] <= i_req.wdata;
      end
      if (write && hit(word_addr, REG_CMD_SIZE)) begin
        cmd_size_r <= i_req.wdata[4:0];
      end
      if (write && hit(word_addr, REG_CMD_CTRL)) begin
        cmd_enable_r <= i_req.wdata[0];
        cmd_start_r  <= i_req.wdata[0] && !cmd_enable_r;
        cmd_resume_r <= i_req.wdata[1];
      end
      if (write && hit(word_addr, REG_CMD_TAIL)) begin
        cmd_tail_r <= i_req.wdata[15:0];
      end
    end
  end

  // Sizes outside 1 to 16 act as the nearest legal size.
  assign o_cmd_base   = cmd_base_r;
  assign o_cmd_size   = (cmd_size_r == '0) ? 5'd1 : (cmd_size_r > 5'd16) ? 5'd16 : cmd_size_r;
  assign o_cmd_enable = cmd_enable_r;
  assign o_cmd_start  = cmd_start_r;
  assign o_cmd_resume = cmd_resume_r;
  assign o_cmd_tail   = cmd_tail_r;

  // RING REGISTERS
  logic [63:0] ring_base_r[NUM_CLASSES];
  logic [4:0] ring_size_r[NUM_CLASSES];
  logic ring_enable_r[NUM_CLASSES];
  logic ring_error_r[NUM_CLASSES];
  logic ring_start_r[NUM_CLASSES];
  logic [RING_OFFSET_W-1:0] ring_rd_r[NUM_CLASSES];
  logic [31:0] overflow_r[NUM_CLASSES];
  logic [15:0] coal_count_r[NUM_CLASSES];
  logic [31:0] coal_timer_r[NUM_CLASSES];
  logic [3:0] credit_r[NUM_CLASSES];
  logic [15:0] unreported_r[NUM_CLASSES];  // records since the last coalescing interrupt
  logic [31:0] elapsed_r[NUM_CLASSES];  // cycles since the first of them
  logic [NUM_CLASSES-1:0] coal_fire;
  logic [31:0] ring_rdata[NUM_CLASSES];  // read data of a ring register, zero if not addressed

  for (genvar ring = 0; ring < NUM_CLASSES; ring++) begin : g_ring

    logic        ctrl_write;
    logic        overflow_clear;
    logic [32:0] overflow_sum;
    logic        count_rule;
    logic        timer_rule;

    assign ctrl_write = write && ring_reg_hit(ring_select, ring_word, 3'(ring), RING_CTRL);
    assign overflow_clear = write && ring_reg_hit(ring_select, ring_word, 3'(ring), RING_OVERFLOW);
    assign overflow_sum = 33'(overflow_clear ? 32'd0 : overflow_r[ring]) + 33'(i_ring_drops[ring]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ring_base_r[ring]   <= '0;
        ring_size_r[ring]   <= RING_LOG2_MIN;
        ring_enable_r[ring] <= 1'b0;
        ring_error_r[ring]  <= 1'b0;
        ring_start_r[ring]  <= 1'b0;
        ring_rd_r[ring]     <= '0;
        overflow_r[ring]    <= '0;
        coal_count_r[ring]  <= 16'd1;
        coal_timer_r[ring]  <= '0;
        credit_r[ring]      <= 4'd1;
      end else begin
        ring_start_r[ring] <= 1'b0;
        if (write && ring_reg_hit(ring_select, ring_word, 3'(ring), RING_BASE_LO)) begin
          ring_base_r[ring][31:0] <= i_req.wdata;
        end
        if (write && ring_reg_hit(ring_select, ring_word, 3'(ring), RING_BASE_HI)) begin
          ring_base_r[ring][63:32] <= i_req.wdata;
        end
        if (write && ring_reg_hit(ring_select, ring_word, 3'(ring), RING_SIZE)) begin
          ring_size_r[ring] <= i_req.wdata[4:0];
        end
        if (write && ring_reg_hit(ring_select, ring_word, 3'(ring), RING_RD)) begin
          ring_rd_r[ring] <= i_req.wdata[RING_OFFSET_W-1:0];
        end
        if (write && ring_reg_hit(ring_select, ring_word, 3'(ring), RING_COAL_COUNT)) begin
          coal_count_r[ring] <= i_req.wdata[15:0];
        end
        if (write && ring_reg_hit(ring_select, ring_word, 3'(ring), RING_COAL_TIMER)) begin
          coal_timer_r[ring] <= i_req.wdata;
        end
        if (write && ring_reg_hit(ring_select, ring_word, 3'(ring), RING_CREDIT)) begin
          credit_r[ring] <= i_req.wdata[3:0];
        end

        // A write error in the same cycle as a host write of RING_CTRL wins.
        if (i_ring_write_error[ring]) begin
          ring_enable_r[ring] <= 1'b0;
          ring_error_r[ring]  <= 1'b1;
        end else if (ctrl_write) begin
          ring_enable_r[ring] <= i_req.wdata[0];
          ring_start_r[ring]  <= i_req.wdata[0] && !ring_enable_r[ring];
          if (i_req.wdata[0]) begin
            ring_error_r[ring] <= 1'b0;
          end
        end

        overflow_r[ring] <= overflow_sum[32] ? '1 : overflow_sum[31:0];
      end
    end

    // COALESCING
    assign count_rule = i_ring_advance[ring] && coal_count_r[ring] != '0 &&
        (unreported_r[ring] + 16'd1) >= coal_count_r[ring];
    assign timer_rule = unreported_r[ring] != '0 && coal_timer_r[ring] != '0 &&
        elapsed_r[ring] >= coal_timer_r[ring];
    assign coal_fire[ring] = count_rule || timer_rule;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        unreported_r[ring] <= '0;
        elapsed_r[ring]    <= '0;
      end else if (count_rule) begin
        unreported_r[ring] <= '0;
        elapsed_r[ring]    <= '0;
      end else if (timer_rule || unreported_r[ring] == '0) begin
        unreported_r[ring] <= 16'(i_ring_advance[ring]);
        elapsed_r[ring]    <= 32'(i_ring_advance[ring]);
      end else begin
        if (unreported_r[ring] != '1) begin
          unreported_r[ring] <= unreported_r[ring] + 16'(i_ring_advance[ring]);
        end
        if (elapsed_r[ring] != '1) begin
          elapsed_r[ring] <= elapsed_r[ring] + 32'd1;
        end
      end
    end

    // READ DATA OF THIS RING
    always_comb begin
      ring_rdata[ring] = '0;
      if (ring_index == 3'(ring)) begin
        case (ring_offset)
          RING_BASE_LO: ring_rdata[ring] = ring_base_r[ring][31:0];
          RING_BASE_HI: ring_rdata[ring] = ring_base_r[ring][63:32];
          RING_SIZE: ring_rdata[ring] = 32'(ring_size_r[ring]);
          RING_CTRL: ring_rdata[ring] = {23'd0, ring_error_r[ring], 7'd0, ring_enable_r[ring]};
          RING_WR: ring_rdata[ring] = 32'(i_ring_wr[ring]);
          RING_RD: ring_rdata[ring] = 32'(ring_rd_r[ring]);
          RING_OVERFLOW: ring_rdata[ring] = overflow_r[ring];
          RING_COAL_COUNT: ring_rdata[ring] = 32'(coal_count_r[ring]);
          RING_COAL_TIMER: ring_rdata[ring] = coal_timer_r[ring];
          RING_CREDIT: ring_rdata[ring] = 32'(credit_r[ring]);
          default: ring_rdata[ring] = '0;
        endcase
      end
    end

    // Sizes outside 12 to 24 act as the nearest legal size, and a credit of 0 as 1.
    assign o_ring_base[ring] = ring_base_r[ring];
    assign o_ring_size[ring] = (ring_size_r[ring] < RING_LOG2_MIN) ? RING_LOG2_MIN :
        (ring_size_r[ring] > RING_LOG2_MAX) ? RING_LOG2_MAX : ring_size_r[ring];
    assign o_ring_enable[ring] = ring_enable_r[ring];
    assign o_ring_start[ring] = ring_start_r[ring];
    assign o_ring_rd[ring] = ring_rd_r[ring];
    assign o_ring_credit[ring] = (credit_r[ring] == '0) ? 4'd1 : credit_r[ring];

  end

  // INTERRUPT SOURCES
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_COAL_LSB+:NUM_CLASSES] = coal_fire;
    irq_set[IRQ_WERR_LSB+:NUM_CLASSES] = i_ring_write_error;
    irq_set[IRQ_CMD_RERR] = i_cmd_read_error;
    irq_set[IRQ_L1_OVERFLOW] = i_sample_overflow[0];
    irq_set[IRQ_L5_OVERFLOW] = i_sample_overflow[1];
  end

  // READ DATA
  logic [31:0] rdata_nxt;
  logic [31:0] rdata_r;

  always_comb begin
    rdata_nxt = '0;
    if (ring_hit) begin
      for (int ring = 0; ring < NUM_CLASSES; ring++) begin
        rdata_nxt = rdata_nxt | ring_rdata[ring];
      end
    end else begin
      case (i_req.addr)
        REG_ID: rdata_nxt = HOST_ID;
        REG_BUILD: rdata_nxt = {14'd0, 6'(ACC_WIDTH), 4'(MAX_M), 8'(NUM_LANES)};
        REG_CTRL: rdata_nxt = 32'(band_enable_r);
        REG_IRQ_STATUS: rdata_nxt = 32'(irq_status_r);
        REG_IRQ_ENABLE: rdata_nxt = 32'(irq_enable_r);
        REG_CMD_BASE_LO: rdata_nxt = cmd_base_r[31:0];
        REG_CMD_BASE_HI: rdata_nxt = cmd_base_r[63:32];
        REG_CMD_SIZE: rdata_nxt = 32'(cmd_size_r);
        REG_CMD_CTRL: rdata_nxt = {23'd0, i_cmd_halted, 7'd0, cmd_enable_r};
        REG_CMD_TAIL: rdata_nxt = 32'(cmd_tail_r);
        REG_CMD_HEAD: rdata_nxt = 32'(i_cmd_head);
        default: rdata_nxt = '0;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdata_r <= '0;
    end else begin
      rdata_r <= i_req.req ? rdata_nxt : '0;
    end
  end

  assign o_rdata = rdata_r;

  // ASSERTIONS
  a_irq_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_irq);

  a_status_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (irq_status_r & ~IRQ_MASK) == '0);

  a_start_enables :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd_start |-> o_cmd_enable);

endmodule
