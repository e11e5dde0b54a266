# ----------------------------------------------------------------------------
# lgh_lq.sby
# Load queue squash proof and covers
# ----------------------------------------------------------------------------

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 6
# Reached covers leave witness files only, because VCD doubles the time
cover: vcd off

[engines]
# Yices stalls on the step 3 check once both search ports are driven, and
# bitwuzla reaches every cover in well under a minute
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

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
