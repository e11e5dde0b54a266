// ----------------------------------------------------------------------------
// lgh_lq_wake.sv
// Load queue wake-up events
// ----------------------------------------------------------------------------

module lgh_lq_wake
  import lgh_pkg::*;
#(
    parameter int unsigned SP_N = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Event sources
    input sp_sq_wr_t   [SP_N-1:0] sp_lq_addr_sm_i,
    input logic        [SP_N-1:0] core_lq_std_valid_i,
    input st_data_t    [SP_N-1:0] core_lq_std_i,
    input tlb_wake_t              tlb_lq_wake_i,
    input mshr_event_t            up_lq_installed_u4_i,
    input mshr_event_t            mshr_lq_retire_i,
    input logic                   coh_lq_wb_retire_i,
    input up_sb_done_t            up_lq_drain_done_u4_i,
    input logic                   up_lq_scrub_done_u4_i,
    input logic                   sq_lq_ord_done_i,

    // Parked entries
    input logic  [LQ_N-1:0]      wait_i,
    input wake_e [LQ_N-1:0]      wake_i,
    input logic  [LQ_N-1:0][5:0] tag_i,

    // Registered writebacks
    input lp_lq_wb_t [LP_N-1:0] wb_i,

    // Wake-ups
    output logic  [LQ_N-1:0] event_wake_o,
    output logic  [LQ_N-1:0] event_fill_o,
    output logic  [LQ_N-1:0] event_walk_o,
    output logic  [LP_N-1:0] wb_woken_o,
    output logic  [LP_N-1:0] wb_fill_o,
    output xlat_t [LP_N-1:0] wb_xlat_o
);

  localparam int unsigned WAKE_TAG_W = 6;

  typedef logic [WAKE_TAG_W-1:0] wake_tag_t;

  // Events of this cycle that can wake a parked load, with one store data
  // and one store address event for each store pipe
  typedef struct packed {
    logic               walk;
    walk_idx_t          walk_slot;
    logic               fill;
    mshr_idx_t          fill_mshr;
    logic               mshr_free;
    logic [SP_N-1:0]    store_data;
    sq_pos_t [SP_N-1:0] store_data_sq;
    logic [SP_N-1:0]    store_addr;
    sq_pos_t [SP_N-1:0] store_addr_sq;
    logic               drain;
    logic               order;
    logic               scrub;
  } wake_events_t;

  function automatic logic store_hit(wake_tag_t tag, logic [SP_N-1:0] valid,
                                     sq_pos_t [SP_N-1:0] sq);
    logic hit;
    hit = 1'b0;
    for (int port = 0; port < SP_N; port++) begin
      hit = hit || (valid[port] && tag == wake_tag_t'(sq[port].idx));
    end
    return hit;
  endfunction

  function automatic logic wake_hit(wake_e wake, wake_tag_t tag, wake_events_t source);
    case (wake)
      WAKE_NEXT: return 1'b1;
      WAKE_WALK:
      return source.walk && (tag == WAKE_TAG_ANY || tag == wake_tag_t'(source.walk_slot));
      WAKE_FILL: return source.fill && (tag == wake_tag_t'(source.fill_mshr));
      WAKE_MSHR_FREE: return source.mshr_free;
      WAKE_STORE_DATA: return store_hit(tag, source.store_data, source.store_data_sq);
      WAKE_STORE_ADDR: return store_hit(tag, source.store_addr, source.store_addr_sq);
      WAKE_DRAIN: return source.drain;
      WAKE_SCRUB: return source.scrub;
      default: return source.order;
    endcase
  endfunction

  function automatic logic walk_match(wake_e wake, wake_tag_t tag, logic walk_valid,
                                      walk_idx_t slot);
    return wake == WAKE_WALK && walk_valid && tag == wake_tag_t'(slot);
  endfunction

  function automatic logic fill_hit(wake_e wake, wake_tag_t tag, logic fill_valid, mshr_idx_t mshr);
    return wake == WAKE_FILL && fill_valid && tag == wake_tag_t'(mshr);
  endfunction

  // --------------------------------------------------------------------------
  // Events of this cycle
  // --------------------------------------------------------------------------

  wake_events_t events;

  always_comb begin
    events.walk      = tlb_lq_wake_i.valid;
    events.walk_slot = tlb_lq_wake_i.slot;
    events.fill      = up_lq_installed_u4_i.valid;
    events.fill_mshr = up_lq_installed_u4_i.mshr;
    events.mshr_free = mshr_lq_retire_i.valid || coh_lq_wb_retire_i;
    for (int port = 0; port < SP_N; port++) begin
      events.store_data[port]    = core_lq_std_valid_i[port];
      events.store_data_sq[port] = core_lq_std_i[port].sq;
      events.store_addr[port]    = sp_lq_addr_sm_i[port].valid && !sp_lq_addr_sm_i[port].park;
      events.store_addr_sq[port] = sp_lq_addr_sm_i[port].sq;
    end
    events.drain = up_lq_drain_done_u4_i.valid;
    events.order = sq_lq_ord_done_i;
    events.scrub = up_lq_scrub_done_u4_i;
  end

  always_comb begin
    for (int entry = 0; entry < LQ_N; entry++) begin
      event_wake_o[entry] = wait_i[entry] && wake_hit(wake_i[entry], tag_i[entry], events);
      event_fill_o[entry] = wait_i[entry] &&
          fill_hit(wake_i[entry], tag_i[entry], events.fill, events.fill_mshr);
      event_walk_o[entry] = wait_i[entry] &&
          walk_match(wake_i[entry], tag_i[entry], events.walk, events.walk_slot);
    end
  end

  // --------------------------------------------------------------------------
  // Events before the park
  // --------------------------------------------------------------------------

  // A parking load also counts the untagged events of the three previous
  // cycles, because the SQ and SB choose its wake cause in LT or LM, two or
  // three cycles before the LQ writes the entry. Walker and fill tags can be
  // granted again at once, so their events are kept for the parking load
  // only from the LW cycle, where a walker slot granted in LM may already
  // answer. An MSHR granted in LW answers in the writeback cycle at the
  // earliest.
  wake_events_t [2:0] recent_q;
  wake_events_t       recent_next;
  logic               walk_last_q;
  walk_idx_t          walk_last_slot_q;
  xlat_t              walk_last_xlat_q;

  always_comb begin
    recent_next      = events;
    recent_next.walk = 1'b0;
    recent_next.fill = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_q <= '0;
    end else begin
      recent_q <= {recent_q[1:0], recent_next};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_last_q      <= 1'b0;
      walk_last_slot_q <= '0;
      walk_last_xlat_q <= '0;
    end else begin
      walk_last_q <= tlb_lq_wake_i.valid;
      if (tlb_lq_wake_i.valid) begin
        walk_last_slot_q <= tlb_lq_wake_i.slot;
        walk_last_xlat_q <= tlb_lq_wake_i.xlat;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Parking loads
  // --------------------------------------------------------------------------

  wake_events_t walk_last;

  // A walker answer of the LW cycle is the parking load's own, so it wins
  // over one of the LE cycle for the same slot.
  always_comb begin
    walk_last           = '0;
    walk_last.walk      = walk_last_q;
    walk_last.walk_slot = walk_last_slot_q;
  end

  always_comb begin
    for (int pipe = 0; pipe < LP_N; pipe++) begin
      logic walk_now;
      logic walk_before;
      wb_woken_o[pipe] = wake_hit(wb_i[pipe].wake, wb_i[pipe].wake_tag, events) ||
          wake_hit(wb_i[pipe].wake, wb_i[pipe].wake_tag, walk_last) ||
          wake_hit(wb_i[pipe].wake, wb_i[pipe].wake_tag, recent_q[0]) ||
          wake_hit(wb_i[pipe].wake, wb_i[pipe].wake_tag, recent_q[1]) ||
          wake_hit(wb_i[pipe].wake, wb_i[pipe].wake_tag, recent_q[2]);
      wb_fill_o[pipe] =
          fill_hit(wb_i[pipe].wake, wb_i[pipe].wake_tag, events.fill, events.fill_mshr);
      walk_now = walk_match(wb_i[pipe].wake, wb_i[pipe].wake_tag, events.walk, events.walk_slot);
      walk_before = walk_match(wb_i[pipe].wake, wb_i[pipe].wake_tag, walk_last_q, walk_last_slot_q);
      wb_xlat_o[pipe] = walk_before ? walk_last_xlat_q : walk_now ? tlb_lq_wake_i.xlat :
          wb_i[pipe].xlat;
    end
  end

  // Only the wake cause, tag and translation of a writeback are read here,
  // and only the positions of the store events
  /* verilator lint_off UNUSEDSIGNAL */
  logic            unused_inputs;
  logic [SP_N-1:0] unused_data;

  for (genvar port = 0; port < SP_N; port++) begin : g_unused
    assign unused_data[port] = ^core_lq_std_i[port].data;
  end

  assign unused_inputs = ^{
          wb_i,
          unused_data,
          mshr_lq_retire_i,
          up_lq_installed_u4_i,
          up_lq_drain_done_u4_i.idx,
          sp_lq_addr_sm_i
      };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
