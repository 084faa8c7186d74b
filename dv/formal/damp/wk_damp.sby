# wk_damp at its smallest build (4 cores, 1 site) under any currents, flags,
# masks and settings, resets included.
# prove: k-induction that no bucket exceeds its depth, the check bound into
# every wk_damp_bucket from fv_damp_depth.sv.
# cover: a bucket of every core reaches a nonzero depth while enabled.
# Run from the repository root.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top fv_damp wk_pkg.sv wk_damp_pkg.sv wk_lfsr.sv wk_damp_bucket.sv wk_damp.sv fv_damp_depth.sv fv_damp.sv
prep -top fv_damp

[files]
rtl/wk_pkg.sv
rtl/wk_damp_pkg.sv
rtl/wk_lfsr.sv
rtl/wk_damp_bucket.sv
rtl/wk_damp.sv
dv/formal/damp/fv_damp_depth.sv
dv/formal/damp/fv_damp.sv
