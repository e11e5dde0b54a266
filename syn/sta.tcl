# ----------------------------------------------------------------------------
# sta.tcl
# Timing of the synthesized netlist at WC and BC
# ----------------------------------------------------------------------------

set design  $::env(SYN_DESIGN)
set netlist $::env(SYN_NETLIST)
set sdc     $::env(SYN_SDC)
set report  $::env(SYN_REPORT)
set detail  $::env(SYN_DETAIL)

# ----------------------------------------------------------------------------
# Libraries and netlist
# ----------------------------------------------------------------------------

define_corners WC BC
foreach lib $::env(WC_LIB_FILES) {
  read_liberty -corner WC $lib
}
foreach lib $::env(BC_LIB_FILES) {
  read_liberty -corner BC $lib
}

read_verilog $netlist
link_design $design
read_sdc $sdc

# The reset net is still unbuffered before placement, so recovery and removal
# checks are left off and only data pins are timed here.
set sta_recovery_removal_checks_enabled 0

# ----------------------------------------------------------------------------
# Size
# ----------------------------------------------------------------------------

# A hierarchical netlist also lists its unit instances, whose library cell
# reads as NULL, and they are skipped.
set cell_count  0
set macro_count 0
set area        0.0
foreach cell [get_cells -hierarchical *] {
  set lib_cell [get_property $cell liberty_cell]
  if {$lib_cell eq {} || $lib_cell eq "NULL"} {
    continue
  }
  set area [expr {$area + [get_property $lib_cell area]}]
  if {[string match fake* [get_name $lib_cell]]} {
    incr macro_count
  } else {
    incr cell_count
  }
}

# ----------------------------------------------------------------------------
# Slack
# ----------------------------------------------------------------------------

# Path objects are freed by the next path search, so each search is turned
# into plain values at once.
set setup_rows {}
foreach path [find_timing_paths -path_delay max -corner WC \
                -group_path_count 10 -endpoint_path_count 1 -sort_by_slack] {
  lappend setup_rows [list [get_property $path slack] \
                        [get_full_name [get_property $path startpoint]] \
                        [get_full_name [get_property $path endpoint]]]
}

set internal_slack {}
foreach path [find_timing_paths -path_delay max -corner WC \
                -from [all_registers -clock_pins] -to [all_registers -data_pins] \
                -group_path_count 1 -endpoint_path_count 1] {
  set internal_slack [get_property $path slack]
}

# Worst setup slack through each port bus, which is the budget a unit run
# leaves to its neighbor beyond the port delay. The slack of every port bit is
# read from the timing graph, and the worst bits are confirmed by a path search
# from or to that bit alone, because an unused bit shows a slack with no path.
set port_rows {}
foreach direction {input output} {
  set buses [dict create]
  foreach port [get_ports *] {
    if {[get_property $port direction] eq $direction && [get_full_name $port] ne "clk_i"} {
      dict lappend buses [regsub {\[[0-9]+\]$} [get_full_name $port] {}] \
        [list [get_property $port slack_max] $port]
    }
  }
  set option [expr {$direction eq "input" ? "-from" : "-to"}]
  foreach bus [lsort [dict keys $buses]] {
    set tries 0
    foreach bit [lsort -real -index 0 [dict get $buses $bus]] {
      lassign $bit slack port
      if {[incr tries] > 8} {
        break
      }
      set paths [find_timing_paths -path_delay max -corner WC $option $port \
                   -group_path_count 1 -endpoint_path_count 1]
      if {[llength $paths] > 0} {
        lappend port_rows [list $direction $bus [get_property [lindex $paths 0] slack]]
        break
      }
    }
  }
}

# Worst setup path per unit, taken from the worst endpoints and named by
# the instance that holds the endpoint. Ports are listed as the top level.
proc unit_of {pin_name} {
  set parts [split $pin_name /]
  if {[llength $parts] < 3} {
    return "(top)"
  }
  return [lindex $parts 0]
}

set unit_rows [dict create]
foreach path [find_timing_paths -path_delay max -corner WC \
                -group_path_count 100000 -endpoint_path_count 1 -sort_by_slack] {
  set endpoint [get_full_name [get_property $path endpoint]]
  set unit [unit_of $endpoint]
  if {![dict exists $unit_rows $unit]} {
    dict set unit_rows $unit [list [get_property $path slack] \
                                [get_full_name [get_property $path startpoint]] $endpoint]
  }
}

set hold_slack {}
foreach path [find_timing_paths -path_delay min -corner BC \
                -group_path_count 1 -endpoint_path_count 1] {
  set hold_slack [get_property $path slack]
}

proc slack_text {slack} {
  if {$slack eq {}} {
    return "no constrained path"
  }
  return [format "%.1f ps" $slack]
}

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------

set out [open $report w]
puts $out "Synthesis timing of $design"
puts $out ""
puts $out "The design is timed at the WC and BC corners with ideal clocks and no"
puts $out "wire load, after synthesis and before placement. Reset recovery and"
puts $out "removal are not checked until the reset net is buffered."
puts $out ""
puts $out [format "%-26s %s" "Standard cells" $cell_count]
puts $out [format "%-26s %s" "Macros" $macro_count]
puts $out [format "%-26s %.1f um2" "Area" $area]
if {[llength [all_clocks]] == 0} {
  puts $out [format "%-26s %s" "Clock period" "no clock"]
} else {
  puts $out [format "%-26s %s" "Clock period" [format "%.0f ps" [get_property [get_clocks clk] period]]]
}
puts $out [format "%-26s %s" "Worst setup slack (WC)" [slack_text [lindex $setup_rows 0 0]]]
puts $out [format "%-26s %s" "Flop to flop setup (WC)" [slack_text $internal_slack]]
puts $out [format "%-26s %s" "Worst hold slack (BC)"  [slack_text $hold_slack]]
puts $out ""
puts $out "Ten worst setup paths (WC), one per endpoint"
puts $out ""
puts $out [format "%10s  %-60s  %s" "Slack (ps)" "Startpoint" "Endpoint"]
foreach row $setup_rows {
  lassign $row slack startpoint endpoint
  puts $out [format "%10.1f  %-60s  %s" $slack $startpoint $endpoint]
}
puts $out ""
puts $out "Worst setup path per unit (WC), by the unit of the endpoint"
puts $out ""
puts $out [format "%10s  %-26s  %-60s  %s" "Slack (ps)" "Unit" "Startpoint" "Endpoint"]
foreach unit [lsort [dict keys $unit_rows]] {
  lassign [dict get $unit_rows $unit] slack startpoint endpoint
  puts $out [format "%10.1f  %-26s  %-60s  %s" $slack $unit $startpoint $endpoint]
}
puts $out ""
puts $out "Worst setup slack through each port bus (WC)"
puts $out ""
puts $out [format "%10s  %-9s  %s" "Slack (ps)" "Direction" "Port"]
foreach row $port_rows {
  lassign $row direction bus slack
  puts $out [format "%10.1f  %-9s  %s" $slack $direction $bus]
}
close $out

# ----------------------------------------------------------------------------
# Worst paths in full
# ----------------------------------------------------------------------------

report_checks -path_delay max -corner WC -fields {fanout cap slew} \
  -digits 1 > $detail
report_checks -path_delay max -corner WC -fields {fanout cap slew} \
  -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -digits 1 >> $detail
report_checks -path_delay min -corner BC -fields {fanout cap slew} \
  -digits 1 >> $detail
