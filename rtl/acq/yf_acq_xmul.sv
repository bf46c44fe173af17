// Replica spectrum store and the multiply of every block spectrum by the conjugate replica spectrum.
module yf_acq_xmul
  import yf_acq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic [3:0] i_spectrum_shift,
    input logic [4:0] i_product_shift,
    // forward FFT output with the tag of its frame
    input logic i_valid,
    input logic signed [FWD_OUT_W-1:0] i_re,
    input logic signed [FWD_OUT_W-1:0] i_im,
    input logic [ACQ_LOG_N-1:0] i_index,
    input frame_kind_e i_kind,
    // inverse FFT input, a fixed number of cycles later
    output logic o_valid,
    output logic signed [RQ_W-1:0] o_re,
    output logic signed [RQ_W-1:0] o_im,
    output logic o_sat  // a requantization of this beat saturated
);

  // SPECTRUM REQUANTIZATION
  // The replica frame uses its own fixed shift.
  logic        [          3:0] spectrum_shift;
  logic signed [     RQ_W-1:0] x_re_2;
  logic signed [     RQ_W-1:0] x_im_2;
  logic                        x_re_sat_2;
  logic                        x_im_sat_2;
  logic        [          2:1] valid_r;
  frame_kind_e                 kind_r         [1:2];
  logic        [ACQ_LOG_N-1:0] index_r        [1:2];

  assign spectrum_shift = (i_kind == FRAME_REPLICA) ? 4'(REPLICA_SHIFT) : i_spectrum_shift;

  yf_acq_requant #(
      .IN_W   (FWD_OUT_W),
      .OUT_W  (RQ_W),
      .SHIFT_W(4)
  ) u_rq_x_re (
      .i_clk  (i_clk),
      .i_value(i_re),
      .i_shift(spectrum_shift),
      .o_value(x_re_2),
      .o_sat  (x_re_sat_2)
  );

  yf_acq_requant #(
      .IN_W   (FWD_OUT_W),
      .OUT_W  (RQ_W),
      .SHIFT_W(4)
  ) u_rq_x_im (
      .i_clk  (i_clk),
      .i_value(i_im),
      .i_shift(spectrum_shift),
      .o_value(x_im_2),
      .o_sat  (x_im_sat_2)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[1], i_valid};
    end
    kind_r[1]  <= i_kind;
    kind_r[2]  <= kind_r[1];
    index_r[1] <= i_index;
    index_r[2] <= index_r[1];
  end

  // REPLICA RAM
  // The replica frame writes and block frames read in the same pipeline cycle,
  // so frames back to back never meet on the single port.
  logic              ram_write;
  logic              ram_read;
  logic [2*RQ_W-1:0] ram_rdata;

  assign ram_write = valid_r[2] && kind_r[2] == FRAME_REPLICA;
  assign ram_read  = valid_r[2] && kind_r[2] == FRAME_SEARCH;

  yf_ram_sp #(
      .DEPTH(ACQ_N),
      .WIDTH(2 * RQ_W)
  ) u_replica_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (ram_write || ram_read),
      .i_write(ram_write),
      .i_addr (index_r[2]),
      .i_wdata({x_re_2, -x_im_2}),
      .o_rdata(ram_rdata)
  );

  // PRODUCT
  // 3: operands, 4: partial products, 5: sums
  logic                   valid_3_r;
  logic                   search_3_r;
  logic                   sat_3_r;
  logic signed [RQ_W-1:0] x_re_3_r;
  logic signed [RQ_W-1:0] x_im_3_r;
  logic signed [RQ_W-1:0] r_re_3;
  logic signed [RQ_W-1:0] r_im_3;

  assign r_re_3 = ram_rdata[2*RQ_W-1:RQ_W];
  assign r_im_3 = ram_rdata[RQ_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_3_r <= 1'b0;
    end else begin
      valid_3_r <= valid_r[2];
    end
    search_3_r <= ram_read;
    sat_3_r    <= valid_r[2] && kind_r[2] != FRAME_FLUSH && (x_re_sat_2 || x_im_sat_2);
    x_re_3_r   <= x_re_2;
    x_im_3_r   <= x_im_2;
  end

  logic                     valid_4_r;
  logic                     search_4_r;
  logic                     sat_4_r;
  logic signed [PROD_W-1:0] rr_4_r;
  logic signed [PROD_W-1:0] ii_4_r;
  logic signed [PROD_W-1:0] ri_4_r;
  logic signed [PROD_W-1:0] ir_4_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_4_r <= 1'b0;
    end else begin
      valid_4_r <= valid_3_r;
    end
    search_4_r <= search_3_r;
    sat_4_r    <= sat_3_r;
    if (search_3_r) begin
      rr_4_r <= PROD_W'(x_re_3_r) * PROD_W'(r_re_3);
      ii_4_r <= PROD_W'(x_im_3_r) * PROD_W'(r_im_3);
      ri_4_r <= PROD_W'(x_re_3_r) * PROD_W'(r_im_3);
      ir_4_r <= PROD_W'(x_im_3_r) * PROD_W'(r_re_3);
    end else begin
      rr_4_r <= '0;
      ii_4_r <= '0;
      ri_4_r <= '0;
      ir_4_r <= '0;
    end
  end

  logic                     valid_5_r;
  logic                     search_5_r;
  logic                     sat_5_r;
  logic signed [PROD_W-1:0] p_re_5_r;
  logic signed [PROD_W-1:0] p_im_5_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_5_r <= 1'b0;
    end else begin
      valid_5_r <= valid_4_r;
    end
    search_5_r <= search_4_r;
    sat_5_r    <= sat_4_r;
    p_re_5_r   <= rr_4_r - ii_4_r;
    p_im_5_r   <= ri_4_r + ir_4_r;
  end

  // PRODUCT REQUANTIZATION
  logic [7:6] valid_late_r;
  logic [7:6] search_late_r;
  logic [7:6] sat_late_r;
  logic       p_re_sat;
  logic       p_im_sat;

  yf_acq_requant #(
      .IN_W   (PROD_W),
      .OUT_W  (RQ_W),
      .SHIFT_W(5)
  ) u_rq_p_re (
      .i_clk  (i_clk),
      .i_value(p_re_5_r),
      .i_shift(i_product_shift),
      .o_value(o_re),
      .o_sat  (p_re_sat)
  );

  yf_acq_requant #(
      .IN_W   (PROD_W),
      .OUT_W  (RQ_W),
      .SHIFT_W(5)
  ) u_rq_p_im (
      .i_clk  (i_clk),
      .i_value(p_im_5_r),
      .i_shift(i_product_shift),
      .o_value(o_im),
      .o_sat  (p_im_sat)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_late_r <= '0;
    end else begin
      valid_late_r <= {valid_late_r[6], valid_5_r};
    end
    search_late_r <= {search_late_r[6], search_5_r};
    sat_late_r    <= {sat_late_r[6], sat_5_r};
  end

  assign o_valid = valid_late_r[7];
  assign o_sat   = sat_late_r[7] || (search_late_r[7] && (p_re_sat || p_im_sat));

  // ASSERTIONS
`ifndef SYNTHESIS
  yf_delay_check #(
      .CYCLES(7)
  ) u_gap_free (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_cause (i_valid),
      .i_effect(o_valid)
  );
`endif

endmodule
