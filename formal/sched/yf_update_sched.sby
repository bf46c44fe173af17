[tasks]
bound

[options]
bound: mode bmc
bound: depth 16

[engines]
abc bmc3

[script]
read_slang -DFORMAL -DSYNTHESIS yf_pkg.sv yf_ram_pkg.sv yf_ram_1r1w.sv yf_fifo.sv yf_update_sched.sv yf_update_sched_formal.sv --top yf_update_sched_formal -G NUM_CHANNELS=2 -G ACCEPT=3
prep -top yf_update_sched_formal
flatten
memory_map
opt -full
opt_clean

[files]
src/yf_pkg.sv
src/yf_ram_pkg.sv
src/yf_ram_1r1w.sv
src/yf_fifo.sv
src/yf_update_sched.sv
src/yf_update_sched_formal.sv
