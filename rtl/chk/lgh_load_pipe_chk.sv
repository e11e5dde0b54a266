// ----------------------------------------------------------------------------
// lgh_load_pipe_chk.sv
// Load pipe assertions
// ----------------------------------------------------------------------------

// Checkers read only the fields they test
/* verilator lint_off UNUSEDSIGNAL */
module lgh_load_pipe_chk
  import lgh_pkg::*;
#(
    parameter int unsigned SP_N = 2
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
    input sp_bypass_t [SP_N-1:0] sp_lp_bypass_sm_i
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

  a_result_after_final :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lp_core_result_valid_o |-> $past(
      wb_final
  ) && (lp_core_result_o.lq == $past(
      lw_wb.lq
  )));

  a_final_gives_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_final |=> lp_core_result_valid_o);

  a_park_gives_no_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_park |=> !lp_core_result_valid_o);

  a_fault_matches_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lp_core_result_valid_o |-> lp_core_result_o.exc.valid == $past(
      lw_wb.outcome == LDO_FAULT
  ));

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
    .SP_N(SP_N)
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
    .sp_lp_bypass_sm_i     (sp_lp_bypass_sm_i)
);
