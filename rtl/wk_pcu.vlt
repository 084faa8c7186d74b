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

// Stray responses are counted inside the sequencers, and the event log that takes this pulse is not built
lint_off -rule UNUSEDSIGNAL -file "*/wk_pcu.sv" -match "*'stray_event'*"
