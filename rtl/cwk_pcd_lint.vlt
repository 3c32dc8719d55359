`verilator_config
// ============================================================================
// cwk_pcd_lint.vlt : lint waivers of the precoder
// ============================================================================

// The second stage of the reset synchronizer samples the first, which is
// cleared asynchronously; that is the purpose of the cell.
lint_off -rule SYNCASYNCNET -file "*cwk_reset_sync.sv"

// The package gives the word offset width of both RAM layouts. Feedback RAM
// addresses are formed as tone times stride plus word, so its width is unused.
lint_off -rule UNUSEDPARAM -file "*cwk_pcd_pkg.sv" -match "*FB_WORD_W*"

// Bound checkers take whole records from the unit they watch and read only
// the fields their properties need.
lint_off -rule UNUSEDSIGNAL -file "*rtl/chk/*_chk.sv"
