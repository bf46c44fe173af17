// Sample conditioning driven by model vectors, one expected output per beat.
`include "yf_tb_pkg.svh"

module tb_cond_vectors;

  import yf_pkg::*;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        tvalid = 1'b0;
  logic        tready;
  logic [ 7:0] tdata = '0;
  logic        out_valid;
  sample_t     out_sample;
  logic        out_ready = 1'b0;
  reg_req_t    reg_req = '0;
  logic [31:0] reg_rdata;
  logic        overflow_irq;

  string       dir;
  int unsigned ready_percent = 90;
  int unsigned burst_percent = 0;

  always #1 clk = !clk;

  yf_sample_cond u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_tvalid      (tvalid),
      .o_tready      (tready),
      .i_tdata       (tdata),
      .o_valid       (out_valid),
      .o_sample      (out_sample),
      .i_ready       (out_ready),
      .i_reg         (reg_req),
      .o_reg_rdata   (reg_rdata),
      .o_overflow_irq(overflow_irq)
  );

  `YF_WATCHDOG(clk, 4000000)

  // SCOREBOARD
  // Every accepted beat queues the model's output for it, and outputs leave in beat order.
  logic [7:0]  expected[$];
  int unsigned outputs = 0;
  int unsigned mismatches = 0;
  int unsigned irq_pulses = 0;
  int unsigned segment = 0;
  logic [7:0]  pending_expect = '0;

  always @(posedge clk) begin
    if (rst_n && tvalid && tready) expected.push_back(pending_expect);
    if (rst_n && overflow_irq) irq_pulses++;
    if (rst_n && out_valid && out_ready) begin
      if (expected.size() == 0) begin
        `YF_CHECK(0, $sformatf("segment %0d: output without input", segment));
      end else begin
        automatic logic [7:0] want = expected.pop_front();
        automatic sample_t want_sample = sample_t'({want[3:0], want[7:4]});
        if (out_sample !== want_sample) mismatches++;
        `YF_CHECK_EQ(out_sample, want_sample, $sformatf("segment %0d output %0d", segment,
                                                         outputs));
      end
      outputs++;
    end
  end

  // the sink takes a sample in most cycles and in at least one of every eight
  int unsigned idle_run = 0;
  always @(negedge clk) begin
    if (idle_run >= 7 || $urandom_range(99) < ready_percent) begin
      out_ready <= 1'b1;
      idle_run <= 0;
    end else begin
      out_ready <= 1'b0;
      idle_run <= idle_run + 1;
    end
  end

  // REGISTER ACCESS
  task automatic reg_access(bit write, logic [11:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata);
    @(negedge clk);
    reg_req = '{req: 1'b1, wr: write, addr: addr, wdata: wdata};
    @(negedge clk);
    reg_req = '0;
    rdata = reg_rdata;
  endtask

  // BEATS
  // Beats keep the band's rate of one per eight cycles. Each falls at a random cycle of its own
  // eight-cycle slot, or a group of eight goes back to back and the next 56 cycles stay idle.
  int unsigned group_beats = 0;
  bit          group_burst = 1'b0;

  task automatic send_beat(logic [7:0] data, logic [7:0] want);
    int unsigned delay;
    if (group_beats % 8 == 0) group_burst = $urandom_range(99) < burst_percent;
    delay = group_burst ? 0 : $urandom_range(7);
    repeat (delay) @(negedge clk);
    tvalid = 1'b1;
    tdata = data;
    pending_expect = want;
    @(negedge clk);
    tvalid = 1'b0;
    if (!group_burst) repeat (7 - delay) @(negedge clk);
    else if (group_beats % 8 == 7) repeat (56) @(negedge clk);
    group_beats++;
  endtask

  task automatic drain();
    int unsigned waited = 0;
    while (expected.size() != 0 && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    `YF_CHECK_EQ(expected.size(), 0, $sformatf("segment %0d: every beat left the datapath",
                                               segment));
    repeat (24) @(negedge clk);
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    tvalid = 1'b0;
    repeat (2) @(negedge clk);
    `YF_CHECK(!tready && !out_valid, "no ready or valid in reset");
    expected.delete();
    rst_n = 1'b1;
  endtask

  // VECTORS
  // W addr data (write), R addr value mask (read after draining), B beat expect (one beat),
  // D (drain), X (reset now, with beats still in the datapath), M ready burst (sink and source
  // settings), S name (segment label).
  task automatic run_vectors(string path);
    int fd;
    string kind;
    string label;
    logic [31:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
    logic [31:0] value;
    int unsigned beats;
    fd = $fopen(path, "r");
    `YF_CHECK(fd != 0, {path, " missing"});
    if (fd == 0) return;
    beats = 0;
    while ($fscanf(fd, "%s", kind) == 1) begin
      case (kind)
        "W": begin
          void'($fscanf(fd, "%h %h", addr, data));
          drain();
          reg_access(1'b1, addr[11:0], data, value);
        end
        "R": begin
          void'($fscanf(fd, "%h %h %h", addr, data, mask));
          drain();
          reg_access(1'b0, addr[11:0], '0, value);
          `YF_CHECK_EQ(value & mask, data & mask, $sformatf("segment %0d (%s): register 'h%03h",
                                                            segment, label, addr[11:0]));
        end
        "B": begin
          void'($fscanf(fd, "%h %h", data, value));
          send_beat(data[7:0], value[7:0]);
          beats++;
        end
        "D": drain();
        "X": apply_reset();
        "M": void'($fscanf(fd, "%d %d", ready_percent, burst_percent));
        "S": begin
          void'($fscanf(fd, "%s", label));
          segment++;
          $display("segment %0d: %s", segment, label);
        end
        default: begin
          `YF_CHECK(0, {"unknown vector line ", kind});
          break;
        end
      endcase
    end
    $fclose(fd);
    drain();
    $display("%0d beats, %0d outputs, %0d mismatches", beats, outputs, mismatches);
    `YF_CHECK(beats > 0, "vectors hold beats");
  endtask

  initial begin
    logic [31:0] value;
    void'(yf_tb_pkg::seed_from_plusargs());
    if (!$value$plusargs("test_dir=%s", dir)) dir = ".";
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    run_vectors({dir, "/vectors.txt"});
    reg_access(1'b0, 12'h014, '0, value);
    `YF_CHECK_EQ(value, 32'd0, "no beat dropped");
    `YF_CHECK_EQ(irq_pulses, 0, "no overflow pulse");
    `YF_FINISH
  end

endmodule
