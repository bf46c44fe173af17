[tasks]
bound bound_top prove
service bound_top prove
order bound_top prove
bound_cover bound_top
filter filter_top prove
filter_cover filter_top

[options]
prove: mode prove
bound_cover: mode cover
bound_cover: depth 12
filter_cover: mode cover
filter_cover: depth 14

[engines]
# The engine always passes -l, and a second one turns the anytime schedule off again. That
# schedule sets a property aside after a time limit and comes back to it later, so the run time
# followed the load. Without it, the order task took half the CPU time.
prove: abc pdr -l
bound_cover: smtbmc yices
filter_cover: smtbmc yices

[script]
bound: read_slang -DFORMAL -DSYNTHESIS yf_pkg.sv yf_ram_pkg.sv yf_ram_1r1w.sv fakeregfile_64x64.sv yf_fifo.sv yf_update_sched.sv yf_update_sched_formal.sv --top yf_update_sched_formal -G NUM_CHANNELS=2 -G ACCEPT=3 -G CHECK_ORDER=0
service: read_slang -DFORMAL -DSYNTHESIS yf_pkg.sv yf_ram_pkg.sv yf_ram_1r1w.sv fakeregfile_64x64.sv yf_fifo.sv yf_update_sched.sv yf_update_sched_formal.sv --top yf_update_sched_formal -G NUM_CHANNELS=2 -G PACED=0 -G CHECK_ORDER=0
order: read_slang -DFORMAL -DSYNTHESIS yf_pkg.sv yf_ram_pkg.sv yf_ram_1r1w.sv fakeregfile_64x64.sv yf_fifo.sv yf_update_sched.sv yf_update_sched_formal.sv --top yf_update_sched_formal -G NUM_CHANNELS=2 -G ACCEPT=3 -G CHECK_WAITS=0
bound_cover: read_slang -DFORMAL -DSYNTHESIS yf_pkg.sv yf_ram_pkg.sv yf_ram_1r1w.sv fakeregfile_64x64.sv yf_fifo.sv yf_update_sched.sv yf_update_sched_formal.sv --top yf_update_sched_formal -G NUM_CHANNELS=2 -G ACCEPT=3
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
