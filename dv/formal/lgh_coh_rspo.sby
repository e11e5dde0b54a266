# ----------------------------------------------------------------------------
# lgh_coh_rspo.sby
# CompAck credit and queue proof by k-induction
# ----------------------------------------------------------------------------

[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang --top lgh_coh_rspo_fv lgh_pkg.sv lgh_coh_rspo.sv lgh_coh_rspo_fv.sv
prep -top lgh_coh_rspo_fv

[files]
../../rtl/lgh_pkg.sv
../../rtl/lgh_coh_rspo.sv
lgh_coh_rspo_fv.sv
