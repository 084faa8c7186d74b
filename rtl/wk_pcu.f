wk_pkg.sv
models/fakeram7_128x64.sv
models/fakeram7_256x32.sv
wk_sync.sv
wk_ram_sp.sv
wk_cordic.sv
wk_log2_table.sv
wk_goertzel_mag.sv
wk_resdet_pkg.sv
wk_resdet_lane.sv
wk_sweep.sv
wk_resdet.sv
wk_regs_detect.sv
wk_timebase.sv
wk_sense_site.sv
wk_sense.sv
wk_droop_domain.sv
wk_droop.sv
wk_alloc_lane.sv
wk_alloc_tree.sv
wk_alloc.sv
wk_dvfs_seq.sv
wk_dvfs.sv
wk_regs_sense.sv
wk_regs_droop.sv
wk_regs_alloc.sv
wk_regs_dvfs.sv
wk_log.sv
wk_snapshot.sv
wk_regs_log.sv
wk_regs.sv
wk_pcu.sv
