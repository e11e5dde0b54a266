# ----------------------------------------------------------------------------
# sta.tcl
# Timing of the synthesized netlist before and after buffering
# ----------------------------------------------------------------------------

set design  $::env(SYN_DESIGN)
set netlist $::env(SYN_NETLIST)
set sdc     $::env(SYN_SDC)
set report  $::env(SYN_REPORT)
set detail  $::env(SYN_DETAIL)
set fanout  $::env(SYN_MAX_FANOUT)

# The lists are read from the flow, and a query that fails leaves one empty
foreach name {SYN_LEFS WC_LIB_FILES BC_LIB_FILES DONT_USE_CELLS} {
  if {[string trim $::env($name)] eq ""} {
    error "$name is empty"
  }
}

# ----------------------------------------------------------------------------
# Libraries and netlist
# ----------------------------------------------------------------------------

foreach lef $::env(SYN_LEFS) {
  read_lef $lef
}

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

# Every check of the SDC is timed, reset recovery and removal included.
set sta_recovery_removal_checks_enabled 1

# ----------------------------------------------------------------------------
# Measurement
# ----------------------------------------------------------------------------

# Instances are flattened at link, so every name holds its unit path.
proc unit_of {pin_name} {
  set parts [split [string map {\\ {}} $pin_name] /]
  if {[llength $parts] < 3} {
    return "(top)"
  }
  return [lindex $parts 0]
}

# Ports are a unit of their own in the crossing table, so that a path from
# an input through a unit is not taken for a path inside it.
proc point_unit {pin_name} {
  if {[string first / $pin_name] < 0} {
    return "(port)"
  }
  return [unit_of $pin_name]
}

proc worst_of {paths} {
  if {[llength $paths] == 0} {
    return {}
  }
  return [get_property [lindex $paths 0] slack]
}

