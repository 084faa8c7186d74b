# The sharing coordinator at two sockets, with free reports, answers, sent strobes,
# period strobes, enables and resets after the first two cycles. The settings are at
# their reset values after a reset edge, as the register block's are, and change only
# while the coordinator is stopped in the cycle before and the cycle of the change, with
# P at least 2F. Reports carry the coordinator's F, socket 0 reports only on the
# loopback, one report comes a cycle, and a report holds at most its socket's C except
# in START, as the members and the link guarantee.
# prove: k-induction over the coordinator's own assertions and the wrapper's checks that
# the sum of C stays within P outside the start quiet time while the coordinator runs
# and that a grant never exceeds its socket's C. The times are not shortened, because
# no check rests on a timer.
# No cover task: every raise comes after the start quiet time of 264,000 cycles, which a
# bounded run cannot reach. The simulation run of the same checks (tb_share_coord) counts
# raises, answers, reclaims and fills instead.
# Run from the repository root.
[tasks]
prove

[options]
prove: mode prove
prove: depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -U SYNTHESIS --top fv_share_coord wk_pkg.sv wk_share_pkg.sv wk_alloc_tree.sv wk_share_fill.sv wk_share_coord.sv fv_share_coord.sv
prep -top fv_share_coord

[files]
rtl/wk_pkg.sv
rtl/wk_share_pkg.sv
rtl/wk_alloc_tree.sv
rtl/wk_share_fill.sv
rtl/wk_share_coord.sv
dv/formal/share/fv_share_coord.sv
