# ----------------------------------------------------------------------------
# lgh_lq_wmo.sby
# RVWMO squash decision proof and covers
# ----------------------------------------------------------------------------

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 5
# Reached covers leave witness files only, because VCD doubles the time
cover: vcd off

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top lgh_lq_wmo_fv lgh_pkg.sv lgh_age_prefix.sv lgh_lq_wmo.sv lgh_sq_rd_order.sv lgh_lq_wmo_sva.sv lgh_sq_rd_order_sva.sv lgh_lq_wmo_fv.sv
prep -top lgh_lq_wmo_fv

[files]
../../rtl/lgh_pkg.sv
../../rtl/lgh_age_prefix.sv
../../rtl/lgh_lq_wmo.sv
../../rtl/lgh_sq_rd_order.sv
../../rtl/chk/lgh_lq_wmo_sva.sv
../../rtl/chk/lgh_sq_rd_order_sva.sv
lgh_lq_wmo_fv.sv
