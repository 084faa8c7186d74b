wk_pkg.sv
wk_resdet_pkg.sv
wk_telem_pkg.sv
wk_cap_pkg.sv
wk_damp_pkg.sv
wk_ldo_pkg.sv
wk_phase_pkg.sv
wk_share_pkg.sv
models/fakeram7_128x64.sv
models/fakeram7_256x32.sv
wk_sync.sv
wk_ram_sp.sv
wk_cordic.sv
wk_log2_table.sv
wk_goertzel_mag.sv
wk_timebase.sv
wk_sense_site.sv
wk_sense.sv
wk_droop_domain.sv
wk_droop.sv
wk_decim_coef.sv
wk_decim_lane.sv
wk_decim.sv
wk_hann_table.sv
wk_goertzel_pipe.sv
wk_goertzel_site.sv
wk_goertzel.sv
wk_resdet_lane.sv
wk_sweep.sv
wk_resdet.sv
wk_avg_coef.sv
wk_telem_mul.sv
wk_telem_period.sv
wk_telem.sv
wk_cap_pi.sv
wk_cap.sv
wk_lfsr.sv
wk_damp_bucket.sv
wk_damp.sv
wk_alloc_lane.sv
wk_alloc_tree.sv
wk_alloc.sv
wk_dvfs_seq.sv
wk_dvfs.sv
wk_ldo_lane.sv
wk_ldo.sv
wk_phase_table.sv
wk_phase_recip.sv
wk_phase_lane.sv
wk_phase.sv
wk_share_rx.sv
wk_share_tx.sv
wk_share_member.sv
wk_share_fill.sv
wk_share_coord.sv
wk_share.sv
wk_regs_sense.sv
wk_regs_droop.sv
wk_regs_spectrum.sv
wk_regs_detect.sv
wk_regs_damp.sv
wk_regs_telem.sv
wk_regs_cap.sv
wk_regs_alloc.sv
wk_regs_dvfs.sv
wk_log.sv
wk_snapshot.sv
wk_regs_ldo.sv
wk_regs_phase.sv
wk_regs_log.sv
wk_regs_share.sv
wk_regs.sv
wk_pcu.sv
