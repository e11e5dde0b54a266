// ----------------------------------------------------------------------------
// lgh_coh_tb.sv
// Coherence controller and MSHR file with flat ports
// ----------------------------------------------------------------------------

module lgh_coh_tb
  import lgh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Home request channel
    output logic                 req_valid_o,
    output logic [          2:0] req_msg_o,
    output logic [   LINE_W-1:0] req_line_o,
    output logic [    TXN_W-1:0] req_txn_o,
    input  logic [REQ_CLS_N-1:0] req_credit_i,

    // Home snoop channel
    input  logic                  snp_valid_i,
    input  logic [           1:0] snp_msg_i,
    input  logic [    LINE_W-1:0] snp_line_i,
    input  logic [HOME_TAG_W-1:0] snp_tag_i,
    output logic                  snp_credit_o,

    // Home response in
    input  logic              rspi_valid_i,
    input  logic [       1:0] rspi_msg_i,
    input  logic [ TXN_W-1:0] rspi_txn_i,
    input  logic [       1:0] rspi_grant_i,
    input  logic              rspi_beat_i,
    input  logic              rspi_poison_i,
    input  logic [BEAT_W-1:0] rspi_data_i,
    output logic              rspi_credit_o,

    // Home response out
    output logic                  rspo_valid_o,
    output logic [           2:0] rspo_msg_o,
    output logic [    LINE_W-1:0] rspo_line_o,
    output logic [HOME_TAG_W-1:0] rspo_tag_o,
    output logic                  rspo_beat_o,
    output logic                  rspo_dirty_o,
    output logic                  rspo_poison_o,
    output logic [    BEAT_W-1:0] rspo_data_o,
    input  logic [RSPO_CLS_N-1:0] rspo_credit_i,

    // Load pipes
    input  logic [LP_N-1:0]                 lp_req_valid_i,
    input  logic [LP_N-1:0][    LINE_W-1:0] lp_req_line_i,
    input  logic [LP_N-1:0][    LQ_IDX_W:0] lp_req_lq_i,
    input  logic [LP_N-1:0][             8:0] lp_req_utag_i,
    output logic [LP_N-1:0]                 lp_rsp_accepted_o,
    output logic [LP_N-1:0]                 lp_rsp_full_o,
    output logic [LP_N-1:0][MSHR_IDX_W-1:0] lp_rsp_mshr_o,
    input  logic [LP_N-1:0]                 lp_fill_valid_i,
    input  logic [LP_N-1:0][MSHR_IDX_W-1:0] lp_fill_mshr_i,
    input  logic [LP_N-1:0][    BANK_W-1:0] lp_fill_bank_i,
    output logic [LP_N-1:0][      XLEN-1:0] lp_fill_data_o,
    input  logic [LQ_N-1:0]                 lq_free_i,

    // Store buffer
    input  logic              sb_req_valid_i,
    input  logic [LINE_W-1:0] sb_req_line_i,
    input  logic              sb_req_upgrade_i,
    input  logic              sb_req_head_i,
    input  logic [       8:0] sb_req_utag_i,
    output logic              sb_req_ready_o,
    output logic              sb_retry_o,
    input  logic              sb_head_valid_i,
    input  logic [LINE_W-1:0] sb_head_line_i,

    // Atomics
    input  logic              amo_req_valid_i,
    input  logic [LINE_W-1:0] amo_req_line_i,
    input  logic              amo_req_upgrade_i,
    input  logic              amo_req_head_i,
    input  logic [       8:0] amo_req_utag_i,
    output logic              amo_req_ready_o,
    input  logic              hold_valid_i,
    input  logic [LINE_W-1:0] hold_line_i,
    input  logic              hold_lr_i,
    output logic              snp_wait_valid_o,
    output logic [LINE_W-1:0] snp_wait_line_o,

    // Prefetches and probes from U2
    input  logic              pf_req_valid_i,
    input  logic              pf_req_probe_i,
    input  logic              pf_req_ask_i,
    input  logic [       2:0] pf_req_msg_i,
    input  logic [LINE_W-1:0] pf_req_line_i,
    input  logic [       8:0] pf_req_utag_i,
    output logic              pf_req_ready_o,

    // Installs and update-pipe events for the MSHR file
    output logic                               inst_valid_o,
    output logic [ MSHR_IDX_W-1:0]             inst_mshr_o,
    output logic [     LINE_W-1:0]             inst_line_o,
    output logic [            1:0]             inst_grant_o,
    output logic                               inst_upgrade_o,
    output logic                               inst_poison_o,
    output logic                               inst_sb_head_o,
    output logic                               inst_amo_o,
    output logic [LINE_DATA_W-1:0]             inst_data_o,
    output logic [            8:0]             inst_utag_o,
    input  logic                               inst_ready_i,
    input  logic                               installed_valid_i,
    input  logic [ MSHR_IDX_W-1:0]             installed_mshr_i,
    input  logic [     LINE_W-1:0]             installed_line_i,
    input  logic                               fill_upd_valid_i,
    input  logic [     LINE_W-1:0]             fill_upd_line_i,
    input  logic [ LINE_BYTES-1:0]             fill_upd_mask_i,
    input  logic [LINE_DATA_W-1:0]             fill_upd_data_i,
    input  logic                               inv_valid_i,
    input  logic [     LINE_W-1:0]             inv_line_i,
    output logic [     MSHR_N-1:0]             barred_valid_o,
    output logic [     MSHR_N-1:0][LINE_W-1:0] barred_line_o,
    output logic                               retire_valid_o,
    output logic [ MSHR_IDX_W-1:0]             retire_mshr_o,
    output logic [     LINE_W-1:0]             retire_line_o,

    // Update pipe and the coherence controller
    output logic                               up_snp_valid_o,
    output logic [  SNP_IDX_W-1:0]             up_snp_idx_o,
    output logic [            1:0]             up_snp_msg_o,
    output logic [     LINE_W-1:0]             up_snp_line_o,
    input  logic                               up_snp_ready_i,
    input  logic                               snp_rsp_valid_i,
    input  logic [  SNP_IDX_W-1:0]             snp_rsp_idx_i,
    input  logic [            2:0]             snp_rsp_msg_i,
    input  logic                               snp_rsp_dirty_i,
    input  logic                               snp_rsp_poison_i,
    input  logic                               snp_rsp_from_wb_i,
    input  logic [   WB_IDX_W-1:0]             snp_rsp_wb_i,
    input  logic [LINE_DATA_W-1:0]             snp_rsp_data_i,
    input  logic                               reserve_wb_i,
    input  logic                               reserve_put_i,
    input  logic                               reserve_compack_i,
    output logic                               reserve_granted_o,
    output logic [   WB_IDX_W-1:0]             reserve_wb_o,
    input  logic                               wb_release_valid_i,
    input  logic [   WB_IDX_W-1:0]             wb_release_wb_i,
    input  logic                               evict_valid_i,
    input  logic [   WB_IDX_W-1:0]             evict_wb_i,
    input  logic [     LINE_W-1:0]             evict_line_i,
    input  logic [            1:0]             evict_state_i,
    input  logic                               evict_poison_i,
    input  logic [LINE_DATA_W-1:0]             evict_data_i,
    input  logic                               compack_valid_i,
    input  logic [ MSHR_IDX_W-1:0]             compack_mshr_i,
    input  logic [     LINE_W-1:0]             compack_line_i,
    input  logic                               wb_lookup_valid_i,
    input  logic [     LINE_W-1:0]             wb_lookup_line_i,
    input  logic                               victim_valid_i,
    input  logic [     LINE_W-1:0]             victim_line_i,
    output logic                               wb_match_hit_o,
    output logic [   WB_IDX_W-1:0]             wb_match_wb_o,
    output logic [       WB_N-1:0]             wb_lines_valid_o,
    output logic [       WB_N-1:0][LINE_W-1:0] wb_lines_line_o,
    output logic                               wb_retire_o
);

  // --------------------------------------------------------------------------
  // Interconnect
  // --------------------------------------------------------------------------

  home_req_t                coh_home_req;
  home_snp_t                home_coh_snp;
  home_rspi_t               home_coh_rspi;
  home_rspo_t               coh_home_rspo;
  lp_mshr_req_t  [LP_N-1:0] lp_mshr_req_lw;
  mshr_lp_rsp_t  [LP_N-1:0] mshr_lp_rsp_lw;
  lp_fill_rd_t   [LP_N-1:0] lp_mshr_fill_rd_lm;
  sb_mshr_req_t             sb_mshr_req;
  sb_mshr_req_t             amo_mshr_req;
  pf_mshr_req_t             up_mshr_pf_req_u2;
  amo_hold_t                amo_coh_hold;
  line_event_t              coh_amo_snp_wait;
  wb_lines_t                coh_wb_lines;
  logic                     mshr_coh_req_valid;
  home_req_t                mshr_coh_req;
  logic                     coh_mshr_req_ready;
  logic                     coh_mshr_rspi_valid;
  home_rspi_t               coh_mshr_rspi;
  mshr_event_t              coh_mshr_compack;
  mshr_install_t            mshr_up_install;
  mshr_event_t              up_installed_u4;
  fill_update_t             up_mshr_fill_upd_u4;
  line_event_t              up_inv_u4;
  mshr_barred_t             mshr_up_barred;
  mshr_event_t              mshr_lq_retire;
  coh_snp_t                 coh_up_snp;
  up_snp_rsp_t              up_coh_snp_rsp_u5;
  up_reserve_t              up_coh_reserve_u0;
  coh_reserve_t             coh_up_reserve_u0;
  wb_release_t              up_coh_wb_release_u3;
  up_evict_t                up_coh_evict_u4;
  mshr_event_t              up_coh_compack_u5;
  line_event_t              up_coh_wb_lookup_u2;
  line_event_t              up_coh_victim_u2;
  wb_match_t                coh_up_wb_match_u3;

  // --------------------------------------------------------------------------
  // Home side
  // --------------------------------------------------------------------------

  assign req_msg_o = coh_home_req.msg;
  assign req_line_o = coh_home_req.line;
  assign req_txn_o = coh_home_req.txn;

  assign home_coh_snp = '{msg: snp_msg_e'(snp_msg_i), line: snp_line_i, tag: snp_tag_i};

  assign home_coh_rspi = '{
          msg: rspi_msg_e'(rspi_msg_i),
          txn: rspi_txn_i,
          grant: coh_state_e'(rspi_grant_i),
          beat: rspi_beat_i,
          poison: rspi_poison_i,
          data: rspi_data_i
      };

  assign rspo_msg_o = coh_home_rspo.msg;
  assign rspo_line_o = coh_home_rspo.line;
  assign rspo_tag_o = coh_home_rspo.tag;
  assign rspo_beat_o = coh_home_rspo.beat;
  assign rspo_dirty_o = coh_home_rspo.dirty;
  assign rspo_poison_o = coh_home_rspo.poison;
  assign rspo_data_o = coh_home_rspo.data;

  // --------------------------------------------------------------------------
  // Requesters
  // --------------------------------------------------------------------------

  for (genvar pipe = 0; pipe < LP_N; pipe++) begin : g_pipe
    assign lp_mshr_req_lw[pipe] = '{
            valid: lp_req_valid_i[pipe],
            line: lp_req_line_i[pipe],
            lq: lq_pos_t'(lp_req_lq_i[pipe]),
            utag: utag_t'(lp_req_utag_i[pipe])
        };
    assign lp_rsp_accepted_o[pipe] = mshr_lp_rsp_lw[pipe].accepted;
    assign lp_rsp_full_o[pipe] = mshr_lp_rsp_lw[pipe].full;
    assign lp_rsp_mshr_o[pipe] = mshr_lp_rsp_lw[pipe].mshr;
    assign lp_mshr_fill_rd_lm[pipe] = '{
            valid: lp_fill_valid_i[pipe],
            mshr: lp_fill_mshr_i[pipe],
            bank: lp_fill_bank_i[pipe]
        };
  end

  assign sb_mshr_req = '{
          line: sb_req_line_i,
          upgrade: sb_req_upgrade_i,
          head: sb_req_head_i,
          utag: utag_t'(sb_req_utag_i)
      };
  assign amo_mshr_req = '{
          line: amo_req_line_i,
          upgrade: amo_req_upgrade_i,
          head: amo_req_head_i,
          utag: utag_t'(amo_req_utag_i)
      };
  assign amo_coh_hold = '{valid: hold_valid_i, line: hold_line_i, lr: hold_lr_i};
  assign up_mshr_pf_req_u2 = '{
          valid: pf_req_valid_i,
          probe: pf_req_probe_i,
          ask: pf_req_ask_i,
          msg: req_msg_e'(pf_req_msg_i),
          line: pf_req_line_i,
          utag: utag_t'(pf_req_utag_i)
      };
  assign snp_wait_valid_o = coh_amo_snp_wait.valid;
  assign snp_wait_line_o = coh_amo_snp_wait.line;

  // --------------------------------------------------------------------------
  // Update pipe side
  // --------------------------------------------------------------------------

  assign inst_mshr_o = mshr_up_install.mshr;
  assign inst_line_o = mshr_up_install.line;
  assign inst_grant_o = mshr_up_install.grant;
  assign inst_upgrade_o = mshr_up_install.upgrade;
  assign inst_poison_o = mshr_up_install.poison;
  assign inst_sb_head_o = mshr_up_install.sb_head;
  assign inst_amo_o = mshr_up_install.amo;
  assign inst_data_o = mshr_up_install.data;
  assign inst_utag_o = mshr_up_install.utag;

  assign up_installed_u4 = '{
          valid: installed_valid_i,
          mshr: installed_mshr_i,
          line: installed_line_i
      };
  assign up_mshr_fill_upd_u4 = '{
          valid: fill_upd_valid_i,
          line: fill_upd_line_i,
          mask: fill_upd_mask_i,
          data: fill_upd_data_i
      };
  assign up_inv_u4 = '{valid: inv_valid_i, line: inv_line_i};
  assign barred_valid_o = mshr_up_barred.valid;
  assign barred_line_o = mshr_up_barred.line;
  assign retire_valid_o = mshr_lq_retire.valid;
  assign retire_mshr_o = mshr_lq_retire.mshr;
  assign retire_line_o = mshr_lq_retire.line;

  assign up_snp_idx_o = coh_up_snp.idx;
  assign up_snp_msg_o = coh_up_snp.msg;
  assign up_snp_line_o = coh_up_snp.line;

  assign up_coh_snp_rsp_u5 = '{
          valid: snp_rsp_valid_i,
          idx: snp_rsp_idx_i,
          msg: rspo_msg_e'(snp_rsp_msg_i),
          dirty: snp_rsp_dirty_i,
          poison: snp_rsp_poison_i,
          from_wb: snp_rsp_from_wb_i,
          wb: snp_rsp_wb_i,
          data: snp_rsp_data_i
      };
  assign up_coh_reserve_u0 = '{wb: reserve_wb_i, put: reserve_put_i, compack: reserve_compack_i};
  assign reserve_granted_o = coh_up_reserve_u0.granted;
  assign reserve_wb_o = coh_up_reserve_u0.wb;
  assign up_coh_wb_release_u3 = '{valid: wb_release_valid_i, wb: wb_release_wb_i};
  assign up_coh_evict_u4 = '{
          valid: evict_valid_i,
          wb: evict_wb_i,
          line: evict_line_i,
          state: coh_state_e'(evict_state_i),
          poison: evict_poison_i,
          data: evict_data_i
      };
  assign up_coh_compack_u5 = '{
          valid: compack_valid_i,
          mshr: compack_mshr_i,
          line: compack_line_i
      };
  assign up_coh_wb_lookup_u2 = '{valid: wb_lookup_valid_i, line: wb_lookup_line_i};
  assign up_coh_victim_u2 = '{valid: victim_valid_i, line: victim_line_i};
  assign wb_match_hit_o = coh_up_wb_match_u3.hit;
  assign wb_match_wb_o = coh_up_wb_match_u3.wb;
  assign wb_lines_valid_o = coh_wb_lines.valid;
  assign wb_lines_line_o = coh_wb_lines.line;

  // --------------------------------------------------------------------------
  // MSHR file
  // --------------------------------------------------------------------------

  lgh_mshr u_mshr (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .lp_mshr_req_lw_i       (lp_mshr_req_lw),
      .mshr_lp_rsp_lw_o       (mshr_lp_rsp_lw),
      .lp_mshr_fill_rd_lm_i   (lp_mshr_fill_rd_lm),
      .mshr_lp_fill_data_lm_o (lp_fill_data_o),
      .mshr_lp_fill_poison_lm_o(),
      .sb_mshr_req_valid_i    (sb_req_valid_i),
      .sb_mshr_req_i          (sb_mshr_req),
      .mshr_sb_req_ready_o    (sb_req_ready_o),
      .mshr_sb_retry_o        (sb_retry_o),
      .sb_mshr_head_valid_i   (sb_head_valid_i),
      .sb_mshr_head_line_i    (sb_head_line_i),
      .amo_mshr_req_valid_i   (amo_req_valid_i),
      .amo_mshr_req_i         (amo_mshr_req),
      .mshr_amo_req_ready_o   (amo_req_ready_o),
      .amo_mshr_hold_i        (amo_coh_hold),
      .up_mshr_pf_req_u2_i    (up_mshr_pf_req_u2),
      .mshr_up_pf_ready_o     (pf_req_ready_o),
      .home_mshr_get_credit_i (req_credit_i[REQ_CLS_GET]),
      .coh_mshr_wb_lines_i    (coh_wb_lines),
      .mshr_coh_req_valid_o   (mshr_coh_req_valid),
      .mshr_coh_req_o         (mshr_coh_req),
      .coh_mshr_req_ready_i   (coh_mshr_req_ready),
      .coh_mshr_rspi_valid_i  (coh_mshr_rspi_valid),
      .coh_mshr_rspi_i        (coh_mshr_rspi),
      .coh_mshr_compack_i     (coh_mshr_compack),
      .mshr_up_install_valid_o(inst_valid_o),
      .mshr_up_install_o      (mshr_up_install),
      .up_mshr_install_ready_i(inst_ready_i),
      .up_mshr_installed_u4_i (up_installed_u4),
      .up_mshr_fill_upd_u4_i  (up_mshr_fill_upd_u4),
      .up_mshr_inv_u4_i       (up_inv_u4),
      .mshr_up_barred_o       (mshr_up_barred),
      .lq_mshr_free_i         (lq_free_i),
      .mshr_retire_o          (mshr_lq_retire)
  );

  // --------------------------------------------------------------------------
  // Coherence controller
  // --------------------------------------------------------------------------

  // The CompAck checker bounds the credit count by the deepest home buffer
  // of any unit test, which exceeds the 8 queue slots to load that limit.
  defparam u_coh.u_rspo.u_lgh_coh_rspo_credit_sva.GRANT = 16;

  lgh_coh u_coh (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .coh_home_req_valid_o  (req_valid_o),
      .coh_home_req_o        (coh_home_req),
      .home_coh_req_credit_i (req_credit_i),
      .home_coh_snp_valid_i  (snp_valid_i),
      .home_coh_snp_i        (home_coh_snp),
      .coh_home_snp_credit_o (snp_credit_o),
      .home_coh_rspi_valid_i (rspi_valid_i),
      .home_coh_rspi_i       (home_coh_rspi),
      .coh_home_rspi_credit_o(rspi_credit_o),
      .coh_home_rspo_valid_o (rspo_valid_o),
      .coh_home_rspo_o       (coh_home_rspo),
      .home_coh_rspo_credit_i(rspo_credit_i),
      .mshr_coh_req_valid_i  (mshr_coh_req_valid),
      .mshr_coh_req_i        (mshr_coh_req),
      .coh_mshr_req_ready_o  (coh_mshr_req_ready),
      .coh_mshr_rspi_valid_o (coh_mshr_rspi_valid),
      .coh_mshr_rspi_o       (coh_mshr_rspi),
      .coh_mshr_compack_o    (coh_mshr_compack),
      .coh_up_snp_valid_o    (up_snp_valid_o),
      .coh_up_snp_o          (coh_up_snp),
      .up_coh_snp_ready_i    (up_snp_ready_i),
      .up_coh_snp_rsp_u5_i   (up_coh_snp_rsp_u5),
      .up_coh_reserve_u0_i   (up_coh_reserve_u0),
      .coh_up_reserve_u0_o   (coh_up_reserve_u0),
      .up_coh_wb_release_u3_i(up_coh_wb_release_u3),
      .up_coh_evict_u4_i     (up_coh_evict_u4),
      .up_coh_compack_u5_i   (up_coh_compack_u5),
      .up_coh_wb_lookup_u2_i (up_coh_wb_lookup_u2),
      .up_coh_victim_u2_i    (up_coh_victim_u2),
      .coh_up_wb_match_u3_o  (coh_up_wb_match_u3),
      .coh_wb_lines_o        (coh_wb_lines),
      .coh_wb_retire_o       (wb_retire_o),
      .amo_coh_hold_i        (amo_coh_hold),
      .coh_amo_snp_wait_o    (coh_amo_snp_wait)
  );

endmodule
