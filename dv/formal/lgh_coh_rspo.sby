# ----------------------------------------------------------------------------
# lgh_coh_rspo.sby
# CompAck credit and queue proof and covers
# ----------------------------------------------------------------------------

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 20
# Reached covers leave witness files only, because VCD doubles the time
cover: vcd off

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top lgh_coh_rspo_fv lgh_pkg.sv lgh_coh_rspo.sv lgh_coh_rspo_fv.sv
prep -top lgh_coh_rspo_fv

[files]
../../rtl/lgh_pkg.sv
../../rtl/lgh_coh_rspo.sv
lgh_coh_rspo_fv.sv
