# ----------------------------------------------------------------------------
# margin_check.tcl
# Margins of the SDC that did not take effect
# ----------------------------------------------------------------------------

# The timer drops a command that names no object or an unknown cell with a
# warning alone. The constraints it holds are therefore written out to
# sdc_file and searched.
proc margin_problems {sdc_file} {
  write_sdc -no_timestamp $sdc_file
  set channel [open $sdc_file r]
  set lines [split [read $channel] "\n"]
  close $channel

  set problems {}
  foreach {pattern name} {{set_clock_uncertainty -setup *} "setup clock uncertainty"
                          {set_clock_uncertainty -hold *}  "hold clock uncertainty"
                          {set_timing_derate -early *}     "early derate"
                          {set_timing_derate -late *}      "late derate"} {
    if {[lsearch -glob $lines $pattern] < 0} {
      lappend problems "no $name in the timed SDC"
    }
  }
  foreach {pattern ports name} [list {set_load *}         [all_outputs]          "an output load" \
                                     {set_driving_cell *} [all_inputs -no_clocks] "a driving cell"] {
    set count [llength [lsearch -all -glob $lines $pattern]]
    if {$count != [llength $ports]} {
      lappend problems "$count SDC lines of $name for [llength $ports] ports"
    }
  }

  # A driven input has a transition at both corners
  foreach port [all_inputs -no_clocks] {
    if {[get_property $port slew_min] <= 0} {
      lappend problems "input [get_full_name $port] has no transition at one corner"
      break
    }
  }

  if {!$::sta_crpr_enabled} {
    lappend problems "clock reconvergence pessimism removal is off"
  }
  return $problems
}
