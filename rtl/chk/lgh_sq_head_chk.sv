// ----------------------------------------------------------------------------
// lgh_sq_head_chk.sv
// Store queue head assertions
// ----------------------------------------------------------------------------

// Checkers read only the fields they test
/* verilator lint_off UNUSEDSIGNAL */
module lgh_sq_head_chk
  import lgh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input sq_pos_t            head_pos_i,
    input sq_head_t           head_entry_i,
    input logic               head_depart_o,
    input logic               sq_sb_valid_o,
    input sq_sb_t             sq_sb_o,
    input logic               amo_sq_done_valid_i,
    input amo_sq_done_t       amo_sq_done_i,
    input logic               tlb_sq_sfence_done_i,
    input logic         [1:0] head_state_q,
    input logic               head_half_q
);

  // --------------------------------------------------------------------------
  // Ordering operations
  // --------------------------------------------------------------------------

  a_amo_done_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      amo_sq_done_valid_i |-> (head_state_q == 2'd1) && (amo_sq_done_i.sq == head_pos_i));

  a_sfence_done_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tlb_sq_sfence_done_i |-> head_state_q == 2'd2);

  // --------------------------------------------------------------------------
  // Split stores
  // --------------------------------------------------------------------------

  a_second_half_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_half_q |-> sq_sb_valid_o && head_entry_i.split);

  a_split_departs_after_second :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_depart_o && sq_sb_valid_o && head_entry_i.split |-> head_half_q);

  // The second half may wait for the store buffer, so only its first cycle
  // is compared with the first half
  a_second_half_follows_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      head_half_q
  ) |-> sq_sb_o.va == $past(
      sq_sb_o.va
  ) + 1'b1);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind lgh_sq_head lgh_sq_head_chk u_sq_head_chk (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .head_pos_i          (head_pos_i),
    .head_entry_i        (head_entry_i),
    .head_depart_o       (head_depart_o),
    .sq_sb_valid_o       (sq_sb_valid_o),
    .sq_sb_o             (sq_sb_o),
    .amo_sq_done_valid_i (amo_sq_done_valid_i),
    .amo_sq_done_i       (amo_sq_done_i),
    .tlb_sq_sfence_done_i(tlb_sq_sfence_done_i),
    .head_state_q        (head_state_q),
    .head_half_q         (head_half_q)
);
