// ----------------------------------------------------------------------------
// lgh_update_pipe.sv
// In-order pipe that writes L1 tags, state and data
// ----------------------------------------------------------------------------

module lgh_update_pipe
  import lgh_pkg::*;
#(
    parameter bit ECC_EN = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Snoops
    input  logic        coh_up_snp_valid_i,
    input  coh_snp_t    coh_up_snp_i,
    output logic        up_coh_snp_ready_o,
    output up_snp_rsp_t up_coh_snp_rsp_u5_o,

    // Atomics
    input  logic        amo_up_req_valid_i,
    input  amo_up_req_t amo_up_req_i,
    output logic        up_amo_req_ready_o,
    output up_amo_rsp_t up_amo_rsp_u5_o,

    // Installs
    input  logic          mshr_up_install_valid_i,
    input  mshr_install_t mshr_up_install_i,
    output logic          up_mshr_install_ready_o,
    output mshr_event_t   up_installed_u4_o,
    output mshr_event_t   up_coh_compack_u5_o,
    output fill_update_t  up_mshr_fill_upd_u4_o,
    input  mshr_barred_t  mshr_up_barred_i,
    input  amo_hold_t     amo_up_hold_i,

    // Store buffer
    input  logic        sb_up_drain_valid_i,
    input  sb_drain_t   sb_up_drain_i,
    output logic        up_sb_drain_ready_o,
    output up_sb_fail_t up_sb_fail_u2_o,
    output up_sb_done_t up_sb_done_u4_o,
    input  logic        sb_up_head_valid_i,
    input  sb_drain_t   sb_up_head_i,

    // Prefetches and probes
    input  logic         sb_up_probe_valid_i,
    input  pf_req_t      sb_up_probe_i,
    output logic         up_sb_probe_ready_o,
    input  logic         pf_up_req_valid_i,
    input  pf_req_t      pf_up_req_i,
    output logic         up_pf_req_ready_o,
    output pf_mshr_req_t up_mshr_pf_req_u2_o,

    // Coherence controller
    output up_reserve_t  up_coh_reserve_u0_o,
    input  coh_reserve_t coh_up_reserve_u0_i,
    output wb_release_t  up_coh_wb_release_u3_o,
    output up_evict_t    up_coh_evict_u4_o,
    output line_event_t  up_coh_wb_lookup_u2_o,
    output line_event_t  up_coh_victim_u2_o,
    input  wb_match_t    coh_up_wb_match_u3_i,
    output line_event_t  up_inv_u4_o,
    output set_event_t   up_lost_u4_o,

    // Way predictor
    output wp_install_t  up_wp_install_u4_o,

    // Cache arrays
    output up_tag_rd_t  up_dc_tag_rd_u0_o,
    input  dc_up_tag_t  dc_up_tag_u1_i,
    output up_dc_rd_t   up_dc_data_rd_u1_o,
    output way_idx_t    up_dc_data_way_u2_o,
    input  line_data_t  dc_up_data_u2_i,
    input  line_check_t dc_up_check_u2_i,
    output up_dc_wr_t   up_dc_wr_u3_o,
    output plru_touch_t up_dc_touch_u4_o,

    // Scrubs and error events
    input  logic                  regs_up_scrub_en_i,
    input  scrub_req_t [LP_N-1:0] lp_up_scrub_i,
    output logic                  up_lq_scrub_done_u4_o,
    output ecc_event_t            up_regs_event_u4_o
);

  // U1
  up_op_t                u1_q;
  logic                  look_hit;
  way_idx_t              look_hit_way;
  coh_state_e            look_hit_state;
  logic                  look_free;
  way_idx_t              look_free_way;
  way_idx_t              look_victim_way;
  // Read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  look_victim_ok;
  /* verilator lint_on UNUSEDSIGNAL */
  up_look_t              u1_look;
  logic                  u1_cancel;
  tag_t       [WAYS-1:0] look_tag_fixed;
  logic       [WAYS-1:0] look_tag_error;
  logic       [WAYS-1:0] look_tag_bad;
  way_syn_t              look_tag_syndrome;
  logic                  look_way_valid;
  way_idx_t              data_way_u1;

  // U2
  up_op_t                u2_q;
  way_idx_t              u2_data_way_q;
  up_look_t              u2_look_q;
  logic                  drain_fail_u2;

  // Stages seen by U0
  logic       [     3:0] stage_busy;
  set_idx_t   [     3:0] stage_set;
  scrub_req_t [     2:0] stage_scrub;

  // U3 and U4
  up_op_t                u3_q;
  up_look_t              u3_look_q;
  up_check_t             u3_check_q;
  up_u4_t                u4_d;
  logic                  u4_busy_q;
  set_idx_t              u4_set_q;
  up_dc_wr_t             u4_wr_q;
  scrub_req_t            u4_scrub_req_q;

  // --------------------------------------------------------------------------
  // U0 arbitration
  // --------------------------------------------------------------------------

  function automatic scrub_req_t scrub_stage(logic valid, up_kind_e kind, scrub_req_t scrub);
    scrub_req_t stage;
    stage       = scrub;
    stage.valid = valid && (kind == KIND_SCRUB);
    return stage;
  endfunction

  assign stage_busy = {u4_busy_q, u3_q.valid, u2_q.valid, u1_q.valid};
  assign stage_set = {u4_set_q, u3_q.line[SET_W-1:0], u2_q.line[SET_W-1:0], u1_q.line[SET_W-1:0]};

  assign stage_scrub = {
    scrub_stage(u3_q.valid, u3_q.kind, u3_q.scrub),
    scrub_stage(u2_q.valid, u2_q.kind, u2_q.scrub),
    scrub_stage(u1_q.valid, u1_q.kind, u1_q.scrub)
  };

  lgh_update_pipe_arb #(
      .ECC_EN(ECC_EN)
  ) u_arb (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .coh_up_snp_valid_i     (coh_up_snp_valid_i),
      .coh_up_snp_i           (coh_up_snp_i),
      .up_coh_snp_ready_o     (up_coh_snp_ready_o),
      .amo_up_req_valid_i     (amo_up_req_valid_i),
      .amo_up_req_i           (amo_up_req_i),
      .up_amo_req_ready_o     (up_amo_req_ready_o),
      .mshr_up_install_valid_i(mshr_up_install_valid_i),
      .mshr_up_install_i      (mshr_up_install_i),
      .up_mshr_install_ready_o(up_mshr_install_ready_o),
      .sb_up_drain_valid_i    (sb_up_drain_valid_i),
      .sb_up_drain_i          (sb_up_drain_i),
      .up_sb_drain_ready_o    (up_sb_drain_ready_o),
      .sb_up_head_i           (sb_up_head_i),
      .sb_up_probe_valid_i    (sb_up_probe_valid_i),
      .sb_up_probe_i          (sb_up_probe_i),
      .up_sb_probe_ready_o    (up_sb_probe_ready_o),
      .pf_up_req_valid_i      (pf_up_req_valid_i),
      .pf_up_req_i            (pf_up_req_i),
      .up_pf_req_ready_o      (up_pf_req_ready_o),
      .up_coh_reserve_u0_o    (up_coh_reserve_u0_o),
      .coh_up_reserve_u0_i    (coh_up_reserve_u0_i),
      .up_dc_tag_rd_u0_o      (up_dc_tag_rd_u0_o),
      .regs_up_scrub_en_i     (regs_up_scrub_en_i),
      .lp_up_scrub_i          (lp_up_scrub_i),
      .stage_scrub_i          (stage_scrub),
      .u4_scrub_req_i         (u4_scrub_req_q),
      .stage_busy_i           (stage_busy),
      .stage_set_i            (stage_set),
      .drain_fail_u2_i        (drain_fail_u2),
      .u1_o                   (u1_q)
  );

  // --------------------------------------------------------------------------
  // U1 lookup
  // --------------------------------------------------------------------------

  lgh_update_pipe_lookup #(
      .ECC_EN(ECC_EN)
  ) u_lookup (
      .dc_up_tag_u1_i    (dc_up_tag_u1_i),
      .line_i            (u1_q.line),
      .mshr_up_barred_i  (mshr_up_barred_i),
      .sb_up_head_valid_i(sb_up_head_valid_i),
      .sb_up_head_line_i (sb_up_head_i.line),
      .amo_up_hold_i     (amo_up_hold_i),
      .hit_o             (look_hit),
      .hit_way_o         (look_hit_way),
      .hit_state_o       (look_hit_state),
      .free_o            (look_free),
      .free_way_o        (look_free_way),
      .victim_way_o      (look_victim_way),
      .victim_ok_o       (look_victim_ok),
      .tag_fixed_o       (look_tag_fixed),
      .tag_error_o       (look_tag_error),
      .tag_bad_o         (look_tag_bad),
      .tag_syndrome_o    (look_tag_syndrome)
  );

  always_comb begin
    u1_look              = '0;
    u1_look.hit          = look_hit;
    u1_look.way          = look_hit_way;
    u1_look.state        = look_hit_state;
    u1_look.victim_tag   = look_tag_fixed[look_victim_way];
    u1_look.victim_state = coh_state_e'(dc_up_tag_u1_i.state[look_victim_way]);

    case (u1_q.kind)
      KIND_INSTALL: begin
        if (u1_q.upgrade) begin
          u1_look.perform = look_hit;
        end else begin
          u1_look.perform = 1'b1;
          if (!look_hit && look_free) begin
            u1_look.way = look_free_way;
          end else if (!look_hit) begin
            u1_look.way   = look_victim_way;
            u1_look.evict = 1'b1;
          end
        end
      end
      KIND_DRAIN, KIND_ATOM: begin
        u1_look.perform = look_hit && ((look_hit_state == COH_M) || (look_hit_state == COH_E));
      end
      KIND_SCRUB: begin
        u1_look.way          = u1_q.scrub.way;
        u1_look.hit          = look_way_valid;
        u1_look.state        = coh_state_e'(dc_up_tag_u1_i.state[u1_q.scrub.way]);
        u1_look.victim_tag   = look_tag_fixed[u1_q.scrub.way];
        u1_look.victim_state = u1_look.state;
      end
      default: ;
    endcase

    // Tag check of the chosen way, and the first other way needing a scrub
    u1_look.tag          = look_tag_fixed[u1_look.way];
    u1_look.poison       = dc_up_tag_u1_i.poison[u1_look.way];
    u1_look.tag_error    = look_tag_error[u1_look.way];
    u1_look.tag_bad      = look_tag_bad[u1_look.way];
    u1_look.tag_syndrome = look_tag_syndrome[u1_look.way];
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (look_tag_error[way] && ((way_idx_t'(way) != u1_look.way) ||
          !(u1_look.hit || (u1_q.kind == KIND_INSTALL) || (u1_q.kind == KIND_SCRUB)))) begin
        u1_look.other_error = 1'b1;
        u1_look.other_way   = way_idx_t'(way);
      end
    end

    // Every valid way with an uncorrectable tag is lost, and the lowest is logged
    u1_look.lost = look_tag_bad;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (look_tag_bad[way]) begin
        u1_look.lost_way      = way_idx_t'(way);
        u1_look.lost_tag      = dc_up_tag_u1_i.tag[way];
        u1_look.lost_syndrome = look_tag_syndrome[way];
      end
    end
  end

  assign look_way_valid = coh_state_e'(dc_up_tag_u1_i.state[u1_q.scrub.way]) != COH_I;

  // Line read across the claimed banks. The banks are claimed from the
  // operation alone, so the load grant does not wait for the tag compare.
  // Every way is read, and the way below selects the line in U2.
  always_comb begin
    up_dc_data_rd_u1_o.valid = u1_q.valid && (|u1_q.rd_banks);
    up_dc_data_rd_u1_o.set   = u1_q.line[SET_W-1:0];
    up_dc_data_rd_u1_o.banks = u1_q.rd_banks;
  end

  // A data install reads only for its victim, so it takes the victim way even
  // when it writes a hit or free way, which keeps that choice off the select.
  always_comb begin
    data_way_u1 = look_hit_way;
    if (u1_q.kind == KIND_INSTALL && !u1_q.upgrade) begin
      data_way_u1 = look_victim_way;
    end
    if (u1_q.kind == KIND_SCRUB) begin
      data_way_u1 = u1_q.scrub.way;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u2_data_way_q <= '0;
    end else if (up_dc_data_rd_u1_o.valid) begin
      u2_data_way_q <= data_way_u1;
    end
  end

  assign up_dc_data_way_u2_o = u2_data_way_q;

  // Drains younger than a drain failing in U2 are dropped on their way out of U1
  assign u1_cancel = drain_fail_u2 && (u1_q.kind == KIND_DRAIN);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u2_q      <= '0;
      u2_look_q <= '0;
    end else begin
      u2_q.valid <= u1_q.valid && !u1_cancel;
      if (u1_q.valid) begin
        u2_q       <= u1_q;
        u2_q.valid <= !u1_cancel;
        u2_look_q  <= u1_look;
        if (u1_q.kind == KIND_SCRUB) begin
          u2_q.line <= {u1_look.tag, u1_q.line[SET_W-1:0]};
        end
      end
    end
  end


  // --------------------------------------------------------------------------
  // U2 data check and requests
  // --------------------------------------------------------------------------

  lgh_update_pipe_check #(
      .ECC_EN(ECC_EN)
  ) u_check (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .u2_i                 (u2_q),
      .u2_look_i            (u2_look_q),
      .dc_up_data_u2_i      (dc_up_data_u2_i),
      .dc_up_check_u2_i     (dc_up_check_u2_i),
      .mshr_up_barred_i     (mshr_up_barred_i),
      .drain_fail_u2_o      (drain_fail_u2),
      .up_sb_fail_u2_o      (up_sb_fail_u2_o),
      .up_coh_wb_lookup_u2_o(up_coh_wb_lookup_u2_o),
      .up_coh_victim_u2_o   (up_coh_victim_u2_o),
      .up_mshr_pf_req_u2_o  (up_mshr_pf_req_u2_o),
      .u3_o                 (u3_q),
      .u3_look_o            (u3_look_q),
      .u3_check_o           (u3_check_q)
  );

  // --------------------------------------------------------------------------
  // U3 execute and merge
  // --------------------------------------------------------------------------

  lgh_update_pipe_exec #(
      .ECC_EN(ECC_EN)
  ) u_exec (
      .u3_i                  (u3_q),
      .u3_look_i             (u3_look_q),
      .u3_check_i            (u3_check_q),
      .coh_up_wb_match_u3_i  (coh_up_wb_match_u3_i),
      .up_dc_wr_u3_o         (up_dc_wr_u3_o),
      .up_coh_wb_release_u3_o(up_coh_wb_release_u3_o),
      .u4_o                  (u4_d)
  );

  // --------------------------------------------------------------------------
  // U4 write and U5 responses
  // --------------------------------------------------------------------------

  lgh_update_pipe_resp u_resp (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .u4_i                 (u4_d),
      .u3_valid_i           (u3_q.valid),
      .u3_utag_i            (u3_q.utag),
      .u3_rdata_i           (u3_check_q.rdata),
      .u4_busy_o            (u4_busy_q),
      .u4_set_o             (u4_set_q),
      .u4_wr_o              (u4_wr_q),
      .u4_scrub_req_o       (u4_scrub_req_q),
      .up_dc_touch_u4_o     (up_dc_touch_u4_o),
      .up_inv_u4_o          (up_inv_u4_o),
      .up_lost_u4_o         (up_lost_u4_o),
      .up_wp_install_u4_o   (up_wp_install_u4_o),
      .up_installed_u4_o    (up_installed_u4_o),
      .up_sb_done_u4_o      (up_sb_done_u4_o),
      .up_coh_evict_u4_o    (up_coh_evict_u4_o),
      .up_mshr_fill_upd_u4_o(up_mshr_fill_upd_u4_o),
      .up_regs_event_u4_o   (up_regs_event_u4_o),
      .up_lq_scrub_done_u4_o(up_lq_scrub_done_u4_o),
      .up_coh_snp_rsp_u5_o  (up_coh_snp_rsp_u5_o),
      .up_coh_compack_u5_o  (up_coh_compack_u5_o),
      .up_amo_rsp_u5_o      (up_amo_rsp_u5_o)
  );

endmodule
