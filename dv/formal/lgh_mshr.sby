# ----------------------------------------------------------------------------
# lgh_mshr.sby
# MSHR file proof and covers
# ----------------------------------------------------------------------------

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 12
# Reached covers leave witness files only, because VCD doubles the time
cover: vcd off

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top lgh_mshr_fv lgh_pkg.sv lgh_mshr_alloc.sv lgh_mshr.sv lgh_mshr_fv.sv
prep -top lgh_mshr_fv

[files]
../../rtl/lgh_pkg.sv
../../rtl/lgh_mshr_alloc.sv
../../rtl/lgh_mshr.sv
lgh_mshr_fv.sv
