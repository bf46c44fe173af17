[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top yf_dump_queue_check yf_pkg.sv yf_ram_pkg.sv yf_ram_1r1w.sv yf_fifo.sv yf_dump_collect.sv yf_dump_queue_check.sv
prep -top yf_dump_queue_check

[files]
../../rtl/pkg/yf_pkg.sv
../../rtl/corr/yf_dump_collect.sv
yf_dump_queue_check.sv
stripped/yf_ram_pkg.sv
stripped/yf_ram_1r1w.sv
stripped/yf_fifo.sv
