`verilator_config
// ============================================================================
// cwk_pcd_tb_tasks.vlt : waivers of the out-of-line test tasks
// ============================================================================

// Test tasks are kept out of line so that each becomes a C++ function of its
// own, which the C++ build can split and compile in parallel. They read and
// write the test module's state, which Verilator reports as impure. That
// state is read by other processes only through wait and event controls,
// which Verilator evaluates again after every resume of the test process.
lint_off -rule IMPURE -file "*dv/pcd/tb/cwk_pcd_tb_tests*"
