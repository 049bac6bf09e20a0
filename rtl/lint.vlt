`verilator_config
// Package constants are shared by every unit; not every build uses each one.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
// The write launch edge only selects between macro mappings; the behavioural RAM has no macro port.
lint_off -rule UNUSEDPARAM -file "*rtl/common/kd_ram_1r1w.sv" -match "*WRITE_ON_FALL*"
