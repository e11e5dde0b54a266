// ----------------------------------------------------------------------------
// lgh_lq_mode_sva.sv
// Memory model change assertions
// ----------------------------------------------------------------------------

// Assertions sample the reset synchronously in disable iff, which lint would
// otherwise report.
/* verilator lint_off SYNCASYNCNET */
module lgh_lq_mode_sva
  import lgh_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 core_lsu_rvwmo_i,
    input logic    [DISP_N-1:0] core_lsu_disp_valid_i,
    input logic    [LQ_IDX_W:0] lq_head_q,
    input logic    [LQ_IDX_W:0] lq_tail_q,
    input sq_pos_t              sq_commit_q,
    input sq_pos_t              sq_tail_q
);

  logic lq_empty;
  logic sq_committed;

  // Committed stores may still wait in the SQ
  assign lq_empty     = lq_head_q == lq_tail_q;
  assign sq_committed = sq_commit_q == sq_tail_q;

  a_mode_change_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(
      core_lsu_rvwmo_i
  ) |-> lq_empty && sq_committed && !(|core_lsu_disp_valid_i));

  c_mode_change :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $changed(core_lsu_rvwmo_i));

endmodule
/* verilator lint_on SYNCASYNCNET */

bind lgh_lsu lgh_lq_mode_sva u_lgh_lq_mode_sva (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .core_lsu_rvwmo_i     (core_lsu_ctx_i.rvwmo),
    .core_lsu_disp_valid_i(core_lsu_disp_valid_i),
    .lq_head_q            (u_lq.head_q),
    .lq_tail_q            (u_lq.tail_q),
    .sq_commit_q          (u_sq.commit_q),
    .sq_tail_q            (u_sq.tail_q)
);
