# ============================================================================
# synth.tcl : gatesyn run for one top at the slow corner
# ============================================================================

# Settings come from the environment, as tools.mk exports them
set top         $env(SYN_TOP)
set file_list   $env(SYN_FILE_LIST)
set sdc_file    $env(SYN_SDC)
set out_dir     $env(SYN_OUT)
set lib_dir     $env(SYN_LIB_DIR)
set lef_dir     $env(SYN_LEF_DIR)
set defines     $env(SYN_DEFINES)
set macro_names $env(SYN_MACROS)
set threads     $env(SYN_THREADS)
set effort      $env(SYN_EFFORT)
set for_layout  [expr {[info exists env(SYN_LAYOUT)] && $env(SYN_LAYOUT) ne "" && $env(SYN_LAYOUT)}]

# ----------------------------------------------------------------------------
# File list
# ----------------------------------------------------------------------------

# Nested lists are read here, so the run sees the same files as the simulator
proc read_list {path} {
  set files {}
  set chan [open $path r]
  foreach line [split [read $chan] "\n"] {
    set line [string trim [regsub {//.*$} $line {}]]
    if {$line eq ""} {
      continue
    } elseif {[string match "-f *" $line]} {
      lappend files {*}[read_list [string trim [string range $line 3 end]]]
    } elseif {[string match "+define+*" $line]} {
      foreach name [lrange [split $line +] 2 end] {
        if {$name ne ""} {
          lappend ::list_defines $name
        }
      }
    } else {
      lappend files $line
    }
  }
  close $chan
  return $files
}

set list_defines {}
set sources [read_list $file_list]

# ----------------------------------------------------------------------------
# Libraries
# ----------------------------------------------------------------------------

# Standard cells first, as the first library sets the time unit (ps)
foreach group {AO INVBUF OA SIMPLE} {
  read_liberty {*}[glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib.gz]
}
read_liberty {*}[glob $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib]
foreach macro $macro_names {
  read_liberty $lib_dir/$macro.lib
}

read_lef -tech $lef_dir/asap7_tech_1x_201209.lef
read_lef -library $lef_dir/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macro_names {
  read_lef -library $lef_dir/$macro.lef
}

# The platform's barred cells, so layout and synthesis agree
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_thread_count $threads

# A netlist for layout keeps every register in its written polarity and
# drives constants from tie cells, so that the routed netlist can be proved
# against the source register by register
if {$for_layout} {
  set_design_rules -same_polarity
  set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L} -per_port
}

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------

set rtl_options [list -top $top]
foreach name [concat $defines $list_defines] {
  lappend rtl_options -define $name
}
read_rtl {*}$rtl_options {*}$sources
read_sdc $sdc_file

# Buffer trees for signals read by four or more register or macro pins are
# built here rather than left to layout, so the timing report holds them
set_layout_estimate -figures {pin_trees 4}

if {$for_layout} {
  synthesize -effort $effort -stages $out_dir/$top.stages
  write_reference -findings $out_dir/$top.ref.found $out_dir/$top.ref.v
} else {
  synthesize -effort $effort
}

# ----------------------------------------------------------------------------
# Results
# ----------------------------------------------------------------------------

write_netlist $out_dir/$top.v

# Section lines let the report reader check that nothing is missing. The
# failing section holds the 500 worst paths in full, the endpoints section
# every failing end point in one line, which the reader groups by unit.
set report $out_dir/$top.timing.rpt
proc section {report name} {
  set chan [open $report a]
  puts $chan "section $name"
  close $chan
}

set chan [open $report w]
puts $chan "top $top"
close $chan
section $report summary
report_results >> $report
section $report failing
set chan [open $report a]
puts $chan "limit 500"
close $chan
report_checks -path_count 500 -slack_max 0 >> $report
section $report endpoints
set chan [open $report a]
puts $chan "limit 1000000"
close $chan
report_checks -path_count 1000000 -slack_max 0 -format end >> $report
section $report worst
report_checks -path_count 1 >> $report
section $report end
report_estimate -path_count 4 > $out_dir/$top.estimate.rpt
report_cell_usage > $out_dir/$top.cells.rpt
report_memories > $out_dir/$top.memories.rpt
