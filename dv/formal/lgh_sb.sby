# ----------------------------------------------------------------------------
# lgh_sb.sby
# Store buffer order proof and covers
# ----------------------------------------------------------------------------

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 20
# Reached covers leave witness files only, because VCD doubles the time
cover: vcd off

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top lgh_sb_fv lgh_pkg.sv lgh_sb.sv lgh_sb_fv.sv lgh_sb_order_fv.sv
prep -top lgh_sb_fv

[files]
../../rtl/lgh_pkg.sv
../../rtl/lgh_sb.sv
lgh_sb_fv.sv
lgh_sb_order_fv.sv
