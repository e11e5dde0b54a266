# ----------------------------------------------------------------------------
# pnr_check.tcl
# Routing, DRC and two-corner timing checks after routing
# ----------------------------------------------------------------------------

set design $::env(SYN_DESIGN)
set report $::env(SYN_REPORT)

# ----------------------------------------------------------------------------
# Libraries and routed design
# ----------------------------------------------------------------------------

define_corners WC BC
foreach lib $::env(WC_LIB_FILES) {
  read_liberty -corner WC $lib
}
foreach lib $::env(BC_LIB_FILES) {
  read_liberty -corner BC $lib
}

read_db $::env(SYN_ODB)
read_sdc $::env(SYN_SDC)
source $::env(SET_RC_TCL)
set_propagated_clock [all_clocks]

define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)

# ----------------------------------------------------------------------------
# Size
# ----------------------------------------------------------------------------

# Fill and tap cells are left out of the cell count, and fill cells also out
# of the utilization.
set block       [ord::get_db_block]
set dbu         [$block getDbUnitsPerMicron]
set cell_count  0
set macro_count 0
set used_area   0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type   [$master getType]
  if {$type eq "CORE_SPACER"} {
    continue
  }
  set used_area [expr {$used_area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    incr macro_count
  } elseif {$type ne "CORE_WELLTAP"} {
    incr cell_count
  }
}
set core      [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]

# ----------------------------------------------------------------------------
# Unrouted nets
# ----------------------------------------------------------------------------

set unrouted {}
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}

# ----------------------------------------------------------------------------
# Router DRC
# ----------------------------------------------------------------------------

set drc_count 0
set drc_file [open $::env(SYN_DRC) r]
foreach line [split [read $drc_file] "\n"] {
  if {[string match "violation type:*" [string trim $line]]} {
    incr drc_count
  }
}
close $drc_file

# ----------------------------------------------------------------------------
# Timing
# ----------------------------------------------------------------------------

# An untimed clock or a margin of the SDC that did not take effect fails, and
# so does a slack of about 1e42 ps, which means that no path was timed at all
source [file join [file dirname [info script]] clock_check.tcl]
source [file join [file dirname [info script]] margin_check.tcl]
set timing_problems [concat [clock_problems] [margin_problems [file rootname $report].sdc]]

set results {}
foreach corner {WC BC} {
  foreach check {max min} {
    lappend results $corner $check [worst_slack -corner $corner -$check]
  }
}

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------

set failures 0
set out [open $report w]
puts $out "Layout checks of $design"
puts $out ""
puts $out [format "%-26s %s" "Instances" [llength [$block getInsts]]]
puts $out [format "%-26s %s" "Standard cells" $cell_count]
puts $out [format "%-26s %s" "Macros" $macro_count]
puts $out [format "%-26s %.1f um2" "Core area" $core_area]
puts $out [format "%-26s %.1f %%" "Utilization" [expr {100.0 * $used_area / $core_area}]]
puts $out [format "%-26s %s" "Unrouted nets" [llength $unrouted]]
puts $out [format "%-26s %s" "Router DRC violations" $drc_count]
if {[llength $unrouted] > 0 || $drc_count > 0} {
  incr failures
}
if {[llength $timing_problems] > 0} {
  incr failures
}
foreach {corner check slack} $results {
  set name [expr {$check eq "max" ? "setup" : "hold"}]
  if {$slack > 1e20} {
    puts $out [format "%-26s %s" "Worst $name slack ($corner)" "no path"]
    incr failures
  } else {
    puts $out [format "%-26s %.1f ps" "Worst $name slack ($corner)" $slack]
    if {$slack < 0} {
      incr failures
    }
  }
}
foreach net [lrange $unrouted 0 19] {
  puts $out "unrouted: $net"
}
foreach problem $timing_problems {
  puts $out $problem
}
close $out

report_checks -path_delay max -corner WC -digits 1 >> $report
report_checks -path_delay min -corner BC -digits 1 >> $report

if {$failures > 0} {
  puts "layout checks of $design failed"
  exit 1
}
