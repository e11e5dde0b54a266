// ----------------------------------------------------------------------------
// lgh_prefetch_chk.sv
// Stride prefetcher assertions
// ----------------------------------------------------------------------------

// Assertions read single fields of wide structs and sample the reset
// synchronously in disable iff, which lint would otherwise report.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module lgh_prefetch_chk
  import lgh_pkg::*;
#(
    localparam int unsigned ACCESS_W = $clog2(PF_ACCESS_N)
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           regs_pf_enable_i,
    input pf_cfg_t                        regs_pf_cfg_i,
    input pf_stat_t                       pf_regs_stat_o,
    input logic                           pf_up_req_valid_o,
    input pf_req_t                        pf_up_req_o,
    input logic                           up_pf_req_ready_i,
    input pf_mshr_req_t                   up_mshr_pf_req_u2_i,
    input logic                           mshr_up_pf_ready_i,
    input pf_access_t   [PF_ACCESS_N-1:0] access_q,
    input logic         [   ACCESS_W-1:0] turn_q,
    input logic         [   ACCESS_W-1:0] train_idx,
    input logic                           train_valid,
    input logic                           issue_take,
    input logic         [            3:0] issue_lead,
    input logic                           issue_next_ok,
    input logic                           issue_confirmed,
    input logic                           issue_stride_zero
);

  // --------------------------------------------------------------------------
  // Request handshake
  // --------------------------------------------------------------------------

  a_request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pf_up_req_valid_o && !up_pf_req_ready_i |=>
                   pf_up_req_valid_o && $stable(
      pf_up_req_o
  ));

  // --------------------------------------------------------------------------
  // Training pick
  // --------------------------------------------------------------------------

  a_train_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   train_valid |-> access_q[train_idx].valid);

  a_train_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   train_valid && access_q[turn_q].valid |-> train_idx == turn_q);

  c_train_store_pipe1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  train_valid && (train_idx == ACCESS_W'(LP_N + 1)) && access_q[train_idx].store);

  // --------------------------------------------------------------------------
  // Stream issue
  // --------------------------------------------------------------------------

  a_issue_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_take |-> regs_pf_enable_i && (regs_pf_cfg_i.degree != '0));

  a_issue_within_distance :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_take |-> issue_lead < regs_pf_cfg_i.distance);

  a_issue_trained_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue_take |-> issue_confirmed && issue_next_ok && !issue_stride_zero);

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------

  // A prefetch in U2 is either issued or dropped, never both
  a_outcome_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !((pf_regs_stat_o.issued != '0) && (pf_regs_stat_o.dropped != '0)));

  a_probe_not_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   up_mshr_pf_req_u2_i.valid && up_mshr_pf_req_u2_i.probe |=>
                   (pf_regs_stat_o.issued == '0) && (pf_regs_stat_o.dropped == '0));

  a_issued_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pf_regs_stat_o.issued != '0 |-> $past(
      up_mshr_pf_req_u2_i.ask && mshr_up_pf_ready_i
  ));

  c_issue :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issue_take);

  c_useful :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pf_regs_stat_o.useful != '0);

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind lgh_prefetch lgh_prefetch_chk u_lgh_prefetch_chk (
    .*,
    .issue_lead       (stream_q[issue_idx].lead),
    .issue_next_ok    (stream_q[issue_idx].next_ok),
    .issue_confirmed  (stream_q[issue_idx].confirmed),
    .issue_stride_zero(stream_q[issue_idx].stride == '0)
);
