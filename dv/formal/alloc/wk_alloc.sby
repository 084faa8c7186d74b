# Allocator budget sum at two cores, from the start of every pass.
# prove: k-induction over the allocator's own assertions and the pass invariants
# bound in from fv_alloc_invariants.sv, which together carry the budget sum.
# cover: a pass runs to its end with a boost admitted, so the proof is not vacuous.
# Run from the repository root.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 160
cover: vcd_sim on
timeout 1800

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D FORMAL -G FV_CORES=2 --top fv_alloc wk_pkg.sv wk_alloc_tree.sv wk_alloc_lane.sv wk_alloc.sv fv_alloc_invariants.sv fv_alloc.sv
cover: read_slang -D FORMAL -G FV_CORES=2 -G EAGER_START=1 --top fv_alloc wk_pkg.sv wk_alloc_tree.sv wk_alloc_lane.sv wk_alloc.sv fv_alloc_invariants.sv fv_alloc.sv
prep -top fv_alloc

[files]
rtl/wk_pkg.sv
rtl/wk_alloc_tree.sv
rtl/wk_alloc_lane.sv
rtl/wk_alloc.sv
dv/formal/alloc/fv_alloc_invariants.sv
dv/formal/alloc/fv_alloc.sv
