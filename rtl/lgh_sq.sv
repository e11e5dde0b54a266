// ----------------------------------------------------------------------------
// lgh_sq.sv
// Store queue with forwarding, commit and hand-off
// ----------------------------------------------------------------------------

module lgh_sq
  import lgh_pkg::*;
(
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
    input logic     core_sq_std_valid_i,
    input st_data_t core_sq_std_i,

    // Store pipe
    input  sq_pos_t    sp_sq_info_idx_sa_i,
    output sq_info_t   sq_sp_info_sa_o,
    input  sp_sq_wr_t  sp_sq_wr_sm_i,
    input  tlb_wake_t  tlb_sq_wake_i,
    output logic       sq_sp_replay_soon_o,
    output sq_replay_t sq_sp_replay_sa_o,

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
    output logic         sq_amo_valid_o,
    output sq_amo_t      sq_amo_o,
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

  typedef logic [SQ_IDX_W-1:0] sq_idx_t;
  typedef logic [COUNT_W-1:0] sq_count_t;

  // Fields written at dispatch
  typedef struct packed {
    mem_op_e op;
    amo_op_e amo;
    logic    sfence_va;
    logic    sfence_asid;
    rob_id_t rob_id;
    lq_pos_t lq_younger;
  } sq_ctrl_t;

  typedef enum logic [1:0] {
    HEAD_IDLE        = 2'd0,
    HEAD_AMO_WAIT    = 2'd1,
    HEAD_SFENCE_WAIT = 2'd2
  } head_state_e;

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

  // Lowest set index at or after the head, else the lowest overall
  function automatic sq_idx_t oldest_set(logic [SQ_N-1:0] vector, sq_idx_t head);
    sq_idx_t index;
    logic    found;
    index = '0;
    found = 1'b0;
    for (int entry = SQ_N - 1; entry >= 0; entry--) begin
      if (vector[entry] && sq_idx_t'(entry) >= head) begin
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

  sq_pos_t                      head_q;
  sq_pos_t                      tail_q;
  sq_pos_t                      commit_q;
  logic                         disp_ready_q;

  logic        [      SQ_N-1:0] valid_q;
  logic        [      SQ_N-1:0] wrap_q;
  sq_ctrl_t    [      SQ_N-1:0] ctrl_q;
  logic        [      SQ_N-1:0] addr_valid_q;
  logic        [      SQ_N-1:0] size_known_q;
  logic        [      SQ_N-1:0] faulted_q;
  vaddr_t      [      SQ_N-1:0] va_q;
  paddr_t      [      SQ_N-1:0] pa_q;
  size_e       [      SQ_N-1:0] size_q;
  byte_mask_t  [      SQ_N-1:0] mask_q;
  logic        [      SQ_N-1:0] data_valid_q;
  xlen_t       [      SQ_N-1:0] data_q;
  logic        [      SQ_N-1:0] parked_q;
  logic        [      SQ_N-1:0] hold_q;
  walk_idx_t   [      SQ_N-1:0] walk_q;
  logic        [      SQ_N-1:0] replay_pend_q;
  xlat_t       [      SQ_N-1:0] xlat_q;
  logic        [      SQ_N-1:0] split_q;
  logic        [      SQ_N-1:0] second_q;
  word_addr_t  [      SQ_N-1:0] second_pa_q;
  byte_mask_t  [      SQ_N-1:0] second_mask_q;
  logic                         head_half_q;

  sq_replay_t                   replay_q;
  sq_idx_t                      replay_idx;
  sq_pos_t                      replay_pos;
  head_state_e                  head_state_q;
  logic                         ord_done_valid_q;
  ord_done_t                    ord_done_q;

  // --------------------------------------------------------------------------
  // Dispatch positions
  // --------------------------------------------------------------------------

  logic        [    DISP_N-1:0] disp_sq_op;
  logic        [DISP_CNT_W-1:0] disp_count;
  sq_pos_t     [    DISP_N-1:0] disp_pos;

  always_comb begin
    disp_count = '0;
    for (int unsigned slot = 0; slot < DISP_N; slot++) begin
      disp_sq_op[slot] = core_sq_disp_valid_i[slot] && (core_sq_disp_i[slot].op != MOP_LOAD);
      disp_pos[slot]   = pos_add(tail_q, disp_count);
      disp_count       = disp_count + DISP_CNT_W'(disp_sq_op[slot]);
    end
  end

  assign sq_disp_pos_o = disp_pos;

  // --------------------------------------------------------------------------
  // Flush, write and wake decode
  // --------------------------------------------------------------------------

  logic [SQ_N-1:0] flush_kill;
  logic [SQ_N-1:0] alloc_en;
  logic [SQ_N-1:0] addr_wr_en;
  logic [SQ_N-1:0] data_wr_en;
  logic [SQ_N-1:0] wake_hit;
  sq_ctrl_t [SQ_N-1:0] alloc_ctrl;
  logic [SQ_N-1:0] alloc_wrap;
  logic [SQ_N-1:0] store_op;
  logic [SQ_N-1:0] atomic_op;
  logic [SQ_N-1:0] order_op;
  logic wr_walk;
  logic wr_wake_now;

  assign wr_walk = sp_sq_wr_sm_i.park && !sp_sq_wr_sm_i.hold;
  assign wr_wake_now = tlb_sq_wake_i.valid && (tlb_sq_wake_i.slot == sp_sq_wr_sm_i.walk);

  always_comb begin
    for (int unsigned entry = 0; entry < SQ_N; entry++) begin
      flush_kill[entry] = core_sq_flush_valid_i && valid_q[entry] &&
          !entry_before(wrap_q[entry], sq_idx_t'(entry), core_sq_flush_i.sq);
      addr_wr_en[entry] = sp_sq_wr_sm_i.valid && (sp_sq_wr_sm_i.sq.idx == sq_idx_t'(entry));
      data_wr_en[entry] = core_sq_std_valid_i && (core_sq_std_i.sq.idx == sq_idx_t'(entry));
      wake_hit[entry] = tlb_sq_wake_i.valid && parked_q[entry] &&
          (walk_q[entry] == tlb_sq_wake_i.slot);
      store_op[entry] = ctrl_q[entry].op == MOP_STORE;
      atomic_op[entry] = ctrl_q[entry].op inside {MOP_AMO, MOP_LR, MOP_SC};
      order_op[entry] = ctrl_q[entry].op inside {MOP_AMO, MOP_LR, MOP_SC, MOP_FENCE};
      alloc_en[entry] = 1'b0;
      alloc_ctrl[entry] = '0;
      alloc_wrap[entry] = 1'b0;
      for (int unsigned slot = 0; slot < DISP_N; slot++) begin
        if (disp_sq_op[slot] && !core_sq_flush_valid_i &&
            (disp_pos[slot].idx == sq_idx_t'(entry))) begin
          alloc_en[entry] = 1'b1;
          alloc_wrap[entry] = disp_pos[slot].wrap;
          alloc_ctrl[entry] = '{
              op: core_sq_disp_i[slot].op,
              amo: core_sq_disp_i[slot].amo,
              sfence_va: core_sq_disp_i[slot].sfence_va,
              sfence_asid: core_sq_disp_i[slot].sfence_asid,
              rob_id: core_sq_disp_i[slot].rob_id,
              lq_younger: lq_sq_disp_pos_i[slot]
          };
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Head operations
  // --------------------------------------------------------------------------

  sq_idx_t     head_idx;
  logic        head_live;
  logic        head_committed;
  mem_op_e     head_op;
  logic        head_store_ready;
  logic        head_order_ready;
  logic        head_operands;
  logic        store_depart;
  logic        order_complete;
  logic        head_depart;
  ord_done_t   ord_done_next;
  head_state_e head_state_next;

  assign head_idx       = head_q.idx;
  assign head_live      = valid_q[head_idx];
  assign head_committed = head_q != commit_q;
  assign head_op        = ctrl_q[head_idx].op;

  always_comb begin
    case (head_op)
      MOP_LR: head_operands = addr_valid_q[head_idx];
      MOP_AMO, MOP_SC: head_operands = addr_valid_q[head_idx] && data_valid_q[head_idx];
      MOP_SFENCE:
      head_operands = (!ctrl_q[head_idx].sfence_va || addr_valid_q[head_idx]) &&
          (!ctrl_q[head_idx].sfence_asid || data_valid_q[head_idx]);
      default: head_operands = 1'b1;
    endcase
  end

  logic head_handoff;
  logic head_second;

  assign head_store_ready = head_live && head_committed && (head_op == MOP_STORE) &&
      addr_valid_q[head_idx] && data_valid_q[head_idx] && !faulted_q[head_idx];
  assign head_order_ready = head_live && head_committed && (head_op != MOP_STORE) &&
      sb_sq_empty_i && head_operands && !faulted_q[head_idx];
  assign head_handoff = head_store_ready && sb_sq_ready_i;
  assign head_second = split_q[head_idx] && head_half_q;
  assign store_depart = head_handoff && (!split_q[head_idx] || head_half_q);

  // Store buffer hand-off, a split store in two cycles
  assign sq_sb_valid_o = head_store_ready;
  assign sq_sb_o = '{
          pa: head_second ? second_pa_q[head_idx] : pa_q[head_idx][PA_W-1:WORD_OFF_W],
          va: va_q[head_idx][XLEN-1:WORD_OFF_W] + VWORD_ADDR_W'(head_second),
          mask: head_second ? second_mask_q[head_idx] : mask_q[head_idx],
          data: data_q[head_idx]
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_half_q <= 1'b0;
    end else if (head_handoff) begin
      head_half_q <= split_q[head_idx] && !head_half_q;
    end
  end

  // Atomic and SFENCE.VMA requests
  assign sq_amo_valid_o = (head_state_q == HEAD_IDLE) && head_order_ready &&
      (head_op inside {MOP_AMO, MOP_LR, MOP_SC});
  assign sq_amo_o = '{
          sq: head_q,
          rob_id: ctrl_q[head_idx].rob_id,
          op: head_op,
          amo: ctrl_q[head_idx].amo,
          size: size_q[head_idx],
          pa: pa_q[head_idx],
          data: data_q[head_idx]
      };

  assign sq_tlb_sfence_o = '{
          valid: (head_state_q == HEAD_IDLE) && head_order_ready && (head_op == MOP_SFENCE),
          all_va: !ctrl_q[head_idx].sfence_va,
          all_asid: !ctrl_q[head_idx].sfence_asid,
          vpn: va_q[head_idx][VA_W-1:PAGE_OFF_W],
          asid: data_q[head_idx][ASID_W-1:0]
      };

  // Completion
  always_comb begin
    head_state_next = head_state_q;
    order_complete = 1'b0;
    ord_done_next = '{
        rob_id: ctrl_q[head_idx].rob_id,
        sq: head_q,
        data: '0,
        exc: '0,
        refetch: 1'b0
    };
    case (head_state_q)
      HEAD_AMO_WAIT: begin
        if (amo_sq_done_valid_i) begin
          order_complete     = 1'b1;
          head_state_next    = HEAD_IDLE;
          ord_done_next.data = amo_sq_done_i.data;
          ord_done_next.exc  = amo_sq_done_i.exc;
        end
      end
      HEAD_SFENCE_WAIT: begin
        if (tlb_sq_sfence_done_i) begin
          order_complete        = 1'b1;
          head_state_next       = HEAD_IDLE;
          ord_done_next.refetch = 1'b1;
        end
      end
      default: begin
        if (head_order_ready) begin
          case (head_op)
            MOP_FENCE:  order_complete = 1'b1;
            MOP_SFENCE: head_state_next = HEAD_SFENCE_WAIT;
            default:    if (amo_sq_ready_i) head_state_next = HEAD_AMO_WAIT;
          endcase
        end
      end
    endcase
  end

  assign head_depart = store_depart || order_complete;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_state_q     <= HEAD_IDLE;
      ord_done_valid_q <= 1'b0;
    end else begin
      head_state_q     <= head_state_next;
      ord_done_valid_q <= order_complete;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ord_done_q <= '0;
    end else if (order_complete) begin
      ord_done_q <= ord_done_next;
    end
  end

  assign sq_core_ord_done_valid_o = ord_done_valid_q;
  assign sq_core_ord_done_o       = ord_done_q;

  // --------------------------------------------------------------------------
  // Pointers
  // --------------------------------------------------------------------------

  sq_pos_t head_next;
  sq_pos_t tail_next;
  sq_pos_t commit_next;

  assign head_next   = pos_add(head_q, DISP_CNT_W'(head_depart));
  assign commit_next = pos_add(commit_q, core_sq_commit_i.st_count);
  assign tail_next   = core_sq_flush_valid_i ? core_sq_flush_i.sq : pos_add(tail_q, disp_count);

  // A departing entry is only read, never rewritten, in the cycle after it
  // leaves, so counting its slot as free at once is safe.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q       <= '0;
      tail_q       <= '0;
      commit_q     <= '0;
      disp_ready_q <= 1'b1;
    end else begin
      head_q       <= head_next;
      tail_q       <= tail_next;
      commit_q     <= commit_next;
      disp_ready_q <= pos_diff(tail_next, head_next) <= sq_count_t'(SQ_N - DISP_N);
    end
  end

  // Ready is a flop that comes out of reset set, so it is masked while reset
  // is asserted to keep every ready low in reset.
  assign sq_disp_ready_o = disp_ready_q && rst_ni;

  // --------------------------------------------------------------------------
  // Store data lanes
  // --------------------------------------------------------------------------

  sq_idx_t std_idx;
  sq_idx_t wr_idx;
  logic    std_same_entry;
  logic    std_size_known;
  logic    [WORD_OFF_W-1:0] std_offset;
  xlen_t   std_lanes;
  xlen_t   wr_lanes;

  assign std_idx = core_sq_std_i.sq.idx;
  assign wr_idx = sp_sq_wr_sm_i.sq.idx;
  assign std_same_entry = sp_sq_wr_sm_i.valid && (wr_idx == std_idx);
  assign std_size_known = std_same_entry || size_known_q[std_idx];
  assign std_offset = std_same_entry ? sp_sq_wr_sm_i.va[WORD_OFF_W-1:0] :
      va_q[std_idx][WORD_OFF_W-1:0];

  // Data of other operations is kept as it came, since it is an operand.
  // Store data is moved into its lanes once, when both the data and the
  // address offset are known, because a replayed address is written again.
  assign std_lanes = (store_op[std_idx] && std_size_known) ? lanes_from_value(
      core_sq_std_i.data, std_offset
  ) : core_sq_std_i.data;
  assign wr_lanes = lanes_from_value(data_q[wr_idx], sp_sq_wr_sm_i.va[WORD_OFF_W-1:0]);

  // --------------------------------------------------------------------------
  // Entries
  // --------------------------------------------------------------------------

  for (genvar entry = 0; entry < SQ_N; entry++) begin : g_entry
    logic departing;
    logic replay_take;

    assign departing   = head_depart && (head_idx == sq_idx_t'(entry));
    assign replay_take = sq_sp_replay_soon_o && (replay_idx == sq_idx_t'(entry));

    // Valid
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[entry] <= 1'b0;
      end else if (alloc_en[entry] || departing || flush_kill[entry]) begin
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
      end else if (alloc_en[entry]) begin
        addr_valid_q[entry] <= 1'b0;
        size_known_q[entry] <= 1'b0;
        faulted_q[entry]    <= 1'b0;
      end else if (addr_wr_en[entry]) begin
        addr_valid_q[entry] <= !sp_sq_wr_sm_i.park && !sp_sq_wr_sm_i.exc.valid &&
            !sp_sq_wr_sm_i.second_pending;
        size_known_q[entry] <= 1'b1;
        faulted_q[entry] <= !sp_sq_wr_sm_i.park && sp_sq_wr_sm_i.exc.valid;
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
        va_q[entry]          <= sp_sq_wr_sm_i.va;
        pa_q[entry]          <= sp_sq_wr_sm_i.pa;
        size_q[entry]        <= sp_sq_wr_sm_i.size;
        mask_q[entry]        <= sp_sq_wr_sm_i.mask;
        split_q[entry]       <= sp_sq_wr_sm_i.split;
        second_pa_q[entry]   <= sp_sq_wr_sm_i.second_pa;
        second_mask_q[entry] <= sp_sq_wr_sm_i.second_mask;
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
      end else if (data_wr_en[entry]) begin
        data_q[entry] <= std_lanes;
      end else if (addr_wr_en[entry] && store_op[entry] && data_valid_q[entry] &&
                   !size_known_q[entry]) begin
        data_q[entry] <= wr_lanes;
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
        parked_q[entry] <= wr_walk && !wr_wake_now;
        hold_q[entry] <= sp_sq_wr_sm_i.hold;
        replay_pend_q[entry] <= (wr_walk && wr_wake_now) || sp_sq_wr_sm_i.second_pending;
        walk_q[entry] <= sp_sq_wr_sm_i.walk;
        xlat_q[entry] <= (wr_walk && wr_wake_now) ? tlb_sq_wake_i.xlat : '0;
        second_q[entry]      <= sp_sq_wr_sm_i.second_pending ||
            (sp_sq_wr_sm_i.park && sp_sq_wr_sm_i.second);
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

  assign replay_idx          = oldest_set(replay_pend_q, head_idx);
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

  assign sq_sp_info_sa_o = '{
          rob_id: ctrl_q[sp_sq_info_idx_sa_i.idx].rob_id,
          lq_younger: ctrl_q[sp_sq_info_idx_sa_i.idx].lq_younger,
          op: ctrl_q[sp_sq_info_idx_sa_i.idx].op
      };

  logic    [SQ_N-1:0] order_live;
  sq_idx_t            order_idx;

  assign order_live    = valid_q & order_op;
  assign order_idx     = oldest_set(order_live, head_idx);
  assign sq_lq_order_o = '{valid: |order_live, sq: '{wrap: wrap_q[order_idx], idx: order_idx}};

  // --------------------------------------------------------------------------
  // Forwarding search
  // --------------------------------------------------------------------------

  logic [SQ_N-1:0][FWD_VA_W-1:0] fwd_va;
  word_addr_t [SQ_N-1:0] fwd_pa;

  always_comb begin
    for (int unsigned entry = 0; entry < SQ_N; entry++) begin
      fwd_va[entry] = va_q[entry][VA_W-1:WORD_OFF_W];
      fwd_pa[entry] = pa_q[entry][PA_W-1:WORD_OFF_W];
    end
  end

  for (genvar pipe = 0; pipe < LP_N; pipe++) begin : g_fwd
    lgh_sq_fwd u_fwd (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .lp_fwd_lt_i         (lp_sq_fwd_lt_i[pipe]),
        .lp_fwd_lm_i         (lp_sq_fwd_lm_i[pipe]),
        .fwd_lp_rsp_lm_o     (sq_lp_fwd_lm_o[pipe]),
        .sq_fwd_valid_i      (valid_q),
        .sq_fwd_wrap_i       (wrap_q),
        .sq_fwd_store_i      (store_op),
        .sq_fwd_atomic_i     (atomic_op),
        .sq_fwd_addr_valid_i (addr_valid_q),
        .sq_fwd_va_i         (fwd_va),
        .sq_fwd_pa_i         (fwd_pa),
        .sq_fwd_mask_i       (mask_q),
        .sq_fwd_second_pa_i  (second_pa_q),
        .sq_fwd_second_mask_i(second_mask_q),
        .sq_fwd_data_valid_i (data_valid_q),
        .sq_fwd_data_i       (data_q),
        .sq_fwd_std_valid_i  (core_sq_std_valid_i),
        .sq_fwd_std_idx_i    (core_sq_std_i.sq.idx)
    );
  end

  // The atomic unit answers only for the head, so its echoed position is
  // left to the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{
          core_sq_commit_i.ld_count,
          core_sq_flush_i.lq,
          sp_sq_info_idx_sa_i.wrap,
          amo_sq_done_i.sq
      };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
