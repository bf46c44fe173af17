// AXI4-Lite slave that turns each host access into one register bus request.
module yf_host_axil
  import yf_pkg::*;
  import yf_host_pkg::*;
#(
    parameter logic [15:0] UNIT_WINDOWS = 16'h0fff  // windows that hold a unit
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    // AXI4-LITE SLAVE
    input  logic     [15:0] i_s_awaddr,
    input  logic     [ 2:0] i_s_awprot,
    input  logic            i_s_awvalid,
    output logic            o_s_awready,
    input  logic     [31:0] i_s_wdata,
    input  logic     [ 3:0] i_s_wstrb,
    input  logic            i_s_wvalid,
    output logic            o_s_wready,
    output logic     [ 1:0] o_s_bresp,
    output logic            o_s_bvalid,
    input  logic            i_s_bready,
    input  logic     [15:0] i_s_araddr,
    input  logic     [ 2:0] i_s_arprot,
    input  logic            i_s_arvalid,
    output logic            o_s_arready,
    output logic     [31:0] o_s_rdata,
    output logic     [ 1:0] o_s_rresp,
    output logic            o_s_rvalid,
    input  logic            i_s_rready,
    // REGISTER BUS
    output reg_req_t        o_reg_req  [16],
    input  logic     [31:0] i_reg_rdata[16]
);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_REQ,
    ST_DATA,
    ST_RESP
  } state_e;

  state_e        state_r;
  logic          aw_held_r;
  logic          w_held_r;
  logic          ar_held_r;
  logic   [15:0] aw_addr_r;
  logic   [31:0] w_data_r;
  logic   [ 3:0] w_strb_r;
  logic   [15:0] ar_addr_r;

  logic          start_write;
  logic          start_read;
  logic          aw_take;
  logic          w_take;
  logic          ar_take;

  logic          op_write_r;  // access in progress is a write
  logic          op_error_r;  // answered with SLVERR
  logic   [ 3:0] op_window_r;
  logic          req_wr_r;
  logic   [11:0] req_addr_r;
  logic   [31:0] req_wdata_r;
  logic   [15:0] req_sel_r;
  logic          bvalid_r;
  logic          rvalid_r;
  logic   [31:0] rdata_r;
  logic   [ 1:0] resp_r;

  // CAPTURE
  assign o_s_awready = i_rst_n && !aw_held_r;
  assign o_s_wready = i_rst_n && !w_held_r;
  assign o_s_arready = i_rst_n && !ar_held_r;

  assign aw_take = i_s_awvalid && o_s_awready;
  assign w_take = i_s_wvalid && o_s_wready;
  assign ar_take = i_s_arvalid && o_s_arready;

  // A write that is complete wins over a waiting read.
  assign start_write = state_r == ST_IDLE && aw_held_r && w_held_r;
  assign start_read = state_r == ST_IDLE && ar_held_r && !(aw_held_r && w_held_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r <= 1'b0;
      w_held_r  <= 1'b0;
      ar_held_r <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_held_r <= 1'b1;
      end else if (start_write) begin
        aw_held_r <= 1'b0;
      end
      if (w_take) begin
        w_held_r <= 1'b1;
      end else if (start_write) begin
        w_held_r <= 1'b0;
      end
      if (ar_take) begin
        ar_held_r <= 1'b1;
      end else if (start_read) begin
        ar_held_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_take) begin
      aw_addr_r <= i_s_awaddr;
    end
    if (w_take) begin
      w_data_r <= i_s_wdata;
      w_strb_r <= i_s_wstrb;
    end
    if (ar_take) begin
      ar_addr_r <= i_s_araddr;
    end
  end

  // ACCESS SEQUENCE
  // A request goes out in ST_REQ, and the addressed unit answers in ST_DATA.
  logic [15:0] start_addr;
  logic        start_mapped;
  logic        start_bad_strobe;

  assign start_addr = start_write ? aw_addr_r : ar_addr_r;
  assign start_mapped = UNIT_WINDOWS[start_addr[15:12]];
  assign start_bad_strobe = start_write && w_strb_r != 4'hf;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= ST_IDLE;
      req_sel_r   <= '0;
      bvalid_r    <= 1'b0;
      rvalid_r    <= 1'b0;
      op_write_r  <= 1'b0;
      op_error_r  <= 1'b0;
      op_window_r <= '0;
    end else begin
      req_sel_r <= '0;
      case (state_r)
        ST_IDLE: begin
          if (start_write || start_read) begin
            state_r     <= ST_REQ;
            op_write_r  <= start_write;
            op_error_r  <= !start_mapped || start_bad_strobe;
            op_window_r <= start_addr[15:12];
            req_sel_r   <= (start_mapped && !start_bad_strobe) ? 16'(1) << start_addr[15:12] : '0;
          end
        end
        ST_REQ: state_r <= ST_DATA;
        ST_DATA: begin
          state_r  <= ST_RESP;
          bvalid_r <= op_write_r;
          rvalid_r <= !op_write_r;
        end
        default: begin
          if ((bvalid_r && i_s_bready) || (rvalid_r && i_s_rready)) begin
            state_r  <= ST_IDLE;
            bvalid_r <= 1'b0;
            rvalid_r <= 1'b0;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE) begin
      req_wr_r    <= start_write;
      req_addr_r  <= {start_addr[11:2], 2'b00};
      req_wdata_r <= w_data_r;
    end
    if (state_r == ST_DATA) begin
      rdata_r <= op_error_r ? '0 : i_reg_rdata[op_window_r];
      resp_r  <= op_error_r ? AXI_SLVERR : AXI_OKAY;
    end
  end

  // REGISTER BUS
  for (genvar window = 0; window < 16; window++) begin : g_req
    assign o_reg_req[window] = '{
            req: req_sel_r[window],
            wr: req_wr_r,
            addr: req_addr_r,
            wdata: req_wdata_r
        };
  end

  // Protection bits and the byte lane of the address are not used.
  logic unused;
  assign unused = ^{i_s_awprot, i_s_arprot, start_addr[1:0]};

  // RESPONSES
  assign o_s_bvalid = i_rst_n && bvalid_r;
  assign o_s_rvalid = i_rst_n && rvalid_r;
  assign o_s_bresp = resp_r;
  assign o_s_rresp = resp_r;
  assign o_s_rdata = rdata_r;

  // ASSERTIONS
  a_b_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s_bvalid && !i_s_bready |=> o_s_bvalid && $stable(
      o_s_bresp
  ));

  a_r_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s_rvalid && !i_s_rready |=> o_s_rvalid && $stable(
      o_s_rdata
  ) && $stable(
      o_s_rresp
  ));

  a_one_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(bvalid_r && rvalid_r));

  a_one_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(req_sel_r));

  a_ready_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n |-> !o_s_awready && !o_s_wready && !o_s_arready && !o_s_bvalid && !o_s_rvalid);

endmodule
