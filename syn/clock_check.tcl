# ----------------------------------------------------------------------------
# clock_check.tcl
# Clocks that leave the design untimed
# ----------------------------------------------------------------------------

# A clock whose port is missing has no source, and no register is then timed.
# A unit without registers (the AGU) keeps its clock virtual, so that its
# ports are timed against it.
proc clock_problems {} {
  if {[llength [all_clocks]] == 0} {
    return [list "no clock is defined"]
  }
  set problems {}
  if {[llength [all_registers]] > 0} {
    foreach clock [all_clocks] {
      if {[llength [get_property $clock sources]] == 0} {
        lappend problems "clock [get_name $clock] has no source"
      }
    }
  }
  return $problems
}
