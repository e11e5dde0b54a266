// ----------------------------------------------------------------------------
// lgh_up_tb.sv
// Update pipe and cache arrays with flat ports
// ----------------------------------------------------------------------------

module lgh_up_tb
  import lgh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Snoops
    input  logic                   snp_valid_i,
    input  logic [  SNP_IDX_W-1:0] snp_idx_i,
    input  logic [            1:0] snp_msg_i,
    input  logic [     LINE_W-1:0] snp_line_i,
    output logic                   snp_ready_o,
    output logic                   rsp_valid_o,
    output logic [  SNP_IDX_W-1:0] rsp_idx_o,
    output logic [            2:0] rsp_msg_o,
    output logic                   rsp_dirty_o,
    output logic                   rsp_from_wb_o,
    output logic [   WB_IDX_W-1:0] rsp_wb_o,
    output logic [LINE_DATA_W-1:0] rsp_data_o,

    // Store queue side of the atomics unit
    input  logic            sq_valid_i,
    input  logic [     2:0] sq_op_i,
    input  logic [     3:0] sq_amo_i,
    input  logic [     2:0] sq_size_i,
    input  logic [PA_W-1:0] sq_pa_i,
    input  logic [XLEN-1:0] sq_data_i,
    input  logic [     6:0] sq_pos_i,
    input  logic [     8:0] sq_utag_i,
    output logic            sq_ready_o,
    output logic            sq_done_valid_o,
    output logic [     6:0] sq_done_pos_o,
    output logic [XLEN-1:0] sq_done_data_o,
    output logic [XLEN-1:0] sq_done_data_hi_o,
    output logic            sq_done_exc_o,
    input  logic            opnd_valid_i,
    input  logic [     1:0] opnd_slot_i,
    input  logic [XLEN-1:0] opnd_data_i,

    // Atomics into the update pipe
    output logic              amo_req_valid_o,
    output logic [       1:0] amo_req_kind_o,
    output logic [       3:0] amo_req_op_o,
    output logic [       2:0] amo_req_size_o,
    output logic [  PA_W-1:0] amo_req_pa_o,
    output logic [  XLEN-1:0] amo_req_data_o,
    output logic [  XLEN-1:0] amo_req_data_hi_o,
    output logic [  XLEN-1:0] amo_req_cmp_o,
    output logic [  XLEN-1:0] amo_req_cmp_hi_o,
    output logic              amo_ready_o,
    output logic              amo_rsp_valid_o,
    output logic              amo_rsp_performed_o,
    output logic              amo_rsp_shared_o,
    output logic [  XLEN-1:0] amo_rsp_data_o,
    output logic [  XLEN-1:0] amo_rsp_data_hi_o,
    output logic              amo_mshr_valid_o,
    output logic [LINE_W-1:0] amo_mshr_line_o,
    output logic              amo_mshr_upgrade_o,
    output logic [       8:0] amo_mshr_utag_o,
    input  logic              amo_mshr_ready_i,
    output logic              hold_valid_o,
    output logic [LINE_W-1:0] hold_line_o,
    output logic              hold_lr_o,
    input  logic              snp_wait_valid_i,
    input  logic [LINE_W-1:0] snp_wait_line_i,

    // Installs
    input  logic                   inst_valid_i,
    input  logic [ MSHR_IDX_W-1:0] inst_mshr_i,
    input  logic [     LINE_W-1:0] inst_line_i,
    input  logic [            1:0] inst_grant_i,
    input  logic                   inst_upgrade_i,
    input  logic                   inst_sb_head_i,
    input  logic                   inst_amo_i,
    input  logic [LINE_DATA_W-1:0] inst_data_i,
    input  logic [            8:0] inst_utag_i,
    output logic                   inst_ready_o,
    output logic                   installed_valid_o,
    output logic [ MSHR_IDX_W-1:0] installed_mshr_o,
    output logic                   compack_valid_o,
    output logic [ MSHR_IDX_W-1:0] compack_mshr_o,
    input  logic [            1:0] barred_valid_i,
    input  logic [     LINE_W-1:0] barred_line0_i,
    input  logic [     LINE_W-1:0] barred_line1_i,

    // Store buffer
    input  logic                   drain_valid_i,
    input  logic [   SB_IDX_W-1:0] drain_idx_i,
    input  logic [     LINE_W-1:0] drain_line_i,
    input  logic [ LINE_BYTES-1:0] drain_mask_i,
    input  logic [LINE_DATA_W-1:0] drain_data_i,
    output logic                   drain_ready_o,
    output logic                   fail_valid_o,
    output logic [   SB_IDX_W-1:0] fail_idx_o,
    output logic                   fail_shared_o,
    output logic                   done_valid_o,
    output logic [   SB_IDX_W-1:0] done_idx_o,
    input  logic                   head_valid_i,
    input  logic [   SB_IDX_W-1:0] head_idx_i,
    input  logic [     LINE_W-1:0] head_line_i,
    input  logic [ LINE_BYTES-1:0] head_mask_i,
    input  logic [LINE_DATA_W-1:0] head_data_i,

    // Prefetches and probes
    input  logic                   probe_valid_i,
    input  logic [     LINE_W-1:0] probe_line_i,
    input  logic [            8:0] probe_utag_i,
    output logic                   probe_ready_o,
    input  logic                   pf_valid_i,
    input  logic [     LINE_W-1:0] pf_line_i,
    input  logic                   pf_write_i,
    input  logic [            8:0] pf_utag_i,
    output logic                   pf_ready_o,
    output logic                   pf_u2_valid_o,
    output logic                   pf_u2_probe_o,
    output logic                   pf_u2_ask_o,
    output logic [            2:0] pf_u2_msg_o,
    output logic [     LINE_W-1:0] pf_u2_line_o,
    output logic [            8:0] pf_u2_utag_o,

    // Way predictor install
    output logic                   wp_valid_o,
    output logic [      SET_W-1:0] wp_set_o,
    output logic [      WAY_W-1:0] wp_way_o,
    output logic [            8:0] wp_utag_o,

    // Coherence controller
    output logic                   reserve_wb_o,
    output logic                   reserve_compack_o,
    input  logic                   reserve_granted_i,
    input  logic [   WB_IDX_W-1:0] reserve_wb_i,
    output logic                   release_valid_o,
    output logic [   WB_IDX_W-1:0] release_wb_o,
    output logic                   victim_valid_o,
    output logic [     LINE_W-1:0] victim_line_o,
    output logic                   evict_valid_o,
    output logic [   WB_IDX_W-1:0] evict_wb_o,
    output logic [     LINE_W-1:0] evict_line_o,
    output logic [            1:0] evict_state_o,
    output logic [LINE_DATA_W-1:0] evict_data_o,
    output logic                   wb_lookup_valid_o,
    output logic [     LINE_W-1:0] wb_lookup_line_o,
    input  logic                   wb_hit_i,
    input  logic [   WB_IDX_W-1:0] wb_idx_i,
    output logic                   inv_valid_o,
    output logic [     LINE_W-1:0] inv_line_o,
    output logic                   fill_valid_o,
    output logic [     LINE_W-1:0] fill_line_o,
    output logic [ LINE_BYTES-1:0] fill_mask_o,

    // Loads
    input  logic [  LP_N-1:0] ld_valid_i,
    input  logic [LINE_W-1:0] ld_line0_i,
    input  logic [LINE_W-1:0] ld_line1_i,
    input  logic [BANK_W-1:0] ld_bank0_i,
    input  logic [BANK_W-1:0] ld_bank1_i,
    input  logic [       6:0] ld_lq0_i,
    input  logic [       6:0] ld_lq1_i,
    output logic [  LP_N-1:0] ld_gnt_o,
    output logic [  LP_N-1:0] ld_collide_o,
    output logic [       3:0] ld_matches0_o,
    output logic [       3:0] ld_matches1_o,
    output logic [       1:0] ld_state0_o,
    output logic [       1:0] ld_state1_o,
    output logic [  XLEN-1:0] ld_word0_o,
    output logic [  XLEN-1:0] ld_word1_o,
    output logic [WAY_W-1:0] ld_way0_o,
    output logic [WAY_W-1:0] ld_way1_o,

    // Error correction
    input  logic                  inst_poison_i,
    input  logic                  inj_arm_i,
    input  logic [           1:0] inj_array_i,
    input  logic [           7:0] inj_check_i,
    input  logic [      XLEN-1:0] inj_flip_i,
    output logic                  inj_used_o,
    input  logic                  scrub_en_i,
    input  logic                  scrub_valid_i,
    input  logic [     SET_W-1:0] scrub_set_i,
    input  logic [     WAY_W-1:0] scrub_way_i,
    input  logic                  scrub_tag_error_i,
    input  logic [           7:0] scrub_syndrome_i,
    output logic                  scrub_done_o,
    output logic                  event_corrected_o,
    output logic                  event_uncorrectable_o,
    output logic                  event_tag_o,
    output logic                  event_poisoned_o,
    output logic [           1:0] event_array_o,
    output logic [     WAY_W-1:0] event_way_o,
    output logic [           7:0] event_syndrome_o,
    output logic [      PA_W-1:0] event_addr_o,
    output logic                  rsp_poison_o,
    output logic                  evict_poison_o,
    output logic                  amo_rsp_poison_o,
    output logic [           7:0] ld_check0_o,
    output logic [           6:0] ld_tag_check0_o,
    output logic                  ld_poison0_o,
    output logic [WAYS*TAG_W-1:0] ld_tags0_o,
    output logic [    WAYS*7-1:0] ld_tag_checks0_o,
    output logic [    WAYS*2-1:0] ld_states0_o,
    output logic                  lost_valid_o,
    output logic [     SET_W-1:0] lost_set_o
);

  logic                          up_coh_snp_ready;
  coh_snp_t                      coh_up_snp;
  up_snp_rsp_t                   up_coh_snp_rsp_u5;
  logic                          amo_up_req_valid;
  amo_up_req_t                   amo_up_req;
  sq_amo_t                       sq_amo;
  sq_amo_opnd_t                  sq_amo_opnd;
  amo_sq_done_t                  amo_sq_done;
  sb_mshr_req_t                  amo_mshr_req;
  line_event_t                   coh_amo_snp_wait;
  up_amo_rsp_t                   up_amo_rsp_u5;
  mshr_install_t                 mshr_up_install;
  mshr_event_t                   up_installed_u4;
  mshr_event_t                   up_coh_compack_u5;
  fill_update_t                  up_mshr_fill_upd_u4;
  mshr_barred_t                  mshr_up_barred;
  amo_hold_t                     amo_up_hold;
  sb_drain_t                     sb_up_drain;
  up_sb_fail_t                   up_sb_fail_u2;
  up_sb_done_t                   up_sb_done_u4;
  sb_drain_t                     sb_up_head;
  pf_req_t                       pf_up_req;
  pf_req_t                       sb_up_probe;
  wp_install_t                   up_wp_install_u4;
  pf_mshr_req_t                  up_mshr_pf_req_u2;
  up_reserve_t                   up_coh_reserve_u0;
  coh_reserve_t                  coh_up_reserve_u0;
  wb_release_t                   up_coh_wb_release_u3;
  up_evict_t                     up_coh_evict_u4;
  line_event_t                   up_coh_wb_lookup_u2;
  line_event_t                   up_coh_victim_u2;
  wb_match_t                     coh_up_wb_match_u3;
  line_event_t                   up_inv_u4;
  set_event_t                    up_lost_u4;
  up_tag_rd_t                    up_dc_tag_rd_u0;
  dc_up_tag_t                    dc_up_tag_u1;
  up_dc_rd_t                     up_dc_data_rd_u1;
  way_idx_t                      up_dc_data_way_u2;
  line_data_t                    dc_up_data_u2;
  up_dc_wr_t                     up_dc_wr_u3;
  plru_touch_t                   up_dc_touch_u4;
  lp_dc_req_t    [LP_N-1:0]      lp_dc_req_la;
  dc_lp_rd_t     [LP_N-1:0]      dc_lp_rd_lt;
  line_addr_t    [LP_N-1:0]      ld_line;
  bank_idx_t     [LP_N-1:0]      ld_bank;
  logic          [LP_N-1:0][6:0] ld_lq;
  line_addr_t    [LP_N-1:0]      ld_line_q;
  logic          [LP_N-1:0][3:0] ld_matches;
  logic          [LP_N-1:0][1:0] ld_state;
  way_idx_t      [LP_N-1:0]      ld_way;
  xlen_t         [LP_N-1:0]      ld_word;
  line_check_t                   dc_up_check_u2;
  ecc_inject_t                   inject;
  scrub_req_t    [LP_N-1:0]      lp_up_scrub;
  ecc_event_t                    up_event;
  logic          [LP_N-1:0][7:0] ld_check;
  logic          [LP_N-1:0][6:0] ld_tag_check;
  logic          [LP_N-1:0]      ld_poison;

  // --------------------------------------------------------------------------
  // Input packing
  // --------------------------------------------------------------------------

  always_comb begin
    coh_up_snp.idx            = snp_idx_i;
    coh_up_snp.msg            = snp_msg_e'(snp_msg_i);
    coh_up_snp.line           = snp_line_i;

    sq_amo.sq                 = sq_pos_i;
    sq_amo.rob_id             = '0;
    sq_amo.op                 = mem_op_e'(sq_op_i);
    sq_amo.amo                = amo_op_e'(sq_amo_i);
    sq_amo.size               = size_e'(sq_size_i);
    sq_amo.pa                 = sq_pa_i;
    sq_amo.data               = sq_data_i;
    sq_amo.utag               = utag_t'(sq_utag_i);

    sq_amo_opnd.slot          = opnd_slot_i;
    sq_amo_opnd.data          = opnd_data_i;

    coh_amo_snp_wait.valid    = snp_wait_valid_i;
    coh_amo_snp_wait.line     = snp_wait_line_i;

    mshr_up_install.mshr      = inst_mshr_i;
    mshr_up_install.line      = inst_line_i;
    mshr_up_install.grant     = coh_state_e'(inst_grant_i);
    mshr_up_install.upgrade   = inst_upgrade_i;
    mshr_up_install.poison    = inst_poison_i;
    mshr_up_install.sb_head   = inst_sb_head_i;
    mshr_up_install.amo       = inst_amo_i;
    mshr_up_install.data      = inst_data_i;
    mshr_up_install.utag      = utag_t'(inst_utag_i);

    mshr_up_barred            = '0;
    mshr_up_barred.valid[1:0] = barred_valid_i;
    mshr_up_barred.line[0]    = barred_line0_i;
    mshr_up_barred.line[1]    = barred_line1_i;

    sb_up_drain.idx           = drain_idx_i;
    sb_up_drain.line          = drain_line_i;
    sb_up_drain.mask          = drain_mask_i;
    sb_up_drain.data          = drain_data_i;

    sb_up_head.idx            = head_idx_i;
    sb_up_head.line           = head_line_i;
    sb_up_head.mask           = head_mask_i;
    sb_up_head.data           = head_data_i;

    pf_up_req.line            = pf_line_i;
    pf_up_req.write           = pf_write_i;
    pf_up_req.utag            = utag_t'(pf_utag_i);

    sb_up_probe.line          = probe_line_i;
    sb_up_probe.write         = 1'b1;
    sb_up_probe.utag          = utag_t'(probe_utag_i);

    coh_up_reserve_u0.granted = reserve_granted_i;
    coh_up_reserve_u0.wb      = reserve_wb_i;

    inject.arm                = inj_arm_i;
    inject.array              = ecc_array_e'(inj_array_i);
    inject.check_flip         = inj_check_i;
    inject.flip               = inj_flip_i;

    lp_up_scrub               = '0;
    lp_up_scrub[0].valid      = scrub_valid_i;
    lp_up_scrub[0].set        = scrub_set_i;
    lp_up_scrub[0].way        = scrub_way_i;
    lp_up_scrub[0].tag_error  = scrub_tag_error_i;
    lp_up_scrub[0].array      = ECC_ARR_TAG_LP0;
    lp_up_scrub[0].syndrome   = scrub_syndrome_i;

    ld_line                   = {ld_line1_i, ld_line0_i};
    ld_bank                   = {ld_bank1_i, ld_bank0_i};
    ld_lq                     = {ld_lq1_i, ld_lq0_i};
    for (int pipe = 0; pipe < LP_N; pipe++) begin
      lp_dc_req_la[pipe].valid = ld_valid_i[pipe];
      lp_dc_req_la[pipe].set   = ld_line[pipe][SET_W-1:0];
      lp_dc_req_la[pipe].bank  = ld_bank[pipe];
      lp_dc_req_la[pipe].lq    = ld_lq[pipe];
    end
  end

  // The coherence controller registers its writeback search for U3
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coh_up_wb_match_u3 <= '0;
    end else begin
      coh_up_wb_match_u3.hit <= up_coh_wb_lookup_u2.valid && wb_hit_i;
      coh_up_wb_match_u3.wb  <= wb_idx_i;
    end
  end

  // --------------------------------------------------------------------------
  // Units
  // --------------------------------------------------------------------------

  lgh_update_pipe u_up (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .coh_up_snp_valid_i     (snp_valid_i),
      .coh_up_snp_i           (coh_up_snp),
      .up_coh_snp_ready_o     (up_coh_snp_ready),
      .up_coh_snp_rsp_u5_o    (up_coh_snp_rsp_u5),
      .amo_up_req_valid_i     (amo_up_req_valid),
      .amo_up_req_i           (amo_up_req),
      .up_amo_req_ready_o     (amo_ready_o),
      .up_amo_rsp_u5_o        (up_amo_rsp_u5),
      .mshr_up_install_valid_i(inst_valid_i),
      .mshr_up_install_i      (mshr_up_install),
      .up_mshr_install_ready_o(inst_ready_o),
      .up_installed_u4_o      (up_installed_u4),
      .up_coh_compack_u5_o    (up_coh_compack_u5),
      .up_mshr_fill_upd_u4_o  (up_mshr_fill_upd_u4),
      .mshr_up_barred_i       (mshr_up_barred),
      .amo_up_hold_i          (amo_up_hold),
      .sb_up_drain_valid_i    (drain_valid_i),
      .sb_up_drain_i          (sb_up_drain),
      .up_sb_drain_ready_o    (drain_ready_o),
      .up_sb_fail_u2_o        (up_sb_fail_u2),
      .up_sb_done_u4_o        (up_sb_done_u4),
      .sb_up_head_valid_i     (head_valid_i),
      .sb_up_head_i           (sb_up_head),
      .sb_up_probe_valid_i    (probe_valid_i),
      .sb_up_probe_i          (sb_up_probe),
      .up_sb_probe_ready_o    (probe_ready_o),
      .pf_up_req_valid_i      (pf_valid_i),
      .pf_up_req_i            (pf_up_req),
      .up_pf_req_ready_o      (pf_ready_o),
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
      .regs_up_scrub_en_i     (scrub_en_i),
      .lp_up_scrub_i          (lp_up_scrub),
      .up_lq_scrub_done_u4_o  (scrub_done_o),
      .up_regs_event_u4_o     (up_event)
  );

  lgh_amo u_amo (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .sq_amo_valid_i      (sq_valid_i),
      .sq_amo_i            (sq_amo),
      .amo_sq_ready_o      (sq_ready_o),
      .sq_amo_opnd_valid_i (opnd_valid_i),
      .sq_amo_opnd_i       (sq_amo_opnd),
      .amo_sq_done_valid_o (sq_done_valid_o),
      .amo_sq_done_o       (amo_sq_done),
      .amo_up_req_valid_o  (amo_up_req_valid),
      .amo_up_req_o        (amo_up_req),
      .up_amo_req_ready_i  (amo_ready_o),
      .up_amo_rsp_u5_i     (up_amo_rsp_u5),
      .amo_mshr_req_valid_o(amo_mshr_valid_o),
      .amo_mshr_req_o      (amo_mshr_req),
      .mshr_amo_req_ready_i(amo_mshr_ready_i),
      .amo_coh_hold_o      (amo_up_hold),
      .coh_amo_snp_wait_i  (coh_amo_snp_wait),
      .up_amo_inv_u4_i     (up_inv_u4),
      .up_amo_lost_u4_i    (up_lost_u4)
  );

  lgh_dcache u_dc (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .lp_dc_req_la_i       (lp_dc_req_la),
      .dc_lp_gnt_la_o       (ld_gnt_o),
      .dc_lp_rd_lt_o        (dc_lp_rd_lt),
      .lp_dc_touch_lm_i     ('0),
      .up_dc_tag_rd_u0_i    (up_dc_tag_rd_u0),
      .dc_up_tag_u1_o       (dc_up_tag_u1),
      .up_dc_data_rd_u1_i   (up_dc_data_rd_u1),
      .up_dc_data_way_u2_i  (up_dc_data_way_u2),
      .dc_up_data_u2_o      (dc_up_data_u2),
      .dc_up_check_u2_o     (dc_up_check_u2),
      .up_dc_wr_u3_i        (up_dc_wr_u3),
      .up_dc_touch_u4_i     (up_dc_touch_u4),
      .regs_dc_inject_i     (inject),
      .dc_regs_inject_used_o(inj_used_o)
  );

  // --------------------------------------------------------------------------
  // Output unpacking
  // --------------------------------------------------------------------------

  always_comb begin
    snp_ready_o           = up_coh_snp_ready;
    rsp_valid_o           = up_coh_snp_rsp_u5.valid;
    rsp_idx_o             = up_coh_snp_rsp_u5.idx;
    rsp_msg_o             = up_coh_snp_rsp_u5.msg;
    rsp_dirty_o           = up_coh_snp_rsp_u5.dirty;
    rsp_from_wb_o         = up_coh_snp_rsp_u5.from_wb;
    rsp_wb_o              = up_coh_snp_rsp_u5.wb;
    rsp_data_o            = up_coh_snp_rsp_u5.data;

    sq_done_pos_o         = amo_sq_done.sq;
    sq_done_data_o        = amo_sq_done.data;
    sq_done_data_hi_o     = amo_sq_done.data_hi;
    sq_done_exc_o         = amo_sq_done.exc.valid;

    amo_req_valid_o       = amo_up_req_valid;
    amo_req_kind_o        = amo_up_req.kind;
    amo_req_op_o          = amo_up_req.amo;
    amo_req_size_o        = amo_up_req.size;
    amo_req_pa_o          = amo_up_req.pa;
    amo_req_data_o        = amo_up_req.data;
    amo_req_data_hi_o     = amo_up_req.data_hi;
    amo_req_cmp_o         = amo_up_req.cmp;
    amo_req_cmp_hi_o      = amo_up_req.cmp_hi;
    amo_mshr_line_o       = amo_mshr_req.line;
    amo_mshr_upgrade_o    = amo_mshr_req.upgrade;
    amo_mshr_utag_o       = amo_mshr_req.utag;
    hold_valid_o          = amo_up_hold.valid;
    hold_line_o           = amo_up_hold.line;
    hold_lr_o             = amo_up_hold.lr;

    amo_rsp_valid_o       = up_amo_rsp_u5.valid;
    amo_rsp_performed_o   = up_amo_rsp_u5.performed;
    amo_rsp_shared_o      = up_amo_rsp_u5.shared;
    amo_rsp_data_o        = up_amo_rsp_u5.data;
    amo_rsp_data_hi_o     = up_amo_rsp_u5.data_hi;

    installed_valid_o     = up_installed_u4.valid;
    installed_mshr_o      = up_installed_u4.mshr;
    compack_valid_o       = up_coh_compack_u5.valid;
    compack_mshr_o        = up_coh_compack_u5.mshr;

    fail_valid_o          = up_sb_fail_u2.valid;
    fail_idx_o            = up_sb_fail_u2.idx;
    fail_shared_o         = up_sb_fail_u2.shared;
    done_valid_o          = up_sb_done_u4.valid;
    done_idx_o            = up_sb_done_u4.idx;

    reserve_wb_o          = up_coh_reserve_u0.wb && up_coh_reserve_u0.put;
    reserve_compack_o     = up_coh_reserve_u0.compack;
    release_valid_o       = up_coh_wb_release_u3.valid;
    release_wb_o          = up_coh_wb_release_u3.wb;
    victim_valid_o        = up_coh_victim_u2.valid;
    victim_line_o         = up_coh_victim_u2.line;
    evict_valid_o         = up_coh_evict_u4.valid;
    evict_wb_o            = up_coh_evict_u4.wb;
    evict_line_o          = up_coh_evict_u4.line;
    evict_state_o         = up_coh_evict_u4.state;
    evict_data_o          = up_coh_evict_u4.data;
    wb_lookup_valid_o     = up_coh_wb_lookup_u2.valid;
    wb_lookup_line_o      = up_coh_wb_lookup_u2.line;
    inv_valid_o           = up_inv_u4.valid;
    inv_line_o            = up_inv_u4.line;
    fill_valid_o          = up_mshr_fill_upd_u4.valid;
    fill_line_o           = up_mshr_fill_upd_u4.line;
    fill_mask_o           = up_mshr_fill_upd_u4.mask;

    event_corrected_o     = up_event.corrected;
    event_uncorrectable_o = up_event.uncorrectable;
    event_tag_o           = up_event.tag;
    event_poisoned_o      = up_event.poisoned;
    event_array_o         = up_event.array;
    event_way_o           = up_event.way;
    event_syndrome_o      = up_event.syndrome;
    event_addr_o          = up_event.addr;
    rsp_poison_o          = up_coh_snp_rsp_u5.poison;
    evict_poison_o        = up_coh_evict_u4.poison;
    amo_rsp_poison_o      = up_amo_rsp_u5.poison;

    pf_u2_valid_o         = up_mshr_pf_req_u2.valid;
    pf_u2_probe_o         = up_mshr_pf_req_u2.probe;
    pf_u2_ask_o           = up_mshr_pf_req_u2.ask;
    pf_u2_msg_o           = up_mshr_pf_req_u2.msg;
    pf_u2_line_o          = up_mshr_pf_req_u2.line;
    pf_u2_utag_o          = up_mshr_pf_req_u2.utag;

    wp_valid_o            = up_wp_install_u4.valid;
    wp_set_o              = up_wp_install_u4.set;
    wp_way_o              = up_wp_install_u4.way;
    wp_utag_o             = up_wp_install_u4.utag;
  end

  // --------------------------------------------------------------------------
  // Load compare
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    for (int pipe = 0; pipe < LP_N; pipe++) begin
      if (ld_valid_i[pipe]) begin
        ld_line_q[pipe] <= ld_line[pipe];
      end
    end
  end

  always_comb begin
    for (int pipe = 0; pipe < LP_N; pipe++) begin
      ld_collide_o[pipe] = dc_lp_rd_lt[pipe].collide;
      ld_matches[pipe]   = '0;
      ld_state[pipe]     = '0;
      ld_way[pipe]       = '0;
      ld_word[pipe]      = '0;
      ld_check[pipe]     = '0;
      ld_tag_check[pipe] = '0;
      ld_poison[pipe]    = 1'b0;
      for (int way = 0; way < WAYS; way++) begin
        if (dc_lp_rd_lt[pipe].state[way] != COH_I &&
            {dc_lp_rd_lt[pipe].tag[way], ld_line_q[pipe][SET_W-1:0]} == ld_line_q[pipe]) begin
          ld_matches[pipe]   = ld_matches[pipe] + 1'b1;
          ld_state[pipe]     = dc_lp_rd_lt[pipe].state[way];
          ld_way[pipe]       = way_idx_t'(way);
          ld_word[pipe]      = dc_lp_rd_lt[pipe].data[way];
          ld_check[pipe]     = dc_lp_rd_lt[pipe].data_check[way];
          ld_tag_check[pipe] = dc_lp_rd_lt[pipe].tag_check[way];
          ld_poison[pipe]    = dc_lp_rd_lt[pipe].poison[way];
        end
      end
    end
  end

  assign ld_matches0_o    = ld_matches[0];
  assign ld_matches1_o    = ld_matches[1];
  assign ld_state0_o      = ld_state[0];
  assign ld_state1_o      = ld_state[1];
  assign ld_word0_o       = ld_word[0];
  assign ld_word1_o       = ld_word[1];
  assign ld_way0_o        = ld_way[0];
  assign ld_way1_o        = ld_way[1];

  // Pipe 0 read, for the error tests
  assign ld_check0_o      = ld_check[0];
  assign ld_tag_check0_o  = ld_tag_check[0];
  assign ld_poison0_o     = ld_poison[0];
  assign ld_tags0_o       = dc_lp_rd_lt[0].tag;
  assign ld_tag_checks0_o = dc_lp_rd_lt[0].tag_check;
  assign ld_states0_o     = dc_lp_rd_lt[0].state;

  assign lost_valid_o     = up_lost_u4.valid;
  assign lost_set_o       = up_lost_u4.set;

endmodule
