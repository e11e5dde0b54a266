// ----------------------------------------------------------------------------
// lgh_load_pipe.sv
// Load pipe with stages LA, LT, LM and LW
// ----------------------------------------------------------------------------

module lgh_load_pipe
  import lgh_pkg::*;
#(
    parameter bit          MISALIGN_EN = MISALIGN_EN_DEFAULT,
    parameter bit          ECC_EN      = 1'b1,
    parameter ecc_array_e  ECC_ARRAY   = ECC_ARR_TAG_LP0,
    parameter int unsigned SP_N        = 2
) (
    input logic clk_i,
    // The bound checker also reads the reset in its disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Flush and translation context
    input logic   core_lp_flush_valid_i,
    input flush_t core_lp_flush_i,
    input ctx_t   core_lp_ctx_i,

    // Issue and replay
    input  logic       core_lp_issue_valid_i,
    input  ld_issue_t  core_lp_issue_i,
    output logic       lp_core_issue_ready_o,
    input  logic       lq_lp_replay_soon_i,
    input  lq_replay_t lq_lp_replay_la_i,
    output lq_pos_t    lp_lq_info_idx_la_o,
    input  lq_info_t   lq_lp_info_la_i,
    input  ssp_wait_t  ssp_lp_wait_la_i,

    // Cache arrays
    output lp_dc_req_t  lp_dc_req_la_o,
    input  logic        dc_lp_gnt_la_i,
    input  dc_lp_rd_t   dc_lp_rd_lt_i,
    output plru_touch_t lp_dc_touch_lm_o,

    // Way predictor and registers
    output set_idx_t   lp_wp_set_la_o,
    input  set_utags_t wp_lp_utags_la_i,
    output wp_fix_t    lp_wp_fix_lw_o,
    input  logic       regs_lp_wp_off_i,
    output logic       lp_regs_slow_hit_o,

    // DTLB
    output tlb_lookup_t   lp_tlb_lookup_lt_o,
    input  tlb_result_t   tlb_lp_result_lt_i,
    output tlb_miss_t     lp_tlb_miss_lm_o,
    input  tlb_miss_rsp_t tlb_lp_miss_lm_i,

    // Forwarding search
    output lp_fwd_lt_t lp_fwd_lt_o,
    output lp_fwd_lm_t lp_fwd_lm_o,
    input  fwd_rsp_t   sq_lp_fwd_lm_i,
    input  fwd_rsp_t   sb_lp_fwd_lm_i,

    // Store pipe and update pipe broadcasts
    input sp_bypass_t  [SP_N-1:0] sp_lp_bypass_sm_i,
    input sp_viol_t    [SP_N-1:0] sp_lp_viol_sm_i,
    input line_event_t            up_lp_inv_u4_i,
    input set_event_t             up_lp_lost_u4_i,

    // MSHR file
    output lp_mshr_req_t lp_mshr_req_lw_o,
    input  mshr_lp_rsp_t mshr_lp_rsp_lw_i,
    output lp_fill_rd_t  lp_mshr_fill_rd_lm_o,
    input  xlen_t        mshr_lp_fill_data_lm_i,
    input  logic         mshr_lp_fill_poison_lm_i,

    // Scrub request
    output scrub_req_t lp_up_scrub_o,

    // Writeback and result
    output lp_lq_wb_t  lp_lq_wb_le_o,
    output logic       lp_core_result_valid_o,
    output ld_result_t lp_core_result_o
);

  logic flush_valid;
  lq_pos_t flush_lq;

  assign flush_valid = core_lp_flush_valid_i;
  assign flush_lq    = core_lp_flush_i.lq;

  // A load against a position at most one full LQ ahead of the head. A flush
  // at the tail of a full LQ names the head's index with the other wrap bit,
  // so the equal-index case is not at or after the limit.
  function automatic logic at_or_after(lq_pos_t lq, lq_pos_t limit);
    return (lq.wrap == limit.wrap) ? (lq.idx >= limit.idx) : (lq.idx < limit.idx);
  endfunction

  // A store against the load's sq_older, counted the same way on the SQ side
  function automatic logic store_before(sq_pos_t store, sq_pos_t limit);
    return (store.wrap == limit.wrap) ? (store.idx < limit.idx) : (store.idx >= limit.idx);
  endfunction

  // A lost way is known by its set alone, so it matches every line of the set
  function automatic logic inv_match(line_event_t inv, set_event_t lost, line_addr_t line);
    return (inv.valid && (inv.line == line)) || (lost.valid && (lost.set == line[SET_W-1:0]));
  endfunction

  // The store is older when the load sits at or after its lq_younger
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic viol_match(sp_viol_t viol, lq_pos_t lq, word_addr_t pa,
                                      byte_mask_t mask);
    logic first_hit;
    logic second_hit;
    first_hit  = (viol.pa == pa) && (|(viol.mask & mask));
    second_hit = (viol.second_pa == pa) && (|(viol.second_mask & mask));
    return viol.valid && at_or_after(lq, viol.lq_younger) && (first_hit || second_hit);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Either store pipe
  function automatic logic viol_any(sp_viol_t [SP_N-1:0] viols, lq_pos_t lq, word_addr_t pa,
                                    byte_mask_t mask);
    logic hit;
    hit = 1'b0;
    for (int pipe = 0; pipe < SP_N; pipe++) begin
      hit = hit | viol_match(viols[pipe], lq, pa, mask);
    end
    return hit;
  endfunction

  // --------------------------------------------------------------------------
  // LA: select, address generation, bank request
  // --------------------------------------------------------------------------

  logic                                 issue_ready_q;
  logic                                 skip_q;
  logic                                 skip_next;
  logic                                 lt_fast_able;
  logic                                 issue_fire;
  logic                                 la_valid;
  logic                                 la_replay;
  logic                                 la_second;
  lq_pos_t                              la_lq;
  xlen_t                                agu_base;
  logic       [              IMM_W-1:0] agu_imm;
  size_e                                agu_size;
  vaddr_t                               agu_va;
  vaddr_t                               agu_pass_va;
  byte_mask_t                           agu_mask;
  byte_mask_t                           agu_second_mask;
  logic                                 agu_split;
  logic                                 agu_cross_page;
  exc_t                                 agu_exc;
  logic       [           LINE_OFF_W:0] issue_line_sum;
  set_idx_t                             issue_set_plain;
  set_idx_t                             issue_set_carried;
  logic       [PAGE_OFF_W-1:WORD_OFF_W] replay_word;
  set_idx_t                             la_set;
  bank_idx_t                            la_bank;
  logic                                 la_turned;
  logic                                 la_denied;
  ld_ctl_t                              la_ctl;

  // The ready flop comes out of reset set so that an issue can be accepted in
  // the first cycle after reset, and it is masked while reset is asserted.
  // It is also cleared for the skipped slot, which ends a run of fast results
  // held behind a slow one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_ready_q <= 1'b1;
      skip_q        <= 1'b0;
    end else begin
      issue_ready_q <= !lq_lp_replay_soon_i && !skip_next;
      skip_q        <= skip_next;
    end
  end

  assign lp_core_issue_ready_o = issue_ready_q && rst_ni;

  assign la_replay             = lq_lp_replay_la_i.valid;
  assign la_second             = la_replay && lq_lp_replay_la_i.second;
  assign issue_fire            = core_lp_issue_valid_i && lp_core_issue_ready_o && !la_replay;
  assign la_valid              = la_replay || issue_fire;
  assign la_lq                 = la_replay ? lq_lp_replay_la_i.lq : core_lp_issue_i.lq;

  // The replay does not carry the ROB ID, so the info read serves both
  assign lp_lq_info_idx_la_o   = la_lq;

  // Address generation
  assign agu_base              = la_replay ? lq_lp_replay_la_i.va : core_lp_issue_i.base;
  assign agu_imm               = la_replay ? '0 : core_lp_issue_i.imm;
  assign agu_size              = la_replay ? lq_lp_replay_la_i.size : core_lp_issue_i.size;

  lgh_agu #(
      .MISALIGN_EN(MISALIGN_EN)
  ) u_agu (
      .base_i       (agu_base),
      .imm_i        (agu_imm),
      .size_i       (agu_size),
      .store_i      (1'b0),
      .atomic_i     (1'b0),
      .second_i     (la_second),
      .ctx_i        (core_lp_ctx_i),
      .va_o         (agu_va),
      .pass_va_o    (agu_pass_va),
      .mask_o       (agu_mask),
      .second_mask_o(agu_second_mask),
      .split_o      (agu_split),
      .cross_page_o (agu_cross_page),
      .exc_o        (agu_exc)
  );

  // The set and bank of an issue come from an adder of the index bits beside
  // the AGU, and those of a replay from its registered address. The bank
  // request reaches the RAM address in this cycle, so it waits for neither the
  // operand select nor the second-half increment of the AGU.
  assign issue_line_sum    = {1'b0, core_lp_issue_i.base[LINE_OFF_W-1:0]} +
      {1'b0, core_lp_issue_i.imm[LINE_OFF_W-1:0]};
  assign issue_set_plain   = core_lp_issue_i.base[PAGE_OFF_W-1:LINE_OFF_W] +
      core_lp_issue_i.imm[PAGE_OFF_W-1:LINE_OFF_W];
  assign issue_set_carried = core_lp_issue_i.base[PAGE_OFF_W-1:LINE_OFF_W] +
      core_lp_issue_i.imm[PAGE_OFF_W-1:LINE_OFF_W] + SET_W'(1);
  assign replay_word       = lq_lp_replay_la_i.va[PAGE_OFF_W-1:WORD_OFF_W] +
      (PAGE_OFF_W - WORD_OFF_W)'(lq_lp_replay_la_i.second);

  always_comb begin
    if (la_replay) begin
      la_set  = replay_word[LINE_OFF_W+:SET_W];
      la_bank = replay_word[WORD_OFF_W+:BANK_W];
    end else begin
      la_set  = issue_line_sum[LINE_OFF_W] ? issue_set_carried : issue_set_plain;
      la_bank = issue_line_sum[WORD_OFF_W+:BANK_W];
    end
  end

  // The LQ picks its replays a cycle ahead, so a replay can arrive in the
  // skipped slot. It is turned away as a load denied its bank.
  assign la_turned = la_replay && skip_q;

  // Bank request, skipped by a replay that reads the fill buffer
  assign lp_dc_req_la_o = '{
          valid: la_valid && !(la_replay && lq_lp_replay_la_i.fill) && !la_turned,
          set: la_set,
          bank: la_bank,
          lq: la_lq
      };
  assign la_denied = (lp_dc_req_la_o.valid && !dc_lp_gnt_la_i) || la_turned;

  // Micro-tags of the set
  assign lp_wp_set_la_o = la_set;

  always_comb begin
    la_ctl            = '0;
    la_ctl.lq         = la_lq;
    la_ctl.rob_id     = lq_lp_info_la_i.rob_id;
    la_ctl.sq_older   = la_replay ? lq_lp_replay_la_i.sq_older : lq_lp_info_la_i.sq_older;
    la_ctl.va         = agu_pass_va;
    la_ctl.size       = agu_size;
    la_ctl.sign       = la_replay ? lq_lp_replay_la_i.sign : core_lp_issue_i.sign;
    la_ctl.mask       = la_second ? agu_second_mask : agu_mask;
    la_ctl.xlat       = la_replay ? lq_lp_replay_la_i.xlat : '0;
    la_ctl.fill       = la_replay && lq_lp_replay_la_i.fill;
    la_ctl.mshr       = lq_lp_replay_la_i.mshr;
    la_ctl.exc        = agu_exc;
    la_ctl.park       = la_denied;
    la_ctl.wake       = WAKE_NEXT;

    // Split pass
    la_ctl.load_va    = agu_va;
    la_ctl.split      = agu_split;
    la_ctl.second     = la_second;
    la_ctl.cross_page = agu_cross_page;
    la_ctl.held_mask  = la_second ? agu_mask : '0;
    la_ctl.held_data  = lq_lp_replay_la_i.held_data;

    // Predicted store without an address, unless the load already has its line
    if (ssp_lp_wait_la_i.valid && !la_ctl.fill) begin
      la_ctl.park     = 1'b1;
      la_ctl.wake     = WAKE_STORE_ADDR;
      la_ctl.wake_tag = sq_wake_tag(ssp_lp_wait_la_i.sq.idx);
    end
  end

  // LA to LT register
  logic    lt_valid_q;
  ld_ctl_t lt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lt_valid_q <= 1'b0;
    end else begin
      lt_valid_q <= la_valid && !(flush_valid && at_or_after(la_lq, flush_lq));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lt_q <= '0;
    end else if (la_valid) begin
      lt_q <= la_ctl;
    end
  end

  // --------------------------------------------------------------------------
  // LT: translation, forwarding search, store bypass
  // --------------------------------------------------------------------------

  paddr_t  xlat_pa;
  exc_t    xlat_exc;
  vaddr_t  lt_tval;
  paddr_t  lt_pa;
  exc_t    lt_exc;
  logic    lt_tlb_miss;
  logic    lt_bypass_hit;
  logic    lt_collide;
  ld_ctl_t lt_ctl;

  assign lp_tlb_lookup_lt_o = '{
          valid: lt_valid_q && !lt_q.exc.valid && !lt_q.xlat.valid,
          va: lt_q.va,
          store: 1'b0
      };

  // Translation carried by a replay from the walker
  assign xlat_pa = compose_pa(lt_q.xlat.ppn, lt_q.xlat.size, lt_q.va);

  // A second half in the load's own page reports the load's address
  assign lt_tval = (lt_q.second && !lt_q.cross_page) ? lt_q.load_va : lt_q.va;

  always_comb begin
    xlat_exc = perm_check(lt_q.xlat.perm, 1'b0, core_lp_ctx_i, lt_q.va);
    if (lt_q.xlat.result == PTW_PAGE_FAULT) begin
      xlat_exc = '{valid: 1'b1, cause: CAUSE_LD_PAGE, tval: lt_q.va};
    end else if (lt_q.xlat.result == PTW_ACCESS_FAULT) begin
      xlat_exc = '{valid: 1'b1, cause: CAUSE_LD_ACCESS, tval: lt_q.va};
    end
  end

  always_comb begin
    if (lt_q.xlat.valid) begin
      lt_pa       = xlat_pa;
      lt_exc      = xlat_exc;
      lt_tlb_miss = 1'b0;
    end else begin
      lt_pa       = tlb_lp_result_lt_i.pa;
      lt_exc      = tlb_lp_result_lt_i.exc;
      lt_tlb_miss = !tlb_lp_result_lt_i.hit && !tlb_lp_result_lt_i.exc.valid;
    end
    lt_exc.tval = lt_tval;
    if (lt_q.exc.valid) begin
      lt_exc      = lt_q.exc;
      lt_tlb_miss = 1'b0;
    end
  end

  // Forwarding search on the VA
  assign lp_fwd_lt_o = '{
          valid: lt_valid_q,
          lq: lt_q.lq,
          sq_older: lt_q.sq_older,
          va: lt_q.va[XLEN-1:WORD_OFF_W],
          mask: lt_q.mask
      };

  // An older store in SM has not reached the SQ yet and is not in the
  // violation search of this load either, so the load retries. Two such
  // stores in one cycle park the load exactly as one does.
  logic [SP_N-1:0] bypass_older;
  logic [SP_N-1:0] bypass_overlap;

  always_comb begin
    for (int pipe = 0; pipe < SP_N; pipe++) begin
      bypass_older[pipe] = store_before(sp_lp_bypass_sm_i[pipe].sq, lt_q.sq_older);
      bypass_overlap[pipe] =
          ((sp_lp_bypass_sm_i[pipe].va == lt_q.va[XLEN-1:WORD_OFF_W]) &&
           (|(sp_lp_bypass_sm_i[pipe].mask & lt_q.mask))) ||
          ((sp_lp_bypass_sm_i[pipe].second_va == lt_q.va[XLEN-1:WORD_OFF_W]) &&
           (|(sp_lp_bypass_sm_i[pipe].second_mask & lt_q.mask)));
    end
  end

  always_comb begin
    lt_bypass_hit = 1'b0;
    for (int pipe = 0; pipe < SP_N; pipe++) begin
      lt_bypass_hit = lt_bypass_hit ||
          (sp_lp_bypass_sm_i[pipe].valid && bypass_older[pipe] && bypass_overlap[pipe]);
    end
  end

  assign lt_collide = dc_lp_rd_lt_i.collide && !lt_q.fill;

  always_comb begin
    lt_ctl     = lt_q;
    lt_ctl.exc = lt_exc;
    if (lt_collide || lt_bypass_hit) lt_ctl.park = 1'b1;
  end

  // LT to LM register
  logic                              lm_valid_q;
  ld_ctl_t                           lm_q;
  paddr_t                            lm_pa_q;
  logic                              lm_tlb_miss_q;
  logic        [WAYS-1:0][TAG_W-1:0] lm_tag_q;
  logic        [WAYS-1:0][      1:0] lm_state_q;
  logic        [WAYS-1:0][ XLEN-1:0] lm_data_q;
  line_event_t                       lm_inv_q;
  set_event_t                        lm_lost_q;
  sp_viol_t    [SP_N-1:0]            lm_viol_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lm_valid_q <= 1'b0;
    end else begin
      lm_valid_q <= lt_valid_q && !(flush_valid && at_or_after(lt_q.lq, flush_lq));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lm_q          <= '0;
      lm_pa_q       <= '0;
      lm_tlb_miss_q <= 1'b0;
      lm_tag_q      <= '0;
      lm_state_q    <= '0;
      lm_data_q     <= '0;
      lm_inv_q      <= '0;
      lm_lost_q     <= '0;
      lm_viol_q     <= '0;
    end else if (lt_valid_q) begin
      lm_q          <= lt_ctl;
      lm_pa_q       <= lt_pa;
      lm_tlb_miss_q <= lt_tlb_miss;
      lm_tag_q      <= dc_lp_rd_lt_i.tag;
      lm_state_q    <= dc_lp_rd_lt_i.state;
      lm_data_q     <= dc_lp_rd_lt_i.data;
      lm_inv_q      <= up_lp_inv_u4_i;
      lm_lost_q     <= up_lp_lost_u4_i;
      lm_viol_q     <= sp_lp_viol_sm_i;
    end
  end

  // --------------------------------------------------------------------------
  // LM: tag compare, forwarding confirm, DTLB miss, fill read
  // --------------------------------------------------------------------------

  logic                lm_live;
  logic                lm_walk;
  logic                lm_pa_valid;
  logic     [WAYS-1:0] ecc_lm_near;
  logic     [WAYS-1:0] ecc_lm_exact;
  logic                ecc_lm_tag_park;
  logic                ecc_lm_clean;
  logic     [WAYS-1:0] lm_way_hit;
  way_idx_t            lm_way;
  logic                lm_hit;
  xlen_t               lm_cache_data;
  logic                lm_inv_hit;
  logic                lm_viol_hit;
  logic                lm_synonym_hit;
  ld_ctl_t             lm_ctl;

  assign lm_live     = lm_valid_q && !(flush_valid && at_or_after(lm_q.lq, flush_lq));
  assign lm_pa_valid = !lm_q.exc.valid && !lm_tlb_miss_q;

  // Tag compare and way select. With ECC only the codeword compare decides,
  // since a flipped tag bit can turn a stored tag into that of another line.
  always_comb begin
    lm_way        = '0;
    lm_cache_data = '0;
    for (int unsigned way = 0; way < WAYS; way++) begin
      if (ECC_EN) begin
        lm_way_hit[way] = ecc_lm_near[way];
      end else begin
        lm_way_hit[way] = (lm_state_q[way] != COH_I) &&
            (lm_tag_q[way] == lm_pa_q[PA_W-1:PAGE_OFF_W]);
      end
      if (lm_way_hit[way]) begin
        lm_way        = way_idx_t'(way);
        lm_cache_data = lm_cache_data | lm_data_q[way];
      end
    end
  end

  assign lm_hit = lm_pa_valid && !lm_q.park && !lm_q.fill && (|lm_way_hit);

  assign lp_dc_touch_lm_o = '{
          valid: lm_valid_q && lm_hit,
          set: lm_q.va[LINE_OFF_W+:SET_W],
          way: lm_way
      };

  // Forwarding confirm on the PA
  assign lp_fwd_lm_o = '{valid: lm_valid_q, pa: lm_pa_q[PA_W-1:WORD_OFF_W]};

  // Fill buffer read
  assign lp_mshr_fill_rd_lm_o = '{
          valid: lm_valid_q && lm_q.fill,
          mshr: lm_q.mshr,
          bank: lm_q.va[WORD_OFF_W+:BANK_W]
      };

  // DTLB miss. The walker request leaves out the flush compare, because the
  // walker's slot ranking would carry it into the grant of a store pipe. A
  // load flushed in LM can so start a walk, which completes as any other.
  assign lm_walk = lm_live && lm_tlb_miss_q && !lm_q.exc.valid;

  assign lp_tlb_miss_lm_o = '{
          valid: lm_valid_q && lm_tlb_miss_q && !lm_q.exc.valid,
          vpn: lm_q.va[VA_W-1:PAGE_OFF_W]
      };

  // Squash tracking, with the broadcast seen in LT checked here
  assign lm_inv_hit = inv_match(
      lm_inv_q, lm_lost_q, lm_pa_q[PA_W-1:LINE_OFF_W]
  ) || inv_match(
      up_lp_inv_u4_i, up_lp_lost_u4_i, lm_pa_q[PA_W-1:LINE_OFF_W]
  );
  assign lm_viol_hit = viol_any(sp_lp_viol_sm_i, lm_q.lq, lm_pa_q[PA_W-1:WORD_OFF_W], lm_q.mask);

  // A store that was in SM during LT is compared here on the PA, and an
  // overlap replays the load. That store reached the SQ too late for the
  // search and searched the loads before this one was in LM, and the LT
  // bypass compares the VA alone, so it misses a synonym.
  assign lm_synonym_hit = lm_pa_valid && viol_any(
      lm_viol_q, lm_q.lq, lm_pa_q[PA_W-1:WORD_OFF_W], lm_q.mask
  );

  always_comb begin
    lm_ctl = lm_q;
    if (lm_walk) begin
      lm_ctl.park     = 1'b1;
      lm_ctl.wake     = WAKE_WALK;
      lm_ctl.wake_tag = tlb_lp_miss_lm_i.granted ? 6'(tlb_lp_miss_lm_i.slot) : WAKE_TAG_ANY;
    end else if (ecc_lm_tag_park && lm_pa_valid && !lm_q.fill && !lm_q.park) begin
      lm_ctl.park = 1'b1;
      lm_ctl.wake = WAKE_SCRUB;
    end else if (lm_synonym_hit && !lm_q.park) begin
      lm_ctl.park = 1'b1;
      lm_ctl.wake = WAKE_NEXT;
    end
  end

  // --------------------------------------------------------------------------
  // LT and LM: way prediction and fast result
  // --------------------------------------------------------------------------

  logic                  lt_pred_valid;
  logic       [WAYS-1:0] lm_pred;
  xlen_t                 lm_pred_word;
  logic                  lm_fast;
  logic                  fast_valid;
  ld_result_t            fast_result;
  logic                  lm_slow_leave;

  lgh_load_pipe_fast u_fast (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .la_valid_i      (la_valid),
      .wp_lp_utags_la_i(wp_lp_utags_la_i),
      .lt_valid_i      (lt_valid_q),
      .lt_va_i         (lt_q.va),
      .lt_pred_valid_o (lt_pred_valid),
      .regs_lp_wp_off_i(regs_lp_wp_off_i),
      .lm_valid_i      (lm_valid_q),
      .lm_live_i       (lm_live),
      .lm_ctl_i        (lm_ctl),
      .lm_pa_valid_i   (lm_pa_valid),
      .lm_inv_hit_i    (lm_inv_hit),
      .lm_viol_hit_i   (lm_viol_hit),
      .lm_data_i       (lm_data_q),
      .lm_way_hit_i    (lm_way_hit),
      .ecc_lm_exact_i  (ecc_lm_exact),
      .ecc_lm_clean_i  (ecc_lm_clean),
      .sq_lp_fwd_lm_i  (sq_lp_fwd_lm_i),
      .sb_lp_fwd_lm_i  (sb_lp_fwd_lm_i),
      .lm_pred_o       (lm_pred),
      .lm_pred_word_o  (lm_pred_word),
      .lm_fast_o       (lm_fast),
      .fast_valid_o    (fast_valid),
      .fast_result_o   (fast_result)
  );

  // A load that can report in LW without the fast path leaves LM on the slow
  // path. Parks and replays are left out, except for those of a faulting or
  // fill-reading load, which only cost a skipped slot.
  assign lm_slow_leave = lm_live && !lm_fast && (lm_q.exc.valid || lm_q.fill ||
      (!lm_ctl.park && !sq_lp_fwd_lm_i.replay && !sb_lp_fwd_lm_i.replay));

  // Only an LT load that can still take the fast path needs the slot
  assign lt_fast_able = lt_valid_q && lt_pred_valid && !lt_q.split && !lt_q.fill &&
      !lt_q.park && !lt_q.exc.valid;

  assign skip_next = !regs_lp_wp_off_i && lm_slow_leave && lt_fast_able;

  // LM to LW register
  logic                lw_valid_q;
  ld_ctl_t             lw_q;
  paddr_t              lw_pa_q;
  logic                lw_pa_valid_q;
  logic                lw_hit_q;
  xlen_t               lw_data_q;
  fwd_rsp_t            lw_sq_q;
  fwd_rsp_t            lw_sb_q;
  logic                lw_inv_hit_q;
  logic                lw_viol_hit_q;
  logic     [WAYS-1:0] lw_pred_q;
  way_idx_t            lw_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lw_valid_q <= 1'b0;
    end else begin
      lw_valid_q <= lm_live;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lw_q          <= '0;
      lw_pa_q       <= '0;
      lw_pa_valid_q <= 1'b0;
      lw_hit_q      <= 1'b0;
      lw_data_q     <= '0;
      lw_sq_q       <= '0;
      lw_sb_q       <= '0;
      lw_inv_hit_q  <= 1'b0;
      lw_viol_hit_q <= 1'b0;
      lw_pred_q     <= '0;
      lw_way_q      <= '0;
    end else if (lm_valid_q) begin
      lw_q          <= lm_ctl;
      lw_pa_q       <= lm_pa_q;
      lw_pa_valid_q <= lm_pa_valid;
      lw_hit_q      <= lm_hit;
      lw_data_q     <= lm_q.fill ? mshr_lp_fill_data_lm_i : lm_cache_data;
      lw_sq_q       <= sq_lp_fwd_lm_i;
      lw_sb_q       <= sb_lp_fwd_lm_i;
      lw_inv_hit_q  <= lm_inv_hit;
      lw_viol_hit_q <= lm_viol_hit;
      lw_pred_q     <= lm_pred;
      lw_way_q      <= lm_way;
    end
  end

  // --------------------------------------------------------------------------
  // LW: merge, align, outcome
  // --------------------------------------------------------------------------

  logic       lw_live;
  byte_mask_t lw_uncovered;
  logic       lw_inv_hit;
  logic       lw_viol_hit;
  logic       ecc_lw_park;
  logic       ecc_lw_fault;

  // The LW outcome before its register is read by the bound checker alone
  /* verilator lint_off UNUSEDSIGNAL */
  lp_lq_wb_t  lw_wb;
  /* verilator lint_on UNUSEDSIGNAL */

  assign lw_live = lw_valid_q && !(flush_valid && at_or_after(lw_q.lq, flush_lq));

  // Bytes that forwarding did not supply must come from the array or a fill
  assign lw_uncovered = lw_q.mask & ~(lw_sq_q.mask | lw_sb_q.mask);

  assign lw_inv_hit = lw_inv_hit_q || inv_match(
      up_lp_inv_u4_i, up_lp_lost_u4_i, lw_pa_q[PA_W-1:LINE_OFF_W]
  );
  assign lw_viol_hit = lw_viol_hit_q || viol_any(
      sp_lp_viol_sm_i, lw_q.lq, lw_pa_q[PA_W-1:WORD_OFF_W], lw_q.mask
  );

  lgh_load_pipe_lw u_lw (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .core_lp_flush_valid_i (core_lp_flush_valid_i),
      .core_lp_flush_i       (core_lp_flush_i),
      .lw_live_i             (lw_live),
      .lw_ctl_i              (lw_q),
      .lw_pa_i               (lw_pa_q),
      .lw_pa_valid_i         (lw_pa_valid_q),
      .lw_hit_i              (lw_hit_q),
      .lw_data_i             (lw_data_q),
      .lw_sq_i               (lw_sq_q),
      .lw_sb_i               (lw_sb_q),
      .lw_uncovered_i        (lw_uncovered),
      .lw_inv_hit_i          (lw_inv_hit),
      .lw_viol_hit_i         (lw_viol_hit),
      .ecc_lw_park_i         (ecc_lw_park),
      .ecc_lw_fault_i        (ecc_lw_fault),
      .lw_pred_i             (lw_pred_q),
      .lw_way_i              (lw_way_q),
      .fast_valid_i          (fast_valid),
      .fast_result_i         (fast_result),
      .lp_wp_fix_lw_o        (lp_wp_fix_lw_o),
      .lp_regs_slow_hit_o    (lp_regs_slow_hit_o),
      .lp_mshr_req_lw_o      (lp_mshr_req_lw_o),
      .mshr_lp_rsp_lw_i      (mshr_lp_rsp_lw_i),
      .lw_wb_o               (lw_wb),
      .lp_lq_wb_le_o         (lp_lq_wb_le_o),
      .lp_core_result_valid_o(lp_core_result_valid_o),
      .lp_core_result_o      (lp_core_result_o)
  );

  // Tag near match, data check and poison
  lgh_load_pipe_ecc #(
      .ECC_EN(ECC_EN),
      .ARRAY (ECC_ARRAY)
  ) u_ecc (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .lt_valid_i              (lt_valid_q),
      .dc_lp_rd_lt_i           (dc_lp_rd_lt_i),
      .lm_valid_i              (lm_valid_q),
      .lm_read_ok_i            (lm_pa_valid && !lm_q.park && !lm_q.fill),
      .lm_tag_i                (lm_tag_q),
      .lm_state_i              (lm_state_q),
      .lm_pa_tag_i             (lm_pa_q[PA_W-1:PAGE_OFF_W]),
      .lm_way_hit_i            (lm_way_hit),
      .mshr_lp_fill_poison_lm_i(mshr_lp_fill_poison_lm_i),
      .lm_pred_i               (lm_pred),
      .lm_pred_word_i          (lm_pred_word),
      .ecc_lm_near_o           (ecc_lm_near),
      .ecc_lm_exact_o          (ecc_lm_exact),
      .ecc_lm_tag_park_o       (ecc_lm_tag_park),
      .ecc_lm_clean_o          (ecc_lm_clean),
      .lw_valid_i              (lw_live),
      .lw_data_i               (lw_data_q),
      .lw_hit_i                (lw_hit_q),
      .lw_fill_i               (lw_q.fill),
      .lw_uncovered_i          (lw_uncovered),
      .lw_set_i                (lw_pa_q[LINE_OFF_W+:SET_W]),
      .ecc_lw_park_o           (ecc_lw_park),
      .ecc_lw_fault_o          (ecc_lw_fault),
      .lp_up_scrub_o           (lp_up_scrub_o)
  );

  // A DTLB miss is taken as neither hit nor fault
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  logic [SP_N-1:0] unused_viol_sq;

  always_comb begin
    for (int pipe = 0; pipe < SP_N; pipe++) begin
      unused_viol_sq[pipe] = ^{sp_lp_viol_sm_i[pipe].sq, lm_viol_q[pipe].sq};
    end
  end

  assign unused_inputs = ^{tlb_lp_result_lt_i.miss, unused_viol_sq, ssp_lp_wait_la_i.sq.wrap};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
