rtl/pkg/yf_pkg.sv
-f rtl/common/common.f
rtl/host/yf_host_pkg.sv
rtl/host/yf_host_axil.sv
rtl/host/yf_host_regs.sv
rtl/host/yf_host_fetch.sv
rtl/host/yf_host_decoder.sv
rtl/host/yf_host_ev_merge.sv
rtl/host/yf_host_rec_arb.sv
rtl/host/yf_host_rec_wr.sv
rtl/host/yf_host_if.sv
