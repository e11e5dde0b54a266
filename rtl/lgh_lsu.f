rtl/lgh_pkg.sv
rtl/lgh_ram_1r1w.sv
rtl/lgh_ecc_enc.sv
rtl/lgh_ecc_dec.sv
rtl/lgh_ecc_scrub.sv
rtl/lgh_agu.sv
rtl/lgh_dtlb_walk.sv
rtl/lgh_dtlb.sv
rtl/lgh_way_pred.sv
rtl/lgh_load_pipe_ecc.sv
rtl/lgh_load_pipe_lw.sv
rtl/lgh_load_pipe_fast.sv
rtl/lgh_load_pipe.sv
rtl/lgh_store_pipe.sv
rtl/lgh_age_prefix.sv
rtl/lgh_lq_wmo.sv
rtl/lgh_lq_split.sv
rtl/lgh_lq_wake.sv
rtl/lgh_lq_squash.sv
rtl/lgh_lq.sv
rtl/lgh_ssp_ssit.sv
rtl/lgh_ssp_viol.sv
rtl/lgh_ssp.sv
rtl/lgh_sq_fwd.sv
rtl/lgh_sq_head.sv
rtl/lgh_sq_rd_order.sv
rtl/lgh_sq_head_copy.sv
rtl/lgh_sq_write.sv
rtl/lgh_sq_pair.sv
rtl/lgh_sq_group.sv
rtl/lgh_sq_order.sv
rtl/lgh_sq.sv
rtl/lgh_sb.sv
rtl/lgh_dcache.sv
rtl/lgh_update_pipe_arb.sv
rtl/lgh_update_pipe_lookup.sv
rtl/lgh_update_pipe_check.sv
rtl/lgh_update_pipe_exec.sv
rtl/lgh_update_pipe_resp.sv
rtl/lgh_update_pipe.sv
rtl/lgh_amo_alu.sv
rtl/lgh_amo.sv
rtl/lgh_mshr_alloc.sv
rtl/lgh_mshr.sv
rtl/lgh_prefetch.sv
rtl/lgh_coh_snoop.sv
rtl/lgh_coh_wb.sv
rtl/lgh_coh_rspo.sv
rtl/lgh_coh.sv
rtl/lgh_regs.sv
rtl/lgh_lsu.sv
