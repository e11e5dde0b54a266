// ----------------------------------------------------------------------------
// lgh_store_pipe_chk.sv
// Store-address pipe assertions
// ----------------------------------------------------------------------------

// Assertions read single fields of wide structs and sample the reset
// synchronously in disable iff, which lint would otherwise report.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module lgh_store_pipe_chk
  import lgh_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input logic          sp_core_issue_ready_o,
    input sq_replay_t    sq_sp_replay_sa_i,
    input logic          core_sp_issue_valid_i,
    input mem_op_e       op_sa_i,
    input size_e         size_sa_i,
    input tlb_miss_t     sp_tlb_miss_sm_o,
    input tlb_miss_rsp_t tlb_sp_miss_sm_i,
    input sp_sq_wr_t     sp_sq_wr_sm_o,
    input sp_bypass_t    sp_lp_bypass_sm_o,
    input sp_viol_t      sp_viol_sm_o,
    input logic          sp_core_done_valid_o,
    input st_done_t      sp_core_done_o,
    input logic          done_sm_i,
    input sq_pos_t       sm_sq_i,
    input rob_id_t       sm_rob_id_i,
    input mem_op_e       sm_op_i
);

  localparam int unsigned QUAD_OFF_W = WORD_OFF_W + 1;

  logic sa_valid;

  // Address bits that must be clear in a naturally aligned access
  function automatic logic [QUAD_OFF_W-1:0] size_low(size_e size);
    case (size)
      SIZE_B:  return 4'b0000;
      SIZE_H:  return 4'b0001;
      SIZE_W:  return 4'b0011;
      SIZE_D:  return 4'b0111;
      default: return 4'b1111;
    endcase
  endfunction

  assign sa_valid = sq_sp_replay_sa_i.valid || (core_sp_issue_valid_i && sp_core_issue_ready_o);

  // --------------------------------------------------------------------------
  // Issue and replay
  // --------------------------------------------------------------------------

  a_replay_blocks_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sq_sp_replay_sa_i.valid |-> !sp_core_issue_ready_o);

  // An issue that names a FENCE is caught here, because the pipe would
  // translate it and could report a fault for the FENCE many cycles later
  a_issue_not_fence :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      core_sp_issue_valid_i && sp_core_issue_ready_o |-> op_sa_i != MOP_FENCE);

  // Operand entries of an AMOCAS group are never issued, and the SQ never
  // replays one
  a_issue_not_casop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      core_sp_issue_valid_i && sp_core_issue_ready_o |-> op_sa_i != MOP_CASOP);

  a_replay_not_casop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sq_sp_replay_sa_i.valid |-> op_sa_i != MOP_CASOP);

  // Q is an AMOCAS size, and LR and SC stay at W and D
  a_size_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sa_valid |-> size_sa_i inside {SIZE_B, SIZE_H, SIZE_W, SIZE_D, SIZE_Q});

  a_quad_amo_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sa_valid && size_sa_i == SIZE_Q |-> op_sa_i == MOP_AMO);

  a_lr_sc_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sa_valid && op_sa_i inside {MOP_LR, MOP_SC} |-> size_sa_i inside {SIZE_W, SIZE_D});

  // --------------------------------------------------------------------------
  // SM outputs
  // --------------------------------------------------------------------------

  a_miss_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sp_tlb_miss_sm_o.valid |-> tlb_sp_miss_sm_i.granted);

  // The walker request may come from a store flushed in SM, whose queue
  // write is dropped
  a_miss_parks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sp_sq_wr_sm_o.valid |->
      sp_tlb_miss_sm_o.valid == (sp_sq_wr_sm_o.park && !sp_sq_wr_sm_o.hold));

  // Only a plain store is held, and never together with a DTLB miss
  a_hold_store_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sp_sq_wr_sm_o.valid && sp_sq_wr_sm_o.hold |-> sp_sq_wr_sm_o.park && sm_op_i == MOP_STORE &&
      !sp_tlb_miss_sm_o.valid && !done_sm_i);

  a_park_no_fault :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sp_sq_wr_sm_o.valid && sp_sq_wr_sm_o.park |-> !sp_sq_wr_sm_o.exc.valid);

  a_viol_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sp_viol_sm_o.valid |-> sp_sq_wr_sm_o.valid && !sp_sq_wr_sm_o.park
                             && sp_viol_sm_o.sq == sp_sq_wr_sm_o.sq);

  a_bypass_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sp_lp_bypass_sm_o.valid |-> sp_sq_wr_sm_o.valid && sp_lp_bypass_sm_o.sq == sp_sq_wr_sm_o.sq);

  // --------------------------------------------------------------------------
  // Split stores
  // --------------------------------------------------------------------------

  a_pending_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sp_sq_wr_sm_o.valid && sp_sq_wr_sm_o.second_pending |-> !sp_sq_wr_sm_o.park &&
      !sp_sq_wr_sm_o.exc.valid && sp_sq_wr_sm_o.split && !sp_sq_wr_sm_o.second);

  a_pending_not_shown :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sp_sq_wr_sm_o.valid && sp_sq_wr_sm_o.second_pending |-> !sp_lp_bypass_sm_o.valid &&
      !sp_viol_sm_o.valid && !done_sm_i);

  a_second_mask_split_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sp_sq_wr_sm_o.valid && !sp_sq_wr_sm_o.split && sp_sq_wr_sm_o.size != SIZE_Q |->
      sp_sq_wr_sm_o.second_mask == '0);

  // --------------------------------------------------------------------------
  // Atomics
  // --------------------------------------------------------------------------

  // Every atomic that passes the pipe without a fault is naturally aligned,
  // in the misaligned build as well
  a_atomic_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sp_sq_wr_sm_o.valid && sm_op_i inside {MOP_AMO, MOP_LR, MOP_SC} &&
      !sp_sq_wr_sm_o.exc.valid |-> (sp_sq_wr_sm_o.va[QUAD_OFF_W-1:0] & size_low(
      sp_sq_wr_sm_o.size
  )) == '0);

  // The low mask of a misaligned Q is shifted, and its entry faults
  a_quad_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sp_sq_wr_sm_o.valid && sp_sq_wr_sm_o.size == SIZE_Q |-> !sp_sq_wr_sm_o.split &&
      !sp_sq_wr_sm_o.second_pending && sp_sq_wr_sm_o.second_mask == '1 &&
      (sp_sq_wr_sm_o.mask == '1 || sp_sq_wr_sm_o.exc.valid));

  a_quad_pa :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sp_sq_wr_sm_o.valid && sp_sq_wr_sm_o.size == SIZE_Q && !sp_sq_wr_sm_o.park &&
      !sp_sq_wr_sm_o.exc.valid |-> sp_sq_wr_sm_o.pa[QUAD_OFF_W-1:0] == '0 &&
      sp_sq_wr_sm_o.second_pa == sp_sq_wr_sm_o.pa[PA_W-1:WORD_OFF_W] + WORD_ADDR_W'(1));

  // A Q is seen by loads in LT and by the ordering search on all 16 bytes
  a_quad_bypass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sp_lp_bypass_sm_o.valid && sp_sq_wr_sm_o.size == SIZE_Q |->
      sp_lp_bypass_sm_o.mask == '1 && sp_lp_bypass_sm_o.second_mask == '1 &&
      sp_lp_bypass_sm_o.second_va == sp_lp_bypass_sm_o.va + VWORD_ADDR_W'(1));

  a_quad_viol :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sp_viol_sm_o.valid && sp_sq_wr_sm_o.size == SIZE_Q |->
      sp_viol_sm_o.mask == '1 && sp_viol_sm_o.second_mask == '1 &&
      sp_viol_sm_o.second_pa == sp_viol_sm_o.pa + WORD_ADDR_W'(1));

  // --------------------------------------------------------------------------
  // Completion
  // --------------------------------------------------------------------------

  a_done_from_sm :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sp_core_done_valid_o |-> $past(
      done_sm_i
  ) && sp_core_done_o.sq == $past(
      sm_sq_i
  ) && sp_core_done_o.rob_id == $past(
      sm_rob_id_i
  ));

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind lgh_store_pipe lgh_store_pipe_chk u_store_pipe_chk (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .sp_core_issue_ready_o(sp_core_issue_ready_o),
    .sq_sp_replay_sa_i    (sq_sp_replay_sa_i),
    .core_sp_issue_valid_i(core_sp_issue_valid_i),
    .op_sa_i              (op_sa),
    .size_sa_i            (size_sa),
    .sp_tlb_miss_sm_o     (sp_tlb_miss_sm_o),
    .tlb_sp_miss_sm_i     (tlb_sp_miss_sm_i),
    .sp_sq_wr_sm_o        (sp_sq_wr_sm_o),
    .sp_lp_bypass_sm_o    (sp_lp_bypass_sm_o),
    .sp_viol_sm_o         (sp_viol_sm_o),
    .sp_core_done_valid_o (sp_core_done_valid_o),
    .sp_core_done_o       (sp_core_done_o),
    .done_sm_i            (done_sm),
    .sm_sq_i              (sm_q.sq),
    .sm_rob_id_i          (sm_q.rob_id),
    .sm_op_i              (sm_q.op)
);
