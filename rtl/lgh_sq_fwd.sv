// ----------------------------------------------------------------------------
// lgh_sq_fwd.sv
// Store queue forwarding search for one load pipe
// ----------------------------------------------------------------------------

module lgh_sq_fwd
  import lgh_pkg::*;
#(
    parameter int unsigned SP_N     = 2,
    parameter int unsigned FWD_VA_W = VA_W - WORD_OFF_W
) (
    input logic clk_i,
    input logic rst_ni,

    // Load pipe
    input  lp_fwd_lt_t lp_fwd_lt_i,
    input  lp_fwd_lm_t lp_fwd_lm_i,
    output fwd_rsp_t   fwd_lp_rsp_lm_o,

    // Entry contents
    input logic       [SQ_N-1:0]               sq_fwd_valid_i,
    input logic       [SQ_N-1:0]               sq_fwd_wrap_i,
    input logic       [SQ_N-1:0]               sq_fwd_store_i,
    input logic       [SQ_N-1:0]               sq_fwd_atomic_i,
    input logic       [SQ_N-1:0]               sq_fwd_quad_i,
    input logic       [SQ_N-1:0]               sq_fwd_addr_valid_i,
    input logic       [SQ_N-1:0][FWD_VA_W-1:0] sq_fwd_va_i,
    input word_addr_t [SQ_N-1:0]               sq_fwd_pa_i,
    input byte_mask_t [SQ_N-1:0]               sq_fwd_mask_i,
    input word_addr_t [SQ_N-1:0]               sq_fwd_second_pa_i,
    input byte_mask_t [SQ_N-1:0]               sq_fwd_second_mask_i,
    input logic       [SQ_N-1:0]               sq_fwd_data_valid_i,
    input xlen_t      [SQ_N-1:0]               sq_fwd_data_i,

    // Store data written in this cycle, of which the positions are read
    input logic     [SP_N-1:0] sq_fwd_std_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input st_data_t [SP_N-1:0] sq_fwd_std_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned PAGE_WORD_W = PAGE_OFF_W - WORD_OFF_W;

  typedef logic [SQ_IDX_W-1:0] sq_idx_t;

  // Highest set index of a vector
  function automatic sq_idx_t last_set(logic [SQ_N-1:0] vector);
    sq_idx_t index;
    index = '0;
    for (int unsigned entry = 0; entry < SQ_N; entry++) begin
      if (vector[entry]) index = sq_idx_t'(entry);
    end
    return index;
  endfunction

  // --------------------------------------------------------------------------
  // LT: match on VA and pick per byte
  // --------------------------------------------------------------------------

  logic    [      SQ_N-1:0]           older_lt;
  logic    [      SQ_N-1:0]           same_lap_lt;
  logic    [      SQ_N-1:0]           overlap_lt;
  logic    [      SQ_N-1:0]           atomic_overlap_lt;
  logic    [      SQ_N-1:0]           second_overlap_lt;
  logic    [  FWD_VA_W-1:0]           prev_va_lt;
  logic    [      SQ_N-1:0]           va_hit_lt;
  logic    [      SQ_N-1:0]           second_hit_lt;
  logic    [      SQ_N-1:0]           store_cand_lt;
  logic    [      SQ_N-1:0]           second_cand_lt;
  logic    [      SQ_N-1:0]           atomic_cand_lt;
  logic    [WORD_BYTES-1:0][SQ_N-1:0] byte_cand_lt;
  sq_idx_t [WORD_BYTES-1:0]           sel_idx_lt;
  logic    [WORD_BYTES-1:0]           sel_valid_lt;

  // A split store's second half is the word after its VA word, so one
  // decrement of the load's word serves every entry.
  assign prev_va_lt = lp_fwd_lt_i.va[FWD_VA_W-1:0] - FWD_VA_W'(1);

  // The equal-index case with the other wrap bit is a full queue, so the
  // entry is older.
  always_comb begin
    for (int unsigned entry = 0; entry < SQ_N; entry++) begin
      older_lt[entry] = sq_fwd_valid_i[entry] &&
          ((sq_fwd_wrap_i[entry] == lp_fwd_lt_i.sq_older.wrap) ?
           (sq_idx_t'(entry) < lp_fwd_lt_i.sq_older.idx) :
           (sq_idx_t'(entry) >= lp_fwd_lt_i.sq_older.idx));
      same_lap_lt[entry] = sq_fwd_wrap_i[entry] == lp_fwd_lt_i.sq_older.wrap;
      overlap_lt[entry] = |(sq_fwd_mask_i[entry] & lp_fwd_lt_i.mask);
      store_cand_lt[entry] = older_lt[entry] && sq_fwd_addr_valid_i[entry] &&
          sq_fwd_store_i[entry] && overlap_lt[entry];

      // A 16-byte atomic covers the load's word with the half that the
      // load's address bit 3 selects
      atomic_overlap_lt[entry] = (sq_fwd_quad_i[entry] && lp_fwd_lt_i.va[0]) ?
          |(sq_fwd_second_mask_i[entry] & lp_fwd_lt_i.mask) : overlap_lt[entry];
      atomic_cand_lt[entry] = older_lt[entry] && sq_fwd_addr_valid_i[entry] &&
          sq_fwd_atomic_i[entry] && atomic_overlap_lt[entry];
      va_hit_lt[entry] = store_cand_lt[entry] &&
          (sq_fwd_va_i[entry] == lp_fwd_lt_i.va[FWD_VA_W-1:0]);

      // Second half
      second_overlap_lt[entry] = |(sq_fwd_second_mask_i[entry] & lp_fwd_lt_i.mask);
      second_cand_lt[entry] = older_lt[entry] && sq_fwd_addr_valid_i[entry] &&
          sq_fwd_store_i[entry] && second_overlap_lt[entry];
      second_hit_lt[entry] = second_cand_lt[entry] && (sq_fwd_va_i[entry] == prev_va_lt);
    end
  end

  // Older entries in the load's own lap are younger than those in the lap
  // before, so they win whenever one of them holds the byte.
  always_comb begin
    for (int unsigned lane = 0; lane < WORD_BYTES; lane++) begin
      for (int unsigned entry = 0; entry < SQ_N; entry++) begin
        byte_cand_lt[lane][entry] = lp_fwd_lt_i.mask[lane] &&
            ((va_hit_lt[entry] && sq_fwd_mask_i[entry][lane]) ||
             (second_hit_lt[entry] && sq_fwd_second_mask_i[entry][lane]));
      end
      sel_valid_lt[lane] = |byte_cand_lt[lane];
      if (|(byte_cand_lt[lane] & same_lap_lt)) begin
        sel_idx_lt[lane] = last_set(byte_cand_lt[lane] & same_lap_lt);
      end else begin
        sel_idx_lt[lane] = last_set(byte_cand_lt[lane]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // LT to LM register
  // --------------------------------------------------------------------------

  logic    [       SQ_N-1:0] va_hit_lm_q;
  logic    [       SQ_N-1:0] second_hit_lm_q;
  logic    [       SQ_N-1:0] alias_cand_lm_q;
  logic    [       SQ_N-1:0] second_alias_cand_lm_q;
  logic    [       SQ_N-1:0] atomic_cand_lm_q;
  sq_idx_t [ WORD_BYTES-1:0] sel_idx_lm_q;
  logic    [ WORD_BYTES-1:0] sel_valid_lm_q;
  logic    [PAGE_WORD_W-1:0] page_word_lm_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      va_hit_lm_q            <= '0;
      second_hit_lm_q        <= '0;
      alias_cand_lm_q        <= '0;
      second_alias_cand_lm_q <= '0;
      atomic_cand_lm_q       <= '0;
      sel_idx_lm_q           <= '0;
      sel_valid_lm_q         <= '0;
      page_word_lm_q         <= '0;
    end else if (lp_fwd_lt_i.valid) begin
      va_hit_lm_q            <= va_hit_lt;
      second_hit_lm_q        <= second_hit_lt;
      alias_cand_lm_q        <= store_cand_lt & ~va_hit_lt;
      second_alias_cand_lm_q <= second_cand_lt & ~second_hit_lt;
      atomic_cand_lm_q       <= atomic_cand_lt;
      sel_idx_lm_q           <= sel_idx_lt;
      sel_valid_lm_q         <= sel_valid_lt;
      page_word_lm_q         <= lp_fwd_lt_i.va[PAGE_WORD_W-1:0];
    end
  end

  // --------------------------------------------------------------------------
  // LM: confirm on PA and select data
  // --------------------------------------------------------------------------

  logic    [      SQ_N-1:0] word_eq_lm;
  logic    [      SQ_N-1:0] second_word_eq_lm;
  logic    [      SQ_N-1:0] atomic_word_eq_lm;
  logic    [      SQ_N-1:0] word_disagree_lm;
  logic    [      SQ_N-1:0] page_confirm_lm;
  logic    [      SQ_N-1:0] page_alias_lm;
  logic    [      SQ_N-1:0] atomic_page_lm;
  logic    [      SQ_N-1:0] second_page_lm;
  ppn_t    [      SQ_N-1:0] entry_page_lm;
  logic    [      SQ_N-1:0] page_eq_lm;
  logic                     disagree_lm;
  logic                     order_lm;
  logic    [WORD_BYTES-1:0] data_miss_lm;
  sq_idx_t                  data_tag_lm;
  logic                     data_now_lm;

  // Translation keeps the page offset, so the load's PA word within its page
  // is the registered VA word. Only the page number waits for the PA of LM,
  // and every other term is decoded from flops.
  always_comb begin
    for (int unsigned entry = 0; entry < SQ_N; entry++) begin
      word_eq_lm[entry] = sq_fwd_pa_i[entry][PAGE_WORD_W-1:0] == page_word_lm_q;
      second_word_eq_lm[entry] = sq_fwd_second_pa_i[entry][PAGE_WORD_W-1:0] == page_word_lm_q;

      // A 16-byte atomic is confirmed on PA[55:4]
      atomic_word_eq_lm[entry] = (sq_fwd_pa_i[entry][PAGE_WORD_W-1:1] ==
                                  page_word_lm_q[PAGE_WORD_W-1:1]) &&
          (sq_fwd_quad_i[entry] || (sq_fwd_pa_i[entry][0] == page_word_lm_q[0]));

      word_disagree_lm[entry] = (va_hit_lm_q[entry] && !word_eq_lm[entry]) ||
          (second_hit_lm_q[entry] && !second_word_eq_lm[entry]);
      page_confirm_lm[entry] = (va_hit_lm_q[entry] && word_eq_lm[entry]) ||
          (second_hit_lm_q[entry] && second_word_eq_lm[entry]);
      page_alias_lm[entry] = (alias_cand_lm_q[entry] && word_eq_lm[entry]) ||
          (second_alias_cand_lm_q[entry] && second_word_eq_lm[entry]);
      atomic_page_lm[entry] = atomic_cand_lm_q[entry] && atomic_word_eq_lm[entry] &&
          sq_fwd_valid_i[entry];
    end
  end

  // A split store's halves lie in consecutive words, so the load's word
  // matches at most one of them, and each entry compares one page number
  // with the load's. This halves the load of every PA input bit.
  always_comb begin
    for (int unsigned entry = 0; entry < SQ_N; entry++) begin
      second_page_lm[entry] = (second_hit_lm_q[entry] || second_alias_cand_lm_q[entry]) &&
          second_word_eq_lm[entry];
      entry_page_lm[entry] = second_page_lm[entry] ?
          sq_fwd_second_pa_i[entry][WORD_ADDR_W-1:PAGE_WORD_W] :
          sq_fwd_pa_i[entry][WORD_ADDR_W-1:PAGE_WORD_W];
      page_eq_lm[entry] = entry_page_lm[entry] == lp_fwd_lm_i.pa[WORD_ADDR_W-1:PAGE_WORD_W];
    end
  end

  // A departed entry keeps its contents for this cycle, and its valid bit has
  // dropped, so an atomic that completed is no longer waited for.
  assign disagree_lm = |word_disagree_lm || |(page_confirm_lm & ~page_eq_lm) ||
      |(page_alias_lm & page_eq_lm);
  assign order_lm = |(atomic_page_lm & page_eq_lm);

  always_comb begin
    data_tag_lm = '0;
    for (int lane = WORD_BYTES - 1; lane >= 0; lane--) begin
      data_miss_lm[lane] = sel_valid_lm_q[lane] && !sq_fwd_data_valid_i[sel_idx_lm_q[lane]];
      if (data_miss_lm[lane]) data_tag_lm = sel_idx_lm_q[lane];
    end
  end

  // Data written in this very cycle, on either port, would be missed by a
  // park on WAKE_STORE_DATA, so such a load retries on the next cycle instead.
  always_comb begin
    data_now_lm = 1'b0;
    for (int unsigned port = 0; port < SP_N; port++) begin
      data_now_lm |= sq_fwd_std_valid_i[port] && (sq_fwd_std_i[port].sq.idx == data_tag_lm);
    end
  end

  always_comb begin
    fwd_lp_rsp_lm_o.mask     = sel_valid_lm_q;
    fwd_lp_rsp_lm_o.replay   = disagree_lm || order_lm || (|data_miss_lm);
    fwd_lp_rsp_lm_o.wake     = WAKE_STORE_DATA;
    fwd_lp_rsp_lm_o.wake_tag = 6'(data_tag_lm);
    if (disagree_lm) begin
      fwd_lp_rsp_lm_o.wake     = WAKE_DRAIN;
      fwd_lp_rsp_lm_o.wake_tag = '0;
    end else if (order_lm) begin
      fwd_lp_rsp_lm_o.wake     = WAKE_ORDER;
      fwd_lp_rsp_lm_o.wake_tag = '0;
    end else if (data_now_lm) begin
      fwd_lp_rsp_lm_o.wake     = WAKE_NEXT;
      fwd_lp_rsp_lm_o.wake_tag = '0;
    end
    for (int unsigned lane = 0; lane < WORD_BYTES; lane++) begin
      fwd_lp_rsp_lm_o.data[8*lane+:8] = sq_fwd_data_i[sel_idx_lm_q[lane]][8*lane+:8];
    end
  end

  // The confirm answers whenever asked, so the LM valid is not needed here,
  // and the PA word within its page is taken from the LT register
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_lm;
  assign unused_lm = lp_fwd_lm_i.valid ^ (^lp_fwd_lm_i.pa[PAGE_WORD_W-1:0]) ^ (^lp_fwd_lt_i.lq);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
