[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --blackboxed-module yf_fifo --blackboxed-module yf_ram_1r1w yf_pkg.sv yf_ram_pkg.sv yf_integ_pkg.sv yf_context_pkg.sv yf_fifo.sv yf_ram_1r1w.sv yf_context_shadow.sv yf_context_store.sv yf_context_store_formal.sv --top yf_context_store_formal
hierarchy -top yf_context_store_formal
cutpoint -blackbox
prep -top yf_context_store_formal

[files]
../../rtl/pkg/yf_pkg.sv
../../rtl/common/yf_ram_pkg.sv
../../rtl/common/yf_fifo.sv
../../rtl/common/yf_ram_1r1w.sv
../../rtl/integ/yf_integ_pkg.sv
../../rtl/context/yf_context_pkg.sv
../../rtl/context/yf_context_shadow.sv
../../rtl/context/yf_context_store.sv
yf_context_store_formal.sv
