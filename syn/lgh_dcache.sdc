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

# In the block every input of the data cache is launched, and every output
# captured, by a flop of the load pipes or the update pipe on the same clock
# tree. The port delays are therefore referred to the clock as it arrives at a
# flop of this unit, in each corner, instead of to the ideal edge at the clock
# port. Against the port edge, the hold check at the RAM pins asks for the
# whole insertion delay in hold buffers that the block does not need, and the
# output setup check loses it. The flop is bit 0 of the registered bank write,
# under the name that synthesis gives it, and reading this file fails if that
# name changes.
set flop_clock  [get_pins {bank_wr_q[0]$_DFFE_PN0P_/CLK}]

# Same budgets as syn/constraints.sdc
set input_max   706
set input_min   50
set output_max  706
set output_min  -20

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_max  -clock clk -reference_pin $flop_clock $data_inputs
set_input_delay  -min $input_min  -clock clk -reference_pin $flop_clock $data_inputs
set_output_delay -max $output_max -clock clk -reference_pin $flop_clock [all_outputs]
set_output_delay -min $output_min -clock clk -reference_pin $flop_clock [all_outputs]
