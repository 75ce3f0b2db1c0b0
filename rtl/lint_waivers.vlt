`verilator_config
// Package constants and helpers serve every unit and both builds, so one build leaves some unused
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
// The assertion macros disable on the asynchronous reset, which is sampled only by simulation checks
lint_off -rule SYNCASYNCNET
