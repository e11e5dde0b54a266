# ----------------------------------------------------------------------------
# lgh_coh_snoop.sby
# Snoop buffer credit proof by PDR
# ----------------------------------------------------------------------------

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top lgh_coh_snoop_fv lgh_pkg.sv lgh_coh_snoop.sv lgh_coh_snoop_fv.sv
prep -top lgh_coh_snoop_fv

[files]
../../rtl/lgh_pkg.sv
../../rtl/lgh_coh_snoop.sv
lgh_coh_snoop_fv.sv
