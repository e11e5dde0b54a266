// ----------------------------------------------------------------------------
// lgh_sb_chk.sv
// Store buffer assertions
// ----------------------------------------------------------------------------

// Assertions read single fields of wide structs and sample the reset
// synchronously in disable iff, which lint would otherwise report.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module lgh_sb_chk
  import lgh_pkg::*;
#(
    parameter int unsigned SP_N = 2
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic         [SB_IDX_W:0] retire_q,
    input logic         [SB_IDX_W:0] head_q,
    input logic         [SB_IDX_W:0] send_q,
    input logic         [SB_IDX_W:0] tail_q,
    input logic         [  SB_N-1:0] sealed_q,
    input logic         [  SB_N-1:0] sent_q,
    input logic         [  SB_N-1:0] pending,
    input sb_idx_t                   young_idx,
    input logic                      merge,
    input logic                      alloc,
    input logic                      drain_valid,
    input logic                      sq_sb_valid_i,
    input sq_sb_t                    sq_sb_i,
    input logic                      in_pair,
    input logic                      sb_sq_ready_o,
    input logic                      sb_sq_empty_o,
    input logic                      sb_up_drain_valid_o,
    input sb_drain_t                 sb_up_drain_o,
    input logic                      up_sb_drain_ready_i,
    input up_sb_fail_t               up_sb_fail_u2_i,
    input up_sb_done_t               up_sb_done_u4_i,
    input logic                      sb_up_head_valid_o,
    input sb_drain_t                 sb_up_head_o,
    input logic                      sb_mshr_req_valid_o,
    input sb_mshr_req_t              sb_mshr_req_o
);

  localparam int unsigned PTR_W = SB_IDX_W + 1;

  logic [PTR_W-1:0] to_head;
  logic [PTR_W-1:0] to_send;
  logic [PTR_W-1:0] to_tail;
  logic [SB_N-1:0][SB_IDX_W-1:0] offset;
  logic [SB_N-1:0] in_flight;

  assign to_head = head_q - retire_q;
  assign to_send = send_q - retire_q;
  assign to_tail = tail_q - retire_q;

  always_comb begin
    for (int entry = 0; entry < SB_N; entry++) begin
      offset[entry] = SB_IDX_W'(entry) - head_q[SB_IDX_W-1:0];
      in_flight[entry] = {1'b0, offset[entry]} < send_q - head_q;
    end
  end

  // --------------------------------------------------------------------------
  // Pointers
  // --------------------------------------------------------------------------

  a_pointer_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   to_head <= to_send && to_send <= to_tail && to_tail <= PTR_W'(SB_N));

  // Entries leave one at a time and only after they were written
  a_retire_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_q != $past(
      retire_q
  ) |-> retire_q == $past(
      retire_q
  ) + PTR_W'(1) && $past(
      retire_q != head_q
  ));

  a_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sb_sq_empty_o == (retire_q == tail_q));

  a_full_refuses :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (to_tail == PTR_W'(SB_N) && !merge && sq_sb_valid_i) |-> !sb_sq_ready_o);

  a_sent_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (sent_q & ~in_flight) == '0);

  // --------------------------------------------------------------------------
  // Intake
  // --------------------------------------------------------------------------

  a_merge_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   merge |-> !sealed_q[young_idx] && !sent_q[young_idx] &&
                   !(drain_valid && sb_up_drain_o.idx == young_idx) && pending[young_idx]);

  a_merge_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(merge && alloc));

  // A pair is two stores of one line, and only a second store pipe forms it
  a_pair_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (sq_sb_valid_i && in_pair) |->
                   sq_sb_i.pair_pa[WORD_ADDR_W-1:LINE_OFF_W-WORD_OFF_W] ==
                   sq_sb_i.pa[WORD_ADDR_W-1:LINE_OFF_W-WORD_OFF_W] &&
                   sq_sb_i.pair_va[VA_W-WORD_OFF_W-1:LINE_OFF_W-WORD_OFF_W] ==
                   sq_sb_i.va[VA_W-WORD_OFF_W-1:LINE_OFF_W-WORD_OFF_W]);

  a_pair_two_pipes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sq_sb_valid_i |-> SP_N > 1 || !sq_sb_i.pair);

  if (SP_N > 1) begin : g_pairs
    c_pair_merged :
    cover property (@(posedge clk_i) disable iff (!rst_ni) merge && in_pair);

    c_pair_allocated :
    cover property (@(posedge clk_i) disable iff (!rst_ni) alloc && in_pair);
  end

  // --------------------------------------------------------------------------
  // Drain and outcomes
  // --------------------------------------------------------------------------

  a_drain_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sb_up_drain_valid_o |-> pending[sb_up_drain_o.idx] &&
                   !sent_q[sb_up_drain_o.idx]);

  a_fail_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   up_sb_fail_u2_i.valid |-> sent_q[up_sb_fail_u2_i.idx]);

  // Stores are performed in program order
  a_done_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   up_sb_done_u4_i.valid |->
                   sb_up_head_valid_o && up_sb_done_u4_i.idx == sb_up_head_o.idx);

  a_head_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (sb_mshr_req_valid_o && sb_mshr_req_o.head) |->
                   sb_up_head_valid_o && sb_mshr_req_o.line == sb_up_head_o.line &&
                   send_q == head_q);

  a_request_is_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sb_mshr_req_valid_o |-> sb_mshr_req_o.head);

  a_drain_not_while_owning :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(sb_up_drain_valid_o && sb_mshr_req_valid_o));

  c_drain_stalled :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  sb_up_drain_valid_o && !up_sb_drain_ready_i);

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind lgh_sb lgh_sb_chk #(.SP_N(SP_N)) u_lgh_sb_chk (.*);
