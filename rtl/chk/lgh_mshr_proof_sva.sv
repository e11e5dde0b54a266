// ----------------------------------------------------------------------------
// lgh_mshr_proof_sva.sv
// MSHR merge, credit and retirement assertions
// ----------------------------------------------------------------------------

// Assertions read single fields of wide structs and sample the reset
// synchronously in disable iff, which lint would otherwise report.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module lgh_mshr_proof_sva
  import lgh_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input mshr_lp_rsp_t  [    LP_N-1:0] mshr_lp_rsp_lw_o,
    input logic                         home_mshr_get_credit_i,
    input logic                         mshr_coh_req_valid_o,
    input home_req_t                    mshr_coh_req_o,
    input logic                         coh_mshr_req_ready_i,
    input logic                         coh_mshr_rspi_valid_i,
    input home_rspi_t                   coh_mshr_rspi_i,
    input logic                         mshr_up_install_valid_o,
    input mshr_install_t                mshr_up_install_o,
    input logic                         up_mshr_install_ready_i,
    input mshr_event_t                  up_mshr_installed_u4_i,
    input mshr_event_t                  coh_mshr_compack_i,
    input mshr_event_t                  mshr_retire_o,
    input logic          [  MSHR_N-1:0] busy,
    input line_addr_t    [  MSHR_N-1:0] line_q,
    input lq_vec_t       [  MSHR_N-1:0] lq_mask_q,
    input logic          [  MSHR_N-1:0] spec_q,
    input logic          [CREDIT_W-1:0] get_credit_q
);

  localparam int unsigned COUNT_W = 8;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [MSHR_N-1:0] entry_vec_t;

  // --------------------------------------------------------------------------
  // Merged loads
  // --------------------------------------------------------------------------

  // The load that opens an entry is not a merge
  count_t [MSHR_N-1:0]      merged_q;
  logic   [MSHR_N-1:0][1:0] joins;
  logic                     line_twice;
  logic                     merge_over;

  always_comb begin
    line_twice = 1'b0;
    merge_over = 1'b0;
    for (int entry = 0; entry < MSHR_N; entry++) begin
      joins[entry] = '0;
      for (int pipe = 0; pipe < LP_N; pipe++) begin
        if (mshr_lp_rsp_lw_o[pipe].accepted && mshr_lp_rsp_lw_o[pipe].mshr == mshr_idx_t'(entry))
        begin
          joins[entry] = joins[entry] + 2'd1;
        end
      end
      if (!busy[entry] && joins[entry] != '0) joins[entry] = joins[entry] - 2'd1;

      for (int other = entry + 1; other < MSHR_N; other++) begin
        if (busy[entry] && busy[other] && line_q[entry] == line_q[other]) line_twice = 1'b1;
      end
      if (merged_q[entry] > count_t'(MSHR_SEC_N)) merge_over = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merged_q <= '0;
    end else begin
      for (int entry = 0; entry < MSHR_N; entry++) begin
        merged_q[entry] <= (busy[entry] ? merged_q[entry] : '0) + count_t'(joins[entry]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Get credits
  // --------------------------------------------------------------------------

  count_t held_q;
  logic   two_seen_q;
  logic   get_accept;

  assign get_accept = mshr_coh_req_valid_o && coh_mshr_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q     <= '0;
      two_seen_q <= 1'b0;
    end else begin
      held_q <= held_q + count_t'(home_mshr_get_credit_i) - count_t'(get_accept);
      if (held_q >= count_t'(PF_GET_CREDITS)) two_seen_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Grant, install, CompAck and retirement
  // --------------------------------------------------------------------------

  entry_vec_t got_q;
  entry_vec_t taken_q;
  entry_vec_t installed_q;
  entry_vec_t sent_q;
  entry_vec_t install_wait;
  entry_vec_t retire_ready;
  mshr_idx_t  rspi_entry;
  logic       rspi_last;

  assign rspi_entry = mshr_idx_t'(coh_mshr_rspi_i.txn);
  assign rspi_last = coh_mshr_rspi_valid_i && (coh_mshr_rspi_i.msg == RSPI_UPGRADE_ACK ||
      (coh_mshr_rspi_i.msg == RSPI_DATA && coh_mshr_rspi_i.beat));

  always_comb begin
    for (int entry = 0; entry < MSHR_N; entry++) begin
      install_wait[entry] = got_q[entry] && !taken_q[entry];
      retire_ready[entry] = installed_q[entry] && sent_q[entry] && lq_mask_q[entry] == '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      got_q       <= '0;
      taken_q     <= '0;
      installed_q <= '0;
      sent_q      <= '0;
    end else begin
      if (rspi_last) got_q[rspi_entry] <= 1'b1;
      if (mshr_up_install_valid_o && up_mshr_install_ready_i) begin
        taken_q[mshr_up_install_o.mshr] <= 1'b1;
      end
      if (up_mshr_installed_u4_i.valid) installed_q[up_mshr_installed_u4_i.mshr] <= 1'b1;
      if (coh_mshr_compack_i.valid) sent_q[coh_mshr_compack_i.mshr] <= 1'b1;
      if (mshr_retire_o.valid) begin
        got_q[mshr_retire_o.mshr]       <= 1'b0;
        taken_q[mshr_retire_o.mshr]     <= 1'b0;
        installed_q[mshr_retire_o.mshr] <= 1'b0;
        sent_q[mshr_retire_o.mshr]      <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  a_one_primary :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !line_twice);

  a_merge_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !merge_over);

  a_credit_mirror :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_t'(get_credit_q) == held_q);

  a_credit_spent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) get_accept |-> held_q != '0);

  a_spec_reserve :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   get_accept && spec_q[mshr_coh_req_o.txn[MSHR_IDX_W-1:0]] && two_seen_q |->
                   held_q >= count_t'(PF_GET_CREDITS));

  a_install_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   install_wait != '0 |-> mshr_up_install_valid_o);

  a_install_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mshr_up_install_valid_o |-> install_wait[mshr_up_install_o.mshr]);

  a_retire_prompt :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   retire_ready != '0 |-> mshr_retire_o.valid);

  a_retire_installed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mshr_retire_o.valid |-> retire_ready[mshr_retire_o.mshr]);

  a_compack_installed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   coh_mshr_compack_i.valid |-> installed_q[coh_mshr_compack_i.mshr] &&
                   !sent_q[coh_mshr_compack_i.mshr]);

  // No Get leaves on the index of an installed grant whose CompAck is unsent
  a_get_after_compack :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   get_accept |-> !installed_q[mshr_coh_req_o.txn[MSHR_IDX_W-1:0]]);

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind lgh_mshr lgh_mshr_proof_sva u_lgh_mshr_proof_sva (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .mshr_lp_rsp_lw_o       (mshr_lp_rsp_lw_o),
    .home_mshr_get_credit_i (home_mshr_get_credit_i),
    .mshr_coh_req_valid_o   (mshr_coh_req_valid_o),
    .mshr_coh_req_o         (mshr_coh_req_o),
    .coh_mshr_req_ready_i   (coh_mshr_req_ready_i),
    .coh_mshr_rspi_valid_i  (coh_mshr_rspi_valid_i),
    .coh_mshr_rspi_i        (coh_mshr_rspi_i),
    .mshr_up_install_valid_o(mshr_up_install_valid_o),
    .mshr_up_install_o      (mshr_up_install_o),
    .up_mshr_install_ready_i(up_mshr_install_ready_i),
    .up_mshr_installed_u4_i (up_mshr_installed_u4_i),
    .coh_mshr_compack_i     (coh_mshr_compack_i),
    .mshr_retire_o          (mshr_retire_o),
    .busy                   (busy),
    .line_q                 (line_q),
    .lq_mask_q              (lq_mask_q),
    .spec_q                 (spec_q),
    .get_credit_q           (get_credit_q)
);
