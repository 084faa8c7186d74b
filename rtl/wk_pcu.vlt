`verilator_config

// The package holds constants for every unit and build, and a given build uses only some of them
lint_off -rule UNUSEDPARAM -file "*/wk_pkg.sv"

// The phase package also holds the register offsets and reset values, which only the register block reads
lint_off -rule UNUSEDPARAM -file "*/wk_phase_pkg.sv"

// The sharing package holds the register offsets, widths and frame constants of every sharing unit and of the register block
lint_off -rule UNUSEDPARAM -file "*/wk_share_pkg.sv"

// The droop unit applies the droop level of the LDO settings, and each lane reads the rest
lint_off -rule UNUSEDSIGNAL -file "*/wk_ldo_lane.sv" -match "*'i_cfg'*"

// The specification ignores APB protection
lint_off -rule UNUSEDSIGNAL -file "*/wk_pcu.sv" -match "*'i_pprot'*"

// The sense unit repeats the last valid sample on the spectrum path itself, so the decimator takes every cycle
lint_off -rule UNUSEDSIGNAL -file "*/wk_pcu.sv" -match "*'cal_valid'*"

// No register reports an allocation pass in progress
lint_off -rule UNUSEDSIGNAL -file "*/wk_pcu.sv" -match "*'alloc_busy'*"

// Region blocks take the whole bus offset and write word, and each uses only the bits of its own fields
lint_off -rule UNUSEDSIGNAL -file "*/wk_regs_*.sv" -match "*'i_offset'*"
lint_off -rule UNUSEDSIGNAL -file "*/wk_regs_*.sv" -match "*'i_wdata'*"

// The index of a resonance-set entry is a site number, so the copy takes only the bits of a site
lint_off -rule UNUSEDSIGNAL -file "*/wk_regs_log.sv" -match "*'append_index'*"

// The allocator starts a fixed cycle after the strobe and takes the budget the capping unit registered
// in the period before, so it needs no completion pulse
lint_off -rule UNUSEDSIGNAL -file "*/wk_pcu.sv" -match "*'cap_done'*"

// The member takes grants that the receiver or the loopback has already addressed to it
lint_off -rule UNUSEDSIGNAL -file "*/wk_share_member.sv" -match "*'i_grant'*"

// The coordinator uses its own F, P and times, and the weight of each socket comes in its reports
lint_off -rule UNUSEDSIGNAL -file "*/wk_share_coord.sv" -match "*'i_cfg'*"

// Each table operation reads only the fields of the selected entry that it needs
lint_off -rule UNUSEDSIGNAL -file "*/wk_share_coord.sv" -match "*'sel_entry'*"

// The fill sums the whole tree and needs none of its taps
lint_off -rule UNUSEDSIGNAL -file "*/wk_share_fill.sv" -match "*'tree_tap'*"

// The detection reference of the testbench reads the bin results at the detection unit's inputs
public_flat_rd -module "wk_resdet" -var "i_res_valid"
public_flat_rd -module "wk_resdet" -var "i_res_bin"
public_flat_rd -module "wk_resdet" -var "i_res"
public_flat_rd -module "wk_resdet" -var "i_wide_valid"
public_flat_rd -module "wk_resdet" -var "i_wide_power"
public_flat_rd -module "wk_resdet" -var "i_wide_ok"
public_flat_rd -module "wk_resdet" -var "i_wide_tag"
public_flat_rd -module "wk_resdet" -var "i_site_fault"
public_flat_rd -module "wk_resdet" -var "i_boundary"

// The testbench feeds socket 0's member reference from the coordinator's issue and event ports
public_flat_rd -module "wk_share_coord" -var "o_grant_valid"
public_flat_rd -module "wk_share_coord" -var "o_grant"
public_flat_rd -module "wk_share_coord" -var "o_left"
public_flat_rd -module "wk_share_coord" -var "o_reclaimed"
public_flat_rd -module "wk_share_coord" -var "o_mismatch"

// The testbench finds the damping unit and the event log through one of their signals
public_flat_rd -module "wk_damp" -var "o_damp_pulse"
public_flat_rd -module "wk_regs_log" -var "o_read_wait"
