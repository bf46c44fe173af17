[tasks]
bound bmc bound_top
bound_cover bound_top
filter filter_top bmc
filter_cover filter_top

[options]
bmc: mode bmc
bound_cover: mode cover
filter_cover: mode cover
bound: depth 16
bound_cover: depth 12
filter_top: depth 14

[engines]
bmc: abc bmc3
bound_cover: smtbmc yices
filter_cover: smtbmc yices

[script]
bound_top: read_slang -DFORMAL -DSYNTHESIS yf_pkg.sv yf_ram_pkg.sv yf_ram_1r1w.sv fakeregfile_64x64.sv yf_fifo.sv yf_update_sched.sv yf_update_sched_formal.sv --top yf_update_sched_formal -G NUM_CHANNELS=2 -G ACCEPT=3
bound_top: prep -top yf_update_sched_formal
filter_top: read_slang -DFORMAL -DSYNTHESIS yf_pkg.sv yf_ram_pkg.sv yf_ram_1r1w.sv fakeregfile_64x64.sv yf_fifo.sv yf_update_sched.sv yf_sched_filter_formal.sv --top yf_sched_filter_formal -G NUM_CHANNELS=2 -G ENGINE_THREADS=2
filter_top: prep -top yf_sched_filter_formal
flatten
memory_map
opt -full
opt_clean

[files]
src/yf_pkg.sv
src/yf_ram_pkg.sv
src/yf_ram_1r1w.sv
src/fakeregfile_64x64.sv
src/yf_fifo.sv
src/yf_update_sched.sv
src/yf_update_sched_formal.sv
src/yf_sched_filter_formal.sv
