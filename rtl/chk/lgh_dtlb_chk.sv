// ----------------------------------------------------------------------------
// lgh_dtlb_chk.sv
// DTLB and walker-slot assertions
// ----------------------------------------------------------------------------

// Assertions read single fields of wide structs and sample the reset
// synchronously in disable iff, which lint would otherwise report.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module lgh_dtlb_chk
  import lgh_pkg::*;
#(
    parameter int unsigned SP_N     = 2,
    parameter int unsigned LOOKUP_N = LP_N + SP_N
) (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input ctx_t                                    core_tlb_ctx_i,
    input ctx_t                                    ctx_q_i,
    input tlb_lookup_t   [LOOKUP_N-1:0]            lookup_i,
    input logic          [LOOKUP_N-1:0][TLB_N-1:0] hit_i,
    input tlb_miss_t     [    LP_N-1:0]            lp_tlb_miss_lm_i,
    input tlb_miss_rsp_t [    LP_N-1:0]            tlb_lp_miss_lm_o,
    input tlb_miss_t     [    SP_N-1:0]            sp_tlb_miss_sm_i,
    input tlb_miss_rsp_t [    SP_N-1:0]            tlb_sp_miss_sm_o,
    input logic                                    tlb_ptw_req_valid_o,
    input logic                                    ptw_tlb_req_ready_i,
    input ptw_req_t                                tlb_ptw_req_o,
    input logic                                    ptw_tlb_rsp_valid_i,
    input ptw_rsp_t                                ptw_tlb_rsp_i,
    input tlb_wake_t                               tlb_wake_o,
    input sfence_req_t                             sq_tlb_sfence_i,
    input logic                                    tlb_sq_sfence_done_o,
    input logic          [  WALK_N-1:0]            busy_i,
    input logic          [  WALK_N-1:0]            sent_i,
    input logic                                    install_i
);

  // --------------------------------------------------------------------------
  // Lookups
  // --------------------------------------------------------------------------

  for (genvar port = 0; port < LOOKUP_N; port++) begin : g_hit
    a_single_hit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(hit_i[port]));

    // The registered context is the one presented
    a_lookup_ctx :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lookup_i[port].valid |-> core_tlb_ctx_i == ctx_q_i);
  end

  for (genvar port = 0; port < LP_N; port++) begin : g_lp_miss
    a_lp_miss_ctx :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lp_tlb_miss_lm_i[port].valid |-> core_tlb_ctx_i.asid == ctx_q_i.asid);
  end

  for (genvar port = 0; port < SP_N; port++) begin : g_sp_miss
    a_sp_miss_ctx :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        sp_tlb_miss_sm_i[port].valid |-> core_tlb_ctx_i.asid == ctx_q_i.asid);
  end

  // --------------------------------------------------------------------------
  // Walker port
  // --------------------------------------------------------------------------

  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tlb_ptw_req_valid_o && !ptw_tlb_req_ready_i
      |=> tlb_ptw_req_valid_o && $stable(
      tlb_ptw_req_o
  ));

  a_req_busy_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tlb_ptw_req_valid_o |-> busy_i[tlb_ptw_req_o.slot] && !sent_i[tlb_ptw_req_o.slot]);

  a_rsp_busy_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ptw_tlb_rsp_valid_i |-> busy_i[ptw_tlb_rsp_i.slot] && sent_i[ptw_tlb_rsp_i.slot]);

  // --------------------------------------------------------------------------
  // Grants and broadcast
  // --------------------------------------------------------------------------

  for (genvar port = 0; port < LP_N; port++) begin : g_lp_grant
    a_lp_grant_not_waking :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lp_tlb_miss_lm_i[port].valid && tlb_lp_miss_lm_o[port].granted && tlb_wake_o.valid
        |-> tlb_lp_miss_lm_o[port].slot != tlb_wake_o.slot);

    a_lp_grant_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !lp_tlb_miss_lm_i[port].valid |-> !tlb_lp_miss_lm_o[port].granted);
  end

  for (genvar port = 0; port < SP_N; port++) begin : g_sp_grant
    a_sp_granted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        sp_tlb_miss_sm_i[port].valid |-> tlb_sp_miss_sm_o[port].granted);

    a_sp_grant_not_waking :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        sp_tlb_miss_sm_i[port].valid && tlb_wake_o.valid
        |-> tlb_sp_miss_sm_o[port].slot != tlb_wake_o.slot);
  end

  // Misses to one page in one cycle share a slot
  tlb_miss_t     [LOOKUP_N-1:0] miss;
  tlb_miss_rsp_t [LOOKUP_N-1:0] miss_rsp;

  assign miss     = {sp_tlb_miss_sm_i, lp_tlb_miss_lm_i};
  assign miss_rsp = {tlb_sp_miss_sm_o, tlb_lp_miss_lm_o};

  for (genvar port = 1; port < LOOKUP_N; port++) begin : g_same_page
    for (genvar lower = 0; lower < port; lower++) begin : g_lower
      a_same_page_one_slot :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          miss[port].valid && miss[lower].valid && miss[port].vpn == miss[lower].vpn &&
          miss_rsp[port].granted && miss_rsp[lower].granted
          |-> miss_rsp[port].slot == miss_rsp[lower].slot);
    end
  end

  logic same_page_misses;

  always_comb begin
    same_page_misses = 1'b0;
    for (int port = 1; port < LOOKUP_N; port++) begin
      for (int lower = 0; lower < port; lower++) begin
        same_page_misses = same_page_misses || (miss[port].valid && miss[lower].valid &&
            miss[port].vpn == miss[lower].vpn && miss_rsp[port].granted &&
            miss_rsp[lower].granted);
      end
    end
  end

  c_same_page_misses :
  cover property (@(posedge clk_i) disable iff (!rst_ni) same_page_misses);

  a_wake_busy_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tlb_wake_o.valid |-> busy_i[tlb_wake_o.slot]);

  // --------------------------------------------------------------------------
  // SFENCE.VMA
  // --------------------------------------------------------------------------

  a_sfence_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tlb_sq_sfence_done_o == $past(
      sq_tlb_sfence_i.valid
  ));

  a_no_install_on_sfence :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sq_tlb_sfence_i.valid |-> !install_i && !tlb_wake_o.xlat.valid);

  a_fault_not_installed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      install_i |-> tlb_wake_o.valid && tlb_wake_o.xlat.result == PTW_OK);

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind lgh_dtlb lgh_dtlb_chk #(
    .SP_N(SP_N)
) u_dtlb_chk (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .core_tlb_ctx_i      (core_tlb_ctx_i),
    .ctx_q_i             (ctx_q),
    .lookup_i            (lookup),
    .hit_i               (hit),
    .lp_tlb_miss_lm_i    (lp_tlb_miss_lm_i),
    .tlb_lp_miss_lm_o    (tlb_lp_miss_lm_o),
    .sp_tlb_miss_sm_i    (sp_tlb_miss_sm_i),
    .tlb_sp_miss_sm_o    (tlb_sp_miss_sm_o),
    .tlb_ptw_req_valid_o (tlb_ptw_req_valid_o),
    .ptw_tlb_req_ready_i (ptw_tlb_req_ready_i),
    .tlb_ptw_req_o       (tlb_ptw_req_o),
    .ptw_tlb_rsp_valid_i (ptw_tlb_rsp_valid_i),
    .ptw_tlb_rsp_i       (ptw_tlb_rsp_i),
    .tlb_wake_o          (tlb_wake_o),
    .sq_tlb_sfence_i     (sq_tlb_sfence_i),
    .tlb_sq_sfence_done_o(tlb_sq_sfence_done_o),
    .busy_i              (u_walk.busy_q),
    .sent_i              (u_walk.sent_q),
    .install_i           (install)
);
