`verilator_config

// The package holds constants for every unit and build, and a given build uses only some of them
lint_off -rule UNUSEDPARAM -file "*/wk_pkg.sv"

// Activity counts and domain temperatures feed telemetry, which is not built in this release
lint_off -rule UNUSEDSIGNAL -file "*/wk_pcu.sv" -match "*'i_core_events'*"
lint_off -rule UNUSEDSIGNAL -file "*/wk_pcu.sv" -match "*'i_domain_temp'*"

// The specification ignores APB protection
lint_off -rule UNUSEDSIGNAL -file "*/wk_pcu.sv" -match "*'i_pprot'*"

// Calibrated-sample valid feeds the decimator, which is not built in this release
lint_off -rule UNUSEDSIGNAL -file "*/wk_pcu.sv" -match "*'cal_valid'*"

// No register reports an allocation pass in progress
lint_off -rule UNUSEDSIGNAL -file "*/wk_pcu.sv" -match "*'alloc_busy'*"

// The spectrum commit pulse goes to the Goertzel bank, which is not wired in yet
lint_off -rule UNUSEDSIGNAL -file "*/wk_pcu.sv" -match "*'spec_commit'*"

// Region blocks take the whole bus offset and write word, and each uses only the bits of its own fields
lint_off -rule UNUSEDSIGNAL -file "*/wk_regs_*.sv" -match "*'i_offset'*"
lint_off -rule UNUSEDSIGNAL -file "*/wk_regs_*.sv" -match "*'i_wdata'*"

// The index of a resonance-set entry is a site number, so the copy takes only the bits of a site
lint_off -rule UNUSEDSIGNAL -file "*/wk_regs_log.sv" -match "*'append_index'*"
