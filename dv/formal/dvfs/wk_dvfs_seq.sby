# One DVFS sequencer with free responders that follow the port rules and owe at most two answers each.
# prove: k-induction over the sequencer's own assertions, any ordered VF table and any held VID.
# plant: k-induction that the frequency in force is supported by the voltage in force, with the
# table held, carried by invariants in fv_dvfs_seq.sv that tie the codes the plant may still apply
# to the owed counts, the awaited commands and the known codes.
# ldo: k-induction with two LDO lanes of the domain and their regulate registers, whose lowest held
# value is the sequencer's held VID, over the lanes' and sequencer's own assertions and the held VID
# and bypass rules in fv_dvfs_seq.sv, every LDO setting free at every edge.
# Run from the repository root.
[tasks]
prove
plant
ldo

[options]
prove: mode prove
prove: depth 4
plant: mode prove
plant: depth 4
ldo: mode prove
ldo: depth 4

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -U SYNTHESIS -D FORMAL --top fv_dvfs_seq wk_pkg.sv wk_ldo_pkg.sv wk_dvfs_seq.sv fv_dvfs_seq.sv
plant: read_slang -U SYNTHESIS -D FORMAL -D PLANT_CHECK --top fv_dvfs_seq wk_pkg.sv wk_ldo_pkg.sv wk_dvfs_seq.sv fv_dvfs_seq.sv
ldo: read_slang -U SYNTHESIS -D FORMAL -D LDO_LANES --top fv_dvfs_seq wk_pkg.sv wk_ldo_pkg.sv wk_dvfs_seq.sv wk_ldo_lane.sv fv_dvfs_seq.sv
prep -top fv_dvfs_seq

[files]
rtl/wk_pkg.sv
rtl/wk_ldo_pkg.sv
rtl/wk_dvfs_seq.sv
rtl/wk_ldo_lane.sv
dv/formal/dvfs/fv_dvfs_seq.sv
