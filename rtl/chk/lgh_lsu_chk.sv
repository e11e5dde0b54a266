// ----------------------------------------------------------------------------
// lgh_lsu_chk.sv
// Dispatch and store pipe assertions at the top level
// ----------------------------------------------------------------------------

// The checker reads single fields of wide structs and samples the reset
// synchronously in disable iff, which lint would otherwise report.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module lgh_lsu_chk
  import lgh_pkg::*;
#(
    parameter int unsigned SP_N = 2
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        core_lsu_flush_valid_i,
    input logic                        lsu_core_disp_ready_o,
    input lq_pos_t    [DISP_N-1:0]     lsu_core_disp_lq_o,
    input sq_pos_t    [DISP_N-1:0]     lsu_core_disp_sq_o,
    input logic                        sq_sp_replay_soon,
    input sq_replay_t                  sq_sp_replay_sa,
    input logic       [SP_N-1:0]       core_lsu_st_valid_i,
    input logic       [SP_N-1:0]       lsu_core_st_ready_o,
    input logic       [SP_N-1:0]       lsu_core_st_done_valid_o,
    input st_done_t   [SP_N-1:0]       lsu_core_st_done_o
);

  // A slot presented while ready is low moves neither queue tail
  a_disp_not_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !lsu_core_disp_ready_o && !core_lsu_flush_valid_i |=>
      $stable(lsu_core_disp_lq_o[0]) && $stable(lsu_core_disp_sq_o[0]));

  if (SP_N > 1) begin : g_two_pipes
    // Replay beside an issue
    c_replay_beside_issue :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        sq_sp_replay_sa.valid && core_lsu_st_valid_i[1] && lsu_core_st_ready_o[1]);

    // Pipe 1 takes no replay, so its ready only waits for reset
    a_pipe1_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        $past(rst_ni) |-> lsu_core_st_ready_o[1]);

    a_done_distinct :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lsu_core_st_done_valid_o[0] && lsu_core_st_done_valid_o[1] |->
        lsu_core_st_done_o[0].sq != lsu_core_st_done_o[1].sq);
  end

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind lgh_lsu lgh_lsu_chk #(
    .SP_N(SP_N)
) u_lsu_chk (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .core_lsu_flush_valid_i  (core_lsu_flush_valid_i),
    .lsu_core_disp_ready_o   (lsu_core_disp_ready_o),
    .lsu_core_disp_lq_o      (lsu_core_disp_lq_o),
    .lsu_core_disp_sq_o      (lsu_core_disp_sq_o),
    .sq_sp_replay_soon       (sq_sp_replay_soon),
    .sq_sp_replay_sa         (sq_sp_replay_sa),
    .core_lsu_st_valid_i     (core_lsu_st_valid_i),
    .lsu_core_st_ready_o     (lsu_core_st_ready_o),
    .lsu_core_st_done_valid_o(lsu_core_st_done_valid_o),
    .lsu_core_st_done_o      (lsu_core_st_done_o)
);
