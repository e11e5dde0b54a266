// ----------------------------------------------------------------------------
// lgh_coh_snoop_credit_sva.sv
// Snoop buffer credit assertions for simulation
// ----------------------------------------------------------------------------

// Assertions sample the reset synchronously in disable iff, which lint would
// otherwise report.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module lgh_coh_snoop_credit_sva
  import lgh_pkg::*;
#(
    // Response buffer depth the home grants for snoop answers
    parameter int unsigned GRANT = SNP_N
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              home_coh_snp_valid_i,
    input logic                              coh_home_snp_credit_o,
    input logic                              credit_i,
    input up_snp_rsp_t                       up_coh_snp_rsp_u5_i,
    input logic        [          SNP_N-1:0] entry_valid,
    input logic        [          SNP_N-1:0] entry_queued,
    input logic        [       CREDIT_W-1:0] credit_q,
    input logic                              first_beat,
    input logic                              send_sending,
    input logic                              release_entry,
    input logic        [$clog2(SNP_N+1)-1:0] owed_q,
    input logic                              credit_out_q
);

  localparam int unsigned COUNT_W = 8;

  typedef logic [COUNT_W-1:0] count_t;

  count_t snoop_credits_q;
  count_t grant_left_q;
  count_t answers_back_q;
  count_t held_snoops;
  logic   answer_return;

  // --------------------------------------------------------------------------
  // Home-side counts
  // --------------------------------------------------------------------------

  assign answer_return = credit_i && grant_left_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_credits_q <= '0;
      grant_left_q    <= count_t'(GRANT);
      answers_back_q  <= '0;
    end else begin
      snoop_credits_q <= snoop_credits_q + count_t'(coh_home_snp_credit_o) -
          count_t'(home_coh_snp_valid_i);
      if (credit_i && grant_left_q != '0) grant_left_q <= grant_left_q - count_t'(1);
      answers_back_q <= answers_back_q + count_t'(answer_return) - count_t'(release_entry);
    end
  end

  always_comb begin
    held_snoops = '0;
    for (int entry = 0; entry < SNP_N; entry++) begin
      held_snoops = held_snoops + count_t'(entry_valid[entry]);
    end
  end

  // --------------------------------------------------------------------------
  // Response credits
  // --------------------------------------------------------------------------

  a_credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q <= CREDIT_W'(GRANT));

  a_credit_spent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) first_beat |-> credit_q != '0);

  a_answer_has_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (up_coh_snp_rsp_u5_i.valid || (|entry_queued)) && !send_sending |->
                   credit_q != '0);

  // --------------------------------------------------------------------------
  // Snoop credits and release
  // --------------------------------------------------------------------------

  a_snoop_credits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   snoop_credits_q + held_snoops + count_t'(owed_q) + count_t'(credit_out_q) ==
                   count_t'(SNP_CREDITS));

  a_snoop_has_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   home_coh_snp_valid_i |-> entry_valid != '1);

  // Every release is paid for by a credit returned for an answer
  a_release_returned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   release_entry |-> answer_return || answers_back_q != '0);

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind lgh_coh_snoop lgh_coh_snoop_credit_sva u_lgh_coh_snoop_credit_sva (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .home_coh_snp_valid_i (home_coh_snp_valid_i),
    .coh_home_snp_credit_o(coh_home_snp_credit_o),
    .credit_i             (credit_i),
    .up_coh_snp_rsp_u5_i  (up_coh_snp_rsp_u5_i),
    .entry_valid          (entry_valid),
    .entry_queued         (entry_queued),
    .credit_q             (credit_q),
    .first_beat           (first_beat),
    .send_sending         (send_sending),
    .release_entry        (release_entry),
    .owed_q               (owed_q),
    .credit_out_q         (credit_out_q)
);
