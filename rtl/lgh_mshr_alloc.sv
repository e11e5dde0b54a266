// ----------------------------------------------------------------------------
// lgh_mshr_alloc.sv
// MSHR search, merge and allocation decisions
// ----------------------------------------------------------------------------

module lgh_mshr_alloc
  import lgh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Entry summary
    input logic       [MSHR_N-1:0] entry_busy_i,
    input logic       [MSHR_N-1:0] entry_retire_i,
    input line_addr_t [MSHR_N-1:0] entry_line_i,
    input logic       [MSHR_N-1:0] entry_merge_open_i,
    input logic       [MSHR_N-1:0] entry_merge_room_i,
    input logic       [MSHR_N-1:0] entry_merge_pair_i,
    input logic       [MSHR_N-1:0] entry_takeover_open_i,
    input logic       [MSHR_N-1:0] entry_barred_i,
    input logic                    install_u1_valid_i,
    input set_idx_t                install_u1_set_i,

    // Requesters
    input  lp_mshr_req_t [LP_N-1:0] lp_mshr_req_lw_i,
    output mshr_lp_rsp_t [LP_N-1:0] mshr_lp_rsp_lw_o,
    input  logic                    sb_mshr_req_valid_i,
    input  sb_mshr_req_t            sb_mshr_req_i,
    output logic                    mshr_sb_req_ready_o,
    output logic                    mshr_sb_retry_o,
    input  logic                    amo_mshr_req_valid_i,
    input  sb_mshr_req_t            amo_mshr_req_i,
    output logic                    mshr_amo_req_ready_o,
    input  logic                    sb_mshr_head_valid_i,
    input  line_addr_t              sb_mshr_head_line_i,
    input  amo_hold_t               amo_mshr_hold_i,
    input  wb_lines_t               coh_mshr_wb_lines_i,
    input  pf_mshr_req_t            up_mshr_pf_req_u2_i,
    output logic                    mshr_up_pf_ready_o,

    // Entry updates, as one-hot picks and load pipe indices
    output logic      [  LP_N-1:0]             lp_alloc_o,
    output logic      [  LP_N-1:0]             lp_merge_o,
    output mshr_idx_t [  LP_N-1:0]             lp_index_o,
    output logic      [  LP_N-1:0][MSHR_N-1:0] lp_pick_o,
    output logic                               amo_alloc_o,
    output logic                               amo_takeover_o,
    output logic      [MSHR_N-1:0]             amo_pick_o,
    output logic                               sb_alloc_o,
    output logic                               sb_takeover_o,
    output logic      [MSHR_N-1:0]             sb_pick_o,
    output logic                               pf_alloc_o,
    output logic      [MSHR_N-1:0]             pf_pick_o,

    // Entries matching the atomic and SB lines
    output logic [MSHR_N-1:0] amo_hits_o,
    output logic [MSHR_N-1:0] sb_hits_o
);

  localparam int unsigned COUNT_W = MSHR_IDX_W + 2;

  // Barred lines in one set, beyond which an Upgrade or GetM is refused
  localparam int unsigned BARRED_LIMIT = WAYS - 2;

  typedef logic [MSHR_N-1:0] entry_vec_t;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------

  function automatic entry_vec_t first_one(entry_vec_t vec);
    entry_vec_t pick;
    pick = '0;
    for (int entry = MSHR_N - 1; entry >= 0; entry--) begin
      if (vec[entry]) pick = entry_vec_t'(1) << entry;
    end
    return pick;
  endfunction

  function automatic entry_vec_t last_one(entry_vec_t vec);
    entry_vec_t pick;
    pick = '0;
    for (int entry = 0; entry < MSHR_N; entry++) begin
      if (vec[entry]) pick = entry_vec_t'(1) << entry;
    end
    return pick;
  endfunction

  // OR of the indices, exact for a one-hot or empty vector
  function automatic mshr_idx_t encode(entry_vec_t onehot);
    mshr_idx_t index;
    index = '0;
    for (int entry = 0; entry < MSHR_N; entry++) begin
      if (onehot[entry]) index = index | mshr_idx_t'(entry);
    end
    return index;
  endfunction

  function automatic entry_vec_t line_hits(line_addr_t line, entry_vec_t busy,
                                           line_addr_t [MSHR_N-1:0] lines);
    entry_vec_t hits;
    for (int entry = 0; entry < MSHR_N; entry++) begin
      hits[entry] = busy[entry] && (lines[entry] == line);
    end
    return hits;
  endfunction

  function automatic logic wb_hit(line_addr_t line, wb_lines_t wb);
    logic hit;
    hit = 1'b0;
    for (int entry = 0; entry < WB_N; entry++) begin
      if (wb.valid[entry] && (wb.line[entry] == line)) hit = 1'b1;
    end
    return hit;
  endfunction

  // Barred entries, SB head and held line in the set of a request
  function automatic logic [COUNT_W-1:0] set_load(
      set_idx_t set, entry_vec_t barred, line_addr_t [MSHR_N-1:0] lines, logic head_valid,
      set_idx_t head_set, logic hold_valid, set_idx_t hold_set);
    logic [MSHR_N+1:0] in_set;
    for (int entry = 0; entry < MSHR_N; entry++) begin
      in_set[entry] = barred[entry] && (lines[entry][SET_W-1:0] == set);
    end
    in_set[MSHR_N]   = head_valid && (head_set == set);
    in_set[MSHR_N+1] = hold_valid && (hold_set == set);
    return COUNT_W'($countones(in_set));
  endfunction

  // --------------------------------------------------------------------------
  // Free entries
  // --------------------------------------------------------------------------

  entry_vec_t taken;
  entry_vec_t candidates;
  entry_vec_t cand_first;
  entry_vec_t cand_last;
  entry_vec_t cand_middle;
  entry_vec_t free_q;
  entry_vec_t free_first_q;
  entry_vec_t free_last_q;
  entry_vec_t free_middle_q;
  mshr_idx_t  free_first_idx_q;
  mshr_idx_t  free_last_idx_q;
  logic       free_any_q;
  logic       free_two_q;
  logic       free_three_q;
  logic       store_alloc;
  entry_vec_t store_pick;

  // The entries offered in the next cycle are chosen at the end of this one
  // from the entries left free by this cycle's allocations, with the entry
  // that retires now added, so every answer starts at a flop and the counts
  // are exact. Pipe 0 takes the lowest entry and pipe 1 the highest. The
  // store side takes the middle one, or with two free the one that pipe 1
  // does not take.
  assign store_alloc = amo_alloc_o || sb_alloc_o || pf_alloc_o;
  assign store_pick = free_three_q ? free_middle_q : lp_alloc_o[1] ? free_first_q : free_last_q;

  assign taken = (lp_alloc_o[0] ? free_first_q : '0) | (lp_alloc_o[1] ? free_last_q : '0) |
      (store_alloc ? store_pick : '0);

  assign candidates = (~entry_busy_i & ~taken) | entry_retire_i;
  assign cand_first = first_one(candidates);
  assign cand_last = last_one(candidates);
  assign cand_middle = first_one(candidates & ~cand_first & ~cand_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q           <= '1;
      free_first_q     <= entry_vec_t'(1);
      free_last_q      <= entry_vec_t'(1) << (MSHR_N - 1);
      free_middle_q    <= entry_vec_t'(2);
      free_first_idx_q <= '0;
      free_last_idx_q  <= mshr_idx_t'(MSHR_N - 1);
      free_any_q       <= 1'b1;
      free_two_q       <= 1'b1;
      free_three_q     <= 1'b1;
    end else begin
      free_q           <= candidates;
      free_first_q     <= cand_first;
      free_last_q      <= cand_last;
      free_middle_q    <= cand_middle;
      free_first_idx_q <= encode(cand_first);
      free_last_idx_q  <= encode(cand_last);
      free_any_q       <= |candidates;
      free_two_q       <= |(candidates & ~cand_first);
      free_three_q     <= |cand_middle;
    end
  end

  // A prefetch, a probe or a request that is not the head's needs
  // PF_MSHR_FREE free entries
  logic reserve_room;

  assign reserve_room = $countones(free_q) >= PF_MSHR_FREE;

  // --------------------------------------------------------------------------
  // Load pipes
  // --------------------------------------------------------------------------

  entry_vec_t [LP_N-1:0] lp_hits;
  logic       [LP_N-1:0] lp_found;
  logic       [LP_N-1:0] lp_wb;
  logic                  lp_same_line;
  logic       [LP_N-1:0] lp_open;
  logic                  lp_first_alloc;

  always_comb begin
    for (int pipe = 0; pipe < LP_N; pipe++) begin
      lp_hits[pipe]  = line_hits(lp_mshr_req_lw_i[pipe].line, entry_busy_i, entry_line_i);
      lp_found[pipe] = |lp_hits[pipe];
      lp_wb[pipe]    = wb_hit(lp_mshr_req_lw_i[pipe].line, coh_mshr_wb_lines_i);
      lp_open[pipe]  = |(lp_hits[pipe] & entry_merge_open_i);
    end
    lp_same_line = lp_mshr_req_lw_i[0].valid &&
        (lp_mshr_req_lw_i[0].line == lp_mshr_req_lw_i[1].line);
  end

  // Pipe 0
  always_comb begin
    lp_merge_o[0] = lp_mshr_req_lw_i[0].valid && !lp_wb[0] && lp_found[0] &&
        (|(lp_hits[0] & entry_merge_open_i & entry_merge_room_i));
    lp_first_alloc = lp_mshr_req_lw_i[0].valid && !lp_wb[0] && !lp_found[0] && free_two_q;
    lp_alloc_o[0] = lp_first_alloc;
    lp_pick_o[0] = lp_found[0] ? lp_hits[0] : free_first_q;
    lp_index_o[0] = lp_found[0] ? encode(lp_hits[0]) : free_first_idx_q;
  end

  // On pipe 0's line both pipes see the same entries and writeback lines, so
  // pipe 1 merges into what pipe 0 allocates and, when both merge, asks for
  // room for two. On another line pipe 1 takes the highest free entry, and
  // with two free only when pipe 0 takes none.
  always_comb begin
    lp_merge_o[1] = 1'b0;
    lp_alloc_o[1] = 1'b0;
    lp_pick_o[1]  = free_first_q;
    lp_index_o[1] = free_first_idx_q;
    if (lp_mshr_req_lw_i[1].valid && !lp_wb[1]) begin
      if (lp_found[1]) begin
        lp_pick_o[1]  = lp_hits[1];
        lp_index_o[1] = encode(lp_hits[1]);
        if (lp_same_line) begin
          lp_merge_o[1] = |(lp_hits[1] & entry_merge_open_i & entry_merge_pair_i);
        end else begin
          lp_merge_o[1] = |(lp_hits[1] & entry_merge_open_i & entry_merge_room_i);
        end
      end else if (lp_same_line) begin
        lp_merge_o[1] = free_two_q;
      end else begin
        lp_alloc_o[1] = free_three_q || (free_two_q && !lp_first_alloc);
        lp_pick_o[1]  = free_last_q;
        lp_index_o[1] = free_last_idx_q;
      end
    end
  end

  // A capacity refusal sets full. A refusal for a busy line does not.
  always_comb begin
    for (int pipe = 0; pipe < LP_N; pipe++) begin
      mshr_lp_rsp_lw_o[pipe].accepted = lp_alloc_o[pipe] || lp_merge_o[pipe];
      mshr_lp_rsp_lw_o[pipe].mshr = lp_index_o[pipe];
      mshr_lp_rsp_lw_o[pipe].full     = lp_mshr_req_lw_i[pipe].valid && !lp_wb[pipe] &&
          !mshr_lp_rsp_lw_o[pipe].accepted && (!lp_found[pipe] || lp_open[pipe]);
    end
  end

  // --------------------------------------------------------------------------
  // Atomics and store buffer
  // --------------------------------------------------------------------------

  // One of them opens or takes over an entry per cycle, the atomic first. A
  // head request finds an entry whenever one is free, because loads leave
  // the last one and a prefetch waits for PF_MSHR_FREE free ones.
  entry_vec_t               amo_hits;
  logic                     amo_found;
  logic                     amo_wb;
  logic                     amo_lp_line;
  logic                     amo_u1_set;
  logic       [COUNT_W-1:0] amo_load;
  logic                     amo_room;

  entry_vec_t               sb_hits;
  logic                     sb_found;
  logic                     sb_wb;
  logic                     sb_lp_line;
  logic                     sb_u1_set;
  logic       [COUNT_W-1:0] sb_load;
  logic                     sb_room;

  // A line that a load pipe asks for in this cycle is busy for the others.
  // The request alone decides, so no store-side answer waits for the load
  // pipes' answers.
  always_comb begin
    amo_lp_line = 1'b0;
    sb_lp_line  = 1'b0;
    for (int pipe = 0; pipe < LP_N; pipe++) begin
      if (lp_mshr_req_lw_i[pipe].valid && (lp_mshr_req_lw_i[pipe].line == amo_mshr_req_i.line)) begin
        amo_lp_line = 1'b1;
      end
      if (lp_mshr_req_lw_i[pipe].valid && (lp_mshr_req_lw_i[pipe].line == sb_mshr_req_i.line)) begin
        sb_lp_line = 1'b1;
      end
    end
  end

  // An install in U1 chooses its victim from this cycle's barred list, which
  // does not yet hold a new entry, so no entry is opened in that set.
  assign amo_u1_set = install_u1_valid_i && (amo_mshr_req_i.line[SET_W-1:0] == install_u1_set_i);
  assign sb_u1_set  = install_u1_valid_i && (sb_mshr_req_i.line[SET_W-1:0] == install_u1_set_i);

  // Atomics
  always_comb begin
    amo_hits = line_hits(amo_mshr_req_i.line, entry_busy_i, entry_line_i);
    amo_found = |amo_hits;
    amo_wb = wb_hit(amo_mshr_req_i.line, coh_mshr_wb_lines_i);
    amo_load = set_load(
      amo_mshr_req_i.line[SET_W-1:0],
      entry_barred_i,
      entry_line_i,
      sb_mshr_head_valid_i,
      sb_mshr_head_line_i[SET_W-1:0],
      amo_mshr_hold_i.valid,
      amo_mshr_hold_i.line[SET_W-1:0]
    );
    amo_room = amo_mshr_req_i.head ? free_any_q : reserve_room;

    amo_takeover_o = amo_mshr_req_valid_i && !amo_wb && amo_found && amo_mshr_req_i.head &&
        (|(amo_hits & entry_takeover_open_i));
    amo_alloc_o = amo_mshr_req_valid_i && !amo_wb && !amo_found && !amo_lp_line && !amo_u1_set &&
        amo_room && (amo_load < COUNT_W'(BARRED_LIMIT));
    amo_pick_o = amo_found ? amo_hits : store_pick;
    mshr_amo_req_ready_o = amo_alloc_o || amo_takeover_o;
  end

  // Store buffer
  always_comb begin
    sb_hits = line_hits(sb_mshr_req_i.line, entry_busy_i, entry_line_i);
    sb_found = |sb_hits;
    sb_wb = wb_hit(sb_mshr_req_i.line, coh_mshr_wb_lines_i);
    sb_load = set_load(
      sb_mshr_req_i.line[SET_W-1:0],
      entry_barred_i,
      entry_line_i,
      sb_mshr_head_valid_i,
      sb_mshr_head_line_i[SET_W-1:0],
      amo_mshr_hold_i.valid,
      amo_mshr_hold_i.line[SET_W-1:0]
    );
    sb_room = sb_mshr_req_i.head ? free_any_q : reserve_room;

    sb_takeover_o = sb_mshr_req_valid_i && !amo_mshr_req_valid_i && !sb_wb && sb_found &&
        sb_mshr_req_i.head && (|(sb_hits & entry_takeover_open_i));
    sb_alloc_o = sb_mshr_req_valid_i && !amo_mshr_req_valid_i && !sb_wb && !sb_found &&
        !sb_lp_line && !sb_u1_set && sb_room && (sb_load < COUNT_W'(BARRED_LIMIT));
    sb_pick_o = sb_found ? sb_hits : store_pick;
    mshr_sb_req_ready_o = sb_alloc_o || sb_takeover_o;
  end

  assign amo_hits_o = amo_hits;
  assign sb_hits_o  = sb_hits;

  // A head request refused for a cause of its own cycle alone, while an
  // entry is free, is told to ask again. Any other refusal waits for the
  // retirement of an MSHR or a writeback entry.
  logic sb_retry;
  logic sb_retry_q;

  assign sb_retry = sb_mshr_req_valid_i && sb_mshr_req_i.head && free_any_q && !sb_wb &&
      !sb_found && (sb_load < COUNT_W'(BARRED_LIMIT)) &&
      (amo_mshr_req_valid_i || sb_lp_line || sb_u1_set);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sb_retry_q <= 1'b0;
    end else begin
      sb_retry_q <= sb_retry;
    end
  end

  assign mshr_sb_retry_o = sb_retry_q;

  // --------------------------------------------------------------------------
  // Prefetches and probes
  // --------------------------------------------------------------------------

  // Taken only when no atomic or SB request is presented, so the store-side
  // entry is free for them. A GetS bars nothing and skips the way limit.
  entry_vec_t               pf_hits;
  logic                     pf_wb;
  logic                     pf_lp_line;
  logic                     pf_u1_set;
  logic       [COUNT_W-1:0] pf_load;
  logic                     pf_way_room;

  always_comb begin
    pf_hits = line_hits(up_mshr_pf_req_u2_i.line, entry_busy_i, entry_line_i);
    pf_wb = wb_hit(up_mshr_pf_req_u2_i.line, coh_mshr_wb_lines_i);
    pf_lp_line = 1'b0;
    for (int pipe = 0; pipe < LP_N; pipe++) begin
      if (lp_mshr_req_lw_i[pipe].valid &&
          (lp_mshr_req_lw_i[pipe].line == up_mshr_pf_req_u2_i.line)) begin
        pf_lp_line = 1'b1;
      end
    end
    pf_u1_set = install_u1_valid_i && (up_mshr_pf_req_u2_i.line[SET_W-1:0] == install_u1_set_i);
    pf_load = set_load(
      up_mshr_pf_req_u2_i.line[SET_W-1:0],
      entry_barred_i,
      entry_line_i,
      sb_mshr_head_valid_i,
      sb_mshr_head_line_i[SET_W-1:0],
      amo_mshr_hold_i.valid,
      amo_mshr_hold_i.line[SET_W-1:0]
    );
    pf_way_room = (up_mshr_pf_req_u2_i.msg == REQ_GETS) || (pf_load < COUNT_W'(BARRED_LIMIT));

    pf_alloc_o = up_mshr_pf_req_u2_i.valid && up_mshr_pf_req_u2_i.ask &&
        !amo_mshr_req_valid_i && !sb_mshr_req_valid_i && !pf_wb && !(|pf_hits) &&
        !pf_lp_line && !pf_u1_set && reserve_room && pf_way_room;
    pf_pick_o = store_pick;
    mshr_up_pf_ready_o = pf_alloc_o;
  end

  // Only the set of the head and held lines counts, and the entry records
  // the Upgrade flag and the µtags itself
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{
          sb_mshr_req_i.upgrade,
          sb_mshr_req_i.utag,
          amo_mshr_req_i.upgrade,
          amo_mshr_req_i.utag,
          sb_mshr_head_line_i[LINE_W-1:SET_W],
          amo_mshr_hold_i.line[LINE_W-1:SET_W],
          amo_mshr_hold_i.lr,
          up_mshr_pf_req_u2_i.probe,
          up_mshr_pf_req_u2_i.utag
      };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
