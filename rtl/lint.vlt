`verilator_config
// Package constants serve every unit and build, so each unit uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/pfh_pkg.sv"
// The tracker accounts store blocks by count, so only checkers read the handed-back handle
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/pfh_store_ctl_if.sv" -match "*handback_handle*"
