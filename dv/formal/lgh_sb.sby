# ----------------------------------------------------------------------------
# lgh_sb.sby
# Store buffer order proof by k-induction
# ----------------------------------------------------------------------------

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang --top lgh_sb_fv lgh_pkg.sv lgh_sb.sv lgh_sb_fv.sv lgh_sb_order_fv.sv
prep -top lgh_sb_fv

[files]
../../rtl/lgh_pkg.sv
../../rtl/lgh_sb.sv
lgh_sb_fv.sv
lgh_sb_order_fv.sv
