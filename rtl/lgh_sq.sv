// ----------------------------------------------------------------------------
// lgh_sq.sv
// Store queue with forwarding, commit and hand-off
// ----------------------------------------------------------------------------

module lgh_sq
  import lgh_pkg::*;
#(
    parameter int unsigned SP_N = 2
) (
    input logic clk_i,
    // The bound checker also reads the reset in its disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Dispatch
    input  logic    [DISP_N-1:0] core_sq_disp_valid_i,
    input  disp_t   [DISP_N-1:0] core_sq_disp_i,
    input  lq_pos_t [DISP_N-1:0] lq_sq_disp_pos_i,
    output sq_pos_t [DISP_N-1:0] sq_disp_pos_o,
    output logic                 sq_disp_ready_o,

    // Commit and flush
    input commit_t core_sq_commit_i,
    input logic    core_sq_flush_valid_i,
    input flush_t  core_sq_flush_i,

    // Store data
    input logic     [SP_N-1:0] core_sq_std_valid_i,
    input st_data_t [SP_N-1:0] core_sq_std_i,

    // Store pipes, with replays on pipe 0
    input  sq_pos_t    [SP_N-1:0] sp_sq_info_idx_sa_i,
    output sq_info_t   [SP_N-1:0] sq_sp_info_sa_o,
    input  sp_sq_wr_t  [SP_N-1:0] sp_sq_wr_sm_i,
    input  tlb_wake_t             tlb_sq_wake_i,
    output logic                  sq_sp_replay_soon_o,
    output sq_replay_t            sq_sp_replay_sa_o,

    // Store-set waits
    input logic [SQ_N-1:0] ssp_sq_wait_i,

    // Load pipes
    input  lp_fwd_lt_t [LP_N-1:0] lp_sq_fwd_lt_i,
    input  lp_fwd_lm_t [LP_N-1:0] lp_sq_fwd_lm_i,
    output fwd_rsp_t   [LP_N-1:0] sq_lp_fwd_lm_o,

    // Store buffer
    output logic   sq_sb_valid_o,
    output sq_sb_t sq_sb_o,
    input  logic   sb_sq_ready_i,
    input  logic   sb_sq_empty_i,

    // Ordering operations
    output sq_order_t    sq_lq_order_o,
    output sq_rd_order_t sq_lq_rd_order_o,
    output logic         sq_amo_valid_o,
    output sq_amo_t      sq_amo_o,
    output logic         sq_amo_opnd_valid_o,
    output sq_amo_opnd_t sq_amo_opnd_o,
    input  logic         amo_sq_ready_i,
    input  logic         amo_sq_done_valid_i,
    input  amo_sq_done_t amo_sq_done_i,
    output sfence_req_t  sq_tlb_sfence_o,
    input  logic         tlb_sq_sfence_done_i,
    output logic         sq_core_ord_done_valid_o,
    output ord_done_t    sq_core_ord_done_o
);

  localparam int unsigned FWD_VA_W = VA_W - WORD_OFF_W;
  localparam int unsigned COUNT_W = SQ_IDX_W + 1;
  localparam int unsigned OPND_N = 3;

  typedef logic [SQ_IDX_W-1:0] sq_idx_t;
  typedef logic [COUNT_W-1:0] sq_count_t;

  function automatic sq_pos_t pos_add(sq_pos_t pos, logic [DISP_CNT_W-1:0] count);
    sq_pos_t              result;
    logic    [SQ_IDX_W:0] sum;
    sum    = {1'b0, pos.idx} + (SQ_IDX_W + 1)'(count);
    result = pos;
    if (sum >= (SQ_IDX_W + 1)'(SQ_N)) begin
      result.idx  = sq_idx_t'(sum - (SQ_IDX_W + 1)'(SQ_N));
      result.wrap = ~pos.wrap;
    end else begin
      result.idx = sq_idx_t'(sum);
    end
    return result;
  endfunction

  function automatic sq_count_t pos_diff(sq_pos_t younger, sq_pos_t older);
    if (younger.wrap == older.wrap) return sq_count_t'(younger.idx) - sq_count_t'(older.idx);
    return sq_count_t'(younger.idx) + sq_count_t'(SQ_N) - sq_count_t'(older.idx);
  endfunction

  // An entry against a position up to a full queue ahead of the head. The
  // equal-index case counts as older, because a flush at the tail of a full
  // queue names the head's index with the other wrap bit.
  function automatic logic entry_before(logic wrap, sq_idx_t idx, sq_pos_t limit);
    return (wrap == limit.wrap) ? (idx < limit.idx) : (idx >= limit.idx);
  endfunction

  // Lowest set index at or after the head, else the lowest overall. The
  // entries at or after the head are given as a mask.
  function automatic sq_idx_t oldest_set(logic [SQ_N-1:0] vector, logic [SQ_N-1:0] after_head);
    sq_idx_t index;
    logic    found;
    index = '0;
    found = 1'b0;
    for (int entry = SQ_N - 1; entry >= 0; entry--) begin
      if (vector[entry] && after_head[entry]) begin
        index = sq_idx_t'(entry);
        found = 1'b1;
      end
    end
    if (!found) begin
      for (int entry = SQ_N - 1; entry >= 0; entry--) begin
        if (vector[entry]) index = sq_idx_t'(entry);
      end
    end
    return index;
  endfunction

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  sq_pos_t                     head_q;
  logic       [      SQ_N-1:0] head_onehot_q;
  logic       [      SQ_N-1:0] head_after_q;
  sq_pos_t    [    DISP_N-1:0] tail_pos_q;
  sq_pos_t                     tail_q;
  sq_pos_t                     commit_q;
  logic                        head_committed_q;
  logic                        behind_committed_q;
  sq_count_t                   free_q;
  logic                        disp_ready_q;
  sq_head_t                    head_entry_q;
  sq_head_t                    behind_entry_q;

  logic       [      SQ_N-1:0] valid_q;
  logic       [      SQ_N-1:0] wrap_q;
  sq_ctrl_t   [      SQ_N-1:0] ctrl_q;
  logic       [      SQ_N-1:0] addr_valid_q;
  logic       [      SQ_N-1:0] size_known_q;
  logic       [      SQ_N-1:0] faulted_q;
  vaddr_t     [      SQ_N-1:0] va_q;
  paddr_t     [      SQ_N-1:0] pa_q;
  size_e      [      SQ_N-1:0] size_q;
  byte_mask_t [      SQ_N-1:0] mask_q;
  logic       [      SQ_N-1:0] data_valid_q;
  xlen_t      [      SQ_N-1:0] data_q;
  logic       [      SQ_N-1:0] parked_q;
  logic       [      SQ_N-1:0] hold_q;
  walk_idx_t  [      SQ_N-1:0] walk_q;
  logic       [      SQ_N-1:0] replay_pend_q;
  xlat_t      [      SQ_N-1:0] xlat_q;
  logic       [      SQ_N-1:0] split_q;
  logic       [      SQ_N-1:0] second_q;
  word_addr_t [      SQ_N-1:0] second_pa_q;
  byte_mask_t [      SQ_N-1:0] second_mask_q;

  sq_replay_t                  replay_q;
  sq_idx_t                     replay_idx;
  sq_pos_t                     replay_pos;

  // --------------------------------------------------------------------------
  // Dispatch positions
  // --------------------------------------------------------------------------

  // The tail and the three positions after it are kept in flops, so each
  // slot only selects one of them by the count of SQ operations below it.
  logic       [    DISP_N-1:0] disp_sq_op;
  logic       [DISP_CNT_W-1:0] disp_count;
  sq_pos_t    [    DISP_N-1:0] disp_pos;

  always_comb begin
    disp_count = '0;
    for (int unsigned slot = 0; slot < DISP_N; slot++) begin
      disp_sq_op[slot] = core_sq_disp_valid_i[slot] && (core_sq_disp_i[slot].op != MOP_LOAD);
      disp_pos[slot]   = tail_pos_q[disp_count[DISP_CNT_W-2:0]];
      disp_count       = disp_count + DISP_CNT_W'(disp_sq_op[slot]);
    end
  end

  assign tail_q        = tail_pos_q[0];
  assign sq_disp_pos_o = disp_pos;

  // --------------------------------------------------------------------------
  // Flush, write and wake decode
  // --------------------------------------------------------------------------

  logic      [SQ_N-1:0] flush_kill;
  logic      [SQ_N-1:0] alloc_en;
  logic      [SQ_N-1:0] wake_hit;
  sq_ctrl_t  [SQ_N-1:0] alloc_ctrl;
  logic      [SQ_N-1:0] alloc_wrap;
  logic      [SQ_N-1:0] store_op;
  logic      [SQ_N-1:0] atomic_op;
  logic      [SQ_N-1:0] addr_wr_en;
  sp_sq_wr_t [SQ_N-1:0] addr_wr;
  logic      [SQ_N-1:0] addr_valid_written;
  logic      [SQ_N-1:0] faulted_written;
  logic      [SQ_N-1:0] wr_walk;
  logic      [SQ_N-1:0] wr_wake_now;
  logic      [SQ_N-1:0] data_wr_en;
  xlen_t     [SQ_N-1:0] wr_data;

  // An AMOCAS is followed in the next slots of its cycle by its operand
  // entries
  function automatic logic [1:0] opnd_count_of(int slot);
    logic [1:0] count;
    logic       run;
    count = '0;
    run   = (core_sq_disp_i[slot].op == MOP_AMO) && (core_sq_disp_i[slot].amo == AMO_CAS);
    for (int later = 1; later < DISP_N; later++) begin
      if (later > slot) begin
        run = run && core_sq_disp_valid_i[later] && (core_sq_disp_i[later].op == MOP_CASOP);
        if (run) count = count + 2'd1;
      end
    end
    return count;
  endfunction

  function automatic sq_ctrl_t alloc_ctrl_of(int slot);
    return
    '{
        op: core_sq_disp_i[slot].op,
        amo: core_sq_disp_i[slot].amo,
        opnd_count: opnd_count_of(slot),
        sfence_va: core_sq_disp_i[slot].sfence_va,
        sfence_asid: core_sq_disp_i[slot].sfence_asid,
        rob_id: core_sq_disp_i[slot].rob_id,
        lq_younger: lq_sq_disp_pos_i[slot]
    }
    ;
  endfunction

  always_comb begin
    for (int unsigned entry = 0; entry < SQ_N; entry++) begin
      flush_kill[entry] = core_sq_flush_valid_i && valid_q[entry] &&
          !entry_before(wrap_q[entry], sq_idx_t'(entry), core_sq_flush_i.sq);
      wake_hit[entry] = tlb_sq_wake_i.valid && parked_q[entry] &&
          (walk_q[entry] == tlb_sq_wake_i.slot);
      store_op[entry] = ctrl_q[entry].op == MOP_STORE;
      atomic_op[entry] = ctrl_q[entry].op inside {MOP_AMO, MOP_LR, MOP_SC};
      alloc_en[entry] = 1'b0;
      alloc_ctrl[entry] = '0;
      alloc_wrap[entry] = 1'b0;
      for (int unsigned slot = 0; slot < DISP_N; slot++) begin
        if (disp_sq_op[slot] && !core_sq_flush_valid_i &&
            (disp_pos[slot].idx == sq_idx_t'(entry))) begin
          alloc_en[entry]   = 1'b1;
          alloc_wrap[entry] = disp_pos[slot].wrap;
          alloc_ctrl[entry] = alloc_ctrl_of(slot);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Pointers and free count
  // --------------------------------------------------------------------------

  logic                       head_depart;
  logic                       head_pair;
  logic                       pair_depart;
  logic      [DISP_CNT_W-1:0] head_span;
  logic      [DISP_CNT_W-1:0] head_step;
  sq_pos_t                    head_advance;
  sq_pos_t                    pair_advance;
  logic      [      SQ_N-1:0] advance_onehot;
  logic      [      SQ_N-1:0] advance_after;
  logic      [      SQ_N-1:0] pair_onehot;
  logic      [      SQ_N-1:0] pair_after;
  logic      [      SQ_N-1:0] group_onehot;
  logic                       group_data;
  rob_id_t   [    OPND_N-1:0] group_rob_id;
  sq_pos_t                    head_next;
  sq_pos_t                    tail_next;
  sq_pos_t                    commit_next;
  sq_count_t                  flush_freed;
  sq_count_t                  free_next;

  // An AMOCAS leaves together with its operand entries, and a pair of plain
  // stores leaves as two
  assign pair_depart = head_depart && head_pair;
  assign head_span = DISP_CNT_W'(head_entry_q.opnd_count) + DISP_CNT_W'(1);
  assign head_step = pair_depart ? DISP_CNT_W'(2) : head_depart ? head_span : '0;
  assign head_advance = pos_add(head_q, head_span);
  assign pair_advance = pos_add(head_q, DISP_CNT_W'(2));
  assign head_next = pair_depart ? pair_advance : head_depart ? head_advance : head_q;

  always_comb begin
    case (head_entry_q.opnd_count)
      2'd0:    advance_onehot = {head_onehot_q[SQ_N-2:0], head_onehot_q[SQ_N-1]};
      2'd1:    advance_onehot = {head_onehot_q[SQ_N-3:0], head_onehot_q[SQ_N-1:SQ_N-2]};
      default: advance_onehot = {head_onehot_q[SQ_N-5:0], head_onehot_q[SQ_N-1:SQ_N-4]};
    endcase
    pair_onehot = {head_onehot_q[SQ_N-3:0], head_onehot_q[SQ_N-1:SQ_N-2]};
    for (int unsigned entry = 0; entry < SQ_N; entry++) begin
      advance_after[entry] = sq_idx_t'(entry) >= head_advance.idx;
      pair_after[entry]    = sq_idx_t'(entry) >= pair_advance.idx;
    end
  end

  assign commit_next = pos_add(commit_q, core_sq_commit_i.st_count);
  assign tail_next = core_sq_flush_valid_i ? core_sq_flush_i.sq : pos_add(tail_q, disp_count);

  // A flush frees the entries from its position to the tail, and dispatch is
  // ignored in its cycle. A departing entry is only read, never rewritten, in
  // the cycle after it leaves, so counting its slot as free at once is safe.
  assign flush_freed = core_sq_flush_valid_i ? pos_diff(tail_q, core_sq_flush_i.sq) : '0;
  assign free_next = free_q + flush_freed + sq_count_t'(head_step) -
      (core_sq_flush_valid_i ? '0 : sq_count_t'(disp_count));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q             <= '0;
      commit_q           <= '0;
      head_committed_q   <= 1'b0;
      behind_committed_q <= 1'b0;
      free_q             <= sq_count_t'(SQ_N);
      disp_ready_q       <= 1'b1;
    end else begin
      head_q             <= head_next;
      commit_q           <= commit_next;
      // Committed entries form a prefix of the queue, so the entry behind
      // the head is committed when the commit point lies past it
      head_committed_q   <= head_next != commit_next;
      behind_committed_q <= head_next != commit_next &&
          pos_add(head_next, DISP_CNT_W'(1)) != commit_next;
      free_q             <= free_next;
      disp_ready_q       <= free_next >= sq_count_t'(DISP_N);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned slot = 0; slot < DISP_N; slot++) begin
        tail_pos_q[slot] <= '{wrap: 1'b0, idx: sq_idx_t'(slot)};
      end
    end else begin
      for (int unsigned slot = 0; slot < DISP_N; slot++) begin
        tail_pos_q[slot] <= pos_add(tail_next, DISP_CNT_W'(slot));
      end
    end
  end

  // Ready is a flop that comes out of reset set, so it is masked while reset
  // is asserted to keep every ready low in reset.
  assign sq_disp_ready_o = disp_ready_q && rst_ni;

  // The head as one-hot and as a mask of the entries at or after it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_onehot_q <= SQ_N'(1);
      head_after_q  <= '1;
    end else if (head_depart) begin
      head_onehot_q <= pair_depart ? pair_onehot : advance_onehot;
      head_after_q  <= pair_depart ? pair_after : advance_after;
    end
  end

  // --------------------------------------------------------------------------
  // Head entry
  // --------------------------------------------------------------------------

  logic     head_alloc;
  sq_ctrl_t first_ctrl;
  logic     first_valid;

  // Allocation into an empty queue
  always_comb begin
    first_valid = 1'b0;
    first_ctrl  = '0;
    for (int slot = DISP_N - 1; slot >= 0; slot--) begin
      if (disp_sq_op[slot]) begin
        first_valid = 1'b1;
        first_ctrl  = alloc_ctrl_of(slot);
      end
    end
  end

  assign head_alloc = first_valid && !core_sq_flush_valid_i &&
      (free_q + sq_count_t'(head_step) == sq_count_t'(SQ_N));

  lgh_sq_head_copy #(
      .SP_N(SP_N)
  ) u_head_copy (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .head_pos_i           (head_q),
      .head_onehot_i        (head_onehot_q),
      .head_advance_i       (head_advance),
      .advance_onehot_i     (advance_onehot),
      .head_depart_i        (head_depart),
      .head_pair_i          (pair_depart),
      .head_alloc_i         (head_alloc),
      .head_alloc_ctrl_i    (first_ctrl),
      .sq_copy_valid_i      (valid_q),
      .sq_copy_ctrl_i       (ctrl_q),
      .sq_copy_addr_valid_i (addr_valid_q),
      .sq_copy_size_known_i (size_known_q),
      .sq_copy_data_valid_i (data_valid_q),
      .sq_copy_faulted_i    (faulted_q),
      .sq_copy_split_i      (split_q),
      .sq_copy_size_i       (size_q),
      .sq_copy_va_i         (va_q),
      .sq_copy_pa_i         (pa_q),
      .sq_copy_mask_i       (mask_q),
      .sq_copy_second_pa_i  (second_pa_q),
      .sq_copy_second_mask_i(second_mask_q),
      .sq_copy_data_i       (data_q),
      .sp_sq_wr_sm_i        (sp_sq_wr_sm_i),
      .core_sq_std_valid_i  (core_sq_std_valid_i),
      .core_sq_std_i        (core_sq_std_i),
      .core_sq_flush_valid_i(core_sq_flush_valid_i),
      .core_sq_flush_i      (core_sq_flush_i.sq),
      .head_entry_o         (head_entry_q),
      .behind_entry_o       (behind_entry_q)
  );

  lgh_sq_pair #(
      .SP_N(SP_N)
  ) u_pair (
      .head_entry_i      (head_entry_q),
      .behind_entry_i    (behind_entry_q),
      .head_committed_i  (head_committed_q),
      .behind_committed_i(behind_committed_q),
      .pair_o            (head_pair)
  );

  lgh_sq_head u_head (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .head_pos_i              (head_q),
      .head_entry_i            (head_entry_q),
      .head_committed_i        (head_committed_q),
      .head_depart_o           (head_depart),
      .behind_entry_i          (behind_entry_q),
      .head_pair_i             (head_pair),
      .head_group_data_i       (group_data),
      .head_group_rob_id_i     (group_rob_id),
      .sq_sb_valid_o           (sq_sb_valid_o),
      .sq_sb_o                 (sq_sb_o),
      .sb_sq_ready_i           (sb_sq_ready_i),
      .sb_sq_empty_i           (sb_sq_empty_i),
      .sq_amo_valid_o          (sq_amo_valid_o),
      .sq_amo_o                (sq_amo_o),
      .amo_sq_ready_i          (amo_sq_ready_i),
      .amo_sq_done_valid_i     (amo_sq_done_valid_i),
      .amo_sq_done_i           (amo_sq_done_i),
      .sq_tlb_sfence_o         (sq_tlb_sfence_o),
      .tlb_sq_sfence_done_i    (tlb_sq_sfence_done_i),
      .sq_core_ord_done_valid_o(sq_core_ord_done_valid_o),
      .sq_core_ord_done_o      (sq_core_ord_done_o)
  );

  // AMOCAS group of the head
  lgh_sq_group u_group (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .head_onehot_i        (head_onehot_q),
      .head_opnd_count_i    (head_entry_q.opnd_count),
      .head_handoff_i       (sq_amo_valid_o && amo_sq_ready_i),
      .sq_group_data_valid_i(data_valid_q),
      .sq_group_data_i      (data_q),
      .sq_group_ctrl_i      (ctrl_q),
      .group_onehot_o       (group_onehot),
      .group_data_o         (group_data),
      .group_rob_id_o       (group_rob_id),
      .sq_amo_opnd_valid_o  (sq_amo_opnd_valid_o),
      .sq_amo_opnd_o        (sq_amo_opnd_o)
  );

  // --------------------------------------------------------------------------
  // Address and data writes
  // --------------------------------------------------------------------------

  logic [SQ_N-1:0][WORD_OFF_W-1:0] va_offset;

  always_comb begin
    for (int unsigned entry = 0; entry < SQ_N; entry++) begin
      va_offset[entry] = va_q[entry][WORD_OFF_W-1:0];
    end
  end

  lgh_sq_write #(
      .SP_N(SP_N)
  ) u_write (
      .sp_sq_wr_sm_i        (sp_sq_wr_sm_i),
      .core_sq_std_valid_i  (core_sq_std_valid_i),
      .core_sq_std_i        (core_sq_std_i),
      .tlb_sq_wake_valid_i  (tlb_sq_wake_i.valid),
      .tlb_sq_wake_slot_i   (tlb_sq_wake_i.slot),
      .sq_write_store_i     (store_op),
      .sq_write_size_known_i(size_known_q),
      .sq_write_offset_i    (va_offset),
      .sq_write_data_i      (data_q),
      .write_addr_en_o      (addr_wr_en),
      .write_addr_o         (addr_wr),
      .write_addr_valid_o   (addr_valid_written),
      .write_faulted_o      (faulted_written),
      .write_walk_o         (wr_walk),
      .write_wake_now_o     (wr_wake_now),
      .write_data_en_o      (data_wr_en),
      .write_data_o         (wr_data)
  );

  // --------------------------------------------------------------------------
  // Entries
  // --------------------------------------------------------------------------

  for (genvar entry = 0; entry < SQ_N; entry++) begin : g_entry
    logic      departing;
    logic      replay_take;
    logic      valid_en;
    logic      addr_state_en;
    logic      addr_valid_new;
    logic      faulted_new;
    logic      data_en;

    assign departing = (head_depart && group_onehot[entry]) ||
        (pair_depart && advance_onehot[entry]);
    assign replay_take = sq_sp_replay_soon_o && (replay_idx == sq_idx_t'(entry));

    // Next state
    assign valid_en = alloc_en[entry] || departing || flush_kill[entry];
    assign addr_state_en = alloc_en[entry] || addr_wr_en[entry];
    // An operand entry is never issued, so it counts as having its address
    assign addr_valid_new = alloc_en[entry] ? alloc_ctrl[entry].op == MOP_CASOP :
        addr_valid_written[entry];
    assign faulted_new = !alloc_en[entry] && faulted_written[entry];
    assign data_en = data_wr_en[entry] || (addr_wr_en[entry] && store_op[entry] &&
        data_valid_q[entry] && !size_known_q[entry]);
    // Valid
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[entry] <= 1'b0;
      end else if (valid_en) begin
        valid_q[entry] <= alloc_en[entry];
      end
    end

    // Dispatch fields
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wrap_q[entry] <= 1'b0;
        ctrl_q[entry] <= '0;
      end else if (alloc_en[entry]) begin
        wrap_q[entry] <= alloc_wrap[entry];
        ctrl_q[entry] <= alloc_ctrl[entry];
      end
    end

    // Address state
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        addr_valid_q[entry] <= 1'b0;
        size_known_q[entry] <= 1'b0;
        faulted_q[entry]    <= 1'b0;
      end else if (addr_state_en) begin
        addr_valid_q[entry] <= addr_valid_new;
        size_known_q[entry] <= !alloc_en[entry];
        faulted_q[entry]    <= faulted_new;
      end
    end

    // Address fields
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        va_q[entry]          <= '0;
        pa_q[entry]          <= '0;
        size_q[entry]        <= SIZE_B;
        mask_q[entry]        <= '0;
        split_q[entry]       <= 1'b0;
        second_pa_q[entry]   <= '0;
        second_mask_q[entry] <= '0;
      end else if (addr_wr_en[entry]) begin
        va_q[entry]          <= addr_wr[entry].va;
        pa_q[entry]          <= addr_wr[entry].pa;
        size_q[entry]        <= addr_wr[entry].size;
        mask_q[entry]        <= addr_wr[entry].mask;
        split_q[entry]       <= addr_wr[entry].split;
        second_pa_q[entry]   <= addr_wr[entry].second_pa;
        second_mask_q[entry] <= addr_wr[entry].second_mask;
      end
    end

    // Data
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        data_valid_q[entry] <= 1'b0;
      end else if (alloc_en[entry] || data_wr_en[entry]) begin
        data_valid_q[entry] <= !alloc_en[entry];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        data_q[entry] <= '0;
      end else if (data_en) begin
        data_q[entry] <= wr_data[entry];
      end
    end

    // Walker wait, store-set hold and replay
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        parked_q[entry]      <= 1'b0;
        hold_q[entry]        <= 1'b0;
        replay_pend_q[entry] <= 1'b0;
        walk_q[entry]        <= '0;
        xlat_q[entry]        <= '0;
        second_q[entry]      <= 1'b0;
      end else if (alloc_en[entry] || flush_kill[entry]) begin
        parked_q[entry]      <= 1'b0;
        hold_q[entry]        <= 1'b0;
        replay_pend_q[entry] <= 1'b0;
        xlat_q[entry]        <= '0;
        second_q[entry]      <= 1'b0;
      end else if (addr_wr_en[entry]) begin
        // A walker answer in the cycle of the park is applied at once. A
        // store whose second half is in another page replays at once to
        // translate it.
        parked_q[entry] <= wr_walk[entry] && !wr_wake_now[entry];
        hold_q[entry] <= addr_wr[entry].hold;
        replay_pend_q[entry] <= (wr_walk[entry] && wr_wake_now[entry]) ||
            addr_wr[entry].second_pending;
        walk_q[entry] <= addr_wr[entry].walk;
        xlat_q[entry] <= (wr_walk[entry] && wr_wake_now[entry]) ? tlb_sq_wake_i.xlat : '0;
        second_q[entry]      <= addr_wr[entry].second_pending ||
            (addr_wr[entry].park && addr_wr[entry].second);
      end else if (wake_hit[entry]) begin
        parked_q[entry]      <= 1'b0;
        replay_pend_q[entry] <= 1'b1;
        xlat_q[entry]        <= tlb_sq_wake_i.xlat;
      end else if (hold_q[entry] && !ssp_sq_wait_i[entry]) begin
        hold_q[entry]        <= 1'b0;
        replay_pend_q[entry] <= 1'b1;
      end else if (replay_take) begin
        replay_pend_q[entry] <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Store pipe replay
  // --------------------------------------------------------------------------

  assign replay_idx          = oldest_set(replay_pend_q, head_after_q);
  assign replay_pos          = '{wrap: wrap_q[replay_idx], idx: replay_idx};
  assign sq_sp_replay_soon_o = |replay_pend_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_q <= '0;
    end else begin
      replay_q.valid <= sq_sp_replay_soon_o && !flush_kill[replay_idx];
      if (sq_sp_replay_soon_o) begin
        replay_q.sq       <= replay_pos;
        replay_q.va       <= va_q[replay_idx];
        replay_q.size     <= size_q[replay_idx];
        replay_q.xlat     <= xlat_q[replay_idx];
        replay_q.second   <= second_q[replay_idx];
        replay_q.first_pa <= pa_q[replay_idx];
      end
    end
  end

  assign sq_sp_replay_sa_o = replay_q;

  // --------------------------------------------------------------------------
  // Read ports
  // --------------------------------------------------------------------------

  always_comb begin
    for (int unsigned pipe = 0; pipe < SP_N; pipe++) begin
      sq_sp_info_sa_o[pipe] = '{
          rob_id: ctrl_q[sp_sq_info_idx_sa_i[pipe].idx].rob_id,
          lq_younger: ctrl_q[sp_sq_info_idx_sa_i[pipe].idx].lq_younger,
          op: ctrl_q[sp_sq_info_idx_sa_i[pipe].idx].op
      };
    end
  end

  // --------------------------------------------------------------------------
  // Ordering operations
  // --------------------------------------------------------------------------

  lgh_sq_order u_order (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .disp_sq_op_i         (disp_sq_op),
      .disp_pos_i           (disp_pos),
      .core_sq_disp_i       (core_sq_disp_i),
      .sq_order_alloc_i     (alloc_en),
      .sq_order_valid_i     (valid_q),
      .sq_order_wrap_i      (wrap_q),
      .sq_order_ctrl_i      (ctrl_q),
      .sq_order_head_i      (head_q.idx),
      .sq_order_depart_i    (head_depart),
      .core_sq_flush_valid_i(core_sq_flush_valid_i),
      .core_sq_flush_i      (core_sq_flush_i.sq),
      .sq_lq_order_o        (sq_lq_order_o),
      .sq_lq_rd_order_o     (sq_lq_rd_order_o)
  );

  // --------------------------------------------------------------------------
  // Forwarding search
  // --------------------------------------------------------------------------

  logic [SQ_N-1:0][FWD_VA_W-1:0] fwd_va;
  word_addr_t [SQ_N-1:0] fwd_pa;
  logic [SQ_N-1:0] quad;

  always_comb begin
    for (int unsigned entry = 0; entry < SQ_N; entry++) begin
      quad[entry]   = size_q[entry] == SIZE_Q;
      fwd_va[entry] = va_q[entry][VA_W-1:WORD_OFF_W];
      fwd_pa[entry] = pa_q[entry][PA_W-1:WORD_OFF_W];
    end
  end

  for (genvar pipe = 0; pipe < LP_N; pipe++) begin : g_fwd
    lgh_sq_fwd #(
        .SP_N(SP_N)
    ) u_fwd (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .lp_fwd_lt_i         (lp_sq_fwd_lt_i[pipe]),
        .lp_fwd_lm_i         (lp_sq_fwd_lm_i[pipe]),
        .fwd_lp_rsp_lm_o     (sq_lp_fwd_lm_o[pipe]),
        .sq_fwd_valid_i      (valid_q),
        .sq_fwd_wrap_i       (wrap_q),
        .sq_fwd_store_i      (store_op),
        .sq_fwd_atomic_i     (atomic_op),
        .sq_fwd_quad_i       (quad),
        .sq_fwd_addr_valid_i (addr_valid_q),
        .sq_fwd_va_i         (fwd_va),
        .sq_fwd_pa_i         (fwd_pa),
        .sq_fwd_mask_i       (mask_q),
        .sq_fwd_second_pa_i  (second_pa_q),
        .sq_fwd_second_mask_i(second_mask_q),
        .sq_fwd_data_valid_i (data_valid_q),
        .sq_fwd_data_i       (data_q),
        .sq_fwd_std_valid_i  (core_sq_std_valid_i),
        .sq_fwd_std_i        (core_sq_std_i)
    );
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{core_sq_commit_i.ld_count, core_sq_flush_i.lq, sp_sq_info_idx_sa_i};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
