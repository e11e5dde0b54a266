// ----------------------------------------------------------------------------
// lgh_amo_chk.sv
// Atomics and reservation assertions
// ----------------------------------------------------------------------------

// Assertions read single fields of wide structs and sample the reset
// synchronously in disable iff, which lint would otherwise report.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module lgh_amo_chk
  import lgh_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         sq_amo_valid_i,
    input sq_amo_t      sq_amo_i,
    input logic         amo_sq_ready_o,
    input logic         amo_sq_done_valid_o,
    input amo_sq_done_t amo_sq_done_o,
    input logic         amo_up_req_valid_o,
    input amo_up_req_t  amo_up_req_o,
    input logic         up_amo_req_ready_i,
    input up_amo_rsp_t  up_amo_rsp_u5_i,
    input logic         amo_mshr_req_valid_o,
    input sb_mshr_req_t amo_mshr_req_o,
    input logic         mshr_amo_req_ready_i,
    input amo_hold_t    amo_coh_hold_o,
    input line_event_t  coh_amo_snp_wait_i,
    input line_event_t  up_amo_inv_u4_i,
    input logic         resv_valid_q
);

  localparam int unsigned WAIT_W = $clog2(LR_HOLD_CYCLES + 2);

  logic              busy_q;
  logic [WAIT_W-1:0] wait_q;
  logic              lr_snoop_waits;

  // --------------------------------------------------------------------------
  // Handshakes
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else if (sq_amo_valid_i && amo_sq_ready_o) begin
      busy_q <= 1'b1;
    end else if (amo_sq_done_valid_o) begin
      busy_q <= 1'b0;
    end
  end

  a_accepted_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sq_amo_valid_i && amo_sq_ready_o |->
                   (sq_amo_i.size == SIZE_W || sq_amo_i.size == SIZE_D) &&
                   !misaligned(
      sq_amo_i.size, sq_amo_i.pa[WORD_OFF_W-1:0]
  ));

  a_one_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q |-> !amo_sq_ready_o);

  a_done_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   amo_sq_done_valid_o |=> !amo_sq_done_valid_o);

  a_done_when_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) amo_sq_done_valid_o |-> busy_q);

  a_request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q && $past(
      busy_q
  ) && !$past(
      amo_sq_done_valid_o
  ) |-> $stable(
      amo_up_req_o
  ));

  a_one_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(amo_up_req_valid_o && amo_mshr_req_valid_o));

  a_sc_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   amo_sq_done_valid_o && amo_up_req_o.kind == ATOM_SC && !amo_sq_done_o.exc.valid |->
                   amo_sq_done_o.data <= xlen_t'(1));

  a_sc_needs_reservation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   amo_up_req_valid_o && amo_up_req_o.kind == ATOM_SC |-> resv_valid_q);

  a_request_own_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   amo_mshr_req_valid_o |->
                   amo_mshr_req_o.line == amo_up_req_o.pa[PA_W-1:LINE_OFF_W]);

  // --------------------------------------------------------------------------
  // Hold bound
  // --------------------------------------------------------------------------

  assign lr_snoop_waits = amo_coh_hold_o.valid && amo_coh_hold_o.lr &&
      coh_amo_snp_wait_i.valid && (coh_amo_snp_wait_i.line == amo_coh_hold_o.line);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (lr_snoop_waits) begin
      wait_q <= wait_q + 1'b1;
    end else begin
      wait_q <= '0;
    end
  end

  a_lr_hold_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q <= WAIT_W'(LR_HOLD_CYCLES));

  a_lr_hold_is_reservation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   amo_coh_hold_o.valid && amo_coh_hold_o.lr |-> resv_valid_q);

  a_invalidation_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   resv_valid_q && up_amo_inv_u4_i.valid &&
                   up_amo_inv_u4_i.line == amo_coh_hold_o.line && amo_coh_hold_o.lr |=>
                   !(amo_coh_hold_o.valid && amo_coh_hold_o.lr &&
                     amo_coh_hold_o.line == $past(
      up_amo_inv_u4_i.line
  )));

  // A hold starts only on a line that no snoop waited on in the cycle before
  a_hold_starts_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) amo_coh_hold_o.valid && !($past(
      amo_coh_hold_o.valid
  ) && ($past(
      amo_coh_hold_o.line
  ) == amo_coh_hold_o.line)) |-> !($past(
      coh_amo_snp_wait_i.valid
  ) && ($past(
      coh_amo_snp_wait_i.line
  ) == amo_coh_hold_o.line)));

  a_sc_holds_by_reservation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   amo_coh_hold_o.valid && !amo_coh_hold_o.lr |-> amo_up_req_o.kind == ATOM_AMO);

  c_hold_expires :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wait_q == WAIT_W'(LR_HOLD_CYCLES));

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind lgh_amo lgh_amo_chk u_lgh_amo_chk (.*);
