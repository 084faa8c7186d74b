# One DVFS sequencer with free responders that follow the port rules and owe at most two answers each.
# prove: k-induction over the sequencer's own assertions, any ordered VF table.
# plant: k-induction that the frequency in force is supported by the voltage in force, with the
# table held, carried by invariants in fv_dvfs_seq.sv that tie the codes the plant may still apply
# to the owed counts, the awaited commands and the known codes.
# Run from the repository root.
[tasks]
prove
plant

[options]
prove: mode prove
prove: depth 4
plant: mode prove
plant: depth 4

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -U SYNTHESIS -D FORMAL --top fv_dvfs_seq wk_pkg.sv wk_dvfs_seq.sv fv_dvfs_seq.sv
plant: read_slang -U SYNTHESIS -D FORMAL -D PLANT_CHECK --top fv_dvfs_seq wk_pkg.sv wk_dvfs_seq.sv fv_dvfs_seq.sv
prep -top fv_dvfs_seq

[files]
rtl/wk_pkg.sv
rtl/wk_dvfs_seq.sv
dv/formal/dvfs/fv_dvfs_seq.sv
