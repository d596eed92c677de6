`verilator_config

// Package constants are shared across units, and each unit uses only some of them
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/*"

// Assertions read the asynchronous reset in their disable iff clause, which is not a flop
lint_off -rule SYNCASYNCNET
