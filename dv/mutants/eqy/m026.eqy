# ----------------------------------------------------------------------------
# m026.eqy
# Equivalence of mutant m026 in the update pipe
# ----------------------------------------------------------------------------

# U2 valid flop of the update pipe. The mutated default assignment is
# overridden whenever U1 holds an operation, and both versions give 0
# otherwise.

# The five stage modules are read as black boxes in both designs, because the
# flattened pipe is too large for eqy. Their files are the same in gold and
# gate, and every black-box input is still compared as a matched net.

[gold]
read_slang --top lgh_update_pipe --blackboxed-module lgh_update_pipe_arb --blackboxed-module lgh_update_pipe_lookup --blackboxed-module lgh_update_pipe_check --blackboxed-module lgh_update_pipe_exec --blackboxed-module lgh_update_pipe_resp gold/lgh_pkg.sv gold/lgh_amo_alu.sv gold/lgh_ecc_enc.sv gold/lgh_ecc_dec.sv gold/lgh_ecc_scrub.sv gold/lgh_update_pipe_arb.sv gold/lgh_update_pipe_lookup.sv gold/lgh_update_pipe_check.sv gold/lgh_update_pipe_exec.sv gold/lgh_update_pipe_resp.sv gold/lgh_update_pipe.sv
prep -top lgh_update_pipe
memory_map
opt_clean

[gate]
read_slang --top lgh_update_pipe --blackboxed-module lgh_update_pipe_arb --blackboxed-module lgh_update_pipe_lookup --blackboxed-module lgh_update_pipe_check --blackboxed-module lgh_update_pipe_exec --blackboxed-module lgh_update_pipe_resp gate/lgh_pkg.sv gate/lgh_amo_alu.sv gate/lgh_ecc_enc.sv gate/lgh_ecc_dec.sv gate/lgh_ecc_scrub.sv gate/lgh_update_pipe_arb.sv gate/lgh_update_pipe_lookup.sv gate/lgh_update_pipe_check.sv gate/lgh_update_pipe_exec.sv gate/lgh_update_pipe_resp.sv gate/lgh_update_pipe.sv
prep -top lgh_update_pipe
memory_map
opt_clean

[strategy sat]
use sat
depth 2
