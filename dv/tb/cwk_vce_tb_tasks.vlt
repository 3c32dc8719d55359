`verilator_config
// ============================================================================
// cwk_vce_tb_tasks.vlt : waivers of the out-of-line test tasks
// ============================================================================

// Test tasks are kept out of line so that each becomes a C++ function of its
// own, which the C++ build can split and compile in parallel. They read and
// write the test module's state, which Verilator reports as impure. That
// state is read by other processes only through wait and event controls,
// which Verilator evaluates again after every resume of the test process.
lint_off -rule IMPURE -file "*dv/tb/cwk_vce_tb_tests*"

// The RAM models clear their access counts with a blocking write from a task
// that an out-of-line test task calls, while a clocked process counts with
// nonblocking writes. The clear happens between clock edges.
lint_off -rule BLKANDNBLK -file "*dv/tb/cwk_vce_tb_ram.sv" -match "*_count*"
