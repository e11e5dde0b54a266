// ----------------------------------------------------------------------------
// lgh_sq_chk.sv
// Store queue assertions
// ----------------------------------------------------------------------------

// Checkers read only the fields they test
/* verilator lint_off UNUSEDSIGNAL */
module lgh_sq_chk
  import lgh_pkg::*;
#(
    parameter int unsigned SP_N = 2
) (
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
    input ord_done_t                 sq_core_ord_done_o,
    input logic         [  SP_N-1:0] core_sq_std_valid_i,
    input st_data_t     [  SP_N-1:0] core_sq_std_i,
    input sp_sq_wr_t    [  SP_N-1:0] sp_sq_wr_sm_i,
    input lp_fwd_lt_t   [  LP_N-1:0] lp_sq_fwd_lt_i,
    input lp_fwd_lm_t   [  LP_N-1:0] lp_sq_fwd_lm_i,
    input fwd_rsp_t     [  LP_N-1:0] sq_lp_fwd_lm_o,
    input logic                      sq_amo_opnd_valid_o,
    input sq_amo_opnd_t              sq_amo_opnd_o,

    // Load candidates of each forwarding search in LT
    input logic [LP_N-1:0][SQ_N-1:0] fwd_store_cand_lt,
    input logic [LP_N-1:0][SQ_N-1:0] fwd_second_cand_lt,
    input logic [LP_N-1:0][SQ_N-1:0] fwd_atomic_cand_lt,

    // LM confirm of each forwarding search
    input logic [LP_N-1:0][PAGE_OFF_W-WORD_OFF_W-1:0] fwd_page_word_lm,
    input logic [LP_N-1:0][SQ_N-1:0] fwd_va_hit_lm,
    input logic [LP_N-1:0][SQ_N-1:0] fwd_alias_cand_lm,
    input logic [LP_N-1:0][SQ_N-1:0] fwd_word_eq_lm,
    input logic [LP_N-1:0][SQ_N-1:0] fwd_atomic_page_lm,
    input logic [LP_N-1:0][SQ_N-1:0] fwd_second_page_lm,

    input sq_pos_t             head_q,
    input sq_pos_t             tail_q,
    input sq_pos_t             commit_q,
    input logic     [SQ_N-1:0] valid_q,
    input logic     [SQ_N-1:0] alloc_en,
    input logic     [SQ_N-1:0] faulted_q,
    input logic     [SQ_N-1:0] store_op,
    input logic                head_depart,
    input logic     [SQ_N-1:0] split_q,
    input logic     [SQ_N-1:0] hold_q,
    input logic     [SQ_N-1:0] addr_valid_q,
    input logic     [SQ_N-1:0] parked_q,
    input logic     [SQ_N-1:0] replay_pend_q,
    input logic     [SQ_N-1:0] data_valid_q,
    input logic     [SQ_N-1:0] wrap_q,
    input sq_ctrl_t [SQ_N-1:0] ctrl_q,
    input size_e    [SQ_N-1:0] size_q,
    input paddr_t     [SQ_N-1:0] pa_q,
    input vaddr_t     [SQ_N-1:0] va_q,
    input byte_mask_t [SQ_N-1:0] mask_q,
    input xlen_t      [SQ_N-1:0] data_q,

    input logic       [SQ_IDX_W:0] free_q,
    input logic                    head_committed_q,
    input logic       [  SQ_N-1:0] head_onehot_q,
    input sq_head_t                head_entry_q,
    input sq_head_t                behind_entry_q,
    input logic                    head_pair,
    input logic                    pair_depart,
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

  function automatic sq_pos_t pos_plus(sq_pos_t pos, int unsigned count);
    sq_pos_t result;
    result = pos;
    for (int unsigned step = 0; step < count; step++) begin
      if (result.idx == SQ_IDX_W'(SQ_N - 1)) begin
        result.idx  = '0;
        result.wrap = ~result.wrap;
      end else begin
        result.idx = result.idx + 1'b1;
      end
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
      head_entry_q.opnd_count == ctrl_q[head_q.idx].opnd_count &&
      head_entry_q.addr_valid == addr_valid_q[head_q.idx] &&
      head_entry_q.data_valid == data_valid_q[head_q.idx] &&
      head_entry_q.faulted == faulted_q[head_q.idx] && head_entry_q.split == split_q[head_q.idx] &&
      head_entry_q.va == head_va[XLEN-1:WORD_OFF_W] && head_entry_q.next_va == head_entry_q.va + 1'b1 &&
      head_entry_q.pa == head_pa && head_entry_q.mask == head_mask &&
      head_entry_q.second_pa == head_second_pa && head_entry_q.second_mask == head_second_mask &&
      head_entry_q.data == head_data);

  // An AMOCAS leaves with the operand entries that follow it
  sq_pos_t       depart_expect_q;
  logic    [2:0] head_span;

  assign head_span = 3'(ctrl_q[head_q.idx].opnd_count) + 3'd1;

  // A pair leaves as two entries
  logic [2:0] depart_span;

  assign depart_span = pair_depart ? 3'd2 : head_span;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      depart_expect_q <= '0;
    end else if (head_depart) begin
      depart_expect_q <= pos_plus(depart_expect_q, int'(depart_span));
    end
  end

  a_depart_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_depart |-> head_q == depart_expect_q);

  a_depart_committed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_depart |-> valid_q[head_q.idx] && (committed >= COUNT_W'(depart_span)));

  a_handoff_store_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sq_sb_valid_o |-> store_op[head_q.idx]);

  // A stalled offer keeps its first store, and may only gain a second
  sq_sb_t sb_first;

  always_comb begin
    sb_first           = sq_sb_o;
    sb_first.pair      = 1'b0;
    sb_first.pair_pa   = '0;
    sb_first.pair_va   = '0;
    sb_first.pair_mask = '0;
    sb_first.pair_data = '0;
  end

  a_handoff_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sq_sb_valid_o && !sb_sq_ready_i |=> sq_sb_valid_o && $stable(
      sb_first
  ) && ($past(
      sq_sb_o.pair
  ) -> $stable(
      sq_sb_o
  )));

  // --------------------------------------------------------------------------
  // Two store pipes
  // --------------------------------------------------------------------------

  for (genvar pipe = 0; pipe < SP_N; pipe++) begin : g_pipe
    a_opnd_never_issued :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        sp_sq_wr_sm_i[pipe].valid |-> ctrl_q[sp_sq_wr_sm_i[pipe].sq.idx].op != MOP_CASOP);
  end

  if (SP_N > 1) begin : g_two_pipes
    sq_pos_t    behind_pos;
    logic [SQ_IDX_W-1:0] behind_idx;
    logic                behind_valid;
    logic                pair_allowed;

    assign behind_pos = pos_plus(head_q, 1);
    assign behind_idx = behind_pos.idx;
    assign behind_valid = valid_q[behind_idx];

    a_addr_writes_distinct :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        sp_sq_wr_sm_i[0].valid && sp_sq_wr_sm_i[1].valid |->
        sp_sq_wr_sm_i[0].sq.idx != sp_sq_wr_sm_i[1].sq.idx);

    // The core never sends one entry's data on both ports in a cycle
    a_data_writes_distinct :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        core_sq_std_valid_i[0] && core_sq_std_valid_i[1] |->
        core_sq_std_i[0].sq.idx != core_sq_std_i[1].sq.idx);

    // Pairs are judged from the queue itself, not from the head copies
    assign pair_allowed = (committed >= COUNT_W'(2)) && valid_q[head_q.idx] &&
        valid_q[behind_idx] && store_op[head_q.idx] && store_op[behind_idx] &&
        addr_valid_q[head_q.idx] && addr_valid_q[behind_idx] && data_valid_q[head_q.idx] &&
        data_valid_q[behind_idx] && !split_q[head_q.idx] && !split_q[behind_idx] &&
        (pa_q[head_q.idx][PA_W-1:LINE_OFF_W] == pa_q[behind_idx][PA_W-1:LINE_OFF_W]) &&
        (va_q[head_q.idx][XLEN-1:LINE_OFF_W] == va_q[behind_idx][XLEN-1:LINE_OFF_W]);

    a_pair_conditions :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        sq_sb_o.pair |-> sq_sb_valid_o && pair_allowed);

    a_pair_fields :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        sq_sb_valid_o && sq_sb_o.pair |->
        sq_sb_o.pair_pa == pa_q[behind_idx][PA_W-1:WORD_OFF_W] &&
        sq_sb_o.pair_va == va_q[behind_idx][XLEN-1:WORD_OFF_W] &&
        sq_sb_o.pair_mask == mask_q[behind_idx] && sq_sb_o.pair_data == data_q[behind_idx]);

    // A pair that may leave is offered, so the stream is not held to one a
    // cycle by a stale copy, except for one cycle after an allocation
    a_pair_offered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pair_allowed && $past(pair_allowed) && $past(behind_valid) &&
        !$past(head_depart) |-> sq_sb_o.pair);

    a_behind_copy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        behind_entry_q.valid |-> valid_q[behind_idx] &&
        behind_entry_q.op == ctrl_q[behind_idx].op &&
        behind_entry_q.addr_valid == addr_valid_q[behind_idx] &&
        behind_entry_q.data_valid == data_valid_q[behind_idx] &&
        behind_entry_q.split == split_q[behind_idx] && behind_entry_q.pa == pa_q[behind_idx] &&
        behind_entry_q.va == va_q[behind_idx][XLEN-1:WORD_OFF_W] &&
        behind_entry_q.mask == mask_q[behind_idx] &&
        (!behind_entry_q.data_valid || behind_entry_q.data == data_q[behind_idx]));

    c_pair :
    cover property (@(posedge clk_i) disable iff (!rst_ni) pair_depart);

    // Head leaving alone beside a store that could have joined it but for
    // one condition
    logic single_beside;
    logic behind_plain;
    logic same_lines;

    assign single_beside = sq_sb_valid_o && !sq_sb_o.pair && behind_valid &&
        store_op[head_q.idx] && !split_q[head_q.idx];
    assign behind_plain = store_op[behind_idx] && addr_valid_q[behind_idx];
    assign same_lines = (pa_q[head_q.idx][PA_W-1:LINE_OFF_W] == pa_q[behind_idx][PA_W-1:LINE_OFF_W]) &&
        (va_q[head_q.idx][XLEN-1:LINE_OFF_W] == va_q[behind_idx][XLEN-1:LINE_OFF_W]);

    c_pair_refused_commit :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        single_beside && behind_plain && committed < COUNT_W'(2));

    c_pair_refused_kind :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        single_beside && !store_op[behind_idx] && committed >= COUNT_W'(2));

    c_pair_refused_split :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        single_beside && behind_plain && split_q[behind_idx] && committed >= COUNT_W'(2));

    c_pair_refused_data :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        single_beside && behind_plain && !data_valid_q[behind_idx] &&
        committed >= COUNT_W'(2));

    c_pair_refused_line :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        single_beside && behind_plain && data_valid_q[behind_idx] && !split_q[behind_idx] &&
        !same_lines && committed >= COUNT_W'(2));

    c_two_addr_writes :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        sp_sq_wr_sm_i[0].valid && sp_sq_wr_sm_i[1].valid);

    c_two_data_writes :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        core_sq_std_valid_i[0] && core_sq_std_valid_i[1]);
  end else begin : g_one_pipe
    a_never_pair :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !sq_sb_o.pair && !head_pair);
  end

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

  // --------------------------------------------------------------------------
  // AMOCAS groups
  // --------------------------------------------------------------------------

  logic    [SQ_N-1:0] opnd_entry;
  logic    [SQ_N-1:0] flushed;
  logic               head_cas;
  logic    [     1:0] head_opnd_count;
  logic               head_group_data;
  sq_pos_t [     2:0] head_opnd_pos;

  always_comb begin
    for (int unsigned entry = 0; entry < SQ_N; entry++) begin
      opnd_entry[entry] = valid_q[entry] && (ctrl_q[entry].op == MOP_CASOP);
      flushed[entry] = core_sq_flush_valid_i &&
          !sq_older('{wrap: wrap_q[entry], idx: SQ_IDX_W'(entry)}, core_sq_flush_i.sq);
    end
    head_cas = valid_q[head_q.idx] && (ctrl_q[head_q.idx].op == MOP_AMO) &&
        (ctrl_q[head_q.idx].amo == AMO_CAS);
    head_opnd_count = head_cas ? ctrl_q[head_q.idx].opnd_count : '0;
    head_group_data = 1'b1;
    for (int unsigned slot = 0; slot < 3; slot++) begin
      head_opnd_pos[slot] = pos_plus(head_q, slot + 1);
      if (2'(slot) < head_opnd_count) begin
        head_group_data &= opnd_entry[head_opnd_pos[slot].idx] &&
            data_valid_q[head_opnd_pos[slot].idx];
      end
    end
  end

  a_opnd_never_at_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !opnd_entry[head_q.idx]);

  a_opnd_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_cas |-> ctrl_q[head_q.idx].opnd_count inside {2'd1, 2'd3});

  // An AMOCAS performs only with every entry of its group holding data
  a_group_data_before_perform :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sq_amo_valid_o && head_cas |-> head_group_data);

  // No entry of a group leaves before its AMOCAS completes, and every entry
  // of the group leaves with it
  for (genvar entry = 0; entry < SQ_N; entry++) begin : g_group
    a_opnd_freed_at_completion :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        opnd_entry[entry] && !flushed[entry] ##1 !valid_q[entry] |-> $past(
        amo_sq_done_valid_i && head_cas
    ));
  end

  logic [SQ_N-1:0] group_opnd;
  logic [SQ_N-1:0] group_left_q;

  always_comb begin
    group_opnd = '0;
    for (int unsigned slot = 0; slot < 3; slot++) begin
      if (2'(slot) < head_opnd_count) group_opnd[head_opnd_pos[slot].idx] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_left_q <= '0;
    end else begin
      group_left_q <= head_depart ? group_opnd : '0;
    end
  end

  a_group_freed_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (group_left_q & valid_q) == '0);

  // Operand entries are no candidates of any forwarding search
  for (genvar pipe = 0; pipe < LP_N; pipe++) begin : g_fwd
    a_opnd_never_forwards :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lp_sq_fwd_lt_i[pipe].valid |-> ((fwd_store_cand_lt[pipe] | fwd_second_cand_lt[pipe] |
        fwd_atomic_cand_lt[pipe]) & opnd_entry) == '0);

    // The confirm compares only the page number with the PA of LM
    a_fwd_page_word :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lp_sq_fwd_lm_i[pipe].valid |->
        lp_sq_fwd_lm_i[pipe].pa[PAGE_OFF_W-WORD_OFF_W-1:0] == fwd_page_word_lm[pipe]);

    // Each entry compares one page number, of the half that the load's word
    // names, and the first half is never needed when the second is taken
    a_fwd_one_page :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (fwd_second_page_lm[pipe] & (((fwd_va_hit_lm[pipe] | fwd_alias_cand_lm[pipe]) &
        fwd_word_eq_lm[pipe]) | fwd_atomic_page_lm[pipe])) == '0);
  end

  // The operand port sends slot 0 in the cycle after the hand-off and one
  // slot a cycle after it, each with the data of its entry. That data was
  // complete before the hand-off and stays until the group leaves.
  logic    [1:0] opnd_left_q;
  logic    [1:0] opnd_slot_q;
  sq_pos_t       opnd_pos_q;
  logic          opnd_expected;

  assign opnd_expected = opnd_left_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opnd_left_q <= '0;
      opnd_slot_q <= '0;
      opnd_pos_q  <= '0;
    end else if (sq_amo_valid_o && amo_sq_ready_i && head_cas) begin
      opnd_left_q <= head_opnd_count;
      opnd_slot_q <= '0;
      opnd_pos_q  <= head_opnd_pos[0];
    end else if (opnd_expected) begin
      opnd_left_q <= opnd_left_q - 2'd1;
      opnd_slot_q <= opnd_slot_q + 2'd1;
      opnd_pos_q  <= pos_plus(opnd_pos_q, 1);
    end
  end

  a_opnd_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sq_amo_opnd_valid_o == opnd_expected &&
      (!opnd_expected || (sq_amo_opnd_o.slot == opnd_slot_q &&
                          sq_amo_opnd_o.data == data_q[opnd_pos_q.idx])));

  a_opnd_sent_before_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) amo_sq_done_valid_i |-> !opnd_expected);

  // The operand entries of an AMOCAS report after it, one a cycle, from the
  // second cycle after the group leaves
  logic          report_wait_q;
  logic    [1:0] report_left_q;
  sq_pos_t       report_pos_q;
  rob_id_t [2:0] report_rob_id_q;
  logic          report_expected;

  assign report_expected = (report_left_q != '0) && !report_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_wait_q   <= 1'b0;
      report_left_q   <= '0;
      report_pos_q    <= '0;
      report_rob_id_q <= '0;
    end else if (head_depart && head_cas) begin
      report_wait_q <= 1'b1;
      report_left_q <= head_opnd_count;
      report_pos_q <= head_opnd_pos[0];
      report_rob_id_q <= '{
          ctrl_q[head_opnd_pos[2].idx].rob_id,
          ctrl_q[head_opnd_pos[1].idx].rob_id,
          ctrl_q[head_opnd_pos[0].idx].rob_id
      };
    end else if (report_wait_q) begin
      report_wait_q <= 1'b0;
    end else if (report_expected) begin
      report_left_q   <= report_left_q - 2'd1;
      report_pos_q    <= pos_plus(report_pos_q, 1);
      report_rob_id_q <= report_rob_id_q >> ROB_ID_W;
    end
  end

  a_ord_done_after_depart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sq_core_ord_done_valid_o && !report_expected |-> $past(
      head_depart && !sq_sb_valid_o
  ));

  a_opnd_reports :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      report_expected |-> sq_core_ord_done_valid_o && (sq_core_ord_done_o.sq == report_pos_q) &&
      (sq_core_ord_done_o.rob_id == report_rob_id_q[0]) && !sq_core_ord_done_o.refetch);

  logic late_opnd_data;

  always_comb begin
    late_opnd_data = 1'b0;
    for (int unsigned port = 0; port < SP_N; port++) begin
      late_opnd_data |= core_sq_std_valid_i[port] && opnd_entry[core_sq_std_i[port].sq.idx] &&
          sq_older(core_sq_std_i[port].sq, commit_q);
    end
  end

  c_opnd_data_after_commit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) late_opnd_data);

  // A load of the upper doubleword replays on a 16-byte AMOCAS
  logic [LP_N-1:0] quad_replay;

  always_comb begin
    for (int unsigned pipe = 0; pipe < LP_N; pipe++) begin
      quad_replay[pipe] = 1'b0;
      for (int unsigned entry = 0; entry < SQ_N; entry++) begin
        quad_replay[pipe] |= valid_q[entry] && addr_valid_q[entry] && (size_q[entry] == SIZE_Q) &&
            (pa_q[entry][PA_W-1:WORD_OFF_W+1] == lp_sq_fwd_lm_i[pipe].pa[WORD_ADDR_W-1:1]);
      end
      quad_replay[pipe] &= lp_sq_fwd_lm_i[pipe].valid && lp_sq_fwd_lm_i[pipe].pa[0] &&
          sq_lp_fwd_lm_o[pipe].replay && (sq_lp_fwd_lm_o[pipe].wake == WAKE_ORDER);
    end
  end

  c_quad_load_replay :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |quad_replay);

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

