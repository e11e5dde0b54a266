# ----------------------------------------------------------------------------
# lgh_way_pred.sby
# Way predictor µtag uniqueness proof and covers
# ----------------------------------------------------------------------------

[tasks]
prove
cover

[options]
# The property is inductive alone. The depth lets the base case reach two
# writes of one hash to one set after reset.
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12
# Reached covers leave witness files only, because VCD doubles the time
cover: vcd off

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top lgh_way_pred_fv lgh_pkg.sv lgh_way_pred.sv lgh_way_pred_fv.sv
prep -top lgh_way_pred_fv

[files]
../../rtl/lgh_pkg.sv
../../rtl/lgh_way_pred.sv
lgh_way_pred_fv.sv
