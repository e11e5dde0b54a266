// ----------------------------------------------------------------------------
// lgh_load_pipe_chk.sv
// Load pipe assertions
// ----------------------------------------------------------------------------

// Checkers read only the fields they test
/* verilator lint_off UNUSEDSIGNAL */
module lgh_load_pipe_chk
  import lgh_pkg::*;
#(
    parameter int unsigned SP_N   = 2,
    parameter bit          ECC_EN = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic         core_lp_flush_valid_i,
    input flush_t       core_lp_flush_i,
    input logic         core_lp_issue_valid_i,
    input ld_issue_t    core_lp_issue_i,
    input logic         lp_core_issue_ready_o,
    input logic         lq_lp_replay_soon_i,
    input lq_replay_t   lq_lp_replay_la_i,
    input tlb_miss_t    lp_tlb_miss_lm_o,
    input lp_mshr_req_t lp_mshr_req_lw_o,
    input lp_lq_wb_t    lw_wb,
    input lp_lq_wb_t    lp_lq_wb_le_o,
    input logic         lp_core_result_valid_o,
    input ld_result_t   lp_core_result_o,

    input sp_viol_t [SP_N-1:0] sp_lp_viol_sm_i,

    input logic       lm_valid_q,
    input lq_pos_t    lm_lq,
    input logic       lm_pa_valid,
    input word_addr_t lm_pa,
    input byte_mask_t lm_mask,
    input logic       lw_valid_q,
    input lq_pos_t    lw_lq,

    input logic                  lt_valid_q,
    input ld_ctl_t               lt_q,
    input sp_bypass_t [SP_N-1:0] sp_lp_bypass_sm_i,

    // Way prediction
    input logic                                      regs_lp_wp_off_i,
    input logic                                      skip_q,
    input logic                                      lt_pred_valid,
    input lp_dc_req_t                                lp_dc_req_la_o,
    input ld_ctl_t                                   la_ctl,
    input fwd_rsp_t                                  sq_lp_fwd_lm_i,
    input fwd_rsp_t                                  sb_lp_fwd_lm_i,
    input logic                                      lm_live,
    input logic                                      lm_fast,
    input ld_ctl_t                                   lm_ctl,
    input logic       [WAYS-1:0]                     lm_pred,
    input logic       [WAYS-1:0]                     lm_way_hit,
    input tag_t                                      lm_pa_tag,
    input logic       [WAYS-1:0][         TAG_W-1:0] lm_tag,
    input logic       [WAYS-1:0][               1:0] lm_state,
    input logic       [WAYS-1:0][          XLEN-1:0] lm_data,
    input logic       [WAYS-1:0][ ECC_TAG_CHK_W-1:0] lm_tag_check,
    input logic       [WAYS-1:0][ECC_DATA_CHK_W-1:0] lm_data_check,
    input logic       [WAYS-1:0]                     lm_poison,
    input logic                                      lw_hit_q,
    input ld_ctl_t                                   lw_q,
    input xlen_t                                     lw_value,
    input logic                                      fast_valid,
    input ld_result_t                                fast_result,
    input logic                                      result_valid_q,
    input ld_result_t                                result_q
);

  logic wb_final;
  logic flushed;
  logic wb_park;

  assign wb_final = lw_wb.valid && (lw_wb.outcome != LDO_PARK);
  // The LQ position is a counter modulo twice the queue, so a load is at or
  // after the flush position when their difference is under one queue.
  logic [LQ_IDX_W:0] flush_distance;

  assign flush_distance = lw_lq - core_lp_flush_i.lq;
  assign flushed        = core_lp_flush_valid_i && !flush_distance[LQ_IDX_W];
  assign wb_park        = lw_wb.valid && (lw_wb.outcome == LDO_PARK);

  logic [LQ_IDX_W:0] le_flush_distance;
  logic              le_flushed;

  assign le_flush_distance = lp_lq_wb_le_o.lq - core_lp_flush_i.lq;
  assign le_flushed        = core_lp_flush_valid_i && !le_flush_distance[LQ_IDX_W];

  // --------------------------------------------------------------------------
  // Issue and replay
  // --------------------------------------------------------------------------

  a_replay_announced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lq_lp_replay_la_i.valid |-> $past(
      lq_lp_replay_soon_i
  ));

  a_issue_not_with_replay :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      core_lp_issue_valid_i && lp_core_issue_ready_o |-> !lq_lp_replay_la_i.valid);

  // Q is an AMOCAS size and never a load size
  a_issue_size_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      core_lp_issue_valid_i && lp_core_issue_ready_o |->
      core_lp_issue_i.size inside {SIZE_B, SIZE_H, SIZE_W, SIZE_D});

  a_replay_size_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lq_lp_replay_la_i.valid |-> lq_lp_replay_la_i.size inside {SIZE_B, SIZE_H, SIZE_W, SIZE_D});

  // --------------------------------------------------------------------------
  // Writeback
  // --------------------------------------------------------------------------

  a_wb_from_lw :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lw_wb.valid |-> lw_valid_q && (lw_wb.lq == lw_lq));

  a_wb_for_every_live_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lw_valid_q && !flushed
      |-> lw_wb.valid);

  a_wb_flushed_silent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flushed |-> !lw_wb.valid);

  // A replay needs a park first, so one position cannot write back in LW
  // again within the depth of the pipe.
  a_wb_once_per_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lw_wb.valid |-> !($past(
      lw_wb.valid, 1
  ) && ($past(
      lw_wb.lq, 1
  ) == lw_wb.lq)) && !($past(
      lw_wb.valid, 2
  ) && ($past(
      lw_wb.lq, 2
  ) == lw_wb.lq)) && !($past(
      lw_wb.valid, 3
  ) && ($past(
      lw_wb.lq, 3
  ) == lw_wb.lq)));

  a_wb_outcome_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lw_wb.valid |-> lw_wb.outcome inside {LDO_DONE, LDO_FAULT, LDO_PARK});

  a_done_has_pa :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lw_wb.valid && (lw_wb.outcome == LDO_DONE) |-> lw_wb.pa_valid);

  // The LQ sees the LW outcome one cycle later, unchanged, unless flushed
  a_le_from_lw :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lp_lq_wb_le_o.valid |-> $past(lw_wb.valid) && (lp_lq_wb_le_o == $past(lw_wb)));

  a_le_for_every_lw :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $past(lw_wb.valid) && !le_flushed |-> lp_lq_wb_le_o.valid);

  a_le_flushed_silent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) le_flushed |-> !lp_lq_wb_le_o.valid);

  // --------------------------------------------------------------------------
  // Stores in SM seen from LT
  // --------------------------------------------------------------------------

  logic [SP_N-1:0] lt_store_older;
  logic [SP_N-1:0] lt_store_overlap;
  logic [SP_N-1:0] lt_store_seen;
  logic            lm_store_seen_q;
  logic            lw_store_seen_q;

  always_comb begin
    for (int pipe = 0; pipe < SP_N; pipe++) begin
      lt_store_older[pipe] = (sp_lp_bypass_sm_i[pipe].sq.wrap == lt_q.sq_older.wrap) ?
          (sp_lp_bypass_sm_i[pipe].sq.idx < lt_q.sq_older.idx) :
          (sp_lp_bypass_sm_i[pipe].sq.idx >= lt_q.sq_older.idx);
      lt_store_overlap[pipe] =
          ((sp_lp_bypass_sm_i[pipe].va == lt_q.va[XLEN-1:WORD_OFF_W]) &&
           (|(sp_lp_bypass_sm_i[pipe].mask & lt_q.mask))) ||
          ((sp_lp_bypass_sm_i[pipe].second_va == lt_q.va[XLEN-1:WORD_OFF_W]) &&
           (|(sp_lp_bypass_sm_i[pipe].second_mask & lt_q.mask)));
      lt_store_seen[pipe] = lt_valid_q && sp_lp_bypass_sm_i[pipe].valid &&
          lt_store_older[pipe] && lt_store_overlap[pipe];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lm_store_seen_q <= 1'b0;
      lw_store_seen_q <= 1'b0;
    end else begin
      if (lt_valid_q) lm_store_seen_q <= |lt_store_seen;
      if (lm_valid_q) lw_store_seen_q <= lm_store_seen_q;
    end
  end

  // An older store that was in SM while the load was in LT is in neither the
  // load's forwarding search nor the store's violation search, so the pass
  // must not complete whichever pipe carried the store.
  a_store_in_sm_not_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lw_wb.valid && lw_store_seen_q |-> lw_wb.outcome != LDO_DONE);

  c_store_in_sm :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |lt_store_seen);

  if (SP_N > 1) begin : g_two_stores
    logic first_older;

    assign first_older = (sp_lp_bypass_sm_i[0].sq.wrap == sp_lp_bypass_sm_i[1].sq.wrap) ?
        (sp_lp_bypass_sm_i[0].sq.idx < sp_lp_bypass_sm_i[1].sq.idx) :
        (sp_lp_bypass_sm_i[0].sq.idx > sp_lp_bypass_sm_i[1].sq.idx);

    c_two_stores_first_older :
    cover property (@(posedge clk_i) disable iff (!rst_ni) (&lt_store_seen) && first_older);

    c_two_stores_second_older :
    cover property (@(posedge clk_i) disable iff (!rst_ni) (&lt_store_seen) && !first_older);
  end

  // --------------------------------------------------------------------------
  // Split loads
  // --------------------------------------------------------------------------

  a_half_parks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lw_wb.valid && lw_wb.half_done |-> wb_park &&
      (lw_wb.wake == WAKE_NEXT) && lw_wb.split && !lw_wb.second &&
      lw_wb.pa_valid);

  a_first_half_never_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lw_wb.valid && lw_wb.split && !lw_wb.second |->
      lw_wb.outcome != LDO_DONE);

  a_second_is_split :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lw_wb.valid && lw_wb.second |-> lw_wb.split);

  // A second half starts at lane 0 of its word
  a_second_low_lanes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lw_wb.valid && lw_wb.second |->
      lw_wb.pass_mask[0] && ((lw_wb.pass_mask & (lw_wb.pass_mask + 1'b1)) == '0));

  // --------------------------------------------------------------------------
  // Result
  // --------------------------------------------------------------------------

  // The result register holds the slow result of the load that was in LW,
  // or its fast result held for a cycle
  a_result_after_final :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid_q |-> $past(
      wb_final
  ) && (result_q.lq == $past(
      lw_wb.lq
  )));

  a_final_gives_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_final && !fast_valid |=> result_valid_q);

  a_park_gives_no_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_park |=> !result_valid_q &&
      !(lp_core_result_valid_o && (lp_core_result_o.lq == $past(
      lw_wb.lq
  ))));

  a_fault_matches_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_q |-> result_q.exc.valid == $past(
      lw_wb.outcome == LDO_FAULT
  ));

  // The port drives the result register first and the fast register only
  // when it is empty
  a_port_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lp_core_result_valid_o |-> result_valid_q ? (lp_core_result_o == result_q) :
      (fast_valid && (lp_core_result_o == fast_result)));

  // --------------------------------------------------------------------------
  // Way prediction: fast results
  // --------------------------------------------------------------------------

  logic        [WAYS-1:0] lm_pred_valid_way;
  logic        [WAYS-1:0] lm_pred_other;
  logic                   lm_pred_exact;
  logic                   lm_pred_clean;
  logic                   lm_covered;
  xlen_t                  lm_pred_word;
  word_check_t            lm_pred_check;
  logic                   lm_pred_poison;
  tag_check_t             pa_tag_check;
  word_check_t            pred_word_check;

  always_comb begin
    lm_pred_word   = '0;
    lm_pred_check  = '0;
    lm_pred_poison = 1'b0;
    for (int way = 0; way < WAYS; way++) begin
      if (lm_pred[way]) begin
        lm_pred_word   = lm_data[way];
        lm_pred_check  = lm_data_check[way];
        lm_pred_poison = lm_poison[way];
      end
    end
  end

  if (ECC_EN) begin : g_ecc
    lgh_ecc_enc #(
        .DATA_W(TAG_W)
    ) u_tag_enc (
        .data_i (lm_pa_tag),
        .check_o(pa_tag_check)
    );

    lgh_ecc_enc #(
        .DATA_W(XLEN)
    ) u_word_enc (
        .data_i (lm_pred_word),
        .check_o(pred_word_check)
    );
  end else begin : g_no_ecc
    assign pa_tag_check    = '0;
    assign pred_word_check = '0;
  end

  // With ECC a way whose stored codeword lies within one bit of the PA's also
  // counts as a match, and only an equal codeword is exact
  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      if (ECC_EN) begin
        lm_pred_valid_way[way] = (lm_state[way] != COH_I) && (lm_tag[way] == lm_pa_tag) &&
            (lm_tag_check[way] == pa_tag_check);
        lm_pred_other[way] = (lm_state[way] != COH_I) &&
            ($countones({lm_tag[way], lm_tag_check[way]} ^ {lm_pa_tag, pa_tag_check}) <= 1);
      end else begin
        lm_pred_valid_way[way] = (lm_state[way] != COH_I) && (lm_tag[way] == lm_pa_tag);
        lm_pred_other[way] = lm_pred_valid_way[way];
      end
    end
  end

  assign lm_pred_exact = $onehot(
      lm_pred
  ) && ((lm_pred_valid_way & lm_pred) == lm_pred) && ((lm_pred_other & ~lm_pred) == '0);
  assign lm_pred_clean = !lm_pred_poison && (!ECC_EN || (pred_word_check == lm_pred_check));
  assign lm_covered = (lm_mask & ~(sq_lp_fwd_lm_i.mask | sb_lp_fwd_lm_i.mask)) == '0;

  // A fast pass hit exactly in its predicted way with a clean word, or took
  // every byte from the SQ and SB, with a clean PA confirm
  a_wp_fast_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lm_fast |-> lm_live && !regs_lp_wp_off_i && !lm_ctl.split && !lm_ctl.fill &&
      !lm_ctl.exc.valid && lm_pa_valid && !lm_ctl.park && !sq_lp_fwd_lm_i.replay &&
      !sb_lp_fwd_lm_i.replay && (lm_covered || (lm_pred_exact && lm_pred_clean)));

  // The fast result register follows the load into LW
  a_wp_fast_in_lw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fast_valid |-> lw_valid_q);

  // The fast value is the value that the slow path computes in LW
  a_wp_fast_value :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fast_valid && !flushed |-> (lw_wb.outcome == LDO_DONE) &&
      (fast_result.data == lw_value) && (fast_result.lq == lw_lq) &&
      (fast_result.rob_id == lw_q.rob_id) && !fast_result.exc.valid);

  // Neither pass of a split load is fast, so a first half drives no result
  // unless it faults and ends the load
  a_wp_split_slow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (lm_fast |-> !lm_ctl.split) and (lw_valid_q && lw_q.split |-> !fast_valid));

  a_wp_first_half_silent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lw_wb.valid && lw_wb.split && !lw_wb.second && (lw_wb.outcome != LDO_FAULT) |->
      !(lp_core_result_valid_o && (lp_core_result_o.lq == lw_lq)) ##1
      !(lp_core_result_valid_o && (lp_core_result_o.lq == $past(
      lw_lq
  ))));

  // A hit leaves in its LW cycle when fast and not held, and otherwise in the
  // next cycle
  logic lw_done_hit;
  logic held;

  assign lw_done_hit = lw_wb.valid && (lw_wb.outcome == LDO_DONE) && lw_hit_q;
  assign held        = fast_valid && result_valid_q && lw_wb.valid;

  a_wp_hit_fast_now :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lw_done_hit && fast_valid && !result_valid_q |->
      lp_core_result_valid_o && (lp_core_result_o.lq == lw_lq));

  a_wp_hit_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lw_done_hit && (!fast_valid || result_valid_q) |=>
      lp_core_result_valid_o && (lp_core_result_o.lq == $past(
      lw_lq
  )));

  // A fast result that meets a slow one is driven in the next cycle
  a_wp_held_driven :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held |=> result_valid_q && (result_q == $past(
      fast_result
  )));

  // --------------------------------------------------------------------------
  // Way prediction: skipped slot
  // --------------------------------------------------------------------------

  a_wp_skip_when_on :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skip_q |-> $past(
      !regs_lp_wp_off_i && lt_valid_q && lt_pred_valid
  ));

  a_wp_skip_no_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skip_q |-> !lp_core_issue_ready_o);

  // A replay in the skipped slot reads no bank and parks as a denied load
  a_wp_skip_turns_away :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      skip_q && lq_lp_replay_la_i.valid |-> !lp_dc_req_la_o.valid && la_ctl.park &&
      (la_ctl.wake inside {WAKE_NEXT, WAKE_STORE_ADDR}));

  // --------------------------------------------------------------------------
  // Way prediction: cover points
  // --------------------------------------------------------------------------

  logic held_q;
  logic held_drive_q;
  logic fast_drive;

  assign fast_drive = fast_valid && !result_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= 1'b0;
      held_drive_q <= 1'b0;
    end else begin
      held_q       <= held;
      held_drive_q <= held_q && result_valid_q;
    end
  end

  // One cover a way, so that the coverage report names each way
  logic [WAYS-1:0] fast_way;

  assign fast_way = {WAYS{lm_fast && !lm_covered}} & lm_pred & lm_way_hit;

  c_wp_fast_way_0 : cover property (@(posedge clk_i) disable iff (!rst_ni) fast_way[0]);
  c_wp_fast_way_1 : cover property (@(posedge clk_i) disable iff (!rst_ni) fast_way[1]);
  c_wp_fast_way_2 : cover property (@(posedge clk_i) disable iff (!rst_ni) fast_way[2]);
  c_wp_fast_way_3 : cover property (@(posedge clk_i) disable iff (!rst_ni) fast_way[3]);
  c_wp_fast_way_4 : cover property (@(posedge clk_i) disable iff (!rst_ni) fast_way[4]);
  c_wp_fast_way_5 : cover property (@(posedge clk_i) disable iff (!rst_ni) fast_way[5]);
  c_wp_fast_way_6 : cover property (@(posedge clk_i) disable iff (!rst_ni) fast_way[6]);
  c_wp_fast_way_7 : cover property (@(posedge clk_i) disable iff (!rst_ni) fast_way[7]);

  c_wp_fast_forwarded :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lm_fast && lm_covered);

  c_wp_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) held);

  c_wp_handover :
  cover property (@(posedge clk_i) disable iff (!rst_ni) held_drive_q && fast_drive);

  c_wp_skip :
  cover property (@(posedge clk_i) disable iff (!rst_ni) skip_q);

  c_wp_skip_replay :
  cover property (@(posedge clk_i) disable iff (!rst_ni) skip_q && lq_lp_replay_la_i.valid);

  // --------------------------------------------------------------------------
  // Store in SM during LT
  // --------------------------------------------------------------------------

  sp_viol_t [SP_N-1:0] viol_lt_q;
  logic     [SP_N-1:0] viol_lt_met;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      viol_lt_q <= '0;
    end else begin
      viol_lt_q <= sp_lp_viol_sm_i;
    end
  end

  always_comb begin
    for (int pipe = 0; pipe < SP_N; pipe++) begin
      logic [LQ_IDX_W:0] distance;
      distance = lm_lq - viol_lt_q[pipe].lq_younger;
      viol_lt_met[pipe] = viol_lt_q[pipe].valid && !distance[LQ_IDX_W] &&
          (((viol_lt_q[pipe].pa == lm_pa) && (|(viol_lt_q[pipe].mask & lm_mask))) ||
           ((viol_lt_q[pipe].second_pa == lm_pa) && (|(viol_lt_q[pipe].second_mask & lm_mask))));
    end
  end

  // Neither the forwarding search nor the search of the store covers this
  // load, whatever its VA, so the pass must not return a value.
  a_store_in_lt_no_value :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lm_valid_q && lm_pa_valid && (|viol_lt_met) |=>
      !(lw_wb.valid && (lw_wb.outcome == LDO_DONE)));

  // --------------------------------------------------------------------------
  // Requests
  // --------------------------------------------------------------------------

  a_walk_from_lm :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lp_tlb_miss_lm_o.valid |-> lm_valid_q);

  a_mshr_req_parks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lp_mshr_req_lw_o.valid |-> wb_park &&
      (lw_wb.wake inside {WAKE_FILL, WAKE_MSHR_FREE}));

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind lgh_load_pipe lgh_load_pipe_chk #(
    .SP_N  (SP_N),
    .ECC_EN(ECC_EN)
) u_load_pipe_chk (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .core_lp_flush_valid_i (core_lp_flush_valid_i),
    .core_lp_flush_i       (core_lp_flush_i),
    .core_lp_issue_valid_i (core_lp_issue_valid_i),
    .core_lp_issue_i       (core_lp_issue_i),
    .lp_core_issue_ready_o (lp_core_issue_ready_o),
    .lq_lp_replay_soon_i   (lq_lp_replay_soon_i),
    .lq_lp_replay_la_i     (lq_lp_replay_la_i),
    .lp_tlb_miss_lm_o      (lp_tlb_miss_lm_o),
    .lp_mshr_req_lw_o      (lp_mshr_req_lw_o),
    .lw_wb                 (lw_wb),
    .lp_lq_wb_le_o         (lp_lq_wb_le_o),
    .lp_core_result_valid_o(lp_core_result_valid_o),
    .lp_core_result_o      (lp_core_result_o),
    .sp_lp_viol_sm_i       (sp_lp_viol_sm_i),
    .lm_valid_q            (lm_valid_q),
    .lm_lq                 (lm_q.lq),
    .lm_pa_valid           (lm_pa_valid),
    .lm_pa                 (lm_pa_q[PA_W-1:WORD_OFF_W]),
    .lm_mask               (lm_q.mask),
    .lw_valid_q            (lw_valid_q),
    .lw_lq                 (lw_q.lq),
    .lt_valid_q            (lt_valid_q),
    .lt_q                  (lt_q),
    .sp_lp_bypass_sm_i     (sp_lp_bypass_sm_i),
    .regs_lp_wp_off_i      (regs_lp_wp_off_i),
    .skip_q                (skip_q),
    .lt_pred_valid         (lt_pred_valid),
    .lp_dc_req_la_o        (lp_dc_req_la_o),
    .la_ctl                (la_ctl),
    .sq_lp_fwd_lm_i        (sq_lp_fwd_lm_i),
    .sb_lp_fwd_lm_i        (sb_lp_fwd_lm_i),
    .lm_live               (lm_live),
    .lm_fast               (lm_fast),
    .lm_ctl                (lm_ctl),
    .lm_pred               (lm_pred),
    .lm_way_hit            (lm_way_hit),
    .lm_pa_tag             (lm_pa_q[PA_W-1:PAGE_OFF_W]),
    .lm_tag                (lm_tag_q),
    .lm_state              (lm_state_q),
    .lm_data               (lm_data_q),
    .lm_tag_check          (u_ecc.lm_tag_check_q),
    .lm_data_check         (u_ecc.lm_data_check_q),
    .lm_poison             (u_ecc.lm_poison_q),
    .lw_hit_q              (lw_hit_q),
    .lw_q                  (lw_q),
    .lw_value              (u_lw.lw_value),
    .fast_valid            (fast_valid),
    .fast_result           (fast_result),
    .result_valid_q        (u_lw.result_valid_q),
    .result_q              (u_lw.result_q)
);
