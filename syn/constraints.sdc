# ----------------------------------------------------------------------------
# constraints.sdc
# Clock and port timing at 425 MHz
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

# Each port leaves 30% of the cycle (706 ps) to logic and wire outside the
# block. The minimum input delay of 50 ps is the clock-to-output of a neighbor
# flop at the fast corner, and the minimum output delay of -20 ps makes every
# output hold for 20 ps after the edge to cover the hold time of the receiver.
set input_max   706
set input_min   50
set output_max  706
set output_min  -20

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_max  -clock clk $data_inputs
set_input_delay  -min $input_min  -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
