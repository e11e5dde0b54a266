// ----------------------------------------------------------------------------
// lgh_lsu.sv
// Load-store unit and L1 data cache top level
// ----------------------------------------------------------------------------

module lgh_lsu
  import lgh_pkg::*;
#(
    parameter bit STORE_SET_EN = STORE_SET_EN_DEFAULT,
    parameter bit PREFETCH_EN  = PREFETCH_EN_DEFAULT,
    parameter bit ECC_EN       = ECC_EN_DEFAULT,
    parameter bit MISALIGN_EN  = MISALIGN_EN_DEFAULT,
    parameter bit STORE_PIPE2_EN = STORE_PIPE2_EN_DEFAULT,
    localparam int unsigned SP_N = STORE_PIPE2_EN ? 2 : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Dispatch
    input  logic    [DISP_N-1:0] core_lsu_disp_valid_i,
    input  disp_t   [DISP_N-1:0] core_lsu_disp_i,
    output logic                 lsu_core_disp_ready_o,
    output lq_pos_t [DISP_N-1:0] lsu_core_disp_lq_o,
    output sq_pos_t [DISP_N-1:0] lsu_core_disp_sq_o,

    // Load issue
    input  logic      [LP_N-1:0] core_lsu_ld_valid_i,
    input  ld_issue_t [LP_N-1:0] core_lsu_ld_i,
    output logic      [LP_N-1:0] lsu_core_ld_ready_o,

    // Store address and data issue
    input  logic      [SP_N-1:0] core_lsu_st_valid_i,
    input  st_issue_t [SP_N-1:0] core_lsu_st_i,
    output logic      [SP_N-1:0] lsu_core_st_ready_o,
    input  logic      [SP_N-1:0] core_lsu_std_valid_i,
    input  st_data_t  [SP_N-1:0] core_lsu_std_i,

    // Commit, flush and translation context
    input commit_t core_lsu_commit_i,
    input logic    core_lsu_flush_valid_i,
    input flush_t  core_lsu_flush_i,
    input ctx_t    core_lsu_ctx_i,

    // Results
    output logic       [LP_N-1:0] lsu_core_ld_result_valid_o,
    output ld_result_t [LP_N-1:0] lsu_core_ld_result_o,
    output logic       [SP_N-1:0] lsu_core_st_done_valid_o,
    output st_done_t   [SP_N-1:0] lsu_core_st_done_o,
    output logic                  lsu_core_ord_done_valid_o,
    output ord_done_t             lsu_core_ord_done_o,
    output logic                  lsu_core_squash_valid_o,
    output squash_t               lsu_core_squash_o,

    // Page-table walker
    output logic     lsu_ptw_req_valid_o,
    input  logic     ptw_lsu_req_ready_i,
    output ptw_req_t lsu_ptw_req_o,
    input  logic     ptw_lsu_rsp_valid_i,
    input  ptw_rsp_t ptw_lsu_rsp_i,

    // Registers
    input  logic     reg_lsu_req_valid_i,
    input  reg_req_t reg_lsu_req_i,
    output logic     lsu_reg_req_ready_o,
    output logic     lsu_reg_rsp_valid_o,
    output reg_rsp_t lsu_reg_rsp_o,
    output logic     lsu_irq_error_o,

    // Home node
    output logic                  lsu_home_req_valid_o,
    output home_req_t             lsu_home_req_o,
    input  logic [ REQ_CLS_N-1:0] home_lsu_req_credit_i,
    input  logic                  home_lsu_snp_valid_i,
    input  home_snp_t             home_lsu_snp_i,
    output logic                  lsu_home_snp_credit_o,
    input  logic                  home_lsu_rspi_valid_i,
    input  home_rspi_t            home_lsu_rspi_i,
    output logic                  lsu_home_rspi_credit_o,
    output logic                  lsu_home_rspo_valid_o,
    output home_rspo_t            lsu_home_rspo_o,
    input  logic [RSPO_CLS_N-1:0] home_lsu_rspo_credit_i
);

  // --------------------------------------------------------------------------
  // Interconnect
  // --------------------------------------------------------------------------

  // Dispatch positions
  logic    [DISP_N-1:0] core_lsu_disp_accept;
  lq_pos_t [DISP_N-1:0] lq_disp_pos;
  sq_pos_t [DISP_N-1:0] sq_disp_pos;
  logic                 lq_disp_ready;
  logic                 sq_disp_ready;

  // Load pipes
  logic         [LP_N-1:0] lq_lp_replay_soon;
  lq_replay_t   [LP_N-1:0] lq_lp_replay_la;
  lq_pos_t      [LP_N-1:0] lp_lq_info_idx_la;
  lq_info_t     [LP_N-1:0] lq_lp_info_la;
  lp_lq_wb_t    [LP_N-1:0] lp_lq_wb_le;
  lp_dc_req_t   [LP_N-1:0] lp_dc_req_la;
  logic         [LP_N-1:0] dc_lp_gnt_la;
  dc_lp_rd_t    [LP_N-1:0] dc_lp_rd_lt;
  plru_touch_t  [LP_N-1:0] lp_dc_touch_lm;
  tlb_lookup_t  [LP_N-1:0] lp_tlb_lookup_lt;
  tlb_result_t  [LP_N-1:0] tlb_lp_result_lt;
  tlb_miss_t    [LP_N-1:0] lp_tlb_miss_lm;
  tlb_miss_rsp_t [LP_N-1:0] tlb_lp_miss_lm;
  lp_fwd_lt_t   [LP_N-1:0] lp_fwd_lt;
  lp_fwd_lm_t   [LP_N-1:0] lp_fwd_lm;
  fwd_rsp_t     [LP_N-1:0] sq_lp_fwd_lm;
  fwd_rsp_t     [LP_N-1:0] sb_lp_fwd_lm;
  lp_mshr_req_t [LP_N-1:0] lp_mshr_req_lw;
  mshr_lp_rsp_t [LP_N-1:0] mshr_lp_rsp_lw;
  lp_fill_rd_t  [LP_N-1:0] lp_mshr_fill_rd_lm;
  xlen_t        [LP_N-1:0] mshr_lp_fill_data_lm;

  // Way predictor
  set_idx_t     [LP_N-1:0] lp_wp_set_la;
  set_utags_t   [LP_N-1:0] wp_lp_utags_la;
  wp_fix_t      [LP_N-1:0] lp_wp_fix_lw;
  logic         [LP_N-1:0] lp_regs_slow_hit;

  // Store pipes. SQ replays enter pipe 0 alone.
  logic                         sq_sp_replay_soon;
  sq_replay_t                   sq_sp_replay_sa;
  sq_pos_t       [SP_N-1:0]     sp_sq_info_idx_sa;
  sq_info_t      [SP_N-1:0]     sq_sp_info_sa;
  tlb_lookup_t   [SP_N-1:0]     sp_tlb_lookup_st;
  tlb_result_t   [SP_N-1:0]     tlb_sp_result_st;
  tlb_miss_t     [SP_N-1:0]     sp_tlb_miss_sm;
  tlb_miss_rsp_t [SP_N-1:0]     tlb_sp_miss_sm;
  sp_sq_wr_t     [SP_N-1:0]     sp_sq_wr_sm;
  sp_bypass_t    [SP_N-1:0]     sp_lp_bypass_sm;
  sp_viol_t      [SP_N-1:0]     sp_viol_sm;
  sq_pos_t       [SP_N-1:0]     sp_ssp_sq_st;
  logic          [SP_N-1:0]     ssp_sp_hold_sm;
  logic          [SQ_N-1:0]     ssp_sq_wait;

  // Translation
  tlb_wake_t   tlb_wake;
  sfence_req_t sq_tlb_sfence;
  logic        tlb_sq_sfence_done;

  // Store queue, store buffer and atomics
  logic         sq_sb_valid;
  sq_sb_t       sq_sb;
  logic         sb_sq_ready;
  logic         sb_sq_empty;
  sq_order_t    sq_lq_order;
  sq_rd_order_t sq_lq_rd_order;
  logic         sq_amo_valid;
  sq_amo_t      sq_amo;
  logic         amo_sq_ready;
  logic         sq_amo_opnd_valid;
  sq_amo_opnd_t sq_amo_opnd;
  logic         amo_sq_done_valid;
  amo_sq_done_t amo_sq_done;

  // Update pipe sources
  logic          sb_up_drain_valid;
  sb_drain_t     sb_up_drain;
  logic          up_sb_drain_ready;
  up_sb_fail_t   up_sb_fail_u2;
  up_sb_done_t   up_sb_done_u4;
  logic          sb_up_head_valid;
  sb_drain_t     sb_up_head;
  logic          sb_mshr_req_valid;
  sb_mshr_req_t  sb_mshr_req;
  logic          mshr_sb_req_ready;
  logic          amo_up_req_valid;
  amo_up_req_t   amo_up_req;
  logic          up_amo_req_ready;
  up_amo_rsp_t   up_amo_rsp_u5;
  logic          amo_mshr_req_valid;
  sb_mshr_req_t  amo_mshr_req;
  logic          mshr_amo_req_ready;
  amo_hold_t     amo_coh_hold;
  line_event_t   coh_amo_snp_wait;
  logic          mshr_up_install_valid;
  mshr_install_t mshr_up_install;
  logic          up_mshr_install_ready;
  mshr_event_t   up_installed_u4;
  wp_install_t   up_wp_install_u4;
  logic          sb_up_probe_valid;
  pf_req_t       sb_up_probe;
  logic          up_sb_probe_ready;
  logic          pf_up_req_valid;
  pf_req_t       pf_up_req;
  logic          up_pf_req_ready;
  pf_mshr_req_t  up_mshr_pf_req_u2;
  logic          mshr_up_pf_ready;
  mshr_event_t   up_coh_compack_u5;
  fill_update_t  up_mshr_fill_upd_u4;
  mshr_barred_t  mshr_up_barred;
  line_event_t   up_inv_u4;
  set_event_t    up_lost_u4;

  // Cache arrays
  up_tag_rd_t  up_dc_tag_rd_u0;
  dc_up_tag_t  dc_up_tag_u1;
  up_dc_rd_t   up_dc_data_rd_u1;
  way_idx_t    up_dc_data_way_u2;
  line_data_t  dc_up_data_u2;
  line_check_t                  dc_up_check_u2;
  scrub_req_t [LP_N-1:0]    lp_up_scrub;
  logic                         up_lq_scrub_done_u4;
  logic         [LP_N-1:0]      mshr_lp_fill_poison_lm;
  up_dc_wr_t   up_dc_wr_u3;
  plru_touch_t up_dc_touch_u4;

  // Coherence controller
  logic         coh_up_snp_valid;
  coh_snp_t     coh_up_snp;
  logic         up_coh_snp_ready;
  up_snp_rsp_t  up_coh_snp_rsp_u5;
  up_reserve_t  up_coh_reserve_u0;
  coh_reserve_t coh_up_reserve_u0;
  wb_release_t  up_coh_wb_release_u3;
  up_evict_t    up_coh_evict_u4;
  line_event_t  up_coh_wb_lookup_u2;
  line_event_t  up_coh_victim_u2;
  wb_match_t    coh_up_wb_match_u3;
  wb_lines_t    coh_wb_lines;
  logic         coh_wb_retire;
  logic         mshr_coh_req_valid;
  home_req_t    mshr_coh_req;
  logic         coh_mshr_req_ready;
  logic         coh_mshr_rspi_valid;
  home_rspi_t   coh_mshr_rspi;
  mshr_event_t  coh_mshr_compack;
  mshr_event_t  mshr_lq_retire;
  logic         mshr_sb_retry;
  logic         mshr_sb_retire_valid;
  lq_vec_t      lq_mshr_free;

  // Registers. Control, configuration and injection feed the optional units,
  // and an option that is not built leaves its fields unused.
  /* verilator lint_off UNUSEDSIGNAL */
  ctrl_t                        regs_ctrl;
  ecc_inject_t                  regs_ecc_inject;
  ssp_cfg_t                     regs_ssp_cfg;
  pf_cfg_t                      regs_pf_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  ecc_event_t  [ECC_SRC_N-1:0]  ecc_regs_event;
  logic                         ecc_regs_inject_used;
  ssp_stat_t                    ssp_regs_stat;
  pf_stat_t                     pf_regs_stat;

  // Store-set predictor
  lq_vec_t      [SP_N-1:0]      lq_ssp_viol;
  ssp_wait_t    [LP_N-1:0]      ssp_lp_wait_la;

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------

  assign lsu_core_disp_ready_o = lq_disp_ready & sq_disp_ready;
  assign lsu_core_disp_lq_o    = lq_disp_pos;
  assign lsu_core_disp_sq_o    = sq_disp_pos;

  // A slot presented while ready is low allocates nothing, as in a flush
  assign core_lsu_disp_accept  = core_lsu_disp_valid_i & {DISP_N{lsu_core_disp_ready_o}};

  // --------------------------------------------------------------------------
  // Load queue
  // --------------------------------------------------------------------------

  lgh_lq #(
      .SP_N(SP_N)
  ) u_lq (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .core_lq_rvwmo_i       (core_lsu_ctx_i.rvwmo),
      .core_lq_disp_valid_i  (core_lsu_disp_accept),
      .core_lq_disp_i        (core_lsu_disp_i),
      .sq_lq_disp_pos_i      (sq_disp_pos),
      .lq_disp_pos_o         (lq_disp_pos),
      .lq_disp_ready_o       (lq_disp_ready),
      .core_lq_commit_i      (core_lsu_commit_i),
      .core_lq_flush_valid_i (core_lsu_flush_valid_i),
      .core_lq_flush_i       (core_lsu_flush_i),
      .lp_lq_info_idx_la_i   (lp_lq_info_idx_la),
      .lq_lp_info_la_o       (lq_lp_info_la),
      .lq_lp_replay_soon_o   (lq_lp_replay_soon),
      .lq_lp_replay_la_o     (lq_lp_replay_la),
      .lp_lq_wb_le_i         (lp_lq_wb_le),
      .up_lq_inv_u4_i        (up_inv_u4),
      .up_lq_lost_u4_i       (up_lost_u4),
      .sp_lq_viol_sm_i       (sp_viol_sm),
      .sp_lq_addr_sm_i       (sp_sq_wr_sm),
      .core_lq_std_valid_i   (core_lsu_std_valid_i),
      .core_lq_std_i         (core_lsu_std_i),
      .tlb_lq_wake_i         (tlb_wake),
      .up_lq_installed_u4_i  (up_installed_u4),
      .mshr_lq_retire_i      (mshr_lq_retire),
      .coh_lq_wb_retire_i    (coh_wb_retire),
      .up_lq_drain_done_u4_i (up_sb_done_u4),
      .up_lq_scrub_done_u4_i (up_lq_scrub_done_u4),
      .sq_lq_order_i         (sq_lq_order),
      .sq_lq_ord_done_i      (lsu_core_ord_done_valid_o),
      .sq_lq_rd_order_i      (sq_lq_rd_order),
      .lq_mshr_free_o        (lq_mshr_free),
      .lq_core_squash_valid_o(lsu_core_squash_valid_o),
      .lq_core_squash_o      (lsu_core_squash_o),
      .lq_ssp_viol_o         (lq_ssp_viol)
  );

  // --------------------------------------------------------------------------
  // Store queue
  // --------------------------------------------------------------------------

  lgh_sq #(
      .SP_N(SP_N)
  ) u_sq (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .core_sq_disp_valid_i   (core_lsu_disp_accept),
      .core_sq_disp_i         (core_lsu_disp_i),
      .lq_sq_disp_pos_i       (lq_disp_pos),
      .sq_disp_pos_o          (sq_disp_pos),
      .sq_disp_ready_o        (sq_disp_ready),
      .core_sq_commit_i       (core_lsu_commit_i),
      .core_sq_flush_valid_i  (core_lsu_flush_valid_i),
      .core_sq_flush_i        (core_lsu_flush_i),
      .core_sq_std_valid_i    (core_lsu_std_valid_i),
      .core_sq_std_i          (core_lsu_std_i),
      .sp_sq_info_idx_sa_i    (sp_sq_info_idx_sa),
      .sq_sp_info_sa_o        (sq_sp_info_sa),
      .sp_sq_wr_sm_i          (sp_sq_wr_sm),
      .tlb_sq_wake_i          (tlb_wake),
      .sq_sp_replay_soon_o    (sq_sp_replay_soon),
      .sq_sp_replay_sa_o      (sq_sp_replay_sa),
      .ssp_sq_wait_i          (ssp_sq_wait),
      .lp_sq_fwd_lt_i         (lp_fwd_lt),
      .lp_sq_fwd_lm_i         (lp_fwd_lm),
      .sq_lp_fwd_lm_o         (sq_lp_fwd_lm),
      .sq_sb_valid_o          (sq_sb_valid),
      .sq_sb_o                (sq_sb),
      .sb_sq_ready_i          (sb_sq_ready),
      .sb_sq_empty_i          (sb_sq_empty),
      .sq_lq_order_o          (sq_lq_order),
      .sq_lq_rd_order_o       (sq_lq_rd_order),
      .sq_amo_valid_o         (sq_amo_valid),
      .sq_amo_o               (sq_amo),
      .amo_sq_ready_i         (amo_sq_ready),
      .sq_amo_opnd_valid_o    (sq_amo_opnd_valid),
      .sq_amo_opnd_o          (sq_amo_opnd),
      .amo_sq_done_valid_i    (amo_sq_done_valid),
      .amo_sq_done_i          (amo_sq_done),
      .sq_tlb_sfence_o        (sq_tlb_sfence),
      .tlb_sq_sfence_done_i   (tlb_sq_sfence_done),
      .sq_core_ord_done_valid_o(lsu_core_ord_done_valid_o),
      .sq_core_ord_done_o     (lsu_core_ord_done_o)
  );

  // --------------------------------------------------------------------------
  // Store-set predictor
  // --------------------------------------------------------------------------

  if (STORE_SET_EN) begin : g_ssp
    lgh_ssp #(
        .SP_N(SP_N)
    ) u_ssp (
        .clk_i                (clk_i),
        .rst_ni               (rst_ni),
        .core_ssp_disp_valid_i(core_lsu_disp_valid_i),
        .core_ssp_disp_i      (core_lsu_disp_i),
        .lsu_ssp_disp_ready_i (lsu_core_disp_ready_o),
        .lq_ssp_disp_pos_i    (lq_disp_pos),
        .sq_ssp_disp_pos_i    (sq_disp_pos),
        .core_ssp_flush_valid_i(core_lsu_flush_valid_i),
        .core_ssp_flush_sq_i  (core_lsu_flush_i.sq),
        .sp_ssp_addr_sm_i     (sp_sq_wr_sm),
        .sp_ssp_viol_sm_i     (sp_viol_sm),
        .lq_ssp_viol_i        (lq_ssp_viol),
        .lp_ssp_wb_lw_i       (lp_lq_wb_le),
        .lp_ssp_idx_la_i      (lp_lq_info_idx_la),
        .ssp_lp_wait_la_o     (ssp_lp_wait_la),
        .sp_ssp_sq_st_i       (sp_ssp_sq_st),
        .ssp_sp_hold_sm_o     (ssp_sp_hold_sm),
        .ssp_sq_wait_o        (ssp_sq_wait),
        .regs_ssp_enable_i    (regs_ctrl.predictor_en),
        .regs_ssp_cfg_i       (regs_ssp_cfg),
        .ssp_regs_stat_o      (ssp_regs_stat)
    );
  end else begin : g_no_ssp
    // Loads and stores never wait for a prediction, and the pc field stays
    // unused
    /* verilator lint_off UNUSEDSIGNAL */
    lq_vec_t [SP_N-1:0] unused_ssp;
    sq_pos_t [SP_N-1:0] unused_ssp_st;
    assign unused_ssp    = lq_ssp_viol;
    assign unused_ssp_st = sp_ssp_sq_st;
    /* verilator lint_on UNUSEDSIGNAL */
    assign ssp_lp_wait_la = '0;
    assign ssp_sp_hold_sm = '0;
    assign ssp_sq_wait    = '0;
    assign ssp_regs_stat  = '0;
  end

  // --------------------------------------------------------------------------
  // Store buffer
  // --------------------------------------------------------------------------

  lgh_sb #(
      .SP_N(SP_N)
  ) u_sb (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .sq_sb_valid_i         (sq_sb_valid),
      .sq_sb_i               (sq_sb),
      .sb_sq_ready_o         (sb_sq_ready),
      .sb_sq_empty_o         (sb_sq_empty),
      .lp_sb_fwd_lt_i        (lp_fwd_lt),
      .lp_sb_fwd_lm_i        (lp_fwd_lm),
      .sb_lp_fwd_lm_o        (sb_lp_fwd_lm),
      .sb_up_drain_valid_o   (sb_up_drain_valid),
      .sb_up_drain_o         (sb_up_drain),
      .up_sb_drain_ready_i   (up_sb_drain_ready),
      .up_sb_fail_u2_i       (up_sb_fail_u2),
      .up_sb_done_u4_i       (up_sb_done_u4),
      .sb_up_head_valid_o    (sb_up_head_valid),
      .sb_up_head_o          (sb_up_head),
      .sb_mshr_req_valid_o   (sb_mshr_req_valid),
      .sb_mshr_req_o         (sb_mshr_req),
      .mshr_sb_req_ready_i   (mshr_sb_req_ready),
      .mshr_sb_retire_valid_i(mshr_sb_retire_valid),
      .sb_up_probe_valid_o   (sb_up_probe_valid),
      .sb_up_probe_o         (sb_up_probe),
      .up_sb_probe_ready_i   (up_sb_probe_ready)
  );

  // A refused ownership request waits for an MSHR or a writeback entry, or
  // asks again at once when the MSHR file refused it for a passing cause
  assign mshr_sb_retire_valid = mshr_lq_retire.valid | coh_wb_retire | mshr_sb_retry;

  // --------------------------------------------------------------------------
  // Load pipes
  // --------------------------------------------------------------------------

  for (genvar pipe = 0; pipe < LP_N; pipe++) begin : g_lp
    lgh_load_pipe #(
        .MISALIGN_EN(MISALIGN_EN),
        .ECC_EN     (ECC_EN),
        .ECC_ARRAY  ((pipe == 0) ? ECC_ARR_TAG_LP0 : ECC_ARR_TAG_LP1),
        .SP_N       (SP_N)
    ) u_lp (
        .clk_i                  (clk_i),
        .rst_ni                 (rst_ni),
        .core_lp_flush_valid_i  (core_lsu_flush_valid_i),
        .core_lp_flush_i        (core_lsu_flush_i),
        .core_lp_ctx_i          (core_lsu_ctx_i),
        .core_lp_issue_valid_i  (core_lsu_ld_valid_i[pipe]),
        .core_lp_issue_i        (core_lsu_ld_i[pipe]),
        .lp_core_issue_ready_o  (lsu_core_ld_ready_o[pipe]),
        .lq_lp_replay_soon_i    (lq_lp_replay_soon[pipe]),
        .lq_lp_replay_la_i      (lq_lp_replay_la[pipe]),
        .lp_lq_info_idx_la_o    (lp_lq_info_idx_la[pipe]),
        .lq_lp_info_la_i        (lq_lp_info_la[pipe]),
        .ssp_lp_wait_la_i       (ssp_lp_wait_la[pipe]),
        .lp_dc_req_la_o         (lp_dc_req_la[pipe]),
        .dc_lp_gnt_la_i         (dc_lp_gnt_la[pipe]),
        .dc_lp_rd_lt_i          (dc_lp_rd_lt[pipe]),
        .lp_dc_touch_lm_o       (lp_dc_touch_lm[pipe]),
        .lp_wp_set_la_o         (lp_wp_set_la[pipe]),
        .wp_lp_utags_la_i       (wp_lp_utags_la[pipe]),
        .lp_wp_fix_lw_o         (lp_wp_fix_lw[pipe]),
        .regs_lp_wp_off_i       (regs_ctrl.wp_off),
        .lp_regs_slow_hit_o     (lp_regs_slow_hit[pipe]),
        .lp_tlb_lookup_lt_o     (lp_tlb_lookup_lt[pipe]),
        .tlb_lp_result_lt_i     (tlb_lp_result_lt[pipe]),
        .lp_tlb_miss_lm_o       (lp_tlb_miss_lm[pipe]),
        .tlb_lp_miss_lm_i       (tlb_lp_miss_lm[pipe]),
        .lp_fwd_lt_o            (lp_fwd_lt[pipe]),
        .lp_fwd_lm_o            (lp_fwd_lm[pipe]),
        .sq_lp_fwd_lm_i         (sq_lp_fwd_lm[pipe]),
        .sb_lp_fwd_lm_i         (sb_lp_fwd_lm[pipe]),
        .sp_lp_bypass_sm_i      (sp_lp_bypass_sm),
        .sp_lp_viol_sm_i        (sp_viol_sm),
        .up_lp_inv_u4_i         (up_inv_u4),
        .up_lp_lost_u4_i        (up_lost_u4),
        .lp_mshr_req_lw_o       (lp_mshr_req_lw[pipe]),
        .mshr_lp_rsp_lw_i       (mshr_lp_rsp_lw[pipe]),
        .lp_mshr_fill_rd_lm_o   (lp_mshr_fill_rd_lm[pipe]),
        .mshr_lp_fill_data_lm_i (mshr_lp_fill_data_lm[pipe]),
        .mshr_lp_fill_poison_lm_i(mshr_lp_fill_poison_lm[pipe]),
        .lp_up_scrub_o          (lp_up_scrub[pipe]),
        .lp_lq_wb_le_o          (lp_lq_wb_le[pipe]),
        .lp_core_result_valid_o (lsu_core_ld_result_valid_o[pipe]),
        .lp_core_result_o       (lsu_core_ld_result_o[pipe])
    );
  end

  // --------------------------------------------------------------------------
  // Way predictor
  // --------------------------------------------------------------------------

  lgh_way_pred u_wp (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .lp_wp_set_la_i    (lp_wp_set_la),
      .wp_lp_utags_la_o  (wp_lp_utags_la),
      .lp_wp_fix_lw_i    (lp_wp_fix_lw),
      .up_wp_install_u4_i(up_wp_install_u4)
  );

  // --------------------------------------------------------------------------
  // Store-address pipe
  // --------------------------------------------------------------------------

  for (genvar pipe = 0; pipe < SP_N; pipe++) begin : g_sp
    logic       replay_soon;
    sq_replay_t replay_sa;

    // Pipe 1 takes issues alone
    if (pipe == 0) begin : g_replay
      assign replay_soon = sq_sp_replay_soon;
      assign replay_sa   = sq_sp_replay_sa;
    end else begin : g_issue_only
      assign replay_soon = 1'b0;
      assign replay_sa   = '0;
    end

    lgh_store_pipe #(
        .MISALIGN_EN(MISALIGN_EN)
    ) u_sp (
        .clk_i                 (clk_i),
        .rst_ni                (rst_ni),
        .core_sp_flush_valid_i (core_lsu_flush_valid_i),
        .core_sp_flush_i       (core_lsu_flush_i),
        .core_sp_ctx_i         (core_lsu_ctx_i),
        .core_sp_issue_valid_i (core_lsu_st_valid_i[pipe]),
        .core_sp_issue_i       (core_lsu_st_i[pipe]),
        .sp_core_issue_ready_o (lsu_core_st_ready_o[pipe]),
        .sq_sp_replay_soon_i   (replay_soon),
        .sq_sp_replay_sa_i     (replay_sa),
        .sp_sq_info_idx_sa_o   (sp_sq_info_idx_sa[pipe]),
        .sq_sp_info_sa_i       (sq_sp_info_sa[pipe]),
        .sp_tlb_lookup_st_o    (sp_tlb_lookup_st[pipe]),
        .tlb_sp_result_st_i    (tlb_sp_result_st[pipe]),
        .sp_tlb_miss_sm_o      (sp_tlb_miss_sm[pipe]),
        .tlb_sp_miss_sm_i      (tlb_sp_miss_sm[pipe]),
        .sp_ssp_sq_st_o        (sp_ssp_sq_st[pipe]),
        .ssp_sp_hold_sm_i      (ssp_sp_hold_sm[pipe]),
        .sp_sq_wr_sm_o         (sp_sq_wr_sm[pipe]),
        .sp_lp_bypass_sm_o     (sp_lp_bypass_sm[pipe]),
        .sp_viol_sm_o          (sp_viol_sm[pipe]),
        .sp_core_done_valid_o  (lsu_core_st_done_valid_o[pipe]),
        .sp_core_done_o        (lsu_core_st_done_o[pipe])
    );
  end

  // --------------------------------------------------------------------------
  // DTLB
  // --------------------------------------------------------------------------

  lgh_dtlb #(
      .SP_N(SP_N)
  ) u_tlb (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .core_tlb_ctx_i       (core_lsu_ctx_i),
      .lp_tlb_lookup_lt_i   (lp_tlb_lookup_lt),
      .tlb_lp_result_lt_o   (tlb_lp_result_lt),
      .lp_tlb_miss_lm_i     (lp_tlb_miss_lm),
      .tlb_lp_miss_lm_o     (tlb_lp_miss_lm),
      .sp_tlb_lookup_st_i   (sp_tlb_lookup_st),
      .tlb_sp_result_st_o   (tlb_sp_result_st),
      .sp_tlb_miss_sm_i     (sp_tlb_miss_sm),
      .tlb_sp_miss_sm_o     (tlb_sp_miss_sm),
      .tlb_ptw_req_valid_o  (lsu_ptw_req_valid_o),
      .ptw_tlb_req_ready_i  (ptw_lsu_req_ready_i),
      .tlb_ptw_req_o        (lsu_ptw_req_o),
      .ptw_tlb_rsp_valid_i  (ptw_lsu_rsp_valid_i),
      .ptw_tlb_rsp_i        (ptw_lsu_rsp_i),
      .tlb_wake_o           (tlb_wake),
      .sq_tlb_sfence_i      (sq_tlb_sfence),
      .tlb_sq_sfence_done_o (tlb_sq_sfence_done)
  );

  // --------------------------------------------------------------------------
  // Cache arrays
  // --------------------------------------------------------------------------

  lgh_dcache #(
      .ECC_EN(ECC_EN)
  ) u_dc (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .lp_dc_req_la_i    (lp_dc_req_la),
      .dc_lp_gnt_la_o    (dc_lp_gnt_la),
      .dc_lp_rd_lt_o     (dc_lp_rd_lt),
      .lp_dc_touch_lm_i  (lp_dc_touch_lm),
      .up_dc_tag_rd_u0_i (up_dc_tag_rd_u0),
      .dc_up_tag_u1_o    (dc_up_tag_u1),
      .up_dc_data_rd_u1_i(up_dc_data_rd_u1),
      .up_dc_data_way_u2_i(up_dc_data_way_u2),
      .dc_up_data_u2_o   (dc_up_data_u2),
      .dc_up_check_u2_o  (dc_up_check_u2),
      .up_dc_wr_u3_i     (up_dc_wr_u3),
      .up_dc_touch_u4_i  (up_dc_touch_u4),
      .regs_dc_inject_i  (regs_ecc_inject),
      .dc_regs_inject_used_o(ecc_regs_inject_used)
  );

  // --------------------------------------------------------------------------
  // Update pipe
  // --------------------------------------------------------------------------

  lgh_update_pipe #(
      .ECC_EN(ECC_EN)
  ) u_up (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .coh_up_snp_valid_i     (coh_up_snp_valid),
      .coh_up_snp_i           (coh_up_snp),
      .up_coh_snp_ready_o     (up_coh_snp_ready),
      .up_coh_snp_rsp_u5_o    (up_coh_snp_rsp_u5),
      .amo_up_req_valid_i     (amo_up_req_valid),
      .amo_up_req_i           (amo_up_req),
      .up_amo_req_ready_o     (up_amo_req_ready),
      .up_amo_rsp_u5_o        (up_amo_rsp_u5),
      .mshr_up_install_valid_i(mshr_up_install_valid),
      .mshr_up_install_i      (mshr_up_install),
      .up_mshr_install_ready_o(up_mshr_install_ready),
      .up_installed_u4_o      (up_installed_u4),
      .up_coh_compack_u5_o    (up_coh_compack_u5),
      .up_mshr_fill_upd_u4_o  (up_mshr_fill_upd_u4),
      .mshr_up_barred_i       (mshr_up_barred),
      .amo_up_hold_i          (amo_coh_hold),
      .sb_up_drain_valid_i    (sb_up_drain_valid),
      .sb_up_drain_i          (sb_up_drain),
      .up_sb_drain_ready_o    (up_sb_drain_ready),
      .up_sb_fail_u2_o        (up_sb_fail_u2),
      .up_sb_done_u4_o        (up_sb_done_u4),
      .sb_up_head_valid_i     (sb_up_head_valid),
      .sb_up_head_i           (sb_up_head),
      .sb_up_probe_valid_i    (sb_up_probe_valid),
      .sb_up_probe_i          (sb_up_probe),
      .up_sb_probe_ready_o    (up_sb_probe_ready),
      .pf_up_req_valid_i      (pf_up_req_valid),
      .pf_up_req_i            (pf_up_req),
      .up_pf_req_ready_o      (up_pf_req_ready),
      .up_mshr_pf_req_u2_o    (up_mshr_pf_req_u2),
      .up_coh_reserve_u0_o    (up_coh_reserve_u0),
      .coh_up_reserve_u0_i    (coh_up_reserve_u0),
      .up_coh_wb_release_u3_o (up_coh_wb_release_u3),
      .up_coh_evict_u4_o      (up_coh_evict_u4),
      .up_coh_wb_lookup_u2_o  (up_coh_wb_lookup_u2),
      .up_coh_victim_u2_o     (up_coh_victim_u2),
      .coh_up_wb_match_u3_i   (coh_up_wb_match_u3),
      .up_inv_u4_o            (up_inv_u4),
      .up_lost_u4_o           (up_lost_u4),
      .up_wp_install_u4_o     (up_wp_install_u4),
      .up_dc_tag_rd_u0_o      (up_dc_tag_rd_u0),
      .dc_up_tag_u1_i         (dc_up_tag_u1),
      .up_dc_data_rd_u1_o     (up_dc_data_rd_u1),
      .up_dc_data_way_u2_o    (up_dc_data_way_u2),
      .dc_up_data_u2_i        (dc_up_data_u2),
      .up_dc_wr_u3_o          (up_dc_wr_u3),
      .up_dc_touch_u4_o       (up_dc_touch_u4),
      .dc_up_check_u2_i       (dc_up_check_u2),
      .regs_up_scrub_en_i     (regs_ctrl.scrub_en),
      .lp_up_scrub_i          (lp_up_scrub),
      .up_lq_scrub_done_u4_o  (up_lq_scrub_done_u4),
      .up_regs_event_u4_o     (ecc_regs_event[0])
  );

  // --------------------------------------------------------------------------
  // Atomics
  // --------------------------------------------------------------------------

  lgh_amo u_amo (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .sq_amo_valid_i      (sq_amo_valid),
      .sq_amo_i            (sq_amo),
      .amo_sq_ready_o      (amo_sq_ready),
      .sq_amo_opnd_valid_i (sq_amo_opnd_valid),
      .sq_amo_opnd_i       (sq_amo_opnd),
      .amo_sq_done_valid_o (amo_sq_done_valid),
      .amo_sq_done_o       (amo_sq_done),
      .amo_up_req_valid_o  (amo_up_req_valid),
      .amo_up_req_o        (amo_up_req),
      .up_amo_req_ready_i  (up_amo_req_ready),
      .up_amo_rsp_u5_i     (up_amo_rsp_u5),
      .amo_mshr_req_valid_o(amo_mshr_req_valid),
      .amo_mshr_req_o      (amo_mshr_req),
      .mshr_amo_req_ready_i(mshr_amo_req_ready),
      .amo_coh_hold_o      (amo_coh_hold),
      .coh_amo_snp_wait_i  (coh_amo_snp_wait),
      .up_amo_inv_u4_i     (up_inv_u4),
      .up_amo_lost_u4_i    (up_lost_u4)
  );

  // --------------------------------------------------------------------------
  // MSHR file
  // --------------------------------------------------------------------------

  lgh_mshr u_mshr (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .lp_mshr_req_lw_i       (lp_mshr_req_lw),
      .mshr_lp_rsp_lw_o       (mshr_lp_rsp_lw),
      .lp_mshr_fill_rd_lm_i   (lp_mshr_fill_rd_lm),
      .mshr_lp_fill_data_lm_o (mshr_lp_fill_data_lm),
      .mshr_lp_fill_poison_lm_o(mshr_lp_fill_poison_lm),
      .sb_mshr_req_valid_i    (sb_mshr_req_valid),
      .sb_mshr_req_i          (sb_mshr_req),
      .mshr_sb_req_ready_o    (mshr_sb_req_ready),
      .mshr_sb_retry_o        (mshr_sb_retry),
      .sb_mshr_head_valid_i   (sb_up_head_valid),
      .sb_mshr_head_line_i    (sb_up_head.line),
      .amo_mshr_req_valid_i   (amo_mshr_req_valid),
      .amo_mshr_req_i         (amo_mshr_req),
      .mshr_amo_req_ready_o   (mshr_amo_req_ready),
      .amo_mshr_hold_i        (amo_coh_hold),
      .up_mshr_pf_req_u2_i    (up_mshr_pf_req_u2),
      .mshr_up_pf_ready_o     (mshr_up_pf_ready),
      .home_mshr_get_credit_i (home_lsu_req_credit_i[REQ_CLS_GET]),
      .coh_mshr_wb_lines_i    (coh_wb_lines),
      .mshr_coh_req_valid_o   (mshr_coh_req_valid),
      .mshr_coh_req_o         (mshr_coh_req),
      .coh_mshr_req_ready_i   (coh_mshr_req_ready),
      .coh_mshr_rspi_valid_i  (coh_mshr_rspi_valid),
      .coh_mshr_rspi_i        (coh_mshr_rspi),
      .coh_mshr_compack_i     (coh_mshr_compack),
      .mshr_up_install_valid_o(mshr_up_install_valid),
      .mshr_up_install_o      (mshr_up_install),
      .up_mshr_install_ready_i(up_mshr_install_ready),
      .up_mshr_installed_u4_i (up_installed_u4),
      .up_mshr_fill_upd_u4_i  (up_mshr_fill_upd_u4),
      .up_mshr_inv_u4_i       (up_inv_u4),
      .mshr_up_barred_o       (mshr_up_barred),
      .lq_mshr_free_i         (lq_mshr_free),
      .mshr_retire_o          (mshr_lq_retire)
  );

  // --------------------------------------------------------------------------
  // Prefetcher
  // --------------------------------------------------------------------------

  pf_access_t [PF_ACCESS_N-1:0] lsu_pf_access;

  // Sources of a store pipe that the build lacks stay invalid
  always_comb begin
    lsu_pf_access = '0;
    for (int pipe = 0; pipe < LP_N; pipe++) begin
      lsu_pf_access[pipe].valid = lp_lq_wb_le[pipe].valid && lp_lq_wb_le[pipe].pa_valid &&
          (lp_lq_wb_le[pipe].outcome != LDO_FAULT);
      lsu_pf_access[pipe].store = 1'b0;
      lsu_pf_access[pipe].line  = lp_lq_wb_le[pipe].pa[PA_W-1:LINE_OFF_W];
      // va is the load's own address, outside the line of a second pass
      lsu_pf_access[pipe].utag  = '{
          valid: !lp_lq_wb_le[pipe].second,
          hash: utag_hash(lp_lq_wb_le[pipe].va)
      };
    end
    for (int pipe = 0; pipe < SP_N; pipe++) begin
      lsu_pf_access[LP_N+pipe].valid = sp_viol_sm[pipe].valid;
      lsu_pf_access[LP_N+pipe].store = 1'b1;
      lsu_pf_access[LP_N+pipe].line  = sp_viol_sm[pipe].pa[WORD_ADDR_W-1:LINE_OFF_W-WORD_OFF_W];
      lsu_pf_access[LP_N+pipe].utag  = '{
          valid: 1'b1,
          hash: utag_hash({sp_lp_bypass_sm[pipe].va, WORD_OFF_W'(0)})
      };
    end
  end

  if (PREFETCH_EN) begin : g_prefetch
    lgh_prefetch u_prefetch (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .regs_pf_enable_i   (regs_ctrl.prefetch_en),
        .regs_pf_cfg_i      (regs_pf_cfg),
        .pf_regs_stat_o     (pf_regs_stat),
        .lsu_pf_access_i    (lsu_pf_access),
        .pf_up_req_valid_o  (pf_up_req_valid),
        .pf_up_req_o        (pf_up_req),
        .up_pf_req_ready_i  (up_pf_req_ready),
        .up_mshr_pf_req_u2_i(up_mshr_pf_req_u2),
        .mshr_up_pf_ready_i (mshr_up_pf_ready),
        .up_pf_inv_u4_i     (up_inv_u4)
    );
  end else begin : g_no_prefetch
    assign pf_up_req_valid = 1'b0;
    assign pf_up_req       = '0;
    assign pf_regs_stat    = '0;

    // Nothing trains or counts without the prefetcher
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_prefetch;
    assign unused_prefetch = ^{lsu_pf_access, up_pf_req_ready, mshr_up_pf_ready};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // --------------------------------------------------------------------------
  // Coherence controller
  // --------------------------------------------------------------------------

  lgh_coh u_coh (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .coh_home_req_valid_o   (lsu_home_req_valid_o),
      .coh_home_req_o         (lsu_home_req_o),
      .home_coh_req_credit_i  (home_lsu_req_credit_i),
      .home_coh_snp_valid_i   (home_lsu_snp_valid_i),
      .home_coh_snp_i         (home_lsu_snp_i),
      .coh_home_snp_credit_o  (lsu_home_snp_credit_o),
      .home_coh_rspi_valid_i  (home_lsu_rspi_valid_i),
      .home_coh_rspi_i        (home_lsu_rspi_i),
      .coh_home_rspi_credit_o (lsu_home_rspi_credit_o),
      .coh_home_rspo_valid_o  (lsu_home_rspo_valid_o),
      .coh_home_rspo_o        (lsu_home_rspo_o),
      .home_coh_rspo_credit_i (home_lsu_rspo_credit_i),
      .mshr_coh_req_valid_i   (mshr_coh_req_valid),
      .mshr_coh_req_i         (mshr_coh_req),
      .coh_mshr_req_ready_o   (coh_mshr_req_ready),
      .coh_mshr_rspi_valid_o  (coh_mshr_rspi_valid),
      .coh_mshr_rspi_o        (coh_mshr_rspi),
      .coh_mshr_compack_o     (coh_mshr_compack),
      .coh_up_snp_valid_o     (coh_up_snp_valid),
      .coh_up_snp_o           (coh_up_snp),
      .up_coh_snp_ready_i     (up_coh_snp_ready),
      .up_coh_snp_rsp_u5_i    (up_coh_snp_rsp_u5),
      .up_coh_reserve_u0_i    (up_coh_reserve_u0),
      .coh_up_reserve_u0_o    (coh_up_reserve_u0),
      .up_coh_wb_release_u3_i (up_coh_wb_release_u3),
      .up_coh_evict_u4_i      (up_coh_evict_u4),
      .up_coh_compack_u5_i    (up_coh_compack_u5),
      .up_coh_wb_lookup_u2_i  (up_coh_wb_lookup_u2),
      .up_coh_victim_u2_i     (up_coh_victim_u2),
      .coh_up_wb_match_u3_o   (coh_up_wb_match_u3),
      .coh_wb_lines_o         (coh_wb_lines),
      .coh_wb_retire_o        (coh_wb_retire),
      .amo_coh_hold_i         (amo_coh_hold),
      .coh_amo_snp_wait_o     (coh_amo_snp_wait)
  );

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------

  lgh_regs #(
      .STORE_SET_EN(STORE_SET_EN),
      .PREFETCH_EN (PREFETCH_EN),
      .ECC_EN      (ECC_EN),
      .MISALIGN_EN (MISALIGN_EN),
      .STORE_PIPE2_EN(STORE_PIPE2_EN)
  ) u_regs (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .core_regs_rvwmo_i  (core_lsu_ctx_i.rvwmo),
      .reg_regs_valid_i   (reg_lsu_req_valid_i),
      .reg_regs_req_i     (reg_lsu_req_i),
      .regs_reg_ready_o   (lsu_reg_req_ready_o),
      .regs_reg_rsp_valid_o(lsu_reg_rsp_valid_o),
      .regs_reg_rsp_o     (lsu_reg_rsp_o),
      .regs_ctrl_o           (regs_ctrl),
      .ecc_regs_event_i      (ecc_regs_event),
      .regs_ecc_inject_o     (regs_ecc_inject),
      .ecc_regs_inject_used_i(ecc_regs_inject_used),
      .regs_ssp_cfg_o        (regs_ssp_cfg),
      .ssp_regs_stat_i       (ssp_regs_stat),
      .regs_pf_cfg_o         (regs_pf_cfg),
      .pf_regs_stat_i        (pf_regs_stat),
      .lp_regs_slow_hit_i    (lp_regs_slow_hit),
      .regs_irq_error_o      (lsu_irq_error_o)
  );

  // Errors are logged by the update pipe alone
  assign ecc_regs_event[ECC_SRC_N-1:1] = '0;

endmodule
