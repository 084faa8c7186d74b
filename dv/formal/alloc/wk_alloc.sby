[tasks]
prove
bmc
narrow

[options]
prove: mode prove
prove: depth 12
bmc: mode bmc
bmc: depth 160
narrow: mode bmc
narrow: depth 160

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D FORMAL --top fv_alloc wk_pkg.sv wk_alloc_tree.sv wk_alloc_lane.sv wk_alloc.sv fv_alloc.sv
bmc: read_slang -D FORMAL --top fv_alloc wk_pkg.sv wk_alloc_tree.sv wk_alloc_lane.sv wk_alloc.sv fv_alloc.sv
narrow: read_slang -D FORMAL -G POWER_BITS=8 -G WEIGHT_BITS=3 -G BUDGET_BITS=11 --top fv_alloc wk_pkg.sv wk_alloc_tree.sv wk_alloc_lane.sv wk_alloc.sv fv_alloc.sv
prep -top fv_alloc

[files]
rtl/wk_pkg.sv
rtl/wk_alloc_tree.sv
rtl/wk_alloc_lane.sv
rtl/wk_alloc.sv
dv/formal/alloc/fv_alloc.sv
