# ----------------------------------------------------------------------------
# lgh_lq.sby
# Load queue squash proof by k-induction
# ----------------------------------------------------------------------------

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top lgh_lq_fv lgh_pkg.sv lgh_age_prefix.sv lgh_lq_wmo.sv lgh_lq_split.sv lgh_lq_wake.sv lgh_lq_squash.sv lgh_lq.sv lgh_lq_fv.sv
prep -top lgh_lq_fv

[files]
../../rtl/lgh_pkg.sv
../../rtl/lgh_age_prefix.sv
../../rtl/lgh_lq_wmo.sv
../../rtl/lgh_lq_split.sv
../../rtl/lgh_lq_wake.sv
../../rtl/lgh_lq_squash.sv
../../rtl/lgh_lq.sv
lgh_lq_fv.sv
