`verilator_config
// ============================================================================
// cwk_pcd_tb_tasks.vlt : waivers of the out-of-line test tasks
// ============================================================================

// Test tasks are kept out of line so that each becomes a C++ function of its
// own, which the C++ build can split and compile in parallel. They read and
// write the test module's state, which Verilator reports as impure. Every
// run of the test list in this simulator gives the same results as with the
// tasks in line.
lint_off -rule IMPURE -file "*dv/pcd/tb/cwk_pcd_tb_tests*"

// The RAM models clear their access counts with a blocking write from a task
// that an out-of-line test task calls, while a clocked process counts with
// nonblocking writes. The clear happens between clock edges.
lint_off -rule BLKANDNBLK -file "*dv/common/cwk_tb_ram.sv" -match "*_count*"
