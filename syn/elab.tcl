# ----------------------------------------------------------------------------
# elab.tcl
# Structural checks after elaboration
# ----------------------------------------------------------------------------

yosys hierarchy -check -top lgh_lsu
yosys proc
yosys flatten
yosys opt_clean

# Latches
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr

# Loops, undriven and multiply driven nets
yosys check -assert
