// =============================================================================
// waivers.vlt : lint waivers for the testbenches, each with its reason
// =============================================================================

`verilator_config

// Testbench processes keep model state in blocking assignments, because they
// are never synthesized and the order inside the process is the intent.
lint_off -rule BLKSEQ -file "*dv/*"

// Testbench variables start from their declared value before any process runs.
lint_off -rule PROCASSINIT -file "*dv/*"

// The testbench reset drives the asynchronous reset of the design and is also
// sampled by testbench processes on the clock.
lint_off -rule SYNCASYNCNET -file "*dv/*" -match "*'tb_*.rst_n'"

// The register testbench preloads counters by force and release just before a
// wrap. The design build is linted without this waiver.
lint_off -rule MULTIDRIVEN -file "*rtl/hdo_ctrl_regs.sv" -match "*count'*"

// The combining buffer's control testbench preloads counters the same way.
lint_off -rule MULTIDRIVEN -file "*rtl/hdo_comb_ctrl_regs.sv" -match "*count'*"
