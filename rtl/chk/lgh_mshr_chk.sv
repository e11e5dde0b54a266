// ----------------------------------------------------------------------------
// lgh_mshr_chk.sv
// MSHR file assertions
// ----------------------------------------------------------------------------

// Assertions read single fields of wide structs and sample the reset
// synchronously in disable iff, which lint would otherwise report.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module lgh_mshr_chk
  import lgh_pkg::*;
(
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input lp_mshr_req_t  [  LP_N-1:0]            lp_mshr_req_lw_i,
    input mshr_lp_rsp_t  [  LP_N-1:0]            mshr_lp_rsp_lw_o,
    input logic                                  sb_mshr_req_valid_i,
    input sb_mshr_req_t                          sb_mshr_req_i,
    input logic                                  mshr_sb_req_ready_o,
    input logic                                  amo_mshr_req_valid_i,
    input logic                                  mshr_amo_req_ready_o,
    input wb_lines_t                             coh_mshr_wb_lines_i,
    input logic                                  mshr_coh_req_valid_o,
    input home_req_t                             mshr_coh_req_o,
    input logic                                  coh_mshr_req_ready_i,
    input logic                                  coh_mshr_rspi_valid_i,
    input home_rspi_t                            coh_mshr_rspi_i,
    input mshr_event_t                           coh_mshr_compack_i,
    input logic                                  mshr_up_install_valid_o,
    input mshr_install_t                         mshr_up_install_o,
    input logic                                  up_mshr_install_ready_i,
    input mshr_event_t                           up_mshr_installed_u4_i,
    input line_event_t                           up_mshr_inv_u4_i,
    input mshr_barred_t                          mshr_up_barred_o,
    input mshr_event_t                           mshr_retire_o,
    input logic          [MSHR_N-1:0][      2:0] state_q,
    input line_addr_t    [MSHR_N-1:0]            line_q,
    input logic          [MSHR_N-1:0]            sent_q,
    input logic          [MSHR_N-1:0][BEATS-1:0] beats_q,
    input logic          [MSHR_N-1:0]            acked_q,
    input logic          [MSHR_N-1:0]            compack_q,
    input logic          [MSHR_N-1:0][      3:0] count_q,
    input lq_vec_t       [MSHR_N-1:0]            lq_mask_q,
    input logic          [MSHR_N-1:0]            busy,
    input logic          [MSHR_N-1:0]            barred,
    input logic          [MSHR_N-1:0]            get_pending,
    input logic          [MSHR_N-1:0]            alloc,
    input logic          [MSHR_N-1:0]            take_amo,
    input logic          [MSHR_N-1:0]            take_sb,
    input logic          [  LP_N-1:0]            lp_alloc,
    input logic          [  LP_N-1:0]            lp_merge,
    input mshr_idx_t     [  LP_N-1:0]            lp_index,
    input logic                                  amo_alloc,
    input logic                                  sb_alloc,
    input mshr_idx_t                             get_idx,
    input logic                                  get_accept
);

  localparam logic [2:0] MS_FREE = 3'd0;
  localparam logic [2:0] MS_IS_D = 3'd1;
  localparam logic [2:0] MS_IM_D = 3'd2;
  localparam logic [2:0] MS_SM_A = 3'd3;
  localparam logic [2:0] MS_READY = 3'd4;
  localparam logic [2:0] MS_INSTALL = 3'd5;
  localparam logic [2:0] MS_DONE = 3'd6;

  // --------------------------------------------------------------------------
  // Derived views
  // --------------------------------------------------------------------------

  logic                       line_twice;
  logic                       wb_conflict;
  logic                       lq_twice;
  logic                       set_overfull;
  logic                       granted_lost;
  logic      [MSHR_IDX_W+1:0] free_count;
  logic      [           1:0] lp_allocs;
  logic                       lp_merge_closed;
  logic                       lp_refused;
  logic                       count_over;
  logic                       upgrade_unbarred;
  logic                       upgrade_lost;
  logic                       free_dirty;
  mshr_idx_t                  rspi_entry;
  lq_vec_t                    lq_seen;
  logic      [MSHR_IDX_W+1:0] set_count;
  logic      [    MSHR_N-1:0] done;

  assign rspi_entry = mshr_idx_t'(coh_mshr_rspi_i.txn);

  always_comb begin
    line_twice       = 1'b0;
    wb_conflict      = 1'b0;
    lq_twice         = 1'b0;
    set_overfull     = 1'b0;
    granted_lost     = 1'b0;
    free_count       = '0;
    lq_seen          = '0;
    count_over       = 1'b0;
    upgrade_unbarred = 1'b0;
    upgrade_lost     = 1'b0;
    free_dirty       = 1'b0;

    for (int entry = 0; entry < MSHR_N; entry++) begin
      if (!busy[entry]) free_count = free_count + 1'b1;
      done[entry] = state_q[entry] == MS_DONE;

      for (int other = entry + 1; other < MSHR_N; other++) begin
        if (busy[entry] && busy[other] && (line_q[entry] == line_q[other])) line_twice = 1'b1;
      end

      // An installed entry holds only its fill buffer, so its line may be evicted
      if (busy[entry] && (state_q[entry] != MS_DONE)) begin
        for (int wb = 0; wb < WB_N; wb++) begin
          if (coh_mshr_wb_lines_i.valid[wb] && (coh_mshr_wb_lines_i.line[wb] == line_q[entry])) begin
            wb_conflict = 1'b1;
          end
        end
      end

      if ((lq_seen & lq_mask_q[entry]) != '0) lq_twice = 1'b1;
      lq_seen   = lq_seen | lq_mask_q[entry];

      set_count = '0;
      for (int other = 0; other < MSHR_N; other++) begin
        if (barred[other] && (line_q[other][SET_W-1:0] == line_q[entry][SET_W-1:0])) begin
          set_count = set_count + 1'b1;
        end
      end
      if (barred[entry] && (set_count > (MSHR_IDX_W + 2)'(WAYS - 2))) set_overfull = 1'b1;

      if (count_q[entry] > 4'(MSHR_SEC_N)) count_over = 1'b1;
      if ((state_q[entry] == MS_FREE) && (lq_mask_q[entry] != '0)) free_dirty = 1'b1;
      if ((state_q[entry] == MS_SM_A) && !mshr_up_barred_o.valid[entry]) upgrade_unbarred = 1'b1;
      if (up_mshr_inv_u4_i.valid && (up_mshr_inv_u4_i.line == line_q[entry]) &&
          (state_q[entry] == MS_SM_A)) begin
        upgrade_lost = 1'b1;
      end

      if (up_mshr_inv_u4_i.valid && (up_mshr_inv_u4_i.line == line_q[entry]) && acked_q[entry] &&
          ((state_q[entry] == MS_READY) || (state_q[entry] == MS_INSTALL))) begin
        granted_lost = 1'b1;
      end
    end

    lp_allocs = '0;
    lp_merge_closed = 1'b0;
    lp_refused = 1'b0;
    for (int pipe = 0; pipe < LP_N; pipe++) begin
      if (lp_mshr_req_lw_i[pipe].valid && !mshr_lp_rsp_lw_o[pipe].accepted) lp_refused = 1'b1;
      if (lp_alloc[pipe]) lp_allocs = lp_allocs + 1'b1;
      if (lp_merge[pipe] && !alloc[lp_index[pipe]] &&
          !((state_q[lp_index[pipe]] == MS_IS_D) || (state_q[lp_index[pipe]] == MS_IM_D) ||
            ((state_q[lp_index[pipe]] == MS_READY) && !acked_q[lp_index[pipe]]))) begin
        lp_merge_closed = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // One transaction per line
  // --------------------------------------------------------------------------

  a_one_entry_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !line_twice);

  a_no_writeback_conflict :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wb_conflict);

  a_lq_on_one_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !lq_twice);

  a_free_entry_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !free_dirty);

  // --------------------------------------------------------------------------
  // Allocation
  // --------------------------------------------------------------------------

  a_alloc_free_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (alloc & busy) == '0);

  a_takeover_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((take_amo | take_sb) & ~busy) == '0);

  // The last free entry is kept for the SB head or an atomic
  a_loads_leave_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (|lp_alloc) |-> free_count > (MSHR_IDX_W + 2)'(lp_allocs));

  a_prefetch_leaves_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (sb_alloc && !sb_mshr_req_i.head) |->
                   free_count > (MSHR_IDX_W + 2)'(lp_allocs) + (MSHR_IDX_W + 2)'(amo_alloc) + 1);

  a_merge_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !lp_merge_closed);

  a_merge_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !count_over);

  a_evictable_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !set_overfull);

  // Every refusal is followed by the retirement of an entry that exists
  a_load_refusal_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lp_refused |->
                   (|busy) || (|coh_mshr_wb_lines_i.valid));

  // An entry opened by a load or the atomic in the same cycle also retires
  // later, so it counts as the one the refused store waits for
  a_store_refusal_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (sb_mshr_req_valid_i && !mshr_sb_req_ready_o) ||
                   (amo_mshr_req_valid_i && !mshr_amo_req_ready_o) |->
                   (|busy) || (|coh_mshr_wb_lines_i.valid) || (|lp_alloc) || amo_alloc);

  // --------------------------------------------------------------------------
  // Get requests and responses
  // --------------------------------------------------------------------------

  a_get_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mshr_coh_req_valid_o && !coh_mshr_req_ready_i |=>
                   mshr_coh_req_valid_o && $stable(
      mshr_coh_req_o
  ));

  a_get_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   get_accept |-> get_pending[get_idx] && !sent_q[get_idx]);

  a_get_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mshr_coh_req_valid_o |-> !mshr_coh_req_o.msg[2]);

  a_rspi_no_put_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   coh_mshr_rspi_valid_i |-> coh_mshr_rspi_i.msg != RSPI_PUT_ACK);

  a_data_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   coh_mshr_rspi_valid_i && coh_mshr_rspi_i.msg == RSPI_DATA |->
                   sent_q[rspi_entry] && (state_q[rspi_entry] inside {MS_IS_D, MS_IM_D, MS_SM_A}));

  a_beats_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   coh_mshr_rspi_valid_i && coh_mshr_rspi_i.msg == RSPI_DATA |->
                   (coh_mshr_rspi_i.beat ? beats_q[rspi_entry] == 2'b01
                                         : beats_q[rspi_entry] == 2'b00));

  a_upgrade_ack_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   coh_mshr_rspi_valid_i && coh_mshr_rspi_i.msg == RSPI_UPGRADE_ACK |->
                   sent_q[rspi_entry] && state_q[rspi_entry] == MS_SM_A &&
                   !(up_mshr_inv_u4_i.valid && up_mshr_inv_u4_i.line == line_q[rspi_entry]));

  // --------------------------------------------------------------------------
  // Install and retirement
  // --------------------------------------------------------------------------

  a_install_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mshr_up_install_valid_o && !up_mshr_install_ready_i |=>
                   mshr_up_install_valid_o && $stable(
      mshr_up_install_o
  ));

  a_install_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mshr_up_install_valid_o |-> state_q[mshr_up_install_o.mshr] == MS_READY);

  a_installed_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   up_mshr_installed_u4_i.valid |->
                   state_q[up_mshr_installed_u4_i.mshr] == MS_INSTALL &&
                   line_q[up_mshr_installed_u4_i.mshr] == up_mshr_installed_u4_i.line);

  a_granted_upgrade_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !granted_lost);

  a_retire_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mshr_retire_o.valid |-> state_q[mshr_retire_o.mshr] == MS_DONE &&
                   compack_q[mshr_retire_o.mshr] && lq_mask_q[mshr_retire_o.mshr] == '0 &&
                   line_q[mshr_retire_o.mshr] == mshr_retire_o.line);

  // The CompAck of an entry leaves once, after its install, and the entry
  // keeps its index and line until then
  a_compack_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   coh_mshr_compack_i.valid |-> state_q[coh_mshr_compack_i.mshr] == MS_DONE &&
                   !compack_q[coh_mshr_compack_i.mshr] &&
                   line_q[coh_mshr_compack_i.mshr] == coh_mshr_compack_i.line);

  a_compack_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (compack_q & busy & ~done) == '0);

  a_barred_upgrades :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !upgrade_unbarred);

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------

  c_two_loads_one_line :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  lp_alloc[0] && lp_merge[1] && lp_index[0] == lp_index[1]);

  c_takeover :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (|take_sb) || (|take_amo));

  c_upgrade_lost :
  cover property (@(posedge clk_i) disable iff (!rst_ni) upgrade_lost);

  c_install_stalled :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  mshr_up_install_valid_o && !up_mshr_install_ready_i);

  c_merge_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  lp_mshr_req_lw_i[0].valid && mshr_lp_rsp_lw_o[0].full);

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind lgh_mshr lgh_mshr_chk u_lgh_mshr_chk (.*);
