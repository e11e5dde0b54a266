# ----------------------------------------------------------------------------
# lgh_dcache.sdc
# Data cache clock and port timing at 425 MHz
# ----------------------------------------------------------------------------

set clk_port_name clk_i
set clk_period    2353

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------

create_clock -name clk -period $clk_period [get_ports $clk_port_name]

# ----------------------------------------------------------------------------
# Margins
# ----------------------------------------------------------------------------

# The flow reads a copy of this file from its results folder, and finds the
# shared margins beside SDC_FILE instead.
set sdc_dir [file dirname [file normalize [info script]]]
if {![file exists [file join $sdc_dir margins.sdc]]} {
  set sdc_dir [file dirname $::env(SDC_FILE)]
}
source [file join $sdc_dir margins.sdc]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------

# In the block every path through a port of the data cache starts and ends at
# a flop on the same clock tree: in the load pipes, the update pipe, the
# registers, or the core for the issue port behind the bank request. The port
# delays are therefore referred to the clock as it arrives at a flop of this
# unit, in each corner, instead of to the ideal edge at the clock port. Against
# the port edge, the hold check at the RAM pins asks for the whole insertion
# delay in hold buffers that the block does not need, and the output setup
# check loses it. The flop is bit 0 of the registered bank write, under the
# name that synthesis gives it, and reading this file fails if that name
# changes.
set flop_clock [get_pins {bank_wr_q[0]$_DFFE_PN0P_/CLK}]

# Each input is delayed by its latest arrival at the slow corner and its
# earliest at the fast corner, and each output by the part of the cycle that
# its consumer needs after it. The figures come from the whole-block synthesis
# after buffering, with ideal clocks, no wire delay and the margins above, and
# each row names the logic that drives or takes the port. The bank request
# comes from the load pipe synthesized alone and timed alike, with its inputs
# at their arrivals in the whole block. The output delays leave out the clock
# uncertainty, which the margins apply here again.
proc port_delay {direction ports max min} {
  global flop_clock
  set_${direction}_delay -max $max -clock clk -reference_pin $flop_clock $ports
  set_${direction}_delay -min $min -clock clk -reference_pin $flop_clock $ports
}

# One field of both bank requests. The valid, set and bank lie above the LQ
# position, whose width follows the LQ size.
proc request_bits {field} {
  set ports [get_ports {lp_dc_req_la_i[*]}]
  set width [expr {[llength $ports] / 2}]
  set fields [dict create valid {0 1} set {1 6} bank {7 3} lq [list 10 [expr {$width - 10}]]]
  lassign [dict get $fields $field] first count
  set bits {}
  foreach pipe {0 1} {
    for {set offset $first} {$offset < $first + $count} {incr offset} {
      lappend bits [get_ports "lp_dc_req_la_i\[[expr {($pipe + 1) * $width - 1 - $offset}]\]"]
    }
  }
  return $bits
}

# Inputs                                                           max    min

# Issue port through the index adder, or the LQ replay
port_delay input  [request_bits valid]                           1054     56
port_delay input  [request_bits set]                             1077     59
port_delay input  [request_bits bank]                             982     68
port_delay input  [request_bits lq]                               856     91

# LM tag compare and hit gate
port_delay input  [get_ports {lp_dc_touch_lm_i[*]}]              1277     56

# U0 choice of the update pipe's arbiter
port_delay input  [get_ports {up_dc_tag_rd_u0_i[*]}]             1550     84

# U1 register
port_delay input  [get_ports {up_dc_data_rd_u1_i[*]}]             314     42

# U2 way register
port_delay input  [get_ports {up_dc_data_way_u2_i[*]}]            114     43

# U3 write of the update pipe's execute stage
port_delay input  [get_ports {up_dc_wr_u3_i[*]}]                 1386     60

# U4 register
port_delay input  [get_ports {up_dc_touch_u4_i[*]}]               135     49

# Injection register
port_delay input  [get_ports {regs_dc_inject_i[*]}]               149     42

# Reset, at the port budget of the block (syn/constraints.sdc)
port_delay input  [get_ports rst_ni]                              706     50

# Outputs                                                          max    min

# Park of a denied load in LA
port_delay output [get_ports {dc_lp_gnt_la_o[*]}]                 285     -6

# LT to LM registers of the load pipes
port_delay output [get_ports {dc_lp_rd_lt_o[*]}]                  102      3

# U1 tag compare and victim choice
port_delay output [get_ports {dc_up_tag_u1_o[*]}]                1309      3

# U2 check and correction of the read line
port_delay output [get_ports {dc_up_data_u2_o[*]}]                832     16
port_delay output [get_ports {dc_up_check_u2_o[*]}]               788     21

# ECC status register
port_delay output [get_ports dc_regs_inject_used_o]               114     22
