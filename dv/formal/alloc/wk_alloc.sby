[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 12
bmc: mode bmc
bmc: depth 160
timeout 1800

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D FORMAL --top fv_alloc wk_pkg.sv wk_alloc_tree.sv wk_alloc_lane.sv wk_alloc.sv fv_alloc.sv
bmc: read_slang -D FORMAL -G EAGER_START=1 --top fv_alloc wk_pkg.sv wk_alloc_tree.sv wk_alloc_lane.sv wk_alloc.sv fv_alloc.sv
prep -top fv_alloc

[files]
rtl/wk_pkg.sv
rtl/wk_alloc_tree.sv
rtl/wk_alloc_lane.sv
rtl/wk_alloc.sv
dv/formal/alloc/fv_alloc.sv
