# KALMAN ENGINE, INSTRUCTION LEVEL
# Each test runs its own program, whose package is assembled from the source
# next to it and checked against it by the generator.
KF_ISA_RTL := rtl/pkg/yf_pkg.sv rtl/common/common.f rtl/kf/yf_kf_pkg.sv
KF_ISA_UNITS := rtl/kf/yf_kf_fma.sv rtl/kf/yf_kf_div.sv rtl/kf/yf_kf_delay.sv rtl/kf/yf_kf_i2f.sv \
  rtl/kf/yf_kf_f2i.sv rtl/kf/yf_kf_misc.sv rtl/kf/yf_kf_regs.sv rtl/kf/yf_kf_output.sv rtl/kf/yf_kf_input.sv \
  rtl/kf/yf_kf_spaces.sv rtl/kf/yf_kf_engine.sv \
  rtl/sim_macros.f dv/tb/kf_isa/tb_yf_kf_engine.sv
KF_ISA_PROGRAMS := dv/tb/kf_isa/programs
KF_ISA_GEN := $(PYTHON) dv/tb/kf_isa/gen_kf_isa.py --out $$TEST_DIR

# every opcode with special operands, FMA signs and divides
TESTS                   += kf_isa_fma_ops
kf_isa_fma_ops_TOP      := tb_yf_kf_engine
kf_isa_fma_ops_FILES    := $(KF_ISA_RTL) $(KF_ISA_PROGRAMS)/fma_pkg.sv $(KF_ISA_UNITS)
kf_isa_fma_ops_ARGS     := +seed=1
kf_isa_fma_ops_GEN      := $(KF_ISA_GEN) --program $(KF_ISA_PROGRAMS)/fma.kasm --scenario operands --seed 1

# compares, selects, absolute value and conversions with special operands
TESTS                   += kf_isa_misc_ops
kf_isa_misc_ops_TOP     := tb_yf_kf_engine
kf_isa_misc_ops_FILES   := $(KF_ISA_RTL) $(KF_ISA_PROGRAMS)/misc_pkg.sv $(KF_ISA_UNITS)
kf_isa_misc_ops_ARGS    := +seed=2
kf_isa_misc_ops_GEN     := $(KF_ISA_GEN) --program $(KF_ISA_PROGRAMS)/misc.kasm --scenario operands --seed 2

# dependent chain on every thread at once, and the cost per update
TESTS                   += kf_isa_chain
kf_isa_chain_TOP        := tb_yf_kf_engine
kf_isa_chain_FILES      := $(KF_ISA_RTL) $(KF_ISA_PROGRAMS)/chain_pkg.sv $(KF_ISA_UNITS)
kf_isa_chain_ARGS       := +seed=3
kf_isa_chain_GEN        := $(KF_ISA_GEN) --program $(KF_ISA_PROGRAMS)/chain.kasm --scenario chain --seed 3

# divides of sixteen threads in one round
TESTS                   += kf_isa_divide
kf_isa_divide_TOP       := tb_yf_kf_engine
kf_isa_divide_FILES     := $(KF_ISA_RTL) $(KF_ISA_PROGRAMS)/fma_pkg.sv $(KF_ISA_UNITS)
kf_isa_divide_ARGS      := +seed=4
kf_isa_divide_GEN       := $(KF_ISA_GEN) --program $(KF_ISA_PROGRAMS)/fma.kasm --scenario divide --seed 4

# LD, ST and OUT addressing over several channels, and the diagonal capture
TESTS                   += kf_isa_memory
kf_isa_memory_TOP       := tb_yf_kf_engine
kf_isa_memory_FILES     := $(KF_ISA_RTL) $(KF_ISA_PROGRAMS)/mem_pkg.sv $(KF_ISA_UNITS)
kf_isa_memory_ARGS      := +seed=5
kf_isa_memory_GEN       := $(KF_ISA_GEN) --program $(KF_ISA_PROGRAMS)/mem.kasm --scenario memory --seed 5

# start from the bank: first item, start flag, reload filter, RESTART
TESTS                   += kf_isa_reload
kf_isa_reload_TOP       := tb_yf_kf_engine
kf_isa_reload_FILES     := $(KF_ISA_RTL) $(KF_ISA_PROGRAMS)/reload_pkg.sv $(KF_ISA_UNITS)
kf_isa_reload_ARGS      := +seed=6
kf_isa_reload_GEN       := $(KF_ISA_GEN) --program $(KF_ISA_PROGRAMS)/reload.kasm --scenario reload --seed 6

# a scalar notice between Kalman items of one generation, and with a RESTART
TESTS                   += kf_isa_scalar
kf_isa_scalar_TOP       := tb_yf_kf_engine
kf_isa_scalar_FILES     := $(KF_ISA_RTL) $(KF_ISA_PROGRAMS)/reload_pkg.sv $(KF_ISA_UNITS)
kf_isa_scalar_ARGS      := +seed=10
kf_isa_scalar_GEN       := $(KF_ISA_GEN) --program $(KF_ISA_PROGRAMS)/reload.kasm --scenario scalar --seed 10

# reload flags, RESTARTs and notices in the cycle before an acceptance, the cycle of it and the
# cycle after, for the item's channel and another
TESTS                        += kf_isa_reload_timing
kf_isa_reload_timing_TOP     := tb_yf_kf_engine
kf_isa_reload_timing_FILES   := $(KF_ISA_RTL) $(KF_ISA_PROGRAMS)/reload_pkg.sv $(KF_ISA_UNITS)
kf_isa_reload_timing_ARGS    := +seed=11
kf_isa_reload_timing_GEN     := $(KF_ISA_GEN) --program $(KF_ISA_PROGRAMS)/reload.kasm --scenario reload_timing --seed 11

# acceptance order under result and event backpressure
TESTS                   += kf_isa_order
kf_isa_order_TOP        := tb_yf_kf_engine
kf_isa_order_FILES      := $(KF_ISA_RTL) $(KF_ISA_PROGRAMS)/mem_pkg.sv $(KF_ISA_UNITS)
kf_isa_order_ARGS       := +seed=7
kf_isa_order_GEN        := $(KF_ISA_GEN) --program $(KF_ISA_PROGRAMS)/mem.kasm --scenario order --seed 7

# reset with items in flight, and an item in the first cycle after it
TESTS                   += kf_isa_reset
kf_isa_reset_TOP        := tb_yf_kf_engine
kf_isa_reset_FILES      := $(KF_ISA_RTL) $(KF_ISA_PROGRAMS)/mem_pkg.sv $(KF_ISA_UNITS)
kf_isa_reset_ARGS       := +seed=8
kf_isa_reset_GEN        := $(KF_ISA_GEN) --program $(KF_ISA_PROGRAMS)/mem.kasm --scenario reset --seed 8

# registers
TESTS                   += kf_isa_registers
kf_isa_registers_TOP    := tb_yf_kf_engine
kf_isa_registers_FILES  := $(KF_ISA_RTL) $(KF_ISA_PROGRAMS)/mem_pkg.sv $(KF_ISA_UNITS)
kf_isa_registers_ARGS   := +seed=9
kf_isa_registers_GEN    := $(KF_ISA_GEN) --program $(KF_ISA_PROGRAMS)/mem.kasm --scenario registers --seed 9
