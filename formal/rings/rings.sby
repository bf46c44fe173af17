[tasks]
prove_tiny
prove
bound_full
cover_tiny

[options]
prove_tiny: mode prove
prove_tiny: depth 2
prove: mode prove
prove: depth 2
bound_full: mode bmc
bound_full: depth 16
cover_tiny: mode cover
cover_tiny: depth 11

[engines]
prove_tiny: smtbmc bitwuzla
prove: smtbmc bitwuzla
bound_full: abc bmc3
cover_tiny: smtbmc yices

[script]
prove_tiny: read_slang -DFORMAL yf_pkg.sv yf_host_pkg.sv yf_host_rec_wr.sv yf_rings_formal.sv --top yf_rings_formal -G SIZE_MIN=6 -G SIZE_MAX=7
cover_tiny: read_slang -DFORMAL yf_pkg.sv yf_host_pkg.sv yf_host_rec_wr.sv yf_rings_formal.sv --top yf_rings_formal -G SIZE_MIN=6 -G SIZE_MAX=7
prove: read_slang -DFORMAL yf_pkg.sv yf_host_pkg.sv yf_host_rec_wr.sv yf_rings_formal.sv --top yf_rings_formal -G SIZE_MIN=8 -G SIZE_MAX=9
bound_full: read_slang -DFORMAL yf_pkg.sv yf_host_pkg.sv yf_host_rec_wr.sv yf_rings_formal.sv --top yf_rings_formal
prep -top yf_rings_formal
flatten
memory_map
opt -full
opt_clean

[files]
src/yf_pkg.sv
src/yf_host_pkg.sv
src/yf_host_rec_wr.sv
src/yf_rings_formal.sv
