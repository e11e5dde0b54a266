// ----------------------------------------------------------------------------
// lgh_sq_chk.sv
// Store queue assertions
// ----------------------------------------------------------------------------

// Checkers read only the fields they test
/* verilator lint_off UNUSEDSIGNAL */
module lgh_sq_chk
  import lgh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic         [DISP_N-1:0] core_sq_disp_valid_i,
    input disp_t        [DISP_N-1:0] core_sq_disp_i,
    input logic                      sq_disp_ready_o,
    input commit_t                   core_sq_commit_i,
    input logic                      core_sq_flush_valid_i,
    input flush_t                    core_sq_flush_i,
    input logic                      sq_sp_replay_soon_o,
    input sq_replay_t                sq_sp_replay_sa_o,
    input logic                      sq_sb_valid_o,
    input sq_sb_t                    sq_sb_o,
    input logic                      sb_sq_ready_i,
    input logic                      sq_amo_valid_o,
    input sq_amo_t                   sq_amo_o,
    input logic                      amo_sq_ready_i,
    input logic                      amo_sq_done_valid_i,
    input amo_sq_done_t              amo_sq_done_i,
    input sfence_req_t               sq_tlb_sfence_o,
    input logic                      tlb_sq_sfence_done_i,
    input logic                      sq_core_ord_done_valid_o,

    input sq_pos_t            head_q,
    input sq_pos_t            tail_q,
    input sq_pos_t            commit_q,
    input logic    [SQ_N-1:0] valid_q,
    input logic    [SQ_N-1:0] alloc_en,
    input logic    [SQ_N-1:0] faulted_q,
    input logic    [SQ_N-1:0] store_op,
    input logic               head_depart,
    input logic    [SQ_N-1:0] split_q,
    input logic    [SQ_N-1:0] hold_q,
    input logic    [SQ_N-1:0] addr_valid_q,
    input logic    [SQ_N-1:0] parked_q,
    input logic    [SQ_N-1:0] replay_pend_q,
    input logic    [SQ_N-1:0] data_valid_q,

    input logic       [SQ_IDX_W:0] free_q,
    input logic                    head_committed_q,
    input logic       [  SQ_N-1:0] head_onehot_q,
    input sq_head_t                head_entry_q,
    input mem_op_e                 head_op,
    input rob_id_t                 head_rob_id,
    input vaddr_t                  head_va,
    input paddr_t                  head_pa,
    input byte_mask_t              head_mask,
    input word_addr_t              head_second_pa,
    input byte_mask_t              head_second_mask,
    input xlen_t                   head_data
);

  localparam int unsigned COUNT_W = SQ_IDX_W + 2;

  function automatic logic [COUNT_W-1:0] pos_diff(sq_pos_t younger, sq_pos_t older);
    if (younger.wrap == older.wrap) return COUNT_W'(younger.idx) - COUNT_W'(older.idx);
    return COUNT_W'(younger.idx) + COUNT_W'(SQ_N) - COUNT_W'(older.idx);
  endfunction

  function automatic sq_pos_t pos_next(sq_pos_t pos);
    sq_pos_t result;
    result = pos;
    if (pos.idx == SQ_IDX_W'(SQ_N - 1)) begin
      result.idx  = '0;
      result.wrap = ~pos.wrap;
    end else begin
      result.idx = pos.idx + 1'b1;
    end
    return result;
  endfunction

  logic [COUNT_W-1:0] in_use;
  logic [COUNT_W-1:0] committed;
  logic [COUNT_W-1:0] disp_ops;

  assign in_use    = pos_diff(tail_q, head_q);
  assign committed = pos_diff(commit_q, head_q);

  always_comb begin
    disp_ops = '0;
    for (int unsigned slot = 0; slot < DISP_N; slot++) begin
      disp_ops = disp_ops + COUNT_W'(core_sq_disp_valid_i[slot] &&
                                     (core_sq_disp_i[slot].op != MOP_LOAD));
    end
  end

  // --------------------------------------------------------------------------
  // Pointers and count
  // --------------------------------------------------------------------------

  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_use <= COUNT_W'(SQ_N));

  a_count_matches_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(valid_q) == int'(in_use));

  a_free_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) COUNT_W'(free_q) + in_use == COUNT_W'(SQ_N));

  a_commit_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni) committed <= in_use);

  a_head_valid_when_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (in_use != '0) |-> valid_q[head_q.idx]);

  // --------------------------------------------------------------------------
  // Allocation
  // --------------------------------------------------------------------------

  a_disp_needs_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (disp_ops != '0) && !core_sq_flush_valid_i |-> sq_disp_ready_o);

  a_disp_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !core_sq_flush_valid_i |-> in_use + disp_ops <= COUNT_W'(SQ_N));

  a_alloc_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (alloc_en & valid_q) == '0);

  // --------------------------------------------------------------------------
  // Commit, flush and faults
  // --------------------------------------------------------------------------

  a_commit_within_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      committed + COUNT_W'(core_sq_commit_i.st_count) <= in_use);

  a_flush_spares_committed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_sq_flush_valid_i |-> !sq_older(
      core_sq_flush_i.sq, commit_q
  ));

  a_faulted_never_committed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (committed != '0) |-> !faulted_q[head_q.idx]);

  // --------------------------------------------------------------------------
  // Hand-off order
  // --------------------------------------------------------------------------

  a_head_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_onehot_q == SQ_N'(1) << head_q.idx);

  a_head_committed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_committed_q == (head_q != commit_q));

  a_head_copy_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_entry_q.valid == valid_q[head_q.idx]);

  a_head_copy_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[head_q.idx] |-> head_entry_q.op == head_op && head_entry_q.rob_id == head_rob_id &&
      head_entry_q.addr_valid == addr_valid_q[head_q.idx] &&
      head_entry_q.data_valid == data_valid_q[head_q.idx] &&
      head_entry_q.faulted == faulted_q[head_q.idx] && head_entry_q.split == split_q[head_q.idx] &&
      head_entry_q.va == head_va[XLEN-1:WORD_OFF_W] && head_entry_q.next_va == head_entry_q.va + 1'b1 &&
      head_entry_q.pa == head_pa && head_entry_q.mask == head_mask &&
      head_entry_q.second_pa == head_second_pa && head_entry_q.second_mask == head_second_mask &&
      head_entry_q.data == head_data);

  sq_pos_t depart_expect_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      depart_expect_q <= '0;
    end else if (head_depart) begin
      depart_expect_q <= pos_next(depart_expect_q);
    end
  end

  a_depart_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_depart |-> head_q == depart_expect_q);

  a_depart_committed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_depart |-> valid_q[head_q.idx] && (committed != '0));

  a_handoff_store_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sq_sb_valid_o |-> store_op[head_q.idx]);

  a_handoff_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sq_sb_valid_o && !sb_sq_ready_i |=> sq_sb_valid_o && $stable(
      sq_sb_o
  ));

  // --------------------------------------------------------------------------
  // Ordering operations
  // --------------------------------------------------------------------------

  a_amo_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sq_amo_valid_o && !amo_sq_ready_i |=> sq_amo_valid_o && $stable(
      sq_amo_o
  ));

  a_sfence_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sq_tlb_sfence_o.valid |=> !sq_tlb_sfence_o.valid);

  a_ord_done_after_depart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sq_core_ord_done_valid_o |-> $past(
      head_depart && !sq_sb_valid_o
  ));

  // --------------------------------------------------------------------------
  // Store pipe replay
  // --------------------------------------------------------------------------

  a_replay_announced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sq_sp_replay_sa_o.valid |-> $past(
      sq_sp_replay_soon_o
  ));

  // A held store waits for the predictor alone
  a_hold_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (hold_q & (~valid_q | ~store_op | addr_valid_q | parked_q | replay_pend_q)) == '0);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind lgh_sq lgh_sq_chk u_sq_chk (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .core_sq_disp_valid_i    (core_sq_disp_valid_i),
    .core_sq_disp_i          (core_sq_disp_i),
    .sq_disp_ready_o         (sq_disp_ready_o),
    .core_sq_commit_i        (core_sq_commit_i),
    .core_sq_flush_valid_i   (core_sq_flush_valid_i),
    .core_sq_flush_i         (core_sq_flush_i),
    .sq_sp_replay_soon_o     (sq_sp_replay_soon_o),
    .sq_sp_replay_sa_o       (sq_sp_replay_sa_o),
    .sq_sb_valid_o           (sq_sb_valid_o),
    .sq_sb_o                 (sq_sb_o),
    .sb_sq_ready_i           (sb_sq_ready_i),
    .sq_amo_valid_o          (sq_amo_valid_o),
    .sq_amo_o                (sq_amo_o),
    .amo_sq_ready_i          (amo_sq_ready_i),
    .amo_sq_done_valid_i     (amo_sq_done_valid_i),
    .amo_sq_done_i           (amo_sq_done_i),
    .sq_tlb_sfence_o         (sq_tlb_sfence_o),
    .tlb_sq_sfence_done_i    (tlb_sq_sfence_done_i),
    .sq_core_ord_done_valid_o(sq_core_ord_done_valid_o),
    .head_q                  (head_q),
    .tail_q                  (tail_q),
    .commit_q                (commit_q),
    .valid_q                 (valid_q),
    .alloc_en                (alloc_en),
    .faulted_q               (faulted_q),
    .store_op                (store_op),
    .head_depart             (head_depart),
    .split_q                 (split_q),
    .hold_q                  (hold_q),
    .addr_valid_q            (addr_valid_q),
    .parked_q                (parked_q),
    .replay_pend_q           (replay_pend_q),
    .data_valid_q            (data_valid_q),
    .free_q                  (free_q),
    .head_committed_q        (head_committed_q),
    .head_onehot_q           (head_onehot_q),
    .head_entry_q            (head_entry_q),
    .head_op                 (ctrl_q[head_q.idx].op),
    .head_rob_id             (ctrl_q[head_q.idx].rob_id),
    .head_va                 (va_q[head_q.idx]),
    .head_pa                 (pa_q[head_q.idx]),
    .head_mask               (mask_q[head_q.idx]),
    .head_second_pa          (second_pa_q[head_q.idx]),
    .head_second_mask        (second_mask_q[head_q.idx]),
    .head_data               (data_q[head_q.idx])
);
