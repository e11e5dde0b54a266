// ----------------------------------------------------------------------------
// lgh_ssp_viol.sv
// Store-to-load ordering violations for predictor training
// ----------------------------------------------------------------------------

module lgh_ssp_viol
  import lgh_pkg::*;
#(
    parameter int unsigned SP_N = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input sp_viol_t  [SP_N-1:0] sp_ssp_viol_sm_i,
    input lq_vec_t   [SP_N-1:0] lq_ssp_viol_i,
    // Only the position, address and outcome of a load in LW are read
    /* verilator lint_off UNUSEDSIGNAL */
    input lp_lq_wb_t [LP_N-1:0] lp_ssp_wb_lw_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output ssp_viol_t            ssp_viol_o,
    output logic      [SP_N-1:0] ssp_viol_found_o
);

  typedef logic [LQ_IDX_W-1:0] idx_t;

  // Load in LW, as far as training reads it
  typedef struct packed {
    logic    hit;
    lq_pos_t lq;
    size_e   size;
    paddr_t  pa;
  } load_t;

  function automatic logic at_or_after(lq_pos_t lq, lq_pos_t limit);
    return (lq.wrap == limit.wrap) ? (lq.idx >= limit.idx) : (lq.idx < limit.idx);
  endfunction

  function automatic logic older(lq_pos_t first, lq_pos_t second);
    return (first.wrap == second.wrap) ? (first.idx < second.idx) : (first.idx > second.idx);
  endfunction

  // Load overlaps the bytes of the store and is younger than it
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic store_hits(sp_viol_t store, lq_pos_t lq, word_addr_t pa,
                                      byte_mask_t mask);
    return store.valid && at_or_after(lq, store.lq_younger) &&
        ((pa == store.pa && |(mask & store.mask)) ||
         (pa == store.second_pa && |(mask & store.second_mask)));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Input register
  // --------------------------------------------------------------------------

  // The stores, the LQ marks and the loads in LW are registered first,
  // because the marks come from a search of the LQ and the loads from the LW
  // merge of the same cycle. Every step below runs a cycle after the stores'
  // SM cycle.
  sp_viol_t [SP_N-1:0] store_q;
  lq_vec_t  [SP_N-1:0] marks_q;
  load_t    [LP_N-1:0] load_in_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_q   <= '0;
      marks_q   <= '0;
      load_in_q <= '0;
    end else begin
      store_q <= sp_ssp_viol_sm_i;
      marks_q <= lq_ssp_viol_i;
      for (int pipe = 0; pipe < LP_N; pipe++) begin
        load_in_q[pipe].hit <= lp_ssp_wb_lw_i[pipe].valid &&
            lp_ssp_wb_lw_i[pipe].outcome == LDO_DONE && lp_ssp_wb_lw_i[pipe].viol_hit;
        load_in_q[pipe].lq <= lp_ssp_wb_lw_i[pipe].lq;
        load_in_q[pipe].size <= lp_ssp_wb_lw_i[pipe].size;
        load_in_q[pipe].pa <= lp_ssp_wb_lw_i[pipe].pa;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Queue marks
  // --------------------------------------------------------------------------

  // The LQ marked loads against each registered store. The oldest mark is
  // the first one at or after the store's lq_younger.
  logic    [SP_N-1:0] mark_found;
  lq_pos_t [SP_N-1:0] mark_pos;

  for (genvar store = 0; store < SP_N; store++) begin : g_marks
    logic [LQ_N-1:0] mark_upper;
    idx_t            mark_low_idx;
    idx_t            mark_upper_idx;

    always_comb begin
      mark_low_idx   = '0;
      mark_upper_idx = '0;
      for (int entry = 0; entry < LQ_N; entry++) begin
        mark_upper[entry] = marks_q[store][entry] && idx_t'(entry) >= store_q[store].lq_younger.idx;
      end
      for (int entry = LQ_N - 1; entry >= 0; entry--) begin
        if (marks_q[store][entry]) mark_low_idx = idx_t'(entry);
        if (mark_upper[entry]) mark_upper_idx = idx_t'(entry);
      end
      mark_found[store]    = store_q[store].valid && (|marks_q[store]);
      mark_pos[store].idx  = |mark_upper ? mark_upper_idx : mark_low_idx;
      mark_pos[store].wrap = store_q[store].lq_younger.wrap ^ !(|mark_upper);
    end
  end

  // --------------------------------------------------------------------------
  // Pipe hits
  // --------------------------------------------------------------------------

  // A registered load from LW reports a hit by a registered store or by a
  // store of the cycle before, which it met in LM. The address decides
  // which, and a hit that matches the registered store of a pipe is not
  // given to the earlier store of that pipe.
  sp_viol_t   [SP_N-1:0] store_prev_q;
  byte_mask_t [LP_N-1:0] load_mask;
  logic       [SP_N-1:0] current_found;
  lq_pos_t    [SP_N-1:0] current_pos;
  logic       [SP_N-1:0] previous_found;
  lq_pos_t    [SP_N-1:0] previous_pos;

  always_comb begin
    logic       current;
    logic       previous;
    word_addr_t load_word;
    current_found  = '0;
    current_pos    = '0;
    previous_found = '0;
    previous_pos   = '0;
    for (int pipe = LP_N - 1; pipe >= 0; pipe--) begin
      load_mask[pipe] = size_mask(load_in_q[pipe].size, load_in_q[pipe].pa[WORD_OFF_W-1:0]);
      load_word = load_in_q[pipe].pa[PA_W-1:WORD_OFF_W];
      for (int store = 0; store < SP_N; store++) begin
        current = store_hits(store_q[store], load_in_q[pipe].lq, load_word, load_mask[pipe]);
        if (load_in_q[pipe].hit && current) begin
          current_found[store] = 1'b1;
          current_pos[store]   = load_in_q[pipe].lq;
        end
        previous = store_hits(store_prev_q[store], load_in_q[pipe].lq, load_word, load_mask[pipe]);
        if (load_in_q[pipe].hit && !current && previous) begin
          previous_found[store] = 1'b1;
          previous_pos[store]   = load_in_q[pipe].lq;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Store record
  // --------------------------------------------------------------------------

  logic    [SP_N-1:0] found_q;
  lq_pos_t [SP_N-1:0] load_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_prev_q <= '0;
      found_q      <= '0;
      load_q       <= '0;
    end else begin
      store_prev_q <= store_q;
      for (int store = 0; store < SP_N; store++) begin
        found_q[store] <= mark_found[store] || current_found[store];
        load_q[store]  <= mark_found[store] ? mark_pos[store] : current_pos[store];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Training choice
  // --------------------------------------------------------------------------

  // One violation trains a cycle. The one with the oldest load wins, and
  // pipe 0 wins a tie.
  lq_pos_t [SP_N-1:0] found_pos;

  always_comb begin
    logic keep;
    ssp_viol_o = '0;
    for (int store = 0; store < SP_N; store++) begin
      ssp_viol_found_o[store] = store_prev_q[store].valid &&
          (found_q[store] || previous_found[store]);
      found_pos[store] = found_q[store] ? load_q[store] : previous_pos[store];
    end
    for (int store = SP_N - 1; store >= 0; store--) begin
      keep = ssp_viol_o.valid && older(ssp_viol_o.lq, found_pos[store]);
      if (ssp_viol_found_o[store] && !keep) begin
        ssp_viol_o = '{valid: 1'b1, lq: found_pos[store], sq: store_prev_q[store].sq};
      end
    end
  end

endmodule
