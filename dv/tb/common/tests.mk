COMMON_FILES := rtl/common/common.f rtl/sim_macros.f

# FIFO
TESTS           += fifo_flop
fifo_flop_TOP   := tb_yf_fifo
fifo_flop_FILES := $(COMMON_FILES) dv/tb/common/tb_yf_fifo.sv
fifo_flop_ARGS  := -GDEPTH=8 -GWIDTH=16 +seed=1

TESTS          += fifo_odd
fifo_odd_TOP   := tb_yf_fifo
fifo_odd_FILES := $(COMMON_FILES) dv/tb/common/tb_yf_fifo.sv
fifo_odd_ARGS  := -GDEPTH=5 -GWIDTH=8 +seed=2

TESTS          += fifo_one
fifo_one_TOP   := tb_yf_fifo
fifo_one_FILES := $(COMMON_FILES) dv/tb/common/tb_yf_fifo.sv
fifo_one_ARGS  := -GDEPTH=1 -GWIDTH=4 +seed=3

TESTS          += fifo_ram
fifo_ram_TOP   := tb_yf_fifo
fifo_ram_FILES := $(COMMON_FILES) dv/tb/common/tb_yf_fifo.sv
fifo_ram_ARGS  := -GDEPTH=200 -GWIDTH=40 +seed=4

TESTS           += fifo_wide
fifo_wide_TOP   := tb_yf_fifo
fifo_wide_FILES := $(COMMON_FILES) dv/tb/common/tb_yf_fifo.sv
fifo_wide_ARGS  := -GDEPTH=8 -GWIDTH=520 +seed=5

# SINGLE-PORT RAM
TESTS             += ram_sp_flop
ram_sp_flop_TOP   := tb_yf_ram_sp
ram_sp_flop_FILES := $(COMMON_FILES) dv/tb/common/tb_yf_ram_sp.sv
ram_sp_flop_ARGS  := -GDEPTH=48 -GWIDTH=24 +seed=1

TESTS             += ram_sp_rows
ram_sp_rows_TOP   := tb_yf_ram_sp
ram_sp_rows_FILES := $(COMMON_FILES) dv/tb/common/tb_yf_ram_sp.sv
ram_sp_rows_ARGS  := -GDEPTH=600 -GWIDTH=40 +seed=2

TESTS                += ram_sp_columns
ram_sp_columns_TOP   := tb_yf_ram_sp
ram_sp_columns_FILES := $(COMMON_FILES) dv/tb/common/tb_yf_ram_sp.sv
ram_sp_columns_ARGS  := -GDEPTH=256 -GWIDTH=70 +seed=3

TESTS             += ram_sp_deep
ram_sp_deep_TOP   := tb_yf_ram_sp
ram_sp_deep_FILES := $(COMMON_FILES) dv/tb/common/tb_yf_ram_sp.sv
ram_sp_deep_ARGS  := -GDEPTH=2048 -GWIDTH=39 +seed=4

# ONE-READ ONE-WRITE RAM
TESTS               += ram_1r1w_flop
ram_1r1w_flop_TOP   := tb_yf_ram_1r1w
ram_1r1w_flop_FILES := $(COMMON_FILES) dv/tb/common/tb_yf_ram_1r1w.sv
ram_1r1w_flop_ARGS  := -GDEPTH=24 -GWIDTH=32 +seed=1

TESTS               += ram_1r1w_rows
ram_1r1w_rows_TOP   := tb_yf_ram_1r1w
ram_1r1w_rows_FILES := $(COMMON_FILES) dv/tb/common/tb_yf_ram_1r1w.sv
ram_1r1w_rows_ARGS  := -GDEPTH=200 -GWIDTH=70 +seed=2

TESTS                  += ram_1r1w_columns
ram_1r1w_columns_TOP   := tb_yf_ram_1r1w
ram_1r1w_columns_FILES := $(COMMON_FILES) dv/tb/common/tb_yf_ram_1r1w.sv
ram_1r1w_columns_ARGS  := -GDEPTH=64 -GWIDTH=100 +seed=3

# SYNCHRONIZER AND CLOCK GATE
TESTS           += sync_gate
sync_gate_TOP   := tb_yf_sync_gate
sync_gate_FILES := $(COMMON_FILES) dv/tb/common/tb_yf_sync_gate.sv
sync_gate_ARGS  := +seed=1
