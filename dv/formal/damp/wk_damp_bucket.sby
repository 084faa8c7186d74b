# One core's token buckets under any current, any depths and rates, and any
# change of set, fed as wk_damp feeds them. k-induction over the bucket's own
# assertion that no bucket exceeds its depth. Run from the repository root.
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -D FORMAL --top fv_damp_bucket wk_pkg.sv wk_damp_pkg.sv wk_damp_bucket.sv fv_damp_bucket.sv
prep -top fv_damp_bucket

[files]
rtl/wk_pkg.sv
rtl/wk_damp_pkg.sv
rtl/wk_damp_bucket.sv
dv/formal/damp/fv_damp_bucket.sv
