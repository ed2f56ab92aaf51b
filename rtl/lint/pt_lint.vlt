// =============================================================================
// pt_lint.vlt : lint waivers, each with its reason
// =============================================================================

`verilator_config

// The synchronizer output is the reset of every other flop by design
lint_off -rule SYNCASYNCNET -file "*/rtl/common/pt_reset_sync.sv"
