// ============================================================================
// lint.vlt : feedback unit testbench lint waivers
// ============================================================================
`verilator_config
// the unit uses only some of the shared package constants
lint_off -rule UNUSEDPARAM -file "*/cwk_pcd_pkg.sv"
// the testbench drives the reset from its own processes
lint_off -rule SYNCASYNCNET -file "*/cwk_pcd_feedback_tb.sv"
// the top module is named tb for the simulator's command line
lint_off -rule DECLFILENAME -file "*/cwk_pcd_feedback_tb.sv"
// the monitor updates the scoreboard in place at the clock edge
lint_off -rule BLKSEQ -file "*/cwk_pcd_feedback_tb.sv"
// the reference reads fields of whole words and works in integers
lint_off -rule UNUSEDSIGNAL -file "*/fb_ref_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/cwk_pcd_feedback_tb.sv"
