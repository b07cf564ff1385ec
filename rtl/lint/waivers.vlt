// =============================================================================
// waivers.vlt : lint waivers for the design, each with its reason
// =============================================================================

`verilator_config

// ---------------------------------------------------------------------------
// hdo_pkg
// ---------------------------------------------------------------------------
// The packages hold every shared size, and a unit testbench reads only some.
lint_off -rule UNUSEDPARAM -file "*rtl/hdo_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/hdo_grand_pkg.sv"

// pat_ecc_t.double names the uncorrectable flag. The clash with the C++
// keyword is renamed inside Verilator's own model and is not visible.
lint_off -rule SYMRSVDWORD -file "*rtl/hdo_pkg.sv" -match "*'double'*"

// ---------------------------------------------------------------------------
// Size parameters
// ---------------------------------------------------------------------------
// Every module takes the package's sizes as parameters of the same name, so
// proofs can build it small. The parameter hides the imported constant by
// intent.
lint_off -rule VARHIDDEN -file "*" -match "*upper scope: 'NMAX'"
lint_off -rule VARHIDDEN -file "*" -match "*upper scope: 'KMAX'"
lint_off -rule VARHIDDEN -file "*" -match "*upper scope: 'WINDOW'"
lint_off -rule VARHIDDEN -file "*" -match "*upper scope: 'LANES'"
lint_off -rule VARHIDDEN -file "*" -match "*upper scope: 'PATTERNS'"

// ---------------------------------------------------------------------------
// hdo_reset_sync
// ---------------------------------------------------------------------------
// The last synchronizer stage is a clocked flop that drives the asynchronous
// clear of the block, which is the purpose of the synchronizer.
lint_off -rule SYNCASYNCNET -file "*rtl/hdo_reset_sync.sv"

// ---------------------------------------------------------------------------
// hdo_comb
// ---------------------------------------------------------------------------
// The package holds every size of the combining buffer, and a unit testbench
// reads only some.
lint_off -rule UNUSEDPARAM -file "*rtl/hdo_comb_pkg.sv"
