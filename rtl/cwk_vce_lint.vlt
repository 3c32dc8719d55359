`verilator_config
// ============================================================================
// cwk_vce_lint.vlt : lint waivers of the design
// ============================================================================

// The slot marker field is a record member, and Verilator renames it in the
// C++ it generates.
lint_off -rule SYMRSVDWORD -file "*cwk_vce_pkg.sv" -match "*'abort'*"

// The second stage of the reset synchronizer samples the first, which is
// cleared asynchronously; that is the purpose of the cell.
lint_off -rule SYNCASYNCNET -file "*cwk_reset_sync.sv"

// Bound checkers take whole records from the unit they watch and read only
// the fields their properties need.
lint_off -rule UNUSEDSIGNAL -file "*rtl/chk/*_chk.sv"
