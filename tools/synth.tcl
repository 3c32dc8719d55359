# ============================================================================
# synth.tcl : gatesyn synthesis and timing of one module
# ============================================================================
# Arguments: top module, file list, output folder, constraints file.
# The make include exports the libraries, LEF files, defines, cell bars,
# effort and thread count as SYN_* variables.

lassign $argv top file_list out_dir sdc_file

# ----------------------------------------------------------------------------
# Libraries
# ----------------------------------------------------------------------------
# The first Liberty file sets the time unit (ps), so the macros come last.
foreach lib_file $env(SYN_LIB_FILES) {
  read_liberty $lib_file
}
foreach lib_file $env(SYN_MACRO_LIBS) {
  read_liberty $lib_file
}
set_dont_use $env(SYN_DONT_USE)
foreach lef_file [concat $env(SYN_TECH_LEF) $env(SYN_MACRO_LEFS)] {
  read_lef $lef_file
}

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
set_thread_count $env(SYN_THREADS)
set_design_rules -same_polarity
set_reset_inputs rst_n

# File lists hold sources, +define+ words and nested -f lists, with paths
# from the folder of the run.
proc read_file_list {list_file sources_var defines_var} {
  upvar $sources_var sources
  upvar $defines_var defines
  set channel [open $list_file r]
  set words [regsub -all -line {//.*$|#.*$} [read $channel] {}]
  close $channel
  set nested 0
  foreach word $words {
    if {$nested} {
      read_file_list $word sources defines
      set nested 0
    } elseif {$word eq "-f"} {
      set nested 1
    } elseif {[string match "+define+*" $word]} {
      foreach define [lrange [split $word +] 2 end] {
        if {$define ne ""} {
          lappend defines $define
        }
      }
    } else {
      lappend sources $word
    }
  }
}

set sources {}
set defines $env(SYN_DEFINES)
read_file_list $file_list sources defines

set rtl_options [list -top $top]
foreach define $defines {
  lappend rtl_options -define $define
}
read_rtl {*}$rtl_options {*}$sources
read_sdc $sdc_file

# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------
# A layout build also writes the inner stages, which guide the equivalence
# checker through the multipliers of the routed netlist.
set synth_options [list -effort $env(SYN_EFFORT)]
if {[info exists env(SYN_STAGES)] && $env(SYN_STAGES) ne ""} {
  lappend synth_options -stages $env(SYN_STAGES)
}
synthesize {*}$synth_options

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
report_results             > $out_dir/results.rpt
report_cell_usage          > $out_dir/cells.rpt
report_memories            > $out_dir/memories.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_checks -path_count 100000 -format end -slack_max 0 > $out_dir/failing.rpt
report_checks -path_count 20 > $out_dir/paths.rpt
report_check_types -violators > $out_dir/checks.rpt
write_netlist $out_dir/$top.v

# Recovery of the synchronized reset at every asynchronous pin. A unit takes
# rst_n from a port whose paths are cut, so only a block gets a figure here.
set async_pins [all_registers -async_pins]
if {[llength $async_pins] > 0} {
  report_checks -to $async_pins -path_count 4 > $out_dir/reset.rpt
} else {
  set channel [open $out_dir/reset.rpt w]
  puts $channel "no asynchronous pins"
  close $channel
}

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
# The estimate of the layout (wires, clock tree, port buffers) gives the
# figure of record. The ideal-clock slack of the plain timer is kept beside
# it, as it counts wide nets before any buffering.
proc read_lines {path} {
  set channel [open $path r]
  set lines [split [read $channel] "\n"]
  close $channel
  return $lines
}

set figures [dict create]
foreach line [read_lines $out_dir/results.rpt] {
  if {[regexp {^(cells|registers|area|worst slack|total negative slack) (\S+)} $line -> key value]} {
    dict set figures $key $value
  }
}
foreach key {cells registers area {worst slack} {total negative slack}} {
  if {![dict exists $figures $key]} {
    error "results.rpt has no line for $key"
  }
}

set worst_slack 1e30
set worst_from  none
set worst_to    none
set worst_depth 0
set in_path     0
set depth       0
set is_worst    0
foreach line [read_lines $out_dir/estimate.rpt] {
  if {[regexp {^Path from (\S+) to (\S+): .* slack (\S+)$} $line -> from to slack]} {
    set in_path 1
    set depth 0
    set is_worst [expr {$slack < $worst_slack}]
    if {$is_worst} {
      set worst_slack $slack
      set worst_from  $from
      set worst_to    $to
    }
  } elseif {$in_path && [regexp {^\s+[0-9.]+\s+[0-9.]+\s+[0-9.]+\s+\d+\s+(\S+)} $line]} {
    incr depth
    if {$is_worst} {
      set worst_depth $depth
    }
  } elseif {[string trim $line] eq ""} {
    set in_path 0
  }
}
if {$worst_from eq "none"} {
  error "estimate.rpt holds no timed path"
}

set failing 0
foreach line [read_lines $out_dir/failing.rpt] {
  if {[string match "Endpoint *" $line]} {
    incr failing
  }
}

set reset_slack none
foreach line [read_lines $out_dir/reset.rpt] {
  if {[regexp {^Endpoint \S+, slack (-?[0-9.]+)$} $line -> slack]} {
    set reset_slack [format %.1f $slack]
    break
  }
}

set channel [open $out_dir/summary.txt w]
puts $channel [format "%-22s %8s %9s %11s %10s %9s %10s %12s %9s %6s %s -> %s" \
  $top [dict get $figures cells] [dict get $figures registers] \
  [dict get $figures area] [format %.1f $worst_slack] $reset_slack \
  [format %.1f [dict get $figures {worst slack}]] \
  [format %.1f [dict get $figures {total negative slack}]] $failing \
  [expr {$worst_depth - 1}] $worst_from $worst_to]
close $channel
