// ----------------------------------------------------------------------------
// lgh_ssp_viol.sv
// Store-to-load ordering violations for predictor training
// ----------------------------------------------------------------------------

module lgh_ssp_viol
  import lgh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input sp_viol_t             sp_ssp_viol_sm_i,
    input lq_vec_t              lq_ssp_viol_i,
    // Only the position, address and outcome of a load in LW are read
    /* verilator lint_off UNUSEDSIGNAL */
    input lp_lq_wb_t [LP_N-1:0] lp_ssp_wb_lw_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output ssp_viol_t ssp_viol_o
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

  // --------------------------------------------------------------------------
  // Input register
  // --------------------------------------------------------------------------

  // The store, the LQ marks and the loads in LW are registered first, because
  // the marks come from a search of the LQ and the loads from the LW merge of
  // the same cycle. Every step below runs a cycle after the store's SM cycle.
  sp_viol_t            store_q;
  lq_vec_t             marks_q;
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

  // The LQ marked loads against the registered store. The oldest mark is the
  // first one at or after the store's lq_younger.
  logic    [LQ_N-1:0] mark_upper;
  idx_t               mark_low_idx;
  idx_t               mark_upper_idx;
  logic               mark_found;
  lq_pos_t            mark_pos;

  always_comb begin
    mark_low_idx   = '0;
    mark_upper_idx = '0;
    for (int entry = 0; entry < LQ_N; entry++) begin
      mark_upper[entry] = marks_q[entry] && idx_t'(entry) >= store_q.lq_younger.idx;
    end
    for (int entry = LQ_N - 1; entry >= 0; entry--) begin
      if (marks_q[entry]) mark_low_idx = idx_t'(entry);
      if (mark_upper[entry]) mark_upper_idx = idx_t'(entry);
    end
    mark_found = store_q.valid && (|marks_q);
    mark_pos.idx = |mark_upper ? mark_upper_idx : mark_low_idx;
    mark_pos.wrap = store_q.lq_younger.wrap ^ !(|mark_upper);
  end

  // --------------------------------------------------------------------------
  // Pipe hits
  // --------------------------------------------------------------------------

  // A registered load from LW reports a hit by the registered store or by the
  // store before it, which it met in LM. The address decides which.
  logic    [LP_N-1:0] pipe_hit;
  logic    [LP_N-1:0] pipe_current;
  logic               current_found;
  lq_pos_t            current_pos;
  logic               previous_found;
  lq_pos_t            previous_pos;
  byte_mask_t [LP_N-1:0] load_mask;

  always_comb begin
    current_found  = 1'b0;
    current_pos    = '0;
    previous_found = 1'b0;
    previous_pos   = '0;
    for (int pipe = LP_N - 1; pipe >= 0; pipe--) begin
      pipe_hit[pipe] = load_in_q[pipe].hit;
      load_mask[pipe] = size_mask(load_in_q[pipe].size, load_in_q[pipe].pa[WORD_OFF_W-1:0]);
      pipe_current[pipe] = store_q.valid &&
          at_or_after(load_in_q[pipe].lq, store_q.lq_younger) &&
          ((load_in_q[pipe].pa[PA_W-1:WORD_OFF_W] == store_q.pa &&
            |(load_mask[pipe] & store_q.mask)) ||
           (load_in_q[pipe].pa[PA_W-1:WORD_OFF_W] == store_q.second_pa &&
            |(load_mask[pipe] & store_q.second_mask)));
      if (pipe_hit[pipe] && pipe_current[pipe]) begin
        current_found = 1'b1;
        current_pos   = load_in_q[pipe].lq;
      end
      if (pipe_hit[pipe] && !pipe_current[pipe]) begin
        previous_found = 1'b1;
        previous_pos   = load_in_q[pipe].lq;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Store record
  // --------------------------------------------------------------------------

  logic    store_valid_q;
  sq_pos_t store_sq_q;
  logic    found_q;
  lq_pos_t load_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_valid_q <= 1'b0;
      store_sq_q    <= '0;
      found_q       <= 1'b0;
      load_q        <= '0;
    end else begin
      store_valid_q <= store_q.valid;
      store_sq_q    <= store_q.sq;
      found_q       <= mark_found || current_found;
      load_q        <= mark_found ? mark_pos : current_pos;
    end
  end

  assign ssp_viol_o = '{
          valid: store_valid_q && (found_q || previous_found),
          lq: found_q ? load_q : previous_pos,
          sq: store_sq_q
      };

endmodule
