# ----------------------------------------------------------------------------
# grt_check.tcl
# Two-corner timing checks after global routing
# ----------------------------------------------------------------------------

set design $::env(SYN_DESIGN)
set report $::env(SYN_REPORT)

# ----------------------------------------------------------------------------
# Libraries and globally routed design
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

# ----------------------------------------------------------------------------
# Size
# ----------------------------------------------------------------------------

# Tap cells are left out of the cell count
set block       [ord::get_db_block]
set dbu         [$block getDbUnitsPerMicron]
set cell_count  0
set macro_count 0
set used_area   0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set used_area [expr {$used_area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    incr macro_count
  } elseif {[$master getType] ne "CORE_WELLTAP"} {
    incr cell_count
  }
}
set core      [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]

# ----------------------------------------------------------------------------
# Timing
# ----------------------------------------------------------------------------

# An untimed clock or a margin of the SDC that did not take effect fails
source [file join [file dirname [info script]] clock_check.tcl]
source [file join [file dirname [info script]] margin_check.tcl]
set timing_problems [concat [clock_problems] [margin_problems [file rootname $report].sdc]]
set routes [grt::have_routes]

# The wire parasitics are estimated twice, from the placement alone and from
# the global routes, and every corner and check is timed with each.
set sources {placement}
if {$routes} {
  lappend sources global_routing
}
set results {}
set buses [dict create]
foreach source $sources {
  estimate_parasitics -$source
  foreach corner {WC BC} {
    foreach check {max min} {
      lappend results $source $corner $check [worst_slack -corner $corner -$check]
    }
  }

  # Worst setup slack through each port bus, read from the timing graph
  foreach port [get_ports *] {
    set direction [get_property $port direction]
    if {$direction ni {input output} || [get_full_name $port] eq "clk_i"} {
      continue
    }
    set key [list $direction \
               [regsub {\[[0-9]+\]$} [get_full_name $port] {}] $source]
    set slack [get_property $port slack_max]
    if {![dict exists $buses $key] || $slack < [dict get $buses $key]} {
      dict set buses $key $slack
    }
  }
}

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------

set failures 0
set out [open $report w]
puts $out "Global routing checks of $design"
puts $out ""
puts $out [format "%-40s %s" "Instances" [llength [$block getInsts]]]
puts $out [format "%-40s %s" "Standard cells" $cell_count]
puts $out [format "%-40s %s" "Macros" $macro_count]
puts $out [format "%-40s %.1f um2" "Core area" $core_area]
puts $out [format "%-40s %.1f %%" "Utilization" [expr {100.0 * $used_area / $core_area}]]
puts $out [format "%-40s %s" "Global routes" [expr {$routes ? "present" : "missing"}]]
if {!$routes} {
  incr failures
}
if {[llength $timing_problems] > 0} {
  incr failures
}
foreach {source corner check slack} $results {
  set name [expr {$check eq "max" ? "setup" : "hold"}]
  set label [format "Worst %s slack (%s, %s)" $name $corner [string map {_ " "} $source]]
  if {$slack > 1e20} {
    puts $out [format "%-40s %s" $label "no path"]
    incr failures
  } else {
    puts $out [format "%-40s %.1f ps" $label $slack]
    if {$slack < 0} {
      incr failures
    }
  }
}
foreach problem $timing_problems {
  puts $out $problem
}
puts $out ""
puts $out "Worst setup slack through each port bus (WC), in ps"
puts $out ""
puts $out [format "%-10s %-28s %12s %16s" "Direction" "Port" "Placement" "Global routing"]
foreach key [lsort [dict keys $buses]] {
  lassign $key direction bus source
  if {$source ne "placement"} {
    continue
  }
  set row [list $direction $bus]
  foreach source $sources {
    set slack [dict get $buses [list $direction $bus $source]]
    lappend row [expr {$slack > 1e20 ? "no path" : [format "%.1f" $slack]}]
  }
  if {!$routes} {
    lappend row "-"
  }
  puts $out [format "%-10s %-28s %12s %16s" {*}$row]
}
close $out

# The five worst setup endpoints are taken from the clock's own path group,
# which the reset recovery checks would otherwise crowd out
foreach source $sources {
  estimate_parasitics -$source
  set out [open $report a]
  puts $out ""
  puts $out "Parasitics estimated from [string map {_ " "} $source]"
  close $out
  if {[llength [all_clocks]] > 0} {
    report_checks -path_delay max -corner WC -path_group [get_name [lindex [all_clocks] 0]] \
      -group_path_count 5 -endpoint_path_count 1 -fields {fanout cap slew} -digits 1 >> $report
  }
  report_checks -path_delay min -corner BC -digits 1 >> $report
}

if {$failures > 0} {
  puts "global routing checks of $design failed"
  exit 1
}
