# ============================================================================
# synth_sta.tcl : OpenSTA cross-check of the synthesized netlist
# ============================================================================
# The make include passes the top, netlist, constraints and output folder as
# SYN_STA_* variables. Clocks are ideal and wires carry no parasitics.

set top      $env(SYN_STA_TOP)
set netlist  $env(SYN_STA_NETLIST)
set sdc_file $env(SYN_STA_SDC)
set out_dir  $env(SYN_STA_OUT)

foreach lib_file [concat $env(SYN_LIB_FILES) $env(SYN_MACRO_LIBS)] {
  read_liberty $lib_file
}
read_verilog $netlist
link_design $top
read_sdc $sdc_file

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
set failing [llength [find_timing_paths -path_delay max -group_path_count 1000000 -slack_max 0]]
set register_slack [get_property [lindex [find_timing_paths -path_delay max \
  -to [all_registers -data_pins]] 0] slack]

report_checks -path_delay max -group_path_count 40 -format end > $out_dir/sta.rpt
report_checks -path_delay max -fields {fanout cap slew} >> $out_dir/sta.rpt

set channel [open $out_dir/sta_summary.txt w]
puts $channel [format "%-22s wns %9.1f ps, worst at a register %9.1f ps, tns %11.1f ps, %d failing endpoints" \
  $top [worst_slack -max] $register_slack [total_negative_slack -max] $failing]
close $channel
