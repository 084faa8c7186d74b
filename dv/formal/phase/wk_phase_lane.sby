# One phase lane of 2 bins, with every input free at every edge: samples, flags, enables, faults,
# loop settings, width, the multiplier's slot and its product.
# prove: k-induction over the request and error checks in fv_phase_checks.sv and the lane's own
# assertions. Depth 6 is the least at which the induction closes, because the lane's check of a
# single seed in flight needs its multiplier pipeline flushed; the checks of fv_phase_checks.sv
# alone close at depth 3.
# cover: a request, an error near each end of its range, and an error of -2**15.
# Run from the repository root.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -U SYNTHESIS --top fv_phase_lane wk_pkg.sv wk_phase_pkg.sv wk_phase_table.sv wk_phase_lane.sv fv_phase_checks.sv fv_phase_lane.sv
prep -top fv_phase_lane

[files]
rtl/wk_pkg.sv
rtl/wk_phase_pkg.sv
rtl/wk_phase_table.sv
rtl/wk_phase_lane.sv
dv/formal/phase/fv_phase_checks.sv
dv/formal/phase/fv_phase_lane.sv