bind lgh_sq lgh_sq_chk #(
    .SP_N(SP_N)
) u_sq_chk (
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
    .sq_core_ord_done_o      (sq_core_ord_done_o),
    .core_sq_std_valid_i     (core_sq_std_valid_i),
    .core_sq_std_i           (core_sq_std_i),
    .sp_sq_wr_sm_i           (sp_sq_wr_sm_i),
    .lp_sq_fwd_lt_i          (lp_sq_fwd_lt_i),
    .lp_sq_fwd_lm_i          (lp_sq_fwd_lm_i),
    .sq_lp_fwd_lm_o          (sq_lp_fwd_lm_o),
    .sq_amo_opnd_valid_o     (sq_amo_opnd_valid_o),
    .sq_amo_opnd_o           (sq_amo_opnd_o),
    .fwd_store_cand_lt       ({g_fwd[1].u_fwd.store_cand_lt, g_fwd[0].u_fwd.store_cand_lt}),
    .fwd_second_cand_lt      ({g_fwd[1].u_fwd.second_cand_lt, g_fwd[0].u_fwd.second_cand_lt}),
    .fwd_atomic_cand_lt      ({g_fwd[1].u_fwd.atomic_cand_lt, g_fwd[0].u_fwd.atomic_cand_lt}),
    .fwd_page_word_lm        ({g_fwd[1].u_fwd.page_word_lm_q, g_fwd[0].u_fwd.page_word_lm_q}),
    .fwd_va_hit_lm           ({g_fwd[1].u_fwd.va_hit_lm_q, g_fwd[0].u_fwd.va_hit_lm_q}),
    .fwd_alias_cand_lm       ({g_fwd[1].u_fwd.alias_cand_lm_q, g_fwd[0].u_fwd.alias_cand_lm_q}),
    .fwd_word_eq_lm          ({g_fwd[1].u_fwd.word_eq_lm, g_fwd[0].u_fwd.word_eq_lm}),
    .fwd_atomic_page_lm      ({g_fwd[1].u_fwd.atomic_page_lm, g_fwd[0].u_fwd.atomic_page_lm}),
    .fwd_second_page_lm      ({g_fwd[1].u_fwd.second_page_lm, g_fwd[0].u_fwd.second_page_lm}),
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
    .wrap_q                  (wrap_q),
    .ctrl_q                  (ctrl_q),
    .size_q                  (size_q),
    .pa_q                    (pa_q),
    .va_q                    (va_q),
    .mask_q                  (mask_q),
    .data_q                  (data_q),
    .free_q                  (free_q),
    .head_committed_q        (head_committed_q),
    .head_onehot_q           (head_onehot_q),
    .head_entry_q            (head_entry_q),
    .behind_entry_q          (behind_entry_q),
    .head_pair               (head_pair),
    .pair_depart             (pair_depart),
    .head_op                 (ctrl_q[head_q.idx].op),
    .head_rob_id             (ctrl_q[head_q.idx].rob_id),
    .head_va                 (va_q[head_q.idx]),
    .head_pa                 (pa_q[head_q.idx]),
    .head_mask               (mask_q[head_q.idx]),
    .head_second_pa          (second_pa_q[head_q.idx]),
    .head_second_mask        (second_mask_q[head_q.idx]),
    .head_data               (data_q[head_q.idx])
);
