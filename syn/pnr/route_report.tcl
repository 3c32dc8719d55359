# ============================================================================
# route_report.tcl : routed nets, cells and slack per corner
# ============================================================================
# Runs inside the stock flow (make run) on the final layout and writes one
# line per figure to the file named by PNR_REPORT.

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

set report [open $::env(PNR_REPORT) w]

# ----------------------------------------------------------------------------
# Cells and area
# ----------------------------------------------------------------------------
# Fill, decap and tap cells carry no logic and are left out of both figures.
set block       [ord::get_db_block]
set microns     [[ord::get_db_tech] getDbUnitsPerMicron]
set cell_count  0
set cell_area   0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP}} {
    continue
  }
  if {[string match "DECAP*" [$master getName]] || [string match "TAPCELL*" [$master getName]]} {
    continue
  }
  incr cell_count
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / ($microns * $microns)}]
}
puts $report [format "cells %d" $cell_count]
puts $report [format "area_um2 %.1f" $cell_area]

# ----------------------------------------------------------------------------
# Routed nets
# ----------------------------------------------------------------------------
# A signal net with two or more pins must carry a detailed route.
set signal_nets   0
set unrouted_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
    puts $report "unrouted [$net getName]"
  }
}
puts $report "signal_nets $signal_nets"
puts $report "unrouted_nets $unrouted_nets"

# ----------------------------------------------------------------------------
# Router violations
# ----------------------------------------------------------------------------
# The detailed router keeps the violations of its last pass as markers. A
# layout without the marker category was never checked, so nothing is written
# and the figure is missing.
foreach category [$block getMarkerCategories] {
  if {[$category getName] eq "DRC"} {
    puts $report "drc_markers [$category getMarkerCount]"
  }
}

# ----------------------------------------------------------------------------
# Slack per corner
# ----------------------------------------------------------------------------
# Setup takes recovery checks and hold takes removal checks with it.
foreach corner [sta::corners] {
  set corner_name [$corner name]
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner_name -group_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      puts $report "no_path $corner_name $check"
      continue
    }
    set path  [lindex $paths 0]
    set slack [get_property $path slack]
    puts $report [format "slack %s %s %.2f %s %s" $corner_name $check $slack \
      [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
  }
}

# ----------------------------------------------------------------------------
# Reset release per corner
# ----------------------------------------------------------------------------
# Recovery and removal at the asynchronous pins are written apart, so that a
# unit whose reset pins went untimed shows a missing figure.
set async_pins [all_registers -async_pins]
foreach corner [sta::corners] {
  set corner_name [$corner name]
  foreach {check delay} {recovery max removal min} {
    set paths {}
    if {[llength $async_pins] > 0} {
      set paths [find_timing_paths -path_delay $delay -corner $corner_name -to $async_pins \
        -group_path_count 1 -sort_by_slack]
    }
    if {[llength $paths] == 0} {
      puts $report "no_path $corner_name $check"
      continue
    }
    set path [lindex $paths 0]
    puts $report [format "slack %s %s %.2f %s %s" $corner_name $check [get_property $path slack] \
      [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
  }
}

close $report
