// ----------------------------------------------------------------------------
// lgh_sb.sv
// Committed store buffer with in-order drain
// ----------------------------------------------------------------------------

module lgh_sb
  import lgh_pkg::*;
#(
    parameter int unsigned SP_N = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Senior stores from the SQ
    input  logic   sq_sb_valid_i,
    input  sq_sb_t sq_sb_i,
    output logic   sb_sq_ready_o,
    output logic   sb_sq_empty_o,

    // Forwarding search
    input  lp_fwd_lt_t [LP_N-1:0] lp_sb_fwd_lt_i,
    input  lp_fwd_lm_t [LP_N-1:0] lp_sb_fwd_lm_i,
    output fwd_rsp_t   [LP_N-1:0] sb_lp_fwd_lm_o,

    // Drain through the update pipe
    output logic        sb_up_drain_valid_o,
    output sb_drain_t   sb_up_drain_o,
    input  logic        up_sb_drain_ready_i,
    input  up_sb_fail_t up_sb_fail_u2_i,
    input  up_sb_done_t up_sb_done_u4_i,
    output logic        sb_up_head_valid_o,
    output sb_drain_t   sb_up_head_o,

    // Ownership requests
    output logic         sb_mshr_req_valid_o,
    output sb_mshr_req_t sb_mshr_req_o,
    input  logic         mshr_sb_req_ready_i,
    input  logic         mshr_sb_retire_valid_i,

    // Ownership probes
    output logic    sb_up_probe_valid_o,
    output pf_req_t sb_up_probe_o,
    input  logic    up_sb_probe_ready_i
);

  localparam int unsigned PTR_W = SB_IDX_W + 1;
  localparam int unsigned VLINE_W = VA_W - LINE_OFF_W;
  localparam int unsigned WORDS = LINE_BYTES / WORD_BYTES;
  localparam int unsigned WORD_SEL_W = LINE_OFF_W - WORD_OFF_W;
  localparam int unsigned LINE_LO = LINE_OFF_W - WORD_OFF_W;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [VLINE_W-1:0] vline_t;
  typedef logic [WORD_SEL_W-1:0] word_sel_t;
  typedef logic [SB_N-1:0] sb_vec_t;

  typedef enum logic [1:0] {
    OWN_IDLE  = 2'd0,
    OWN_REQ   = 2'd1,
    OWN_RETRY = 2'd2,
    OWN_WAIT  = 2'd3
  } own_state_e;

  // Youngest candidate below the tail, else the youngest after the wrap
  function automatic sb_vec_t youngest(sb_vec_t candidates, sb_idx_t tail);
    sb_idx_t below_idx;
    sb_idx_t any_idx;
    logic    below_found;
    sb_idx_t pick;
    sb_vec_t result;
    below_idx   = '0;
    any_idx     = '0;
    below_found = 1'b0;
    for (int entry = 0; entry < SB_N; entry++) begin
      if (candidates[entry] && sb_idx_t'(entry) < tail) begin
        below_idx   = sb_idx_t'(entry);
        below_found = 1'b1;
      end
      if (candidates[entry]) any_idx = sb_idx_t'(entry);
    end
    pick   = below_found ? below_idx : any_idx;
    result = '0;
    if (|candidates) result[pick] = 1'b1;
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  // Entries from retire to head are written and wait out their visibility
  // cycle, head to send are in the update pipe, send to tail wait to drain.
  ptr_t                  retire_q;
  ptr_t                  head_q;
  ptr_t                  send_q;
  ptr_t                  tail_q;
  own_state_e            own_state_q;
  logic                  upgrade_q;
  logic                  young_busy_q;

  sb_vec_t               sealed_q;
  sb_vec_t               sent_q;
  line_addr_t [SB_N-1:0] line_q;
  vline_t     [SB_N-1:0] vline_q;
  // µtag hash of the VA line, folded at allocation so that the ownership
  // request and the probes read it like the line
  utag_hash_t [SB_N-1:0] hash_q;
  line_mask_t [SB_N-1:0] mask_q;
  line_data_t [SB_N-1:0] data_q;

  sb_idx_t               retire_idx;
  sb_idx_t               head_idx;
  sb_idx_t               send_idx;
  sb_idx_t               tail_idx;
  sb_idx_t               young_idx;
  ptr_t                  used;
  sb_vec_t               live;
  sb_vec_t               pending;

  assign retire_idx = retire_q[SB_IDX_W-1:0];
  assign head_idx   = head_q[SB_IDX_W-1:0];
  assign send_idx   = send_q[SB_IDX_W-1:0];
  assign tail_idx   = tail_q[SB_IDX_W-1:0];
  assign young_idx  = tail_idx - sb_idx_t'(1);
  assign used       = tail_q - retire_q;

  sb_idx_t [SB_N-1:0] retire_offset;
  sb_idx_t [SB_N-1:0] head_offset;

  always_comb begin
    for (int entry = 0; entry < SB_N; entry++) begin
      retire_offset[entry] = sb_idx_t'(entry) - retire_idx;
      head_offset[entry]   = sb_idx_t'(entry) - head_idx;
      live[entry]          = {1'b0, retire_offset[entry]} < used;
      pending[entry]       = {1'b0, head_offset[entry]} < tail_q - head_q;
    end
  end

  // --------------------------------------------------------------------------
  // Intake
  // --------------------------------------------------------------------------

  line_addr_t in_line;
  word_sel_t  in_word;
  logic       in_pair;
  word_sel_t  pair_word;
  logic       drain_valid;
  logic       merge_possible;
  logic       accept;
  logic       merge;
  logic       alloc;
  line_mask_t in_mask;
  line_data_t in_data;

  assign in_line = sq_sb_i.pa[WORD_ADDR_W-1:LINE_LO];
  assign in_word = sq_sb_i.pa[WORD_SEL_W-1:0];
  assign in_pair = SP_N > 1 && sq_sb_i.pair;
  assign pair_word = sq_sb_i.pair_pa[WORD_SEL_W-1:0];

  // A store or pair joins the youngest entry only while that entry is not
  // being presented for drain, because the drain carries the data of this
  // cycle. Both decisions come from registered state alone, so the drain
  // ready of the update pipe cannot reach the intake.
  assign merge_possible = used != '0 && line_q[young_idx] == in_line && !sealed_q[young_idx] &&
      !(drain_valid && send_idx == young_idx);
  assign sb_sq_ready_o = merge_possible || used < ptr_t'(SB_N);
  assign accept = sq_sb_valid_i && sb_sq_ready_o;
  assign merge = accept && merge_possible;
  assign alloc = accept && !merge_possible;
  assign sb_sq_empty_o = used == '0;

  // Two words of one line, the younger store taking the bytes both write
  always_comb begin
    in_mask = '0;
    in_data = '0;
    for (int word = 0; word < WORDS; word++) begin
      if (in_word == word_sel_t'(word)) begin
        in_mask[word*WORD_BYTES+:WORD_BYTES] = sq_sb_i.mask;
        in_data[word*XLEN+:XLEN]             = sq_sb_i.data;
      end
      for (int word_byte = 0; word_byte < WORD_BYTES; word_byte++) begin
        if (in_pair && pair_word == word_sel_t'(word) && sq_sb_i.pair_mask[word_byte]) begin
          in_mask[word*WORD_BYTES+word_byte] = 1'b1;
          in_data[(word*WORD_BYTES+word_byte)*8+:8] = sq_sb_i.pair_data[word_byte*8+:8];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Drain
  // --------------------------------------------------------------------------

  logic    drain_take;
  logic    fail_live;
  sb_idx_t fail_offset;
  ptr_t    fail_pos;
  logic    done_live;
  logic    head_serve;

  // The youngest entry is held back for one cycle after a store is written
  // into it, so stores to one line arriving back to back coalesce.
  assign drain_valid = own_state_q == OWN_IDLE && send_q != tail_q &&
      !(young_busy_q && send_idx == young_idx);
  assign drain_take = drain_valid && up_sb_drain_ready_i;

  assign sb_up_drain_valid_o = drain_valid;
  assign sb_up_drain_o.idx = send_idx;
  assign sb_up_drain_o.line = line_q[send_idx];
  assign sb_up_drain_o.mask = mask_q[send_idx];
  assign sb_up_drain_o.data = data_q[send_idx];

  assign sb_up_head_valid_o = head_q != tail_q;
  assign sb_up_head_o.idx = head_idx;
  assign sb_up_head_o.line = line_q[head_idx];
  assign sb_up_head_o.mask = mask_q[head_idx];
  assign sb_up_head_o.data = data_q[head_idx];

  // Outcomes of drains the update pipe cancelled never arrive, and any other
  // outcome for an entry not in flight is dropped.
  assign fail_live = up_sb_fail_u2_i.valid && sent_q[up_sb_fail_u2_i.idx];
  assign fail_offset = up_sb_fail_u2_i.idx - head_idx;
  assign fail_pos = head_q + {1'b0, fail_offset};
  assign done_live = up_sb_done_u4_i.valid && up_sb_done_u4_i.idx == head_idx && head_q != tail_q;
  assign head_serve = done_live && send_q == head_q;

  // --------------------------------------------------------------------------
  // Ownership requests
  // --------------------------------------------------------------------------

  logic own_request;

  // Only the head asks for ownership. A request for a younger entry could
  // name a line already held in M or E, because the store buffer does not see
  // the array state.
  assign own_request = own_state_q == OWN_REQ && send_q == head_q;

  assign sb_mshr_req_valid_o   = own_request;
  assign sb_mshr_req_o.line    = line_q[head_idx];
  assign sb_mshr_req_o.upgrade = upgrade_q;
  assign sb_mshr_req_o.head    = 1'b1;
  assign sb_mshr_req_o.utag    = '{valid: 1'b1, hash: hash_q[head_idx]};

  // --------------------------------------------------------------------------
  // Ownership probes
  // --------------------------------------------------------------------------

  sb_vec_t probed_q;
  logic    probe_found;
  sb_idx_t probe_idx;
  sb_idx_t probe_entry;
  logic    probe_take;

  // Oldest unprobed entry among those that follow the head
  always_comb begin
    probe_found = 1'b0;
    probe_idx   = '0;
    for (int offset = SB_PROBE_N; offset >= 1; offset--) begin
      probe_entry = head_idx + sb_idx_t'(offset);
      if (pending[probe_entry] && !probed_q[probe_entry]) begin
        probe_found = 1'b1;
        probe_idx   = probe_entry;
      end
    end
  end

  assign sb_up_probe_valid_o = own_state_q != OWN_IDLE && probe_found;
  assign sb_up_probe_o       = '{
          line: line_q[probe_idx],
          write: 1'b1,
          utag: '{valid: 1'b1, hash: hash_q[probe_idx]}
      };
  assign probe_take          = sb_up_probe_valid_o && up_sb_probe_ready_i;

  // Every entry may probe again once the head advances
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probed_q <= '0;
    end else if (done_live) begin
      probed_q <= '0;
    end else begin
      for (int entry = 0; entry < SB_N; entry++) begin
        if (alloc && tail_idx == sb_idx_t'(entry)) begin
          probed_q[entry] <= 1'b0;
        end else if (probe_take && probe_idx == sb_idx_t'(entry)) begin
          probed_q[entry] <= 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Pointers and ownership state
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_q     <= '0;
      head_q       <= '0;
      send_q       <= '0;
      tail_q       <= '0;
      own_state_q  <= OWN_IDLE;
      upgrade_q    <= 1'b0;
      young_busy_q <= 1'b0;
    end else begin
      young_busy_q <= accept;

      if (alloc) tail_q <= tail_q + ptr_t'(1);

      if (retire_q != head_q) retire_q <= retire_q + ptr_t'(1);

      if (done_live) head_q <= head_q + ptr_t'(1);

      if (fail_live) begin
        send_q <= fail_pos;
      end else if (head_serve || drain_take) begin
        send_q <= send_q + ptr_t'(1);
      end

      unique case (own_state_q)
        OWN_IDLE: begin
          if (fail_live) begin
            own_state_q <= OWN_REQ;
            upgrade_q   <= up_sb_fail_u2_i.shared;
          end
        end
        OWN_REQ: begin
          if (head_serve) own_state_q <= OWN_IDLE;
          else if (own_request && mshr_sb_req_ready_i) own_state_q <= OWN_WAIT;
          else if (own_request) own_state_q <= mshr_sb_retire_valid_i ? OWN_IDLE : OWN_RETRY;
        end

        // A refused head drains again after a retirement, because the entry
        // that blocked the request may have brought the line in.
        OWN_RETRY: begin
          if (head_serve || mshr_sb_retire_valid_i) own_state_q <= OWN_IDLE;
        end

        OWN_WAIT: begin
          if (head_serve) own_state_q <= OWN_IDLE;
        end
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Entry control
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sealed_q <= '0;
      sent_q   <= '0;
    end else begin
      for (int entry = 0; entry < SB_N; entry++) begin
        if (alloc && tail_idx == sb_idx_t'(entry)) begin
          sealed_q[entry] <= 1'b0;
          sent_q[entry]   <= 1'b0;
        end else begin
          if (drain_take && send_idx == sb_idx_t'(entry)) sealed_q[entry] <= 1'b1;

          if (fail_live && pending[entry] && head_offset[entry] >= fail_offset) begin
            sent_q[entry] <= 1'b0;
          end else if (done_live && head_idx == sb_idx_t'(entry)) begin
            sent_q[entry] <= 1'b0;
          end else if (drain_take && send_idx == sb_idx_t'(entry)) begin
            sent_q[entry] <= 1'b1;
          end

        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Entry payload
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < SB_N; entry++) begin
      if (alloc && tail_idx == sb_idx_t'(entry)) begin
        line_q[entry]  <= in_line;
        vline_q[entry] <= sq_sb_i.va[VA_W-WORD_OFF_W-1:LINE_LO];
        hash_q[entry]  <= utag_hash({sq_sb_i.va, WORD_OFF_W'(0)});
        mask_q[entry]  <= in_mask;
        data_q[entry]  <= in_data;
      end else if (merge && young_idx == sb_idx_t'(entry)) begin
        mask_q[entry] <= mask_q[entry] | in_mask;
        for (int line_byte = 0; line_byte < LINE_BYTES; line_byte++) begin
          if (in_mask[line_byte]) data_q[entry][line_byte*8+:8] <= in_data[line_byte*8+:8];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Forwarding search
  // --------------------------------------------------------------------------

  // LT selects per byte the youngest entry that matches on VA. LM confirms
  // the selection against the PA and replays the load on any difference.
  logic       [LP_N-1:0]                 lt_valid_q;
  word_sel_t  [LP_N-1:0]                 lt_word_q;
  byte_mask_t [LP_N-1:0]                 lt_hit_q;
  sb_vec_t    [LP_N-1:0]                 lt_overlap_q;
  sb_vec_t    [LP_N-1:0]                 lt_vmatch_q;
  sb_vec_t    [LP_N-1:0][WORD_BYTES-1:0] lt_select_q;

  sb_vec_t    [LP_N-1:0]                 lt_overlap;
  sb_vec_t    [LP_N-1:0]                 lt_vmatch;
  sb_vec_t    [LP_N-1:0][WORD_BYTES-1:0] lt_select;
  sb_vec_t    [LP_N-1:0][WORD_BYTES-1:0] lt_candidates;
  byte_mask_t [LP_N-1:0][      SB_N-1:0] lt_entry_bytes;

  always_comb begin
    for (int pipe = 0; pipe < LP_N; pipe++) begin
      for (int entry = 0; entry < SB_N; entry++) begin
        lt_entry_bytes[pipe][entry] =
            mask_q[entry][lp_sb_fwd_lt_i[pipe].va[WORD_SEL_W-1:0]*WORD_BYTES+:WORD_BYTES] &
            lp_sb_fwd_lt_i[pipe].mask;
        lt_overlap[pipe][entry] = live[entry] && |lt_entry_bytes[pipe][entry];
        lt_vmatch[pipe][entry] = live[entry] &&
            vline_q[entry] == lp_sb_fwd_lt_i[pipe].va[VA_W-WORD_OFF_W-1:LINE_LO];
      end
      for (int load_byte = 0; load_byte < WORD_BYTES; load_byte++) begin
        for (int entry = 0; entry < SB_N; entry++) begin
          lt_candidates[pipe][load_byte][entry] =
              lt_vmatch[pipe][entry] && lt_entry_bytes[pipe][entry][load_byte];
        end
        lt_select[pipe][load_byte] = youngest(lt_candidates[pipe][load_byte], tail_idx);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lt_valid_q <= '0;
    end else begin
      for (int pipe = 0; pipe < LP_N; pipe++) begin
        lt_valid_q[pipe] <= lp_sb_fwd_lt_i[pipe].valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int pipe = 0; pipe < LP_N; pipe++) begin
      if (lp_sb_fwd_lt_i[pipe].valid) begin
        lt_word_q[pipe]    <= lp_sb_fwd_lt_i[pipe].va[WORD_SEL_W-1:0];
        lt_overlap_q[pipe] <= lt_overlap[pipe];
        lt_vmatch_q[pipe]  <= lt_vmatch[pipe];
        lt_select_q[pipe]  <= lt_select[pipe];
        for (int load_byte = 0; load_byte < WORD_BYTES; load_byte++) begin
          lt_hit_q[pipe][load_byte] <= |lt_select[pipe][load_byte];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Forwarding confirm
  // --------------------------------------------------------------------------

  // LM reads the selected entries whether or not they are still live. A slot
  // freed after LT keeps its contents through LM, because it can be written
  // again no earlier than the end of the following cycle.
  sb_vec_t [LP_N-1:0]           lm_pmatch;
  xlen_t   [LP_N-1:0][SB_N-1:0] lm_entry_word;

  always_comb begin
    for (int pipe = 0; pipe < LP_N; pipe++) begin
      for (int entry = 0; entry < SB_N; entry++) begin
        lm_pmatch[pipe][entry] = line_q[entry] == lp_sb_fwd_lm_i[pipe].pa[WORD_ADDR_W-1:LINE_LO];
        lm_entry_word[pipe][entry] = data_q[entry][lt_word_q[pipe]*XLEN+:XLEN];
      end

      sb_lp_fwd_lm_o[pipe] = '0;
      if (lt_valid_q[pipe] && lp_sb_fwd_lm_i[pipe].valid) begin
        sb_lp_fwd_lm_o[pipe].mask = lt_hit_q[pipe];
        for (int load_byte = 0; load_byte < WORD_BYTES; load_byte++) begin
          for (int entry = 0; entry < SB_N; entry++) begin
            if (lt_select_q[pipe][load_byte][entry]) begin
              sb_lp_fwd_lm_o[pipe].data[load_byte*8+:8] =
                  sb_lp_fwd_lm_o[pipe].data[load_byte*8+:8] |
                  lm_entry_word[pipe][entry][load_byte*8+:8];
            end
          end
        end
        sb_lp_fwd_lm_o[pipe].replay = |(lt_overlap_q[pipe] & (lt_vmatch_q[pipe] ^ lm_pmatch[pipe]));
        sb_lp_fwd_lm_o[pipe].wake = WAKE_DRAIN;
      end
    end
  end

endmodule
