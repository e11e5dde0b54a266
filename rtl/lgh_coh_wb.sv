// ----------------------------------------------------------------------------
// lgh_coh_wb.sv
// Writeback buffer with Put and WbData sequencing
// ----------------------------------------------------------------------------

module lgh_coh_wb
  import lgh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Reservation in U0
    input  logic    reserve_take_i,
    output logic    free_valid_o,
    output wb_idx_t free_idx_o,

    // Update pipe
    input  wb_release_t up_coh_wb_release_u3_i,
    input  line_event_t up_coh_victim_u2_i,
    input  up_evict_t   up_coh_evict_u4_i,
    input  line_event_t up_coh_wb_lookup_u2_i,
    output wb_match_t   coh_up_wb_match_u3_o,
    input  logic        snoop_answer_valid_i,
    input  wb_idx_t     snoop_answer_wb_i,

    // Entry named by a snoop answer in U5
    output logic       snoop_owner_o,
    output logic       snoop_dirty_o,
    output logic       snoop_poison_o,
    output line_data_t snoop_data_o,

    // Requesters
    output wb_lines_t coh_wb_lines_o,
    output logic      coh_wb_retire_o,

    // Put request and PutAck
    output logic      put_valid_o,
    output home_req_t put_o,
    input  logic      put_taken_i,
    input  logic      put_ack_valid_i,
    input  wb_idx_t   put_ack_wb_i,

    // Writeback data
    input  logic       credit_i,
    output logic       beat_valid_o,
    output home_rspo_t beat_o,
    input  logic       beat_taken_i
);

  typedef enum logic [2:0] {
    WB_FREE     = 3'd0,
    WB_RESERVED = 3'd1,
    WB_VICTIM   = 3'd2,
    WB_MI_A     = 3'd3,
    WB_EI_A     = 3'd4,
    WB_SI_A     = 3'd5,
    WB_II_A     = 3'd6
  } wb_state_e;

  typedef struct packed {
    logic    valid;
    wb_idx_t wb;
  } wb_ref_t;

  // Entries
  wb_state_e                 state_q          [WB_N];
  line_addr_t                line_q           [WB_N];
  req_msg_e                  put_msg_q        [WB_N];
  logic       [    WB_N-1:0] put_sent_q;
  logic       [    WB_N-1:0] acked_q;
  logic       [    WB_N-1:0] data_left_q;
  logic       [    WB_N-1:0] poison_q;
  line_data_t                data_q           [WB_N];

  logic       [    WB_N-1:0] entry_free;
  logic       [    WB_N-1:0] entry_filled;
  logic       [    WB_N-1:0] lookup_hit;
  logic       [    WB_N-1:0] snoop_busy;
  logic       [    WB_N-1:0] retire;
  logic                      retire_q;
  logic                      victim_released;

  // Reservations travelling from U0 to U2, and snoop hits from U2 to U5
  wb_ref_t                   reserve_u1_q;
  wb_ref_t                   reserve_u2_q;
  logic                      victim_take;
  wb_ref_t                   lookup_match;
  wb_ref_t                   snoop_u3_q;
  wb_ref_t                   snoop_u4_q;
  wb_ref_t                   snoop_u5_q;

  // Put and data sequencing
  logic       [    WB_N-1:0] put_pending;
  wb_idx_t                   put_idx;
  logic       [    WB_N-1:0] data_pending;
  wb_idx_t                   data_idx;
  wb_ref_t                   data_active_q;
  logic       [CREDIT_W-1:0] credit_q;
  logic                      beat_first_taken;
  logic                      beat_last_taken;
  wb_idx_t                   beat_wb;

  // --------------------------------------------------------------------------
  // Entry status
  // --------------------------------------------------------------------------

  always_comb begin
    for (int entry = 0; entry < WB_N; entry++) begin
      entry_free[entry] = (state_q[entry] == WB_FREE);
      entry_filled[entry] = (state_q[entry] == WB_MI_A) || (state_q[entry] == WB_EI_A) ||
          (state_q[entry] == WB_SI_A) || (state_q[entry] == WB_II_A);
    end
  end

  always_comb begin
    free_valid_o = |entry_free;
    free_idx_o   = '0;
    for (int entry = WB_N - 1; entry >= 0; entry--) begin
      if (entry_free[entry]) begin
        free_idx_o = wb_idx_t'(entry);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Lines in flight
  // --------------------------------------------------------------------------

  assign victim_take = up_coh_victim_u2_i.valid && reserve_u2_q.valid;

  // The victim line is listed in its U2 cycle already, because a request
  // for it accepted in that cycle would overlap its Put.
  always_comb begin
    for (int entry = 0; entry < WB_N; entry++) begin
      coh_wb_lines_o.valid[entry] = !entry_free[entry] && (state_q[entry] != WB_RESERVED);
      coh_wb_lines_o.line[entry]  = line_q[entry];
      if (victim_take && (reserve_u2_q.wb == wb_idx_t'(entry))) begin
        coh_wb_lines_o.valid[entry] = 1'b1;
        coh_wb_lines_o.line[entry]  = up_coh_victim_u2_i.line;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Snoop lookup
  // --------------------------------------------------------------------------

  // The search result goes to the update pipe from snoop_u3_q, so only a
  // register crosses into its U3
  always_comb begin
    lookup_match = '0;
    for (int entry = 0; entry < WB_N; entry++) begin
      lookup_hit[entry] = up_coh_wb_lookup_u2_i.valid && entry_filled[entry] &&
          !acked_q[entry] && (line_q[entry] == up_coh_wb_lookup_u2_i.line);
      if (lookup_hit[entry]) begin
        lookup_match.valid = 1'b1;
        lookup_match.wb    = wb_idx_t'(entry);
      end
    end
  end

  assign coh_up_wb_match_u3_o.hit = snoop_u3_q.valid;
  assign coh_up_wb_match_u3_o.wb  = snoop_u3_q.wb;

  // An entry found by a snoop stays until the answer has read it in U5
  always_comb begin
    for (int entry = 0; entry < WB_N; entry++) begin
      snoop_busy[entry] = lookup_hit[entry] ||
          (snoop_u3_q.valid && (snoop_u3_q.wb == wb_idx_t'(entry))) ||
          (snoop_u4_q.valid && (snoop_u4_q.wb == wb_idx_t'(entry))) ||
          (snoop_u5_q.valid && (snoop_u5_q.wb == wb_idx_t'(entry)));
    end
  end

  assign snoop_owner_o  = (state_q[snoop_answer_wb_i] == WB_MI_A) ||
                          (state_q[snoop_answer_wb_i] == WB_EI_A);
  assign snoop_dirty_o = (state_q[snoop_answer_wb_i] == WB_MI_A);
  assign snoop_poison_o = poison_q[snoop_answer_wb_i];
  assign snoop_data_o = data_q[snoop_answer_wb_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_u1_q <= '0;
      reserve_u2_q <= '0;
      snoop_u3_q   <= '0;
      snoop_u4_q   <= '0;
      snoop_u5_q   <= '0;
    end else begin
      reserve_u1_q.valid <= reserve_take_i;
      reserve_u1_q.wb    <= free_idx_o;
      reserve_u2_q       <= reserve_u1_q;
      snoop_u3_q         <= lookup_match;
      snoop_u4_q         <= snoop_u3_q;
      snoop_u5_q         <= snoop_u4_q;
    end
  end

  // --------------------------------------------------------------------------
  // Put request
  // --------------------------------------------------------------------------

  always_comb begin
    put_pending = entry_filled & ~put_sent_q;
    put_idx     = '0;
    for (int entry = WB_N - 1; entry >= 0; entry--) begin
      if (put_pending[entry]) begin
        put_idx = wb_idx_t'(entry);
      end
    end
  end

  assign put_valid_o = |put_pending;
  assign put_o.msg   = put_msg_q[put_idx];
  assign put_o.line  = line_q[put_idx];
  assign put_o.txn   = txn_id_t'(put_idx);

  // --------------------------------------------------------------------------
  // Writeback data
  // --------------------------------------------------------------------------

  // WbData follows its own PutM on the request channel
  always_comb begin
    data_pending = entry_filled & put_sent_q & data_left_q;
    data_idx     = '0;
    for (int entry = WB_N - 1; entry >= 0; entry--) begin
      if (data_pending[entry]) begin
        data_idx = wb_idx_t'(entry);
      end
    end
  end

  assign beat_wb = data_active_q.valid ? data_active_q.wb : data_idx;
  assign beat_valid_o = data_active_q.valid || ((|data_pending) && (credit_q != '0));

  always_comb begin
    beat_o = '0;
    beat_o.msg = RSPO_WB_DATA;
    beat_o.line = line_q[beat_wb];
    beat_o.tag = home_tag_t'(beat_wb);
    beat_o.beat = data_active_q.valid;
    beat_o.dirty = 1'b1;
    beat_o.poison = poison_q[beat_wb];
    beat_o.data   = data_active_q.valid ? data_q[beat_wb][BEAT_W+:BEAT_W] :
                                          data_q[beat_wb][0+:BEAT_W];
  end

  assign beat_first_taken = beat_taken_i && !data_active_q.valid;
  assign beat_last_taken  = beat_taken_i && data_active_q.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_active_q <= '0;
    end else if (beat_taken_i) begin
      data_active_q.valid <= beat_first_taken;
      data_active_q.wb    <= beat_wb;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else if (credit_i || beat_first_taken) begin
      credit_q <= credit_q + CREDIT_W'(credit_i) - CREDIT_W'(beat_first_taken);
    end
  end

  // --------------------------------------------------------------------------
  // Retirement
  // --------------------------------------------------------------------------

  assign retire = entry_filled & acked_q & ~data_left_q & ~snoop_busy;

  // A scrub victim that U3 gives back leaves the line list, so requesters
  // waiting on it are woken as for a retirement
  assign victim_released = up_coh_wb_release_u3_i.valid &&
      (state_q[up_coh_wb_release_u3_i.wb] == WB_VICTIM);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_q <= 1'b0;
    end else begin
      retire_q <= (|retire) || victim_released;
    end
  end

  assign coh_wb_retire_o = retire_q;

  // --------------------------------------------------------------------------
  // Entry state
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < WB_N; entry++) begin
        state_q[entry]   <= WB_FREE;
        line_q[entry]    <= '0;
        put_msg_q[entry] <= REQ_PUTS;
      end
      put_sent_q  <= '0;
      acked_q     <= '0;
      data_left_q <= '0;
      poison_q    <= '0;
    end else begin
      for (int entry = 0; entry < WB_N; entry++) begin
        if (reserve_take_i && (free_idx_o == wb_idx_t'(entry))) begin
          state_q[entry] <= WB_RESERVED;
        end

        if (up_coh_wb_release_u3_i.valid && (up_coh_wb_release_u3_i.wb == wb_idx_t'(entry))) begin
          state_q[entry] <= WB_FREE;
        end

        if (victim_take && (reserve_u2_q.wb == wb_idx_t'(entry))) begin
          state_q[entry] <= WB_VICTIM;
          line_q[entry]  <= up_coh_victim_u2_i.line;
        end

        // Fill, with the Put message fixed by the evicted state
        if (up_coh_evict_u4_i.valid && (up_coh_evict_u4_i.wb == wb_idx_t'(entry))) begin
          line_q[entry]      <= up_coh_evict_u4_i.line;
          put_sent_q[entry]  <= 1'b0;
          acked_q[entry]     <= 1'b0;
          poison_q[entry]    <= up_coh_evict_u4_i.poison;
          data_left_q[entry] <= (up_coh_evict_u4_i.state == COH_M);
          case (up_coh_evict_u4_i.state)
            COH_M: begin
              state_q[entry]   <= WB_MI_A;
              put_msg_q[entry] <= REQ_PUTM;
            end
            COH_E: begin
              state_q[entry]   <= WB_EI_A;
              put_msg_q[entry] <= REQ_PUTE;
            end
            default: begin
              state_q[entry]   <= WB_SI_A;
              put_msg_q[entry] <= REQ_PUTS;
            end
          endcase
        end

        // Any snoop answered from the entry leaves it in II_A
        if (snoop_answer_valid_i && (snoop_answer_wb_i == wb_idx_t'(entry))) begin
          state_q[entry] <= WB_II_A;
        end

        if (put_taken_i && (put_idx == wb_idx_t'(entry))) begin
          put_sent_q[entry] <= 1'b1;
        end

        if (put_ack_valid_i && (put_ack_wb_i == wb_idx_t'(entry))) begin
          acked_q[entry] <= 1'b1;
        end

        if (beat_last_taken && (data_active_q.wb == wb_idx_t'(entry))) begin
          data_left_q[entry] <= 1'b0;
        end

        if (retire[entry]) begin
          state_q[entry] <= WB_FREE;
        end
      end
    end
  end

  // Line data is not reset
  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < WB_N; entry++) begin
      if (up_coh_evict_u4_i.valid && (up_coh_evict_u4_i.wb == wb_idx_t'(entry))) begin
        data_q[entry] <= up_coh_evict_u4_i.data;
      end
    end
  end

endmodule
