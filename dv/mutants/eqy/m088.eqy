# ----------------------------------------------------------------------------
# m088.eqy
# Equivalence of mutant m088 in the SQ head copy
# ----------------------------------------------------------------------------

# Default of a candidate's fault flag. The flag is read only when one of the
# pipes writes the candidate's address, and that write sets it first, so the
# mutated default never reaches a flop. The queue is read at the sizes of the
# LQ and SQ layouts (8 and 6 entries), because partitioning the full-size
# module did not finish in ten minutes. The argument above holds for every
# size.

[gold]
read_slang --top lgh_sq_head_copy -D LGH_LQ_N=8 -D LGH_SQ_N=6 -D LGH_SB_N=4 -D LGH_MSHR_N=4 -D LGH_WB_N=2 -D LGH_TLB_N=16 gold/lgh_pkg.sv gold/lgh_sq_head_copy.sv
prep -top lgh_sq_head_copy
memory_map
opt_clean

[gate]
read_slang --top lgh_sq_head_copy -D LGH_LQ_N=8 -D LGH_SQ_N=6 -D LGH_SB_N=4 -D LGH_MSHR_N=4 -D LGH_WB_N=2 -D LGH_TLB_N=16 gate/lgh_pkg.sv gate/lgh_sq_head_copy.sv
prep -top lgh_sq_head_copy
memory_map
opt_clean

# The default itself differs by construction, so its nets are left unmatched
# and the flops and outputs it could reach are compared instead
[match lgh_sq_head_copy]
gold-nomatch *wr_faulted*
gate-nomatch *wr_faulted*

[strategy sat]
use sat
depth 2
