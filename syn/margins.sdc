# ----------------------------------------------------------------------------
# margins.sdc
# Clock uncertainty, derate and port loading
# ----------------------------------------------------------------------------

# ----------------------------------------------------------------------------
# Clock uncertainty
# ----------------------------------------------------------------------------

# Setup keeps 30 ps for the jitter of the clock source and for the variation
# of the clock tree that the flat derate does not cover. Hold keeps 10 ps for
# the clock tree alone, because launch and capture share one edge and its
# jitter.
set_clock_uncertainty -setup 30 [all_clocks]
set_clock_uncertainty -hold  10 [all_clocks]

# ----------------------------------------------------------------------------
# On-chip variation
# ----------------------------------------------------------------------------

# Every cell and net delay, on data and clock paths alike, is taken 5% slow
# as the late arrival and 5% fast as the early one.
set_timing_derate -late  -cell_delay -net_delay -data -clock 1.05
set_timing_derate -early -cell_delay -net_delay -data -clock 0.95

# ----------------------------------------------------------------------------
# Port loading
# ----------------------------------------------------------------------------

# An output drives a few gate inputs of the receiving unit and a short wire
set_load 4 [all_outputs]

# An input is driven as by the smallest buffer that the platform allows
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
