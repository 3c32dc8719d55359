`verilator_config
// ============================================================================
// lint.vlt : lint waivers of the counter unit test
// ============================================================================

// The unit uses only some of the shared package constants.
lint_off -rule UNUSEDPARAM -file "*/cwk_vce_pkg.sv"

// The slot field abort is no C++ name in the generated model.
lint_off -rule SYMRSVDWORD -file "*/cwk_vce_pkg.sv"

// The clock starts low at its declaration and the clock process toggles it.
lint_off -rule PROCASSINIT -file "*tb_counters.sv" -match "*'clk'*"
