// ----------------------------------------------------------------------------
// lgh_sq_head_copy.sv
// Registered copies of the store queue head and its successor
// ----------------------------------------------------------------------------

module lgh_sq_head_copy
  import lgh_pkg::*;
#(
    parameter int unsigned SP_N = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Head
    input sq_pos_t             head_pos_i,
    input logic     [SQ_N-1:0] head_onehot_i,
    input sq_pos_t             head_advance_i,
    input logic     [SQ_N-1:0] advance_onehot_i,
    input logic                head_depart_i,
    input logic                head_pair_i,
    input logic                head_alloc_i,
    input sq_ctrl_t            head_alloc_ctrl_i,

    // Entries
    input logic       [SQ_N-1:0] sq_copy_valid_i,
    input sq_ctrl_t   [SQ_N-1:0] sq_copy_ctrl_i,
    input logic       [SQ_N-1:0] sq_copy_addr_valid_i,
    input logic       [SQ_N-1:0] sq_copy_size_known_i,
    input logic       [SQ_N-1:0] sq_copy_data_valid_i,
    input logic       [SQ_N-1:0] sq_copy_faulted_i,
    input logic       [SQ_N-1:0] sq_copy_split_i,
    input size_e      [SQ_N-1:0] sq_copy_size_i,
    input vaddr_t     [SQ_N-1:0] sq_copy_va_i,
    input paddr_t     [SQ_N-1:0] sq_copy_pa_i,
    input byte_mask_t [SQ_N-1:0] sq_copy_mask_i,
    input word_addr_t [SQ_N-1:0] sq_copy_second_pa_i,
    input byte_mask_t [SQ_N-1:0] sq_copy_second_mask_i,
    input xlen_t      [SQ_N-1:0] sq_copy_data_i,

    // Writes of this cycle
    input sp_sq_wr_t [SP_N-1:0] sp_sq_wr_sm_i,
    input logic      [SP_N-1:0] core_sq_std_valid_i,
    input st_data_t  [SP_N-1:0] core_sq_std_i,
    input logic                 core_sq_flush_valid_i,
    input sq_pos_t              core_sq_flush_i,

    output sq_head_t head_entry_o,
    output sq_head_t behind_entry_o
);

  // Candidates. The entry one and two places past the advance are needed
  // only where pairs can form.
  localparam int unsigned CAND_HOLD    = 0;
  localparam int unsigned CAND_ADVANCE = 1;
  localparam int unsigned CAND_BEYOND  = 2;
  localparam int unsigned CAND_PAIR    = 3;
  localparam int unsigned CAND_N       = (SP_N > 1) ? 4 : 2;
  localparam int unsigned CAND_AFTER_PAIR = (SP_N > 1) ? CAND_BEYOND : CAND_ADVANCE;

  typedef logic [SQ_IDX_W-1:0] sq_idx_t;

  // The equal-index case counts as older, because a flush at the tail of a
  // full queue names the head's index with the other wrap bit
  function automatic logic entry_before(sq_pos_t pos, sq_pos_t limit);
    return (pos.wrap == limit.wrap) ? (pos.idx < limit.idx) : (pos.idx >= limit.idx);
  endfunction

  function automatic sq_pos_t pos_next(sq_pos_t pos);
    sq_pos_t result;
    result = pos;
    if (pos.idx == sq_idx_t'(SQ_N - 1)) begin
      result.idx  = '0;
      result.wrap = ~pos.wrap;
    end else begin
      result.idx = pos.idx + 1'b1;
    end
    return result;
  endfunction

  function automatic logic [SQ_N-1:0] rotate_one(logic [SQ_N-1:0] vector);
    return {vector[SQ_N-2:0], vector[SQ_N-1]};
  endfunction

  sq_head_t                                 head_entry_q;
  sq_head_t                                 behind_entry_q;
  sq_head_t    [  SQ_N-1:0]                 entry_state;
  sq_pos_t     [CAND_N-1:0]                 cand_pos;
  logic        [CAND_N-1:0][  SQ_N-1:0]     cand_onehot;
  sq_head_t    [CAND_N-1:0]                 cand_base;
  logic        [CAND_N-1:0]                 cand_size_known;
  logic        [CAND_N-1:0][WORD_OFF_W-1:0] cand_offset;
  sq_head_t    [CAND_N-1:0]                 cand_next;
  vword_addr_t [  SP_N-1:0]                 wr_next_va;
  logic        [  SP_N-1:0]                 addr_valid_written;
  logic        [  SP_N-1:0]                 faulted_written;
  sq_head_t                                 head_entry_next;

  // --------------------------------------------------------------------------
  // Candidates from flops
  // --------------------------------------------------------------------------

  // The head copy holds, or takes the entry after the head or after its
  // AMOCAS group when the head departs, or the entry after that when a pair
  // departs. Every candidate but the held head is read from flops, and the
  // address, data and flush of this cycle are then applied to each by
  // comparing their SQ index with the candidate, so no input reaches a copy
  // through a read of the queue.
  always_comb begin
    for (int unsigned entry = 0; entry < SQ_N; entry++) begin
      entry_state[entry] = '{
          valid: sq_copy_valid_i[entry],
          op: sq_copy_ctrl_i[entry].op,
          amo: sq_copy_ctrl_i[entry].amo,
          opnd_count: sq_copy_ctrl_i[entry].opnd_count,
          sfence_va: sq_copy_ctrl_i[entry].sfence_va,
          sfence_asid: sq_copy_ctrl_i[entry].sfence_asid,
          rob_id: sq_copy_ctrl_i[entry].rob_id,
          addr_valid: sq_copy_addr_valid_i[entry],
          data_valid: sq_copy_data_valid_i[entry],
          faulted: sq_copy_faulted_i[entry],
          split: sq_copy_split_i[entry],
          size: sq_copy_size_i[entry],
          pa: sq_copy_pa_i[entry],
          va: sq_copy_va_i[entry][XLEN-1:WORD_OFF_W],
          next_va: '0,
          mask: sq_copy_mask_i[entry],
          second_pa: sq_copy_second_pa_i[entry],
          second_mask: sq_copy_second_mask_i[entry],
          data: sq_copy_data_i[entry]
      };
    end
  end

  always_comb begin
    cand_pos[CAND_HOLD]       = head_pos_i;
    cand_pos[CAND_ADVANCE]    = head_advance_i;
    cand_onehot[CAND_HOLD]    = head_onehot_i;
    cand_onehot[CAND_ADVANCE] = advance_onehot_i;
    for (int unsigned cand = CAND_BEYOND; cand < CAND_N; cand++) begin
      cand_pos[cand]    = pos_next(cand_pos[cand-1]);
      cand_onehot[cand] = rotate_one(cand_onehot[cand-1]);
    end
  end

  always_comb begin
    cand_base       = '0;
    cand_size_known = '0;
    cand_offset     = '0;
    for (int unsigned cand = 0; cand < CAND_N; cand++) begin
      for (int unsigned entry = 0; entry < SQ_N; entry++) begin
        if (cand != CAND_HOLD) begin
          cand_base[cand] = cand_base[cand] |
              ({$bits(sq_head_t) {cand_onehot[cand][entry]}} & entry_state[entry]);
        end
        cand_size_known[cand] |= cand_onehot[cand][entry] && sq_copy_size_known_i[entry];
        cand_offset[cand] |=
            {WORD_OFF_W{cand_onehot[cand][entry]}} & sq_copy_va_i[entry][WORD_OFF_W-1:0];
      end
      if (cand != CAND_HOLD) cand_base[cand].next_va = cand_base[cand].va + VWORD_ADDR_W'(1);
    end
    cand_base[CAND_HOLD] = head_entry_q;
  end

  // --------------------------------------------------------------------------
  // Writes of this cycle
  // --------------------------------------------------------------------------

  // The incremented VA of a write is formed from the store pipe directly
  always_comb begin
    for (int unsigned pipe = 0; pipe < SP_N; pipe++) begin
      wr_next_va[pipe] = sp_sq_wr_sm_i[pipe].va[XLEN-1:WORD_OFF_W] + VWORD_ADDR_W'(1);
      addr_valid_written[pipe] = !sp_sq_wr_sm_i[pipe].park && !sp_sq_wr_sm_i[pipe].exc.valid &&
          !sp_sq_wr_sm_i[pipe].second_pending;
      faulted_written[pipe] = !sp_sq_wr_sm_i[pipe].park && sp_sq_wr_sm_i[pipe].exc.valid;
    end
  end

  // The two address writes name different entries, and so do the two data
  // writes, so at most one of each reaches a candidate
  for (genvar cand = 0; cand < CAND_N; cand++) begin : g_cand
    logic      [SP_N-1:0] addr_hit;
    logic      [SP_N-1:0] data_hit;
    vword_addr_t          wr_va_next;
    logic                 wr_addr_valid;
    logic                 wr_faulted;
    // Walker state and positions are kept by the queue alone
    /* verilator lint_off UNUSEDSIGNAL */
    sp_sq_wr_t            wr;
    st_data_t             data_wr;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                 killed;
    logic                 store;
    logic                 relane;
    xlen_t                std_value;

    always_comb begin
      wr            = '0;
      wr_va_next    = '0;
      wr_addr_valid = 1'b0;
      wr_faulted    = 1'b0;
      data_wr       = '0;
      for (int unsigned pipe = 0; pipe < SP_N; pipe++) begin
        addr_hit[pipe] = sp_sq_wr_sm_i[pipe].valid &&
            (sp_sq_wr_sm_i[pipe].sq.idx == cand_pos[cand].idx);
        data_hit[pipe] = core_sq_std_valid_i[pipe] &&
            (core_sq_std_i[pipe].sq.idx == cand_pos[cand].idx);
        if (addr_hit[pipe]) begin
          wr            = sp_sq_wr_sm_i[pipe];
          wr_va_next    = wr_next_va[pipe];
          wr_addr_valid = addr_valid_written[pipe];
          wr_faulted    = faulted_written[pipe];
        end
        if (data_hit[pipe]) data_wr = core_sq_std_i[pipe];
      end
    end

    assign killed = core_sq_flush_valid_i && !entry_before(cand_pos[cand], core_sq_flush_i);
    assign store = cand_base[cand].op == MOP_STORE;
    assign relane = |addr_hit && store && cand_base[cand].data_valid && !cand_size_known[cand];
    assign std_value = (store && (|addr_hit || cand_size_known[cand])) ? lanes_from_value(
        data_wr.data, |addr_hit ? wr.va[WORD_OFF_W-1:0] : cand_offset[cand]
    ) : data_wr.data;

    always_comb begin
      cand_next[cand]       = cand_base[cand];
      cand_next[cand].valid = cand_base[cand].valid && !killed;
      if (|addr_hit) begin
        cand_next[cand].addr_valid  = wr_addr_valid;
        cand_next[cand].faulted     = wr_faulted;
        cand_next[cand].split       = wr.split;
        cand_next[cand].size        = wr.size;
        cand_next[cand].pa          = wr.pa;
        cand_next[cand].va          = wr.va[XLEN-1:WORD_OFF_W];
        cand_next[cand].next_va     = wr_va_next;
        cand_next[cand].mask        = wr.mask;
        cand_next[cand].second_pa   = wr.second_pa;
        cand_next[cand].second_mask = wr.second_mask;
      end
      if (|data_hit) begin
        cand_next[cand].data_valid = 1'b1;
        cand_next[cand].data       = std_value;
      end else if (relane) begin
        cand_next[cand].data = lanes_from_value(cand_base[cand].data, wr.va[WORD_OFF_W-1:0]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Next head copy
  // --------------------------------------------------------------------------

  // An allocation into an empty queue is applied from the first dispatch
  // slot to keep the dispatch decode off this path
  always_comb begin
    head_entry_next = head_depart_i ? cand_next[CAND_ADVANCE] : cand_next[CAND_HOLD];
    if (head_pair_i) head_entry_next = cand_next[CAND_AFTER_PAIR];
    if (head_alloc_i) begin
      head_entry_next.valid       = 1'b1;
      head_entry_next.op          = head_alloc_ctrl_i.op;
      head_entry_next.amo         = head_alloc_ctrl_i.amo;
      head_entry_next.opnd_count  = head_alloc_ctrl_i.opnd_count;
      head_entry_next.sfence_va   = head_alloc_ctrl_i.sfence_va;
      head_entry_next.sfence_asid = head_alloc_ctrl_i.sfence_asid;
      head_entry_next.rob_id      = head_alloc_ctrl_i.rob_id;
      head_entry_next.addr_valid  = head_alloc_ctrl_i.op == MOP_CASOP;
      head_entry_next.data_valid  = 1'b0;
      head_entry_next.faulted     = 1'b0;
    end
  end

  // The copy is held, so it resets to the reset state of an entry, whose VA
  // of zero has a next VA of one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_entry_q         <= '0;
      head_entry_q.next_va <= VWORD_ADDR_W'(1);
    end else begin
      head_entry_q <= head_entry_next;
    end
  end

  assign head_entry_o = head_entry_q;

  // --------------------------------------------------------------------------
  // Entry behind the head
  // --------------------------------------------------------------------------

  // The copy behind the head is read from flops in every cycle, so an entry
  // allocated in this cycle shows as invalid for one cycle. It cannot have
  // committed by then. Behind an AMOCAS group the copy is left invalid,
  // because such a head never pairs.
  if (SP_N > 1) begin : g_behind
    sq_head_t behind_entry_next;
    logic     head_single;

    assign head_single = head_entry_q.opnd_count == '0;

    always_comb begin
      if (head_pair_i) begin
        behind_entry_next = cand_next[CAND_PAIR];
      end else if (head_depart_i) begin
        behind_entry_next = cand_next[CAND_BEYOND];
      end else if (head_single) begin
        behind_entry_next = cand_next[CAND_ADVANCE];
      end else begin
        behind_entry_next = '0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        behind_entry_q <= '0;
      end else begin
        behind_entry_q <= behind_entry_next;
      end
    end
  end else begin : g_no_behind
    assign behind_entry_q = '0;
  end

  assign behind_entry_o = behind_entry_q;

  // The load position is kept by the queue alone
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^head_alloc_ctrl_i.lq_younger;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
