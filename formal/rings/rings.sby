[tasks]
bound_tiny
cover_tiny
bound
bound_full
prove
prove_full

[options]
bound_tiny: mode bmc
bound_tiny: depth 16
cover_tiny: mode cover
cover_tiny: depth 11
bound: mode bmc
bound: depth 16
bound_full: mode bmc
bound_full: depth 16
prove: mode prove
prove_full: mode prove

[engines]
bound_tiny: abc bmc3
cover_tiny: smtbmc yices
bound: abc bmc3
bound_full: abc bmc3
prove: abc pdr
prove_full: abc pdr

[script]
bound_tiny: read_slang -DFORMAL yf_pkg.sv yf_host_pkg.sv yf_host_rec_wr.sv yf_rings_formal.sv --top yf_rings_formal -G SIZE_MIN=6 -G SIZE_MAX=7
cover_tiny: read_slang -DFORMAL yf_pkg.sv yf_host_pkg.sv yf_host_rec_wr.sv yf_rings_formal.sv --top yf_rings_formal -G SIZE_MIN=6 -G SIZE_MAX=7
bound: read_slang -DFORMAL yf_pkg.sv yf_host_pkg.sv yf_host_rec_wr.sv yf_rings_formal.sv --top yf_rings_formal -G SIZE_MIN=8 -G SIZE_MAX=9
prove: read_slang -DFORMAL yf_pkg.sv yf_host_pkg.sv yf_host_rec_wr.sv yf_rings_formal.sv --top yf_rings_formal -G SIZE_MIN=8 -G SIZE_MAX=9
bound_full: read_slang -DFORMAL yf_pkg.sv yf_host_pkg.sv yf_host_rec_wr.sv yf_rings_formal.sv --top yf_rings_formal
prove_full: read_slang -DFORMAL yf_pkg.sv yf_host_pkg.sv yf_host_rec_wr.sv yf_rings_formal.sv --top yf_rings_formal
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
