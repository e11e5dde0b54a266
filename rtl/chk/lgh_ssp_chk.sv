// ----------------------------------------------------------------------------
// lgh_ssp_chk.sv
// Store-set predictor assertions
// ----------------------------------------------------------------------------

// Assertions sample the reset synchronously in disable iff, which lint would
// otherwise report against the asynchronous flops of the predictor.
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off UNUSEDSIGNAL */
module lgh_ssp_chk
  import lgh_pkg::*;
#(
    parameter int unsigned SP_N = 2
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       sweep_q,
    input logic      [SSIT_ROW_W-1:0] sweep_row_q,
    input logic      [    LFST_N-1:0] lfst_valid_q,
    input sq_pos_t   [    LFST_N-1:0] lfst_sq_q,
    input logic      [      LQ_N-1:0] wait_valid_q,
    input ssit_wr_t                   ssit_wr,
    input ssp_viol_t                  viol,
    input logic      [      SP_N-1:0] viol_found,
    input lq_pos_t   [      SP_N-1:0] viol_found_pos,
    input logic      [    DISP_N-1:0] d1_load_q,
    input logic      [    DISP_N-1:0] d1_store_q,
    input ssp_wait_t [    DISP_N-1:0] d1_wait,
    input logic                       d1_update,
    input logic                       flush_q,
    input ssp_wait_t [      LP_N-1:0] ssp_lp_wait_la_o,
    input logic      [      SQ_N-1:0] store_wait_valid_q,
    input logic      [      SQ_N-1:0] ssp_sq_wait_o,
    input logic      [      SP_N-1:0] ssp_sp_hold_sm_o,
    input logic                       regs_ssp_enable_i
);

  // --------------------------------------------------------------------------
  // Sweep
  // --------------------------------------------------------------------------

  // One row a cycle, every lane cleared
  a_sweep_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sweep_q |-> ssit_wr.valid && ssit_wr.row == sweep_row_q &&
                   ssit_wr.lanes == '1 && ssit_wr.entry == '0);

  a_sweep_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sweep_q && sweep_row_q == '0 |-> sweep_q [* SSIT_ROWS] ##1 !sweep_q);

  a_lfst_empty_in_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sweep_q |=> lfst_valid_q == '0);

  a_no_wait_set_in_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sweep_q |=> (wait_valid_q & ~$past(
      wait_valid_q
  )) == '0);

  a_no_store_wait_after_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sweep_q |=> store_wait_valid_q == '0);

  // --------------------------------------------------------------------------
  // Store waits
  // --------------------------------------------------------------------------

  // Clearing CONTROL bit 1 releases every held store at once
  a_disabled_no_store_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !regs_ssp_enable_i |-> ssp_sq_wait_o == '0 && ssp_sp_hold_sm_o == '0);

  // --------------------------------------------------------------------------
  // Flush
  // --------------------------------------------------------------------------

  // The LFST is cleared a cycle after a flush, when D1 must read nothing
  a_no_d1_after_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   flush_q |-> d1_load_q == '0 && d1_store_q == '0);

  // --------------------------------------------------------------------------
  // Tables
  // --------------------------------------------------------------------------

  // A store is the last store of at most one set
  logic lfst_duplicate;

  always_comb begin
    lfst_duplicate = 1'b0;
    for (int first = 0; first < LFST_N; first++) begin
      for (int second = first + 1; second < LFST_N; second++) begin
        if (lfst_valid_q[first] && lfst_valid_q[second] && lfst_sq_q[first] == lfst_sq_q[second]) begin
          lfst_duplicate = 1'b1;
        end
      end
    end
  end

  a_lfst_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !lfst_duplicate);

  // --------------------------------------------------------------------------
  // Training choice
  // --------------------------------------------------------------------------

  function automatic logic lq_older(lq_pos_t first, lq_pos_t second);
    return (first.wrap == second.wrap) ? (first.idx < second.idx) : (first.idx > second.idx);
  endfunction

  a_train_when_found :
  assert property (@(posedge clk_i) disable iff (!rst_ni) viol.valid == (|viol_found));

  // No violation found in the cycle has an older load than the one trained
  for (genvar pipe = 0; pipe < SP_N; pipe++) begin : g_train_oldest
    logic passed_over;
    assign passed_over = viol_found[pipe] && lq_older(viol_found_pos[pipe], viol.lq);

    a_train_oldest :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !passed_over);
  end

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------

  c_wait_predicted :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  d1_update && d1_load_q[1] && d1_wait[1].valid);

  c_group_store_then_load :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  d1_update && d1_store_q[0] && d1_load_q[1] && d1_wait[1].valid);

  c_violation :
  cover property (@(posedge clk_i) disable iff (!rst_ni) viol.valid);

  c_violation_both_pipes :
  cover property (@(posedge clk_i) disable iff (!rst_ni) &viol_found);

  c_load_parks :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ssp_lp_wait_la_o[0].valid);

  c_store_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |ssp_sp_hold_sm_o);

  c_same_row_training :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !sweep_q && ssit_wr.valid && $countones(
      ssit_wr.lanes
  ) == 2);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on SYNCASYNCNET */

bind lgh_ssp lgh_ssp_chk #(
    .SP_N(SP_N)
) u_lgh_ssp_chk (
    .viol_found_pos(u_viol.found_pos),
    .*
);
