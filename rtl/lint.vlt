`verilator_config
// Package constants are shared by every unit; not every build uses each one.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
