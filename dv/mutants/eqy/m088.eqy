# ----------------------------------------------------------------------------
# m088.eqy
# Equivalence of mutant m088 in the SQ head copy
# ----------------------------------------------------------------------------

# Default of a candidate's fault flag. The flag is read only when one of the
# pipes writes the candidate's address, and that write sets it first, so the
# mutated default never reaches a flop.

[gold]
read_slang --top lgh_sq_head_copy -D LGH_LQ_N=64 -D LGH_SQ_N=48 -D LGH_SB_N=16 -D LGH_MSHR_N=16 -D LGH_WB_N=8 -D LGH_TLB_N=48 gold/lgh_pkg.sv gold/lgh_sq_head_copy.sv
prep -top lgh_sq_head_copy
memory_map
opt_clean

[gate]
read_slang --top lgh_sq_head_copy -D LGH_LQ_N=64 -D LGH_SQ_N=48 -D LGH_SB_N=16 -D LGH_MSHR_N=16 -D LGH_WB_N=8 -D LGH_TLB_N=48 gate/lgh_pkg.sv gate/lgh_sq_head_copy.sv
prep -top lgh_sq_head_copy
memory_map
opt_clean

[strategy sat]
use sat
depth 2
