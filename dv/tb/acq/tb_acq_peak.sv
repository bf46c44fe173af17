// Peak, second peak and noise mean of yf_acq_peak on planted grids against a direct search.
`include "yf_tb_pkg.svh"

module tb_acq_peak;

  import yf_acq_pkg::*;

  logic                           clk = 1'b0;
  logic                           rst_n;
  logic                           search_start;
  logic                           valid;
  logic         [      BIN_W-1:0] bin;
  logic         [  ACQ_LOG_N-1:0] phase;
  logic         [           31:0] total;
  logic         [SUMS-1:0][31:0]  sums;
  logic                           bin_done;
  acq_peak_t                      result;

  always #1 clk = !clk;

  yf_acq_peak u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_search_start(search_start),
      .i_valid       (valid),
      .i_bin         (bin),
      .i_phase       (phase),
      .i_total       (total),
      .i_sums        (sums),
      .o_bin_done    (bin_done),
      .o_result      (result)
  );

  `YF_WATCHDOG(clk, 2_000_000)

  int unsigned gap_percent = 0;
  int unsigned merged = 0;

  always @(posedge clk) begin
    if (bin_done) merged++;
  end

  // GRID
  localparam int unsigned MAX_GRID_BINS = 16;
  int unsigned grid[MAX_GRID_BINS][ACQ_N];
  int unsigned grid_sums[MAX_GRID_BINS][ACQ_N][SUMS];

  function automatic int unsigned circular(int unsigned a, int unsigned b);
    int unsigned d = (a > b) ? a - b : b - a;
    return (d < ACQ_N - d) ? d : ACQ_N - d;
  endfunction

  int forced_phase = -1;  // peak phase of directed searches, with every neighbour planted

  // A bin of small random values, often with a planted peak, neighbours in its
  // exclusion that beat everything outside it, and a cell exactly five away.
  function automatic void fill_bin(int unsigned b, int unsigned style);
    int unsigned range = (style % 3 == 0) ? 40 : 32'h7fff_ffff;
    int unsigned peak_phase;
    int unsigned peak_value;
    int unsigned edges[10] = '{0, 1, 2, 3, 4, 4091, 4092, 4093, 4094, 4095};
    for (int unsigned p = 0; p < ACQ_N; p++) begin
      grid[b][p] = $urandom_range(0, range);
      for (int s = 0; s < SUMS; s++) grid_sums[b][p][s] = $urandom();
    end
    if (style % 4 == 3 && forced_phase < 0) return;
    peak_phase = ($urandom_range(0, 1) == 0) ? edges[$urandom_range(0, 9)] :
                 $urandom_range(0, ACQ_N - 1);
    if (forced_phase >= 0) peak_phase = forced_phase;
    peak_value = (style % 5 == 0) ? 32'hffff_ffff : 32'h8000_0000 + $urandom_range(0, 1000000);
    grid[b][peak_phase] = peak_value;
    for (int d = -4; d <= 4; d++) begin
      if (d != 0 && ($urandom_range(0, 1) == 1 || forced_phase >= 0)) begin
        grid[b][(peak_phase+ACQ_N+d)%ACQ_N] = peak_value - $urandom_range(1, 100);
      end
    end
    if ($urandom_range(0, 1) == 1) begin
      int sign = ($urandom_range(0, 1) == 1) ? 5 : -5;
      grid[b][(peak_phase+ACQ_N+sign)%ACQ_N] = peak_value - 200;
    end
  endfunction

  // ONE SEARCH
  task automatic search(int unsigned bin_total, int unsigned style);
    int unsigned best_bin = 0;
    int unsigned best_phase = 0;
    int unsigned best_value = 0;
    int unsigned second = 0;
    longint unsigned sum = 0;
    bit found = 1'b0;

    for (int unsigned b = 0; b < bin_total; b++) fill_bin(b, style + b);
    if (style % 2 == 1 && bin_total > 2) begin
      // the same peak value in a later bin must lose
      grid[bin_total-1] = grid[1];
      grid_sums[bin_total-1] = grid_sums[1];
    end

    // reference: first largest in search order
    for (int unsigned b = 0; b < bin_total; b++) begin
      for (int unsigned p = 0; p < ACQ_N; p++) begin
        if (!found || grid[b][p] > best_value) begin
          found = 1'b1;
          best_value = grid[b][p];
          best_bin = b;
          best_phase = p;
        end
      end
    end
    for (int unsigned p = 0; p < ACQ_N; p++) begin
      if (circular(p, best_phase) >= EXCLUSION && grid[best_bin][p] > second) begin
        second = grid[best_bin][p];
      end
      sum += grid[best_bin][p];
    end

    search_start <= 1'b1;
    @(posedge clk);
    search_start <= 1'b0;
    merged = 0;
    for (int unsigned b = 0; b < bin_total; b++) begin
      for (int unsigned p = 0; p < ACQ_N; p++) begin
        while ($urandom_range(0, 99) < gap_percent) begin
          valid <= 1'b0;
          @(posedge clk);
        end
        valid <= 1'b1;
        bin   <= BIN_W'(b);
        phase <= ACQ_LOG_N'(p);
        total <= grid[b][p];
        for (int s = 0; s < SUMS; s++) sums[s] <= grid_sums[b][p][s];
        @(posedge clk);
      end
    end
    valid <= 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);

    `YF_CHECK_EQ(merged, bin_total, "merged bin_total");
    `YF_CHECK_EQ(result.value, best_value, "peak value");
    `YF_CHECK_EQ(int'(result.bin), best_bin, "peak bin");
    `YF_CHECK_EQ(int'(result.phase), best_phase, "peak code phase");
    `YF_CHECK_EQ(result.second, second, "second peak");
    `YF_CHECK_EQ(result.noise, 32'(sum >> 12), "noise mean");
    for (int s = 0; s < SUMS; s++) begin
      `YF_CHECK_EQ(result.sums[s], grid_sums[best_bin][best_phase][s], "sums at the peak");
    end
    $display("search style %0d: peak %0d at bin %0d phase %0d, second %0d, noise %0d", style,
             best_value, best_bin, best_phase, second, 32'(sum >> 12));
  endtask

  initial begin
    int unsigned seed;
    automatic int unsigned searches = 12;
    seed = yf_tb_pkg::seed_from_plusargs();
    void'($value$plusargs("gaps=%d", gap_percent));
    void'($value$plusargs("searches=%d", searches));
    rst_n = 1'b0;
    search_start = 1'b0;
    valid = 1'b0;
    bin = '0;
    phase = '0;
    total = '0;
    sums = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int unsigned run = 0; run < searches; run++) begin
      search($urandom_range(1, 6), run);
    end
    for (int phase_value = 0; phase_value < ACQ_N; phase_value++) begin
      if (phase_value < 6 || phase_value > ACQ_N - 7 || phase_value == 2048) begin
        forced_phase = phase_value;
        search(1, 1);
      end
    end
    `YF_FINISH
  end

endmodule
