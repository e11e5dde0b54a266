// ----------------------------------------------------------------------------
// lgh_mshr_alloc_chk.sv
// MSHR allocation assertions
// ----------------------------------------------------------------------------

// Assertions read single fields of wide structs and sample the reset
// synchronously in disable iff, which lint would otherwise report.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module lgh_mshr_alloc_chk
  import lgh_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic      [MSHR_N-1:0] entry_busy_i,
    input logic      [MSHR_N-1:0] free_q,
    input logic      [MSHR_N-1:0] free_first_q,
    input logic      [MSHR_N-1:0] free_last_q,
    input logic      [MSHR_N-1:0] free_middle_q,
    input mshr_idx_t              free_first_idx_q,
    input mshr_idx_t              free_last_idx_q,
    input logic                   free_any_q,
    input logic                   free_two_q,
    input logic                   free_three_q,
    input logic                   reserve_room,
    input logic                   pf_alloc_o,
    input logic      [MSHR_N-1:0] pf_pick_o,

    // Load and store-side answers
    input lp_mshr_req_t [      LP_N-1:0] lp_mshr_req_lw_i,
    input logic         [      LP_N-1:0] lp_alloc_o,
    input logic         [      LP_N-1:0] lp_found,
    input logic         [      LP_N-1:0] lp_wb,
    input logic                          lp_same_line,
    input logic                          amo_mshr_req_valid_i,
    input sb_mshr_req_t                  amo_mshr_req_i,
    input logic                          mshr_amo_req_ready_o,
    input logic                          amo_found,
    input logic                          amo_wb,
    input logic                          amo_lp_line,
    input logic                          amo_u1_set,
    input logic         [MSHR_IDX_W+1:0] amo_load,
    input logic                          sb_mshr_req_valid_i,
    input sb_mshr_req_t                  sb_mshr_req_i,
    input logic                          mshr_sb_req_ready_o,
    input logic                          mshr_sb_retry_o,
    input logic                          sb_found,
    input logic                          sb_wb,
    input logic                          sb_lp_line,
    input logic                          sb_u1_set,
    input logic         [MSHR_IDX_W+1:0] sb_load
);

  typedef logic [MSHR_N-1:0] entry_vec_t;

  // --------------------------------------------------------------------------
  // Entries offered in this cycle
  // --------------------------------------------------------------------------

  entry_vec_t                free;
  entry_vec_t                first;
  entry_vec_t                last;
  entry_vec_t                middle;
  mshr_idx_t                 first_idx;
  mshr_idx_t                 last_idx;
  logic       [MSHR_IDX_W:0] free_count;

  always_comb begin
    free       = free_q;
    first      = '0;
    last       = '0;
    first_idx  = '0;
    last_idx   = '0;
    free_count = '0;
    for (int entry = MSHR_N - 1; entry >= 0; entry--) begin
      if (free[entry]) begin
        first     = entry_vec_t'(1) << entry;
        first_idx = mshr_idx_t'(entry);
      end
    end
    for (int entry = 0; entry < MSHR_N; entry++) begin
      if (free[entry]) begin
        last     = entry_vec_t'(1) << entry;
        last_idx = mshr_idx_t'(entry);
      end
      free_count = free_count + (MSHR_IDX_W + 1)'(free[entry]);
    end
    middle = '0;
    for (int entry = MSHR_N - 1; entry >= 0; entry--) begin
      if (free[entry] && !first[entry] && !last[entry]) middle = entry_vec_t'(1) << entry;
    end
  end

  // --------------------------------------------------------------------------
  // Registered picks
  // --------------------------------------------------------------------------

  // The offered vector is exactly the free entries, and the registered picks
  // are those of the offered vector
  a_offered_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_q == ~entry_busy_i);

  a_free_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   free_first_q == first && free_first_idx_q == first_idx);

  a_free_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   free_last_q == last && free_last_idx_q == last_idx);

  a_free_middle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_middle_q == middle);

  a_free_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   free_any_q == (free_count >= 1) && free_two_q == (free_count >= 2) &&
                   free_three_q == (free_count >= 3));

  // A prefetch, probe or non-head request opens an entry only while
  // PF_MSHR_FREE are free and one of them is offered
  a_reserve_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   reserve_room |-> free_any_q && $countones(~entry_busy_i) >= PF_MSHR_FREE);

  a_pf_reserve :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pf_alloc_o |-> $countones(~entry_busy_i) >= PF_MSHR_FREE &&
                                  (pf_pick_o & entry_busy_i) == '0 &&
                                  $onehot(pf_pick_o));

  // --------------------------------------------------------------------------
  // Room
  // --------------------------------------------------------------------------

  localparam int unsigned BARRED_LIMIT = WAYS - 2;

  logic [      LP_N-1:0] lp_miss;
  logic [MSHR_IDX_W+1:0] lp_allocs;
  logic                  amo_other_cause;
  logic                  sb_lasting_cause;
  logic                  sb_passing_cause;

  always_comb begin
    lp_allocs = '0;
    for (int pipe = 0; pipe < LP_N; pipe++) begin
      lp_miss[pipe] = lp_mshr_req_lw_i[pipe].valid && !lp_wb[pipe] && !lp_found[pipe];
      lp_allocs     = lp_allocs + (MSHR_IDX_W + 2)'(lp_alloc_o[pipe]);
    end
    amo_other_cause = amo_wb || amo_found || amo_lp_line || amo_u1_set ||
        (amo_load >= (MSHR_IDX_W + 2)'(BARRED_LIMIT));
    sb_lasting_cause = sb_wb || sb_found || (sb_load >= (MSHR_IDX_W + 2)'(BARRED_LIMIT));
    sb_passing_cause = amo_mshr_req_valid_i || sb_lp_line || sb_u1_set;
  end

  // A load miss is refused for room only when fewer than two entries are
  // free, counted after pipe 0's allocation
  a_load_room_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lp_miss[0] && free_two_q |-> lp_alloc_o[0]);

  a_load_room_second :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lp_miss[1] && !lp_same_line && (free_count >= 2 + lp_alloc_o[0]) |->
                   lp_alloc_o[1]);

  // A load miss never takes the last free entry
  a_load_leaves_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (|lp_alloc_o) |-> (MSHR_IDX_W + 2)'(free_count) > lp_allocs);

  // A head or atomic request is not refused for room while an entry is free
  a_amo_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   amo_mshr_req_valid_i && amo_mshr_req_i.head && free_any_q && !amo_other_cause |->
                   mshr_amo_req_ready_o);

  a_head_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sb_mshr_req_valid_i && sb_mshr_req_i.head && free_any_q && !sb_lasting_cause &&
                   !sb_passing_cause |-> mshr_sb_req_ready_o);

  // A head refused for a cause of its own cycle alone while an entry is free
  // is told to ask again in the next cycle
  a_head_retry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sb_mshr_req_valid_i && sb_mshr_req_i.head && !mshr_sb_req_ready_o &&
                   free_any_q && !sb_lasting_cause |=> mshr_sb_retry_o);

  a_retry_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mshr_sb_retry_o |->
                   $past(sb_mshr_req_valid_i && sb_mshr_req_i.head && !mshr_sb_req_ready_o &&
                         free_any_q && !sb_lasting_cause && sb_passing_cause));

  c_head_retry :
  cover property (@(posedge clk_i) disable iff (!rst_ni) mshr_sb_retry_o);

  c_sixteenth_entry :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  mshr_sb_req_ready_o && free_count == 1);

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind lgh_mshr_alloc lgh_mshr_alloc_chk u_lgh_mshr_alloc_chk (.*);
