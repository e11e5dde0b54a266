// ----------------------------------------------------------------------------
// lgh_lq_chk.sv
// Load queue assertions
// ----------------------------------------------------------------------------

// Assertions sample the reset synchronously in disable iff, which lint would
// otherwise report against the asynchronous flops of the queue.
/* verilator lint_off SYNCASYNCNET */
module lgh_lq_chk
  import lgh_pkg::*;
#(
    parameter int unsigned SP_N = 2
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic       [LQ_IDX_W:0] head_q,
    input logic       [LQ_IDX_W:0] tail_q,
    input logic       [  LQ_N-1:0] valid_q,
    input logic       [  LQ_N-1:0] wrap_q,
    input logic       [  LQ_N-1:0] exec_q,
    input logic       [  LQ_N-1:0] wait_q,
    input logic       [  LQ_N-1:0] woken_q,
    input logic       [  LQ_N-1:0] flight_q,
    input logic       [  LQ_N-1:0] marks,
    input logic       [  LQ_N-1:0] picked,
    input rob_id_t    [  LQ_N-1:0] rob_id_q,
    input logic       [DISP_N-1:0] disp_load,
    input logic                    lq_disp_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // The SQ fields are checked by the SQ checker
    input commit_t                 core_lq_commit_i,
    input logic                    core_lq_flush_valid_i,
    input flush_t                  core_lq_flush_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input lp_lq_wb_t  [  LP_N-1:0] lp_lq_wb_le_i,
    input logic       [  LP_N-1:0] wb_live,
    input lq_replay_t [  LP_N-1:0] lq_lp_replay_la_o,
    input logic                    lq_core_squash_valid_o,
    input squash_t                 lq_core_squash_o,
    // Read by the cover of two pipes alone
    /* verilator lint_off UNUSEDSIGNAL */
    input lq_vec_t    [  SP_N-1:0] lq_ssp_viol_o
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned PTR_W = LQ_IDX_W + 1;

  logic [PTR_W-1:0] used;
  logic [LQ_N-1:0][LQ_IDX_W-1:0] offset;
  logic [LQ_N-1:0] ring;
  logic [LQ_N-1:0] ring_wrap;
  logic [LQ_N-1:0] pipe_mask[LP_N];

  assign used = tail_q - head_q;

  always_comb begin
    for (int entry = 0; entry < LQ_N; entry++) begin
      offset[entry] = LQ_IDX_W'(entry) - head_q[LQ_IDX_W-1:0];
      ring[entry] = {1'b0, offset[entry]} < used;
      ring_wrap[entry] = head_q[LQ_IDX_W] ^ (LQ_IDX_W'(entry) < head_q[LQ_IDX_W-1:0]);
    end
    for (int pipe = 0; pipe < LP_N; pipe++) begin
      for (int entry = 0; entry < LQ_N; entry++) begin
        pipe_mask[pipe][entry] = (entry % LP_N) == pipe;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Pointers
  // --------------------------------------------------------------------------

  a_occupancy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used <= PTR_W'(LQ_N));

  a_live_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q == ring);

  a_live_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((wrap_q ^ ring_wrap) & valid_q) == '0);

  a_ready_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lq_disp_ready_o |-> used <= PTR_W'(LQ_N - DISP_N));

  a_dispatch_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (|disp_load && !core_lq_flush_valid_i) |-> lq_disp_ready_o);

  a_commit_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   PTR_W'(core_lq_commit_i.ld_count) <= used);

  a_flush_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   core_lq_flush_valid_i |->
                   PTR_W'(core_lq_flush_i.lq) - head_q - PTR_W'(core_lq_commit_i.ld_count)
                   <= used - PTR_W'(core_lq_commit_i.ld_count));

  // --------------------------------------------------------------------------
  // Writeback and replay
  // --------------------------------------------------------------------------

  for (genvar pipe = 0; pipe < LP_N; pipe++) begin : g_pipe
    a_wb_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (lp_lq_wb_le_i[pipe].valid && !core_lq_flush_valid_i) |-> wb_live[pipe]);

    a_wb_not_parked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     wb_live[pipe] |->
                     !wait_q[lp_lq_wb_le_i[pipe].lq.idx] && !woken_q[lp_lq_wb_le_i[pipe].lq.idx]);

    a_replay_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(picked & pipe_mask[pipe]));

    a_replay_in_flight :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     lq_lp_replay_la_o[pipe].valid |->
                     flight_q[lq_lp_replay_la_o[pipe].lq.idx] &&
                     wrap_q[lq_lp_replay_la_o[pipe].lq.idx] == lq_lp_replay_la_o[pipe].lq.wrap);
  end

  a_wb_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (wb_live[0] && wb_live[LP_N-1]) |->
                   lp_lq_wb_le_i[0].lq.idx != lp_lq_wb_le_i[LP_N-1].lq.idx);

  a_picked_woken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (picked & ~woken_q) == '0);

  a_wait_states :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((wait_q & woken_q) | (wait_q & flight_q) | (woken_q & flight_q)) == '0);

  a_state_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((wait_q | woken_q | flight_q | exec_q | marks) & ~valid_q) == '0);

  // --------------------------------------------------------------------------
  // Squash
  // --------------------------------------------------------------------------

  a_squash_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lq_core_squash_valid_o |->
                   valid_q[lq_core_squash_o.lq.idx] &&
                   wrap_q[lq_core_squash_o.lq.idx] == lq_core_squash_o.lq.wrap);

  a_squash_marked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lq_core_squash_valid_o |-> marks[lq_core_squash_o.lq.idx]);

  a_squash_rob_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lq_core_squash_valid_o |->
                   lq_core_squash_o.rob_id == rob_id_q[lq_core_squash_o.lq.idx]);

  // The request names the oldest load that held a mark in the cycle before
  // and is still in the queue, whichever store pipe or broadcast set it
  logic [    LQ_N-1:0] marks_seen_q;
  logic [LQ_IDX_W-1:0] squash_offset;
  logic                older_marked;

  assign squash_offset = lq_core_squash_o.lq.idx - head_q[LQ_IDX_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) marks_seen_q <= '0;
    else marks_seen_q <= marks;
  end

  always_comb begin
    older_marked = 1'b0;
    for (int entry = 0; entry < LQ_N; entry++) begin
      if (marks_seen_q[entry] && valid_q[entry] && offset[entry] < squash_offset) begin
        older_marked = 1'b1;
      end
    end
  end

  a_squash_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lq_core_squash_valid_o |-> !older_marked);

  // A mark that survives a cycle is reported
  a_squash_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |(marks & $past(
      marks
  )) |-> lq_core_squash_valid_o);

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------

  c_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) used == PTR_W'(LQ_N));

  c_fill_replay :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  lq_lp_replay_la_o[0].valid && lq_lp_replay_la_o[0].fill);

  if (SP_N > 1) begin : g_two_pipes
    c_viol_both_pipes :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
                    lq_ssp_viol_o[0] != '0 && lq_ssp_viol_o[SP_N-1] != '0);
  end

  c_squash_and_commit :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  lq_core_squash_valid_o && core_lq_commit_i.ld_count != '0);

endmodule
/* verilator lint_on SYNCASYNCNET */

bind lgh_lq lgh_lq_chk #(.SP_N(SP_N)) u_lgh_lq_chk (.*);
