// Notch-filter cases of sample conditioning, replayed from a command file with the expected outputs.
`include "yf_tb_pkg.svh"

module tb_cond_notch;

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

  `YF_WATCHDOG(clk, 2000000)

  // PACING
  // Mode 0 sends a beat every eight cycles and takes a sample at most every
  // eight cycles, like the timebase at full rate. Mode 1 sends a beat every 9
  // to 13 cycles with a burst of four every 64 beats, and takes on three
  // cycles out of four. Mode 2 sends bursts of six beats 100 cycles apart and
  // takes on two cycles out of five, so that results wait in the filter while
  // the FIFO is full. Junk beats before a reset come back to back.
  int unsigned pace = 1;
  int unsigned since_take = 0;

  always @(negedge clk) begin
    if (pace == 0) begin
      out_ready <= since_take >= 7;
    end else if (pace == 1) begin
      out_ready <= $urandom_range(3) != 0;
    end else begin
      out_ready <= $urandom_range(4) < 2;
    end
  end

  always @(posedge clk) begin
    if (out_valid && out_ready) begin
      since_take <= 0;
    end else if (since_take < 100) begin
      since_take <= since_take + 1;
    end
  end

  // SCOREBOARD
  logic [7:0]  expected[$];
  int unsigned outputs = 0;
  bit          junk = 1'b0;

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready && !junk) begin
      outputs++;
      if (expected.size() == 0) begin
        `YF_CHECK(0, "output without input");
      end else begin
        automatic logic [7:0] want = expected.pop_front();
        `YF_CHECK_EQ({out_sample.q, out_sample.i}, want, $sformatf("sample %0d", outputs - 1));
      end
    end
    if (rst_n && overflow_irq && !junk) begin
      `YF_CHECK(0, "a beat was dropped");
    end
  end

  // HELPERS
  task automatic reg_access(bit write, logic [11:0] addr, logic [31:0] wdata, output logic [31:0] rdata);
    @(negedge clk);
    reg_req = '{req: 1'b1, wr: write, addr: addr, wdata: wdata};
    @(negedge clk);
    reg_req = '0;
    rdata = reg_rdata;
  endtask

  int unsigned beats_sent = 0;

  task automatic send_beat(logic [7:0] beat, bit burst);
    int unsigned gap;
    beats_sent++;
    if (pace == 2) begin
      gap = beats_sent % 6 == 0 ? 100 : 0;
    end else begin
      gap = burst ? 0 : (pace == 0 ? 6 : $urandom_range(11, 7));
    end
    @(negedge clk);
    tvalid = 1'b1;
    tdata = beat;
    @(negedge clk);
    tvalid = 1'b0;
    repeat (gap) @(negedge clk);
  endtask

  task automatic drain();
    while (expected.size() != 0) @(negedge clk);
    repeat (20) @(negedge clk);
  endtask

  // COMMAND FILE
  task automatic replay(string path);
    int          file;
    string       line;
    logic [31:0] addr;
    logic [31:0] data;
    logic [31:0] value;
    logic [ 7:0] beat;
    logic [ 7:0] want;
    int unsigned burst_left = 0;
    int unsigned beats = 0;
    int unsigned commands = 0;
    bit          ended = 1'b0;
    file = $fopen(path, "r");
    `YF_CHECK(file != 0, $sformatf("open %s", path));
    if (file == 0) return;
    while (!$feof(file)) begin
      void'($fgets(line, file));
      if (line.len() < 1) continue;
      commands++;
      case (line[0])
        "W": begin
          void'($sscanf(line, "W %h %h", addr, data));
          reg_access(1'b1, addr[11:0], data, value);
        end
        "R": begin
          void'($sscanf(line, "R %h %h", addr, data));
          reg_access(1'b0, addr[11:0], '0, value);
          `YF_CHECK_EQ(value, data, $sformatf("register %03h", addr));
        end
        "G": begin
          void'($sscanf(line, "G %d", pace));
        end
        "B": begin
          void'($sscanf(line, "B %h %h", beat, want));
          expected.push_back(want);
          beats++;
          if (pace == 1 && beats % 64 == 0) begin
            burst_left = 3;
          end
          send_beat(beat, burst_left != 0);
          if (burst_left != 0) begin
            burst_left--;
          end
        end
        "D": drain();
        "J": begin
          void'($sscanf(line, "J %h", beat));
          junk = 1'b1;
          send_beat(beat, 1'b1);
        end
        "X": begin
          // reset while the junk beats are still in the FIFO and the filter
          rst_n = 1'b0;
          repeat (3) @(negedge clk);
          rst_n = 1'b1;
          expected.delete();
          junk = 1'b0;
          repeat (3) @(negedge clk);
        end
        "E": begin
          `YF_CHECK(commands > 1, "the case has commands");
          ended = 1'b1;
        end
        default: `YF_CHECK(0, $sformatf("unparsed line '%s'", line));
      endcase
    end
    $fclose(file);
    `YF_CHECK(ended, "the command file ends with its end mark");
  endtask

  initial begin
    string test_dir;
    void'(yf_tb_pkg::seed_from_plusargs());
    if (!$value$plusargs("test_dir=%s", test_dir)) begin
      `YF_CHECK(0, "no +test_dir");
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    replay({test_dir, "/notch_case.txt"});
    $display("notch case: %0d samples compared", outputs);
    `YF_CHECK(outputs > 1000, "samples were compared");
    `YF_FINISH
  end

endmodule
