rtl/pkg/yf_pkg.sv
-f rtl/common/common.f
rtl/loop/yf_loop_tables_pkg.sv
rtl/loop/yf_loop_pkg.sv
rtl/loop/yf_loop_norm.sv
rtl/loop/yf_loop_cordic.sv
rtl/loop/yf_loop_div.sv
rtl/loop/yf_loop_gain.sv
rtl/loop/yf_loop_filter.sv
rtl/loop/yf_loop_cn0.sv
rtl/loop/yf_loop_false.sv
rtl/loop/yf_loop_lock.sv
rtl/loop/yf_loop_regs.sv
rtl/loop/yf_loop_disc.sv
rtl/loop/yf_loop_prm_ram.sv
rtl/loop/yf_loop_unit.sv
