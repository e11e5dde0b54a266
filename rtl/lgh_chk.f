rtl/chk/lgh_dtlb_chk.sv
rtl/chk/lgh_store_pipe_chk.sv
rtl/chk/lgh_load_pipe_chk.sv
rtl/chk/lgh_sq_chk.sv
rtl/chk/lgh_sq_head_chk.sv
rtl/chk/lgh_lq_chk.sv
rtl/chk/lgh_ssp_chk.sv
rtl/chk/lgh_sb_chk.sv
rtl/chk/lgh_dcache_chk.sv
rtl/chk/lgh_update_pipe_chk.sv
rtl/chk/lgh_amo_chk.sv
rtl/chk/lgh_coh_chk.sv
rtl/chk/lgh_mshr_alloc_chk.sv
rtl/chk/lgh_mshr_chk.sv
rtl/chk/lgh_prefetch_chk.sv
rtl/chk/lgh_way_pred_chk.sv
rtl/chk/lgh_coh_rspo_credit_sva.sv
rtl/chk/lgh_coh_snoop_credit_sva.sv
rtl/chk/lgh_sb_order_sva.sv
rtl/chk/lgh_update_pipe_order_sva.sv
rtl/chk/lgh_mshr_proof_sva.sv
rtl/chk/lgh_lq_squash_sva.sv
rtl/chk/lgh_lq_wmo_sva.sv
rtl/chk/lgh_lq_mode_sva.sv
rtl/chk/lgh_sq_rd_order_sva.sv
rtl/chk/lgh_lsu_chk.sv
