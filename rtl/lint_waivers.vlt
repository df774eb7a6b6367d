`verilator_config

// FY_ASSERT disables on the reset, which Verilator counts as a synchronous use of every reset net
lint_off -rule SYNCASYNCNET

// Package constants serve several units, and each unit uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/common/fy_pkg.sv"

// Decode functions take the whole burst address and use only some of its bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/fy_pkg.sv" -match "*function variable*"
