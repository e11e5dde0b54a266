# ----------------------------------------------------------------------------
# lgh_mshr.sby
# MSHR file proof by k-induction
# ----------------------------------------------------------------------------

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top lgh_mshr_fv lgh_pkg.sv lgh_mshr_alloc.sv lgh_mshr.sv lgh_mshr_fv.sv
prep -top lgh_mshr_fv

[files]
../../rtl/lgh_pkg.sv
../../rtl/lgh_mshr_alloc.sv
../../rtl/lgh_mshr.sv
lgh_mshr_fv.sv