proc cell_figures {} {
  set cell_count  0
  set macro_count 0
  set area        0.0
  foreach cell [get_cells *] {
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
  return [dict create cells $cell_count macros $macro_count area $area]
}

# Path objects are freed by the next path search, so each search is turned
# into plain values at once. Register paths and the reset checks are searched
# in their own path groups, because a search over every group can return the
# asynchronous group alone.
proc slack_figures {} {
  set figures [dict create setup {} internal {} hold {} recovery {} removal {} \
                 setup_rows {} unit_rows {} cross_rows {} port_rows {}]
  if {[llength [all_clocks]] == 0} {
    return $figures
  }
  set clock [get_name [lindex [all_clocks] 0]]

  set setup_rows {}
  foreach path [find_timing_paths -path_delay max -corner WC -path_group $clock \
                  -group_path_count 10 -endpoint_path_count 1 -sort_by_slack] {
    lappend setup_rows [list [get_property $path slack] \
                          [get_full_name [get_property $path startpoint]] \
                          [get_full_name [get_property $path endpoint]]]
  }
  dict set figures setup_rows [lrange $setup_rows 0 9]
  dict set figures setup [lindex $setup_rows 0 0]

  set clock_pins [all_registers -clock_pins]
  set data_pins  [all_registers -data_pins]
  if {[llength $clock_pins] == 0 || [llength $data_pins] == 0} {
    dict set figures internal {}
  } else {
    dict set figures internal [worst_of [find_timing_paths -path_delay max -corner WC \
      -from $clock_pins -to $data_pins -group_path_count 1 -endpoint_path_count 1]]
  }
  dict set figures hold [worst_of [find_timing_paths -path_delay min -corner BC \
    -path_group $clock -group_path_count 1 -endpoint_path_count 1]]

  if {[llength [all_registers -async_pins]] == 0} {
    dict set figures recovery {}
    dict set figures removal {}
  } else {
    dict set figures recovery [worst_of [find_timing_paths -path_delay max -corner WC \
      -path_group asynchronous -group_path_count 1 -endpoint_path_count 1]]
    dict set figures removal [worst_of [find_timing_paths -path_delay min -corner BC \
      -path_group asynchronous -group_path_count 1 -endpoint_path_count 1]]
  }

  # Worst setup path per unit, named by the instance that holds the endpoint,
  # and worst setup path across each unit boundary. The near-critical paths
  # are followed pin by pin, so a path that leaves a unit and returns to it
  # counts for both crossings. Every other path adds the pair of its start
  # and end units.
  set period [get_property [get_clocks $clock] period]
  set near [expr {0.1 * $period}]
  set walk_limit 5000
  set walked 0
  set unit_rows [dict create]
  set cross_rows [dict create]
  foreach path [find_timing_paths -path_delay max -corner WC -path_group $clock \
                  -group_path_count 100000 -endpoint_path_count 1 -sort_by_slack] {
    set slack [get_property $path slack]
    set startpoint [get_full_name [get_property $path startpoint]]
    set endpoint [get_full_name [get_property $path endpoint]]
    set unit [unit_of $endpoint]
    if {![dict exists $unit_rows $unit]} {
      dict set unit_rows $unit [list $slack $startpoint $endpoint]
    }

    set pairs {}
    if {$slack < $near && $walked < $walk_limit} {
      incr walked
      set previous {}
      foreach point [get_property $path points] {
        set unit [point_unit [get_full_name [get_property $point pin]]]
        if {$previous ne {} && $unit ne $previous} {
          lappend pairs [list $previous $unit]
        }
        set previous $unit
      }
    } elseif {[point_unit $startpoint] ne [point_unit $endpoint]} {
      lappend pairs [list [point_unit $startpoint] [point_unit $endpoint]]
    }
    foreach pair $pairs {
      if {![dict exists $cross_rows $pair] || $slack < [lindex [dict get $cross_rows $pair] 0]} {
        dict set cross_rows $pair [list $slack $startpoint $endpoint]
      }
    }
  }
  dict set figures unit_rows $unit_rows
  dict set figures cross_rows $cross_rows

  # Worst setup slack through each port bus, which is the budget a unit run
  # leaves to its neighbor beyond the port delay. The slack of every port bit
  # is read from the timing graph. A negative bus is confirmed by a path
  # search from or to its worst bits one at a time, because some bits show a
  # graph slack that no path has. Each such search retimes the whole design,
  # so positive buses keep the graph figure.
  set port_rows [dict create]
  foreach direction {input output} {
    set buses [dict create]
    foreach port [get_ports *] {
      if {[get_property $port direction] eq $direction && [get_full_name $port] ne "clk_i"} {
        set slack [get_property $port slack_max]
        if {$slack < 1e20} {
          dict lappend buses [regsub {\[[0-9]+\]$} [get_full_name $port] {}] [list $slack $port]
        }
      }
    }
    set option [expr {$direction eq "input" ? "-from" : "-to"}]
    foreach bus [lsort [dict keys $buses]] {
      set bits [lsort -real -index 0 [dict get $buses $bus]]
      if {[lindex $bits 0 0] >= 0} {
        dict set port_rows "$direction $bus" [lindex $bits 0 0]
        continue
      }
      set tries 0
      foreach bit $bits {
        lassign $bit slack port
        if {[incr tries] > 8} {
          break
        }
        set paths [find_timing_paths -path_delay max -corner WC $option $port \
                     -group_path_count 1 -endpoint_path_count 1]
        if {[llength $paths] > 0} {
          dict set port_rows "$direction $bus" [get_property [lindex $paths 0] slack]
          break
        }
      }
    }
  }
  dict set figures port_rows $port_rows

  return $figures
}

# Failing setup paths from each input bus of negative slack, one path per
# endpoint, counted and reduced to the worst by the unit of the endpoint
proc input_failures {port_rows} {
  set buses [dict create]
  foreach port [all_inputs -no_clocks] {
    dict lappend buses [regsub {\[[0-9]+\]$} [get_full_name $port] {}] $port
  }

  set rows {}
  foreach key [lsort [dict keys $port_rows]] {
    lassign $key direction bus
    if {$direction ne "input" || [dict get $port_rows $key] >= 0} {
      continue
    }
    set units [dict create]
    foreach path [find_timing_paths -path_delay max -corner WC -from [dict get $buses $bus] \
                    -slack_max 0 -group_path_count 100000 -endpoint_path_count 1 -sort_by_slack] {
      set endpoint [get_full_name [get_property $path endpoint]]
      set unit [point_unit $endpoint]
      if {[dict exists $units $unit]} {
        dict set units $unit [lreplace [dict get $units $unit] 0 0 \
                                [expr {[lindex [dict get $units $unit] 0] + 1}]]
      } else {
        dict set units $unit [list 1 [get_property $path slack] \
                                [get_full_name [get_property $path startpoint]] $endpoint]
      }
    }
    foreach unit [lsort [dict keys $units]] {
      lappend rows [concat [list $bus $unit] [dict get $units $unit]]
    }
  }
  return $rows
}

proc slack_text {slack} {
  if {$slack eq {}} {
    return "no path"
  }
  return [format "%.1f ps" $slack]
}

# ----------------------------------------------------------------------------
# Synthesis netlist
# ----------------------------------------------------------------------------

set synth_cells [cell_figures]
set synth_slack [slack_figures]

# ----------------------------------------------------------------------------
# Buffering
# ----------------------------------------------------------------------------

# The buffering is the first repair step that the flow runs after placement,
# here without wires: fanout, slew and capacitance of every net, clock nets
# excepted, are repaired by buffering and sizing.
set_dont_use $::env(DONT_USE_CELLS)
set_max_fanout $fanout [current_design]
repair_design -pre_placement

set buffer_cells [cell_figures]
set buffer_slack [slack_figures]
set input_rows   [input_failures [dict get $buffer_slack port_rows]]

# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------

# Every figure of the report must have been measured, or the run fails once
# the report is written. A unit without registers (the AGU) has no flop to
# flop or reset paths.
source [file join [file dirname [info script]] clock_check.tcl]
source [file join [file dirname [info script]] margin_check.tcl]
set registers [expr {[llength [all_registers]] > 0}]
set resets    [expr {[llength [all_registers -async_pins]] > 0}]
set problems  [concat [clock_problems] [margin_problems [file rootname $report].sdc]]

set checks {setup setup hold hold}
if {$registers} {
  lappend checks internal "flop to flop setup"
}
if {$resets} {
  lappend checks recovery recovery removal removal
}
foreach {stage figures} [list synthesis $synth_slack buffered $buffer_slack] {
  foreach {key name} $checks {
    if {[dict get $figures $key] eq {}} {
      lappend problems "no $name path in the $stage netlist"
    }
  }
}

# An SDC that lost its input or output delays leaves those ports untimed
foreach {option ports name} [list -from [all_inputs -no_clocks] "from an input port" \
                                  -to   [all_outputs]          "to an output port"] {
  if {[llength $ports] > 0 && [llength [find_timing_paths -path_delay max -corner WC \
        $option $ports -group_path_count 1 -endpoint_path_count 1]] == 0} {
    lappend problems "no setup path $name"
  }
}

foreach {key name} {setup_rows   "worst setup paths"
                    unit_rows    "slack per unit"
                    cross_rows   "slack across unit boundaries"
                    port_rows    "slack per port bus"} {
  if {[llength [dict get $buffer_slack $key]] == 0} {
    lappend problems "the table of $name is empty"
  }
}

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------

set synth_cross  [dict get $synth_slack cross_rows]
set buffer_cross [dict get $buffer_slack cross_rows]

set out [open $report w]
puts $out "Synthesis timing of $design"
puts $out ""
puts $out "The netlist is timed at the WC and BC corners with ideal clocks and no"
puts $out "wire load, with every check of the SDC, reset recovery and removal"
puts $out "included, and with its clock uncertainty, derate, output load and input"
puts $out "drive. It is timed as synthesis wrote it, and again after"
puts $out "repair_design -pre_placement has buffered and sized it for a fanout of"
puts $out "at most $fanout and the slew and capacitance limits of the library."
puts $out ""
puts $out [format "%-28s %18s  %18s" "" "Synthesis" "Buffered"]
foreach {name key} {"Standard cells" cells "Macros" macros} {
  puts $out [format "%-28s %18d  %18d" $name [dict get $synth_cells $key] [dict get $buffer_cells $key]]
}
puts $out [format "%-28s %18s  %18s" "Area" \
             [format "%.1f um2" [dict get $synth_cells area]] \
             [format "%.1f um2" [dict get $buffer_cells area]]]
if {[llength [all_clocks]] == 0} {
  puts $out [format "%-28s %18s" "Clock period" "no clock"]
} else {
  puts $out [format "%-28s %18s" "Clock period" \
               [format "%.0f ps" [get_property [lindex [all_clocks] 0] period]]]
}
foreach {name key} {"Worst setup slack (WC)" setup
                    "Flop to flop setup (WC)" internal
                    "Worst hold slack (BC)" hold
                    "Worst recovery slack (WC)" recovery
                    "Worst removal slack (BC)" removal} {
  puts $out [format "%-28s %18s  %18s" $name \
               [slack_text [dict get $synth_slack $key]] \
               [slack_text [dict get $buffer_slack $key]]]
}
puts $out ""
puts $out "Ten worst setup paths after buffering (WC), one per endpoint"
puts $out ""
puts $out [format "%10s  %-60s  %s" "Slack (ps)" "Startpoint" "Endpoint"]
foreach row [dict get $buffer_slack setup_rows] {
  lassign $row slack startpoint endpoint
  puts $out [format "%10.1f  %-60s  %s" $slack $startpoint $endpoint]
}
puts $out ""
puts $out "Worst setup slack per unit (WC), by the unit of the endpoint"
puts $out ""
puts $out [format "%-26s  %10s  %10s  %-60s  %s" "Unit" "Synthesis" "Buffered" "Startpoint" "Endpoint"]
set synth_units  [dict get $synth_slack unit_rows]
set buffer_units [dict get $buffer_slack unit_rows]
foreach unit [lsort [dict keys $buffer_units]] {
  lassign [dict get $buffer_units $unit] slack startpoint endpoint
  set before "-"
  if {[dict exists $synth_units $unit]} {
    set before [format "%.1f" [lindex [dict get $synth_units $unit] 0]]
  }
  puts $out [format "%-26s  %10s  %10.1f  %-60s  %s" $unit $before $slack $startpoint $endpoint]
}
puts $out ""
puts $out "Worst setup slack across each unit boundary (WC), by the units on either side"
puts $out ""
puts $out [format "%-26s  %-26s  %10s  %10s  %-60s  %s" "Source unit" "Destination unit" \
             "Synthesis" "Buffered" "Startpoint" "Endpoint"]
foreach pair [lsort [dict keys $buffer_cross]] {
  lassign $pair source destination
  lassign [dict get $buffer_cross $pair] slack startpoint endpoint
  set before "-"
  if {[dict exists $synth_cross $pair]} {
    set before [format "%.1f" [lindex [dict get $synth_cross $pair] 0]]
  }
  puts $out [format "%-26s  %-26s  %10s  %10.1f  %-60s  %s" $source $destination $before \
               $slack $startpoint $endpoint]
}
puts $out ""
puts $out "Worst setup slack through each port bus (WC), in ps"
puts $out ""
puts $out [format "%-9s  %-40s  %10s  %10s" "Direction" "Port" "Synthesis" "Buffered"]
set synth_ports  [dict get $synth_slack port_rows]
set buffer_ports [dict get $buffer_slack port_rows]
foreach key [lsort [dict keys $buffer_ports]] {
  lassign $key direction bus
  set before "-"
  if {[dict exists $synth_ports $key]} {
    set before [format "%.1f" [dict get $synth_ports $key]]
  }
  puts $out [format "%-9s  %-40s  %10s  %10.1f" $direction $bus $before [dict get $buffer_ports $key]]
}
puts $out ""
puts $out "Failing setup paths from each input bus after buffering (WC), one per endpoint,"
puts $out "by the unit of the endpoint"
puts $out ""
puts $out [format "%-28s  %-26s  %9s  %10s  %-60s  %s" "Port" "Destination unit" "Endpoints" \
             "Worst (ps)" "Startpoint" "Endpoint"]
if {[llength $input_rows] == 0} {
  puts $out "None"
}
foreach row $input_rows {
  lassign $row bus unit count slack startpoint endpoint
  puts $out [format "%-28s  %-26s  %9d  %10.1f  %-60s  %s" $bus $unit $count $slack \
               $startpoint $endpoint]
}
if {[llength $problems] > 0} {
  puts $out ""
  puts $out "Failed checks"
  puts $out ""
  foreach problem $problems {
    puts $out $problem
  }
}
close $out

# ----------------------------------------------------------------------------
# Worst paths in full
# ----------------------------------------------------------------------------

report_checks -path_delay max -corner WC -fields {fanout cap slew} \
  -digits 1 > $detail
if {[llength [all_registers -clock_pins]] > 0} {
  report_checks -path_delay max -corner WC -fields {fanout cap slew} \
    -from [all_registers -clock_pins] -to [all_registers -data_pins] \
    -digits 1 >> $detail
}
report_checks -path_delay min -corner BC -fields {fanout cap slew} \
  -digits 1 >> $detail

if {[llength $problems] > 0} {
  foreach problem $problems {
    puts "sta: $problem"
  }
  puts "synthesis timing of $design failed"
  exit 1
}
