# Droop bound and LDO bypass at 2 sites and 4 cores, with the site settings held and four gains,
# and a free predicted request per domain.
# prove: k-induction over the throttle and stretch bounds, the stretch as the level-2 term ORed
# with the prediction, the bypass checks in fv_droop_bound.sv and the units' own assertions.
# Depth 7 is the least at which the induction closes.
# cover: a regulating core is bypassed by a crossing at the last edge of the bound. This first
# happens at step 8, past the prove task's base case, so a fault in the bypass shows there only
# as a failed induction step.
# Run from the repository root.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 7
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -U SYNTHESIS --top fv_droop_bound wk_pkg.sv wk_sense_site.sv wk_sense.sv wk_droop_domain.sv wk_droop.sv fv_droop_bound.sv
prep -top fv_droop_bound
prove: chformal -cover -remove

[files]
rtl/wk_pkg.sv
rtl/wk_sense_site.sv
rtl/wk_sense.sv
rtl/wk_droop_domain.sv
rtl/wk_droop.sv
dv/formal/droop/fv_droop_bound.sv
