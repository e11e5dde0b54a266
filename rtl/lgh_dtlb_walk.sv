// ----------------------------------------------------------------------------
// lgh_dtlb_walk.sv
// DTLB walker slots, walker port and wake broadcast
// ----------------------------------------------------------------------------

module lgh_dtlb_walk
  import lgh_pkg::*;
#(
    parameter int unsigned MISS_N      = LP_N + 2,
    parameter int unsigned STORE_FIRST = LP_N
) (
    input logic clk_i,
    input logic rst_ni,

    // Misses
    input  asid_t                      core_walk_asid_i,
    input  tlb_miss_t     [MISS_N-1:0] tlb_walk_miss_i,
    output tlb_miss_rsp_t [MISS_N-1:0] walk_tlb_miss_rsp_o,
    input  logic                       tlb_walk_sfence_i,

    // Walker
    output logic     walk_ptw_req_valid_o,
    input  logic     ptw_walk_req_ready_i,
    output ptw_req_t walk_ptw_req_o,
    input  logic     ptw_walk_rsp_valid_i,
    input  ptw_rsp_t ptw_walk_rsp_i,

    // Broadcast and install
    output tlb_wake_t  walk_wake_o,
    output logic       walk_tlb_install_o,
    output vpn_t       walk_tlb_install_vpn_o,
    output asid_t      walk_tlb_install_asid_o,
    output page_size_e walk_tlb_install_size_o,
    output ppn_t       walk_tlb_install_ppn_o,
    output pte_perm_t  walk_tlb_install_perm_o
);

  typedef logic [WALK_N-1:0] slot_vec_t;
  typedef logic [$clog2(MISS_N)-1:0] rank_t;

  typedef struct packed {
    vpn_t  vpn;
    asid_t asid;
  } slot_key_t;

  function automatic walk_idx_t first_slot(slot_vec_t slots);
    walk_idx_t index;
    index = '0;
    for (int slot = WALK_N - 1; slot >= 0; slot--) begin
      if (slots[slot]) index = walk_idx_t'(slot);
    end
    return index;
  endfunction

  function automatic slot_vec_t slot_onehot(walk_idx_t index);
    return slot_vec_t'(1) << index;
  endfunction

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  slot_vec_t              busy_q;
  slot_vec_t              sent_q;
  slot_vec_t              stale_q;
  slot_vec_t              foreign_q;
  slot_key_t [WALK_N-1:0] key_q;

  logic                   lock_q;
  walk_idx_t              lock_slot_q;
  walk_idx_t              next_q;

  logic                   wake_valid_q;
  logic                   wake_stale_q;
  logic                   wake_foreign_q;
  slot_key_t              wake_key_q;
  ptw_rsp_t               wake_rsp_q;

  slot_vec_t              broadcast;
  slot_vec_t              joinable;
  slot_vec_t              alloc;
  slot_vec_t              taint;
  slot_key_t [WALK_N-1:0] alloc_key;

  assign broadcast = wake_valid_q ? slot_onehot(wake_rsp_q.slot) : '0;

  // A slot is never joined in the cycle of its broadcast, because the new
  // waiter would not be parked yet and would miss its own wake-up.
  assign joinable  = busy_q & ~stale_q & ~broadcast;

  // --------------------------------------------------------------------------
  // Miss allocation
  // --------------------------------------------------------------------------

  // Free slots in order, from registered state only
  walk_idx_t [MISS_N-1:0] free_slot;
  logic      [MISS_N-1:0] free_left;

  always_comb begin
    slot_vec_t remaining;
    remaining = ~busy_q;
    for (int rank = 0; rank < MISS_N; rank++) begin
      free_left[rank] = |remaining;
      free_slot[rank] = first_slot(remaining);
      remaining       = remaining & ~slot_onehot(free_slot[rank]);
    end
  end

  // Misses to one page in one cycle form a group led by the lowest port.
  // Every member joins the same walk, because the ASID is common to all.
  slot_vec_t [MISS_N-1:0]             joins;
  logic      [MISS_N-1:0][MISS_N-1:0] same_page;
  logic      [MISS_N-1:0]             leader;
  logic      [MISS_N-1:0]             need;

  always_comb begin
    for (int port = 0; port < MISS_N; port++) begin
      for (int slot = 0; slot < WALK_N; slot++) begin
        joins[port][slot] = joinable[slot] && key_q[slot].vpn == tlb_walk_miss_i[port].vpn &&
            key_q[slot].asid == core_walk_asid_i;
      end
      for (int lower = 0; lower < MISS_N; lower++) begin
        same_page[port][lower] = lower < port && tlb_walk_miss_i[lower].valid &&
            tlb_walk_miss_i[lower].vpn == tlb_walk_miss_i[port].vpn;
      end
      leader[port] = !(|same_page[port]);
      need[port]   = tlb_walk_miss_i[port].valid && leader[port] && !(|joins[port]);
    end
  end

  // A leader that needs a slot takes the free slot of its rank among the
  // leaders that need one
  logic      [MISS_N-1:0] fresh;
  walk_idx_t [MISS_N-1:0] fresh_slot;

  always_comb begin
    rank_t rank;
    rank = '0;
    for (int port = 0; port < MISS_N; port++) begin
      fresh[port]      = need[port] && free_left[rank];
      fresh_slot[port] = free_slot[rank];
      rank             = rank + rank_t'(need[port]);
    end
  end

  always_comb begin
    alloc     = '0;
    alloc_key = key_q;
    for (int port = 0; port < MISS_N; port++) begin
      if (fresh[port]) begin
        alloc[fresh_slot[port]]     = 1'b1;
        alloc_key[fresh_slot[port]] = '{vpn: tlb_walk_miss_i[port].vpn, asid: core_walk_asid_i};
      end
    end
  end

  // Grants
  walk_idx_t shared_slot;

  // An SQ entry can wait on one slot only, so a store that finds every slot
  // busy waits on the walk of another page. That walk is still installed,
  // but it broadcasts its translation as invalid, and every waiter looks up
  // again. Every slot is then busy or allocated, so the pick needs no other
  // state than the broadcast.
  assign shared_slot = first_slot(~broadcast);

  always_comb begin
    logic      group_fresh;
    walk_idx_t group_slot;
    taint = '0;
    for (int port = 0; port < MISS_N; port++) begin
      group_fresh = fresh[port];
      group_slot  = fresh_slot[port];
      for (int lower = MISS_N - 1; lower >= 0; lower--) begin
        if (same_page[port][lower]) begin
          group_fresh = fresh[lower];
          group_slot  = fresh_slot[lower];
        end
      end

      walk_tlb_miss_rsp_o[port] = '0;
      if (tlb_walk_miss_i[port].valid) begin
        if (|joins[port]) begin
          walk_tlb_miss_rsp_o[port].granted = 1'b1;
          walk_tlb_miss_rsp_o[port].slot    = first_slot(joins[port]);
        end else if (group_fresh) begin
          walk_tlb_miss_rsp_o[port].granted = 1'b1;
          walk_tlb_miss_rsp_o[port].slot    = group_slot;
        end else if (port >= STORE_FIRST) begin
          walk_tlb_miss_rsp_o[port].granted = 1'b1;
          walk_tlb_miss_rsp_o[port].slot    = shared_slot;
          taint                             = slot_onehot(shared_slot);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Walker request
  // --------------------------------------------------------------------------

  slot_vec_t pending;
  walk_idx_t rotate_pick;
  walk_idx_t req_slot;
  logic      req_accept;

  assign pending = busy_q & ~sent_q;

  always_comb begin
    walk_idx_t index;
    rotate_pick = next_q;
    for (int offset = WALK_N - 1; offset >= 0; offset--) begin
      index = next_q + walk_idx_t'(offset);
      if (pending[index]) rotate_pick = index;
    end
  end

  // The slot is locked while the walker is not ready, so the request holds
  assign req_slot             = lock_q ? lock_slot_q : rotate_pick;
  assign walk_ptw_req_valid_o = lock_q | (|pending);
  assign walk_ptw_req_o.slot  = req_slot;
  assign walk_ptw_req_o.vpn   = key_q[req_slot].vpn;
  assign walk_ptw_req_o.asid  = key_q[req_slot].asid;
  assign req_accept           = walk_ptw_req_valid_o & ptw_walk_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q      <= 1'b0;
      lock_slot_q <= '0;
      next_q      <= '0;
    end else begin
      lock_q <= walk_ptw_req_valid_o & ~ptw_walk_req_ready_i;
      if (walk_ptw_req_valid_o) begin
        lock_slot_q <= req_slot;
      end
      if (req_accept) begin
        next_q <= req_slot + walk_idx_t'(1);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Slot state
  // --------------------------------------------------------------------------

  slot_vec_t busy_d;

  assign busy_d = (busy_q & ~broadcast) | alloc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= '0;
      sent_q    <= '0;
      stale_q   <= '0;
      foreign_q <= '0;
    end else begin
      busy_q    <= busy_d;
      sent_q    <= busy_d & ((sent_q & ~alloc) | (req_accept ? slot_onehot(req_slot) : '0));
      stale_q   <= busy_d & ((stale_q & ~alloc) | {WALK_N{tlb_walk_sfence_i}});
      foreign_q <= busy_d & ((foreign_q & ~alloc) | taint);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < WALK_N; slot++) begin
      if (alloc[slot]) key_q[slot] <= alloc_key[slot];
    end
  end

  // --------------------------------------------------------------------------
  // Response
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_valid_q <= 1'b0;
    end else begin
      wake_valid_q <= ptw_walk_rsp_valid_i;
    end
  end

  // An SFENCE.VMA in the cycle a response arrives makes that response stale
  always_ff @(posedge clk_i) begin
    if (ptw_walk_rsp_valid_i) begin
      wake_rsp_q     <= ptw_walk_rsp_i;
      wake_key_q     <= key_q[ptw_walk_rsp_i.slot];
      wake_stale_q   <= stale_q[ptw_walk_rsp_i.slot] | tlb_walk_sfence_i;
      wake_foreign_q <= foreign_q[ptw_walk_rsp_i.slot] | taint[ptw_walk_rsp_i.slot];
    end
  end

  // --------------------------------------------------------------------------
  // Broadcast and install
  // --------------------------------------------------------------------------

  // An SFENCE.VMA in the broadcast cycle also cancels the install, because
  // the entry would be written after the fence has invalidated the array.
  logic current;

  assign current                 = ~wake_stale_q & ~tlb_walk_sfence_i;

  assign walk_wake_o.valid       = wake_valid_q;
  assign walk_wake_o.slot        = wake_rsp_q.slot;
  assign walk_wake_o.xlat.valid  = current & ~wake_foreign_q;
  assign walk_wake_o.xlat.result = wake_rsp_q.result;
  assign walk_wake_o.xlat.size   = wake_rsp_q.size;
  assign walk_wake_o.xlat.ppn    = wake_rsp_q.ppn;
  assign walk_wake_o.xlat.perm   = wake_rsp_q.perm;

  assign walk_tlb_install_o      = wake_valid_q & current & (wake_rsp_q.result == PTW_OK);
  assign walk_tlb_install_vpn_o  = wake_key_q.vpn;
  assign walk_tlb_install_asid_o = wake_key_q.asid;
  assign walk_tlb_install_size_o = wake_rsp_q.size;
  assign walk_tlb_install_ppn_o  = wake_rsp_q.ppn;
  assign walk_tlb_install_perm_o = wake_rsp_q.perm;

endmodule
