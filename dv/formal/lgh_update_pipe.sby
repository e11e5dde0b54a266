# ----------------------------------------------------------------------------
# lgh_update_pipe.sby
# Update pipe interlock and snoop wait proof and covers
# ----------------------------------------------------------------------------

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 8
# Reached covers leave witness files only, because VCD doubles the time
cover: vcd off

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top lgh_update_pipe_fv lgh_pkg.sv lgh_ecc_enc.sv lgh_ecc_dec.sv lgh_ecc_scrub.sv lgh_amo_alu.sv lgh_update_pipe_arb.sv lgh_update_pipe_lookup.sv lgh_update_pipe_check.sv lgh_update_pipe_exec.sv lgh_update_pipe_resp.sv lgh_update_pipe.sv lgh_update_pipe_fv.sv
prep -top lgh_update_pipe_fv

[files]
../../rtl/lgh_pkg.sv
../../rtl/lgh_ecc_enc.sv
../../rtl/lgh_ecc_dec.sv
../../rtl/lgh_ecc_scrub.sv
../../rtl/lgh_amo_alu.sv
../../rtl/lgh_update_pipe_arb.sv
../../rtl/lgh_update_pipe_lookup.sv
../../rtl/lgh_update_pipe_check.sv
../../rtl/lgh_update_pipe_exec.sv
../../rtl/lgh_update_pipe_resp.sv
../../rtl/lgh_update_pipe.sv
lgh_update_pipe_fv.sv
