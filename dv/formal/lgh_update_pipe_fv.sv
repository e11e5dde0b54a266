// ----------------------------------------------------------------------------
// lgh_update_pipe_fv.sv
// Update pipe set interlock and snoop wait proof harness
// ----------------------------------------------------------------------------

module lgh_update_pipe_fv
  import lgh_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     coh_up_snp_valid_i,
    input coh_snp_t                 coh_up_snp_i,
    input logic                     amo_up_req_valid_i,
    input amo_up_req_t              amo_up_req_i,
    input logic                     mshr_up_install_valid_i,
    input mshr_install_t            mshr_up_install_i,
    input mshr_barred_t             mshr_up_barred_i,
    input amo_hold_t                amo_up_hold_i,
    input logic                     sb_up_drain_valid_i,
    input sb_drain_t                sb_up_drain_i,
    input logic                     sb_up_head_valid_i,
    input sb_drain_t                sb_up_head_i,
    input logic                     sb_up_probe_valid_i,
    input pf_req_t                  sb_up_probe_i,
    input logic                     pf_up_req_valid_i,
    input pf_req_t                  pf_up_req_i,
    input coh_reserve_t             coh_up_reserve_u0_i,
    input wb_match_t                coh_up_wb_match_u3_i,
    input dc_up_tag_t               dc_up_tag_u1_i,
    input line_data_t               dc_up_data_u2_i,
    input line_check_t              dc_up_check_u2_i,
    input logic                     regs_up_scrub_en_i,
    input scrub_req_t    [LP_N-1:0] lp_up_scrub_i
);

  // verilog_format: off
  localparam int unsigned WRITE_STAGE = 4;
  localparam int unsigned SNOOP_WAIT  = 4;
  localparam int unsigned WAIT_W      = 4;
  // verilog_format: on

  typedef struct packed {
    logic     valid;
    logic     drain;
    logic     fill;
    logic     prefetch;
    set_idx_t set;
    utag_t    utag;
  } stage_t;

  logic        up_coh_snp_ready;
  logic        up_amo_req_ready;
  logic        up_mshr_install_ready;
  logic        up_sb_drain_ready;
  logic        up_sb_probe_ready;
  logic        up_pf_req_ready;
  up_sb_fail_t up_sb_fail_u2;
  up_reserve_t up_coh_reserve_u0;
  up_tag_rd_t  up_dc_tag_rd_u0;
  pf_mshr_req_t up_mshr_pf_req_u2;
  wp_install_t up_wp_install_u4;
  logic        reset_seen_q;

  // --------------------------------------------------------------------------
  // Reset in the first cycle only
  // --------------------------------------------------------------------------

  initial reset_seen_q = 1'b0;

  always_ff @(posedge clk_i) reset_seen_q <= 1'b1;

  always_comb begin
    if (!reset_seen_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // --------------------------------------------------------------------------
  // Unit under proof
  // --------------------------------------------------------------------------

  // Every input is free. The sources, the arrays and the coherence controller
  // may present anything in any cycle, so no neighbor is modelled.
  lgh_update_pipe #(
      .ECC_EN(1'b1)
  ) u_up (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .coh_up_snp_valid_i     (coh_up_snp_valid_i),
      .coh_up_snp_i           (coh_up_snp_i),
      .up_coh_snp_ready_o     (up_coh_snp_ready),
      .up_coh_snp_rsp_u5_o    (),
      .amo_up_req_valid_i     (amo_up_req_valid_i),
      .amo_up_req_i           (amo_up_req_i),
      .up_amo_req_ready_o     (up_amo_req_ready),
      .up_amo_rsp_u5_o        (),
      .mshr_up_install_valid_i(mshr_up_install_valid_i),
      .mshr_up_install_i      (mshr_up_install_i),
      .up_mshr_install_ready_o(up_mshr_install_ready),
      .up_installed_u4_o      (),
      .up_coh_compack_u5_o    (),
      .up_mshr_fill_upd_u4_o  (),
      .mshr_up_barred_i       (mshr_up_barred_i),
      .amo_up_hold_i          (amo_up_hold_i),
      .sb_up_drain_valid_i    (sb_up_drain_valid_i),
      .sb_up_drain_i          (sb_up_drain_i),
      .up_sb_drain_ready_o    (up_sb_drain_ready),
      .up_sb_fail_u2_o        (up_sb_fail_u2),
      .up_sb_done_u4_o        (),
      .sb_up_head_valid_i     (sb_up_head_valid_i),
      .sb_up_head_i           (sb_up_head_i),
      .sb_up_probe_valid_i    (sb_up_probe_valid_i),
      .sb_up_probe_i          (sb_up_probe_i),
      .up_sb_probe_ready_o    (up_sb_probe_ready),
      .pf_up_req_valid_i      (pf_up_req_valid_i),
      .pf_up_req_i            (pf_up_req_i),
      .up_pf_req_ready_o      (up_pf_req_ready),
      .up_mshr_pf_req_u2_o    (up_mshr_pf_req_u2),
      .up_coh_reserve_u0_o    (up_coh_reserve_u0),
      .coh_up_reserve_u0_i    (coh_up_reserve_u0_i),
      .up_coh_wb_release_u3_o (),
      .up_coh_evict_u4_o      (),
      .up_coh_wb_lookup_u2_o  (),
      .up_coh_victim_u2_o     (),
      .coh_up_wb_match_u3_i   (coh_up_wb_match_u3_i),
      .up_inv_u4_o            (),
      .up_lost_u4_o           (),
      .up_wp_install_u4_o     (up_wp_install_u4),
      .up_dc_tag_rd_u0_o      (up_dc_tag_rd_u0),
      .dc_up_tag_u1_i         (dc_up_tag_u1_i),
      .up_dc_data_rd_u1_o     (),
      .up_dc_data_way_u2_o    (),
      .dc_up_data_u2_i        (dc_up_data_u2_i),
      .dc_up_check_u2_i       (dc_up_check_u2_i),
      .up_dc_wr_u3_o          (),
      .up_dc_touch_u4_o       (),
      .regs_up_scrub_en_i     (regs_up_scrub_en_i),
      .lp_up_scrub_i          (lp_up_scrub_i),
      .up_lq_scrub_done_u4_o  (),
      .up_regs_event_u4_o     ()
  );

  // --------------------------------------------------------------------------
  // Operations between admission and array write
  // --------------------------------------------------------------------------

  // An operation is admitted when U0 reads its tags and every resource it
  // asks for is granted. A drain in U1 is dropped when the drain in U2 fails,
  // and a dropped drain writes nothing.
  logic                   admit;
  stage_t [WRITE_STAGE:1] stage_q;
  logic                   set_conflict;
  logic                   fill_u0;
  logic                   prefetch_u0;
  utag_t                  utag_u0;

  assign admit = up_dc_tag_rd_u0.valid && (!(|up_coh_reserve_u0) || coh_up_reserve_u0_i.granted);

  // An install that brings data fills a way and carries its MSHR's µtag, and
  // a prefetch or probe carries its own to the MSHR request in U2
  assign fill_u0 = mshr_up_install_valid_i && up_mshr_install_ready && !mshr_up_install_i.upgrade;
  assign prefetch_u0 = up_sb_probe_ready || up_pf_req_ready;
  always_comb begin
    utag_u0 = '0;
    if (up_mshr_install_ready) utag_u0 = mshr_up_install_i.utag;
    else if (up_sb_probe_ready) utag_u0 = sb_up_probe_i.utag;
    else if (up_pf_req_ready) utag_u0 = pf_up_req_i.utag;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q[1] <= '{
          valid: admit,
          drain: up_sb_drain_ready,
          fill: fill_u0,
          prefetch: prefetch_u0,
          set: up_dc_tag_rd_u0.set,
          utag: utag_u0
      };
      stage_q[2] <= stage_q[1];
      if (stage_q[1].drain && up_sb_fail_u2.valid) stage_q[2].valid <= 1'b0;
      for (int stage = 3; stage <= WRITE_STAGE; stage++) stage_q[stage] <= stage_q[stage-1];
    end
  end

  always_comb begin
    set_conflict = 1'b0;
    for (int stage = 1; stage <= WRITE_STAGE; stage++) begin
      if (stage_q[stage].valid && stage_q[stage].set == up_dc_tag_rd_u0.set) set_conflict = 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Snoop wait
  // --------------------------------------------------------------------------

  logic                  snoop_waits;
  logic                  snoop_same;
  logic     [WAIT_W-1:0] snoop_wait_q;
  coh_snp_t              snoop_q;

  assign snoop_waits = coh_up_snp_valid_i && !up_coh_snp_ready;
  assign snoop_same  = snoop_wait_q != '0 && coh_up_snp_i == snoop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_wait_q <= '0;
      snoop_q      <= '0;
    end else begin
      snoop_q <= coh_up_snp_i;
      if (!snoop_waits) snoop_wait_q <= '0;
      else if (!snoop_same) snoop_wait_q <= WAIT_W'(1);
      else if (snoop_wait_q != '1) snoop_wait_q <= snoop_wait_q + WAIT_W'(1);
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  always_comb begin
    if (rst_ni) begin
      p_set_interlock : assert (!admit || !set_conflict);
      p_snoop_wait : assert (snoop_wait_q <= WAIT_W'(SNOOP_WAIT));

      // µtags: the install of a fill writes its way's µtag in U4, an
      // UpgradeAck none, and a prefetch or probe asks in U2 with its own
      p_wp_install : assert (up_wp_install_u4.valid == (stage_q[4].valid && stage_q[4].fill));
      p_wp_install_set : assert (!up_wp_install_u4.valid || up_wp_install_u4.set == stage_q[4].set);
      p_wp_install_utag : assert (!up_wp_install_u4.valid || up_wp_install_u4.utag == stage_q[4].utag);
      p_pf_utag : assert (!up_mshr_pf_req_u2.valid || (stage_q[2].prefetch &&
                                                         up_mshr_pf_req_u2.utag == stage_q[2].utag));

    end
  end

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------

  logic snoop_set_busy;
  logic pipe_full;

  always_comb begin
    snoop_set_busy = 1'b0;
    pipe_full      = 1'b1;
    for (int stage = 1; stage <= WRITE_STAGE; stage++) begin
      if (stage_q[stage].valid && stage_q[stage].set == coh_up_snp_i.line[SET_W-1:0]) begin
        snoop_set_busy = 1'b1;
      end
      if (!stage_q[stage].valid) pipe_full = 1'b0;
    end
  end

  always_comb begin
    if (rst_ni) begin
      c_snoop_taken : cover (coh_up_snp_valid_i && up_coh_snp_ready);
      c_snoop_set_busy : cover (snoop_waits && snoop_set_busy);
      c_snoop_wait_limit : cover (snoop_wait_q == WAIT_W'(SNOOP_WAIT));
      c_atomic_taken : cover (amo_up_req_valid_i && up_amo_req_ready);
      c_install_taken : cover (mshr_up_install_valid_i && up_mshr_install_ready);
      c_drain_taken : cover (sb_up_drain_valid_i && up_sb_drain_ready);
      c_drain_failed : cover (up_sb_fail_u2.valid);
      c_drain_dropped : cover (stage_q[1].valid && stage_q[1].drain && up_sb_fail_u2.valid);
      c_drain_held : cover (sb_up_drain_valid_i && !up_sb_drain_ready && up_mshr_install_ready);
      c_probe_taken : cover (sb_up_probe_valid_i && up_sb_probe_ready);
      c_prefetch_taken : cover (pf_up_req_valid_i && up_pf_req_ready);
      c_reserve_refused : cover (up_dc_tag_rd_u0.valid && !admit);
      c_pipe_full : cover (admit && pipe_full);
      c_wp_install : cover (up_wp_install_u4.valid && up_wp_install_u4.utag.valid);
    end
  end

endmodule
