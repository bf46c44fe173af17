# KALMAN ENGINE REGISTERS
TESTS += kf_regs_clear
kf_regs_clear_TOP := tb_kf_regs
kf_regs_clear_FILES := rtl/pkg/yf_pkg.sv rtl/kf/yf_kf_pkg.sv rtl/kf/yf_kf_regs.sv rtl/sim_macros.f dv/tb/kf_regs/tb_kf_regs.sv
kf_regs_clear_ARGS := +seed=1
