# ----------------------------------------------------------------------------
# lgh_coh_snoop.sby
# Snoop buffer credit proof and covers
# ----------------------------------------------------------------------------

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12
# Reached covers leave witness files only, because VCD doubles the time
cover: vcd off

[engines]
prove: abc pdr
# Boolector finds the credit return trace about ten times faster than yices
cover: smtbmc boolector

[script]
read_slang --top lgh_coh_snoop_fv lgh_pkg.sv lgh_coh_snoop.sv lgh_coh_snoop_fv.sv
prep -top lgh_coh_snoop_fv

[files]
../../rtl/lgh_pkg.sv
../../rtl/lgh_coh_snoop.sv
lgh_coh_snoop_fv.sv
