// ----------------------------------------------------------------------------
// lgh_mshr.sv
// Miss status holding registers and fill buffer
// ----------------------------------------------------------------------------

module lgh_mshr
  import lgh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Load pipes
    input  lp_mshr_req_t [LP_N-1:0] lp_mshr_req_lw_i,
    output mshr_lp_rsp_t [LP_N-1:0] mshr_lp_rsp_lw_o,
    input  lp_fill_rd_t  [LP_N-1:0] lp_mshr_fill_rd_lm_i,
    output xlen_t        [LP_N-1:0] mshr_lp_fill_data_lm_o,
    output logic         [LP_N-1:0] mshr_lp_fill_poison_lm_o,

    // Store buffer and atomics
    input  logic         sb_mshr_req_valid_i,
    input  sb_mshr_req_t sb_mshr_req_i,
    output logic         mshr_sb_req_ready_o,
    output logic         mshr_sb_retry_o,
    input  logic         sb_mshr_head_valid_i,
    input  line_addr_t   sb_mshr_head_line_i,
    input  logic         amo_mshr_req_valid_i,
    input  sb_mshr_req_t amo_mshr_req_i,
    output logic         mshr_amo_req_ready_o,
    input  amo_hold_t    amo_mshr_hold_i,

    // Prefetches and probes
    input  pf_mshr_req_t up_mshr_pf_req_u2_i,
    output logic         mshr_up_pf_ready_o,
    input  logic         home_mshr_get_credit_i,

    // Coherence controller
    input  wb_lines_t   coh_mshr_wb_lines_i,
    output logic        mshr_coh_req_valid_o,
    output home_req_t   mshr_coh_req_o,
    input  logic        coh_mshr_req_ready_i,
    input  logic        coh_mshr_rspi_valid_i,
    input  home_rspi_t  coh_mshr_rspi_i,
    input  mshr_event_t coh_mshr_compack_i,

    // Update pipe
    output logic          mshr_up_install_valid_o,
    output mshr_install_t mshr_up_install_o,
    input  logic          up_mshr_install_ready_i,
    input  mshr_event_t   up_mshr_installed_u4_i,
    input  fill_update_t  up_mshr_fill_upd_u4_i,
    input  line_event_t   up_mshr_inv_u4_i,
    output mshr_barred_t  mshr_up_barred_o,

    // Load queue
    input  lq_vec_t     lq_mshr_free_i,
    output mshr_event_t mshr_retire_o
);

  localparam int unsigned COUNT_W = $clog2(MSHR_SEC_N + 1);

  // IS_D, IM_D and SM_A wait for the home. READY holds a complete grant,
  // INSTALL is in the update pipe, and DONE waits for its merged loads and
  // for its CompAck to leave.
  typedef enum logic [2:0] {
    MS_FREE    = 3'd0,
    MS_IS_D    = 3'd1,
    MS_IM_D    = 3'd2,
    MS_SM_A    = 3'd3,
    MS_READY   = 3'd4,
    MS_INSTALL = 3'd5,
    MS_DONE    = 3'd6
  } mshr_state_e;

  typedef logic [MSHR_N-1:0] entry_vec_t;

  // --------------------------------------------------------------------------
  // Entry state
  // --------------------------------------------------------------------------

  mshr_state_e [MSHR_N-1:0]              state_q;
  mshr_state_e [MSHR_N-1:0]              state_d;
  line_addr_t  [MSHR_N-1:0]              line_q;
  // µtag of the request that allocated the entry, which a merge or a
  // takeover leaves as it is
  utag_t       [MSHR_N-1:0]              utag_q;
  req_msg_e    [MSHR_N-1:0]              msg_q;
  entry_vec_t                            sent_q;
  logic        [MSHR_N-1:0][  BEATS-1:0] beats_q;
  logic        [MSHR_N-1:0][  BEATS-1:0] beats_d;
  coh_state_e  [MSHR_N-1:0]              grant_q;
  entry_vec_t                            acked_q;
  entry_vec_t                            compack_q;
  entry_vec_t                            poison_q;
  entry_vec_t                            sb_head_q;
  entry_vec_t                            amo_q;
  entry_vec_t                            spec_q;
  logic        [MSHR_N-1:0][COUNT_W-1:0] count_q;
  logic        [MSHR_N-1:0][COUNT_W-1:0] count_d;
  lq_vec_t     [MSHR_N-1:0]              lq_mask_q;
  lq_vec_t     [MSHR_N-1:0]              lq_mask_d;
  line_data_t  [MSHR_N-1:0]              fill_q;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------

  function automatic mshr_idx_t lowest(entry_vec_t vec);
    mshr_idx_t index;
    index = '0;
    for (int entry = MSHR_N - 1; entry >= 0; entry--) begin
      if (vec[entry]) index = mshr_idx_t'(entry);
    end
    return index;
  endfunction

  // --------------------------------------------------------------------------
  // Entry summary
  // --------------------------------------------------------------------------

  entry_vec_t busy;
  entry_vec_t merge_open;
  entry_vec_t merge_room;
  entry_vec_t merge_pair;
  entry_vec_t takeover_open;
  entry_vec_t barred;
  entry_vec_t get_pending;
  entry_vec_t install_ready;
  entry_vec_t retire_ready;

  // Loads merge only into an entry that will receive data, because an
  // UpgradeAck brings none into the fill buffer.
  always_comb begin
    for (int entry = 0; entry < MSHR_N; entry++) begin
      busy[entry] = state_q[entry] != MS_FREE;
      merge_open[entry] = (state_q[entry] == MS_IS_D) || (state_q[entry] == MS_IM_D) ||
          ((state_q[entry] == MS_READY) && !acked_q[entry]);
      merge_room[entry] = count_q[entry] < COUNT_W'(MSHR_SEC_N);
      merge_pair[entry] = count_q[entry] < COUNT_W'(MSHR_SEC_N - 1);
      takeover_open[entry] = (state_q[entry] == MS_IM_D) && (msg_q[entry] == REQ_GETM);
      barred[entry] = (msg_q[entry] != REQ_GETS) &&
          (state_q[entry] inside {MS_IM_D, MS_SM_A, MS_READY, MS_INSTALL});
      get_pending[entry] = !sent_q[entry] && (state_q[entry] inside {MS_IS_D, MS_IM_D, MS_SM_A});
      install_ready[entry] = state_q[entry] == MS_READY;
      retire_ready[entry] = (state_q[entry] == MS_DONE) && compack_q[entry] &&
          (lq_mask_q[entry] == '0);
    end
  end

  // --------------------------------------------------------------------------
  // Allocation
  // --------------------------------------------------------------------------

  logic       [LP_N-1:0] lp_alloc;
  logic       [LP_N-1:0] lp_merge;
  mshr_idx_t  [LP_N-1:0] lp_index;
  entry_vec_t [LP_N-1:0] lp_pick;
  logic                  amo_alloc;
  logic                  amo_takeover;
  entry_vec_t            amo_pick;
  logic                  sb_alloc;
  logic                  sb_takeover;
  entry_vec_t            sb_pick;
  logic                  pf_alloc;
  entry_vec_t            pf_pick;
  entry_vec_t            amo_hits;
  entry_vec_t            sb_hits;
  logic                  install_u1_valid_q;
  set_idx_t              install_u1_set_q;

  entry_vec_t            retiring;

  lgh_mshr_alloc u_alloc (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .entry_busy_i         (busy),
      .entry_retire_i       (retiring),
      .entry_line_i         (line_q),
      .entry_merge_open_i   (merge_open),
      .entry_merge_room_i   (merge_room),
      .entry_merge_pair_i   (merge_pair),
      .entry_takeover_open_i(takeover_open),
      .entry_barred_i       (barred),
      .install_u1_valid_i   (install_u1_valid_q),
      .install_u1_set_i     (install_u1_set_q),
      .lp_mshr_req_lw_i     (lp_mshr_req_lw_i),
      .mshr_lp_rsp_lw_o     (mshr_lp_rsp_lw_o),
      .sb_mshr_req_valid_i  (sb_mshr_req_valid_i),
      .sb_mshr_req_i        (sb_mshr_req_i),
      .mshr_sb_req_ready_o  (mshr_sb_req_ready_o),
      .mshr_sb_retry_o      (mshr_sb_retry_o),
      .amo_mshr_req_valid_i (amo_mshr_req_valid_i),
      .amo_mshr_req_i       (amo_mshr_req_i),
      .mshr_amo_req_ready_o (mshr_amo_req_ready_o),
      .sb_mshr_head_valid_i (sb_mshr_head_valid_i),
      .sb_mshr_head_line_i  (sb_mshr_head_line_i),
      .amo_mshr_hold_i      (amo_mshr_hold_i),
      .coh_mshr_wb_lines_i  (coh_mshr_wb_lines_i),
      .up_mshr_pf_req_u2_i  (up_mshr_pf_req_u2_i),
      .mshr_up_pf_ready_o   (mshr_up_pf_ready_o),
      .lp_alloc_o           (lp_alloc),
      .lp_merge_o           (lp_merge),
      .lp_index_o           (lp_index),
      .lp_pick_o            (lp_pick),
      .amo_alloc_o          (amo_alloc),
      .amo_takeover_o       (amo_takeover),
      .amo_pick_o           (amo_pick),
      .sb_alloc_o           (sb_alloc),
      .sb_takeover_o        (sb_takeover),
      .sb_pick_o            (sb_pick),
      .pf_alloc_o           (pf_alloc),
      .pf_pick_o            (pf_pick),
      .amo_hits_o           (amo_hits),
      .sb_hits_o            (sb_hits)
  );

  // Per-entry view of the requests of this cycle
  entry_vec_t                           alloc;
  entry_vec_t                           alloc_load;
  entry_vec_t                           alloc_amo;
  entry_vec_t                           alloc_sb;
  entry_vec_t                           alloc_pf;
  entry_vec_t                           alloc_read;
  entry_vec_t                           joined;
  entry_vec_t                           demanded;
  entry_vec_t                           take_amo;
  entry_vec_t                           take_sb;
  line_addr_t [MSHR_N-1:0]              alloc_line;
  utag_t      [MSHR_N-1:0]              alloc_utag;
  logic       [MSHR_N-1:0]              alloc_upgrade;
  lq_vec_t    [MSHR_N-1:0]              join_mask;
  logic       [MSHR_N-1:0][COUNT_W-1:0] join_count;

  always_comb begin
    for (int entry = 0; entry < MSHR_N; entry++) begin
      alloc_load[entry]    = 1'b0;
      alloc_line[entry]    = '0;
      alloc_utag[entry]    = '0;
      alloc_upgrade[entry] = 1'b0;
      joined[entry]        = 1'b0;
      join_mask[entry]     = '0;
      join_count[entry]    = '0;

      for (int pipe = LP_N - 1; pipe >= 0; pipe--) begin
        if (lp_pick[pipe][entry]) begin
          if (lp_alloc[pipe]) begin
            alloc_load[entry] = 1'b1;
            alloc_line[entry] = lp_mshr_req_lw_i[pipe].line;
            alloc_utag[entry] = lp_mshr_req_lw_i[pipe].utag;
          end
          if (lp_alloc[pipe] || lp_merge[pipe]) begin
            joined[entry] = 1'b1;
            join_mask[entry][lp_mshr_req_lw_i[pipe].lq.idx] = 1'b1;
          end
          if (lp_merge[pipe]) join_count[entry] = join_count[entry] + 1'b1;
        end
      end

      alloc_amo[entry] = amo_alloc && amo_pick[entry];
      alloc_sb[entry]  = sb_alloc && sb_pick[entry];
      take_amo[entry]  = amo_takeover && amo_pick[entry];
      take_sb[entry]   = sb_takeover && sb_pick[entry];
      if (alloc_amo[entry]) begin
        alloc_line[entry]    = amo_mshr_req_i.line;
        alloc_utag[entry]    = amo_mshr_req_i.utag;
        alloc_upgrade[entry] = amo_mshr_req_i.upgrade;
      end
      if (alloc_sb[entry]) begin
        alloc_line[entry]    = sb_mshr_req_i.line;
        alloc_utag[entry]    = sb_mshr_req_i.utag;
        alloc_upgrade[entry] = sb_mshr_req_i.upgrade;
      end

      alloc_pf[entry] = pf_alloc && pf_pick[entry];
      if (alloc_pf[entry]) begin
        alloc_line[entry]    = up_mshr_pf_req_u2_i.line;
        alloc_utag[entry]    = up_mshr_pf_req_u2_i.utag;
        alloc_upgrade[entry] = up_mshr_pf_req_u2_i.msg == REQ_UPGRADE;
      end

      alloc_read[entry] = alloc_load[entry] ||
          (alloc_pf[entry] && (up_mshr_pf_req_u2_i.msg == REQ_GETS));

      // An SB head or atomic that asks for the line makes its Get a demand
      demanded[entry] = joined[entry] ||
          (sb_mshr_req_valid_i && sb_mshr_req_i.head && sb_hits[entry]) ||
          (amo_mshr_req_valid_i && amo_mshr_req_i.head && amo_hits[entry]);
      alloc[entry] = alloc_load[entry] || alloc_amo[entry] || alloc_sb[entry] || alloc_pf[entry];
    end
  end

  // --------------------------------------------------------------------------
  // Get requests
  // --------------------------------------------------------------------------

  logic                      get_hold_q;
  mshr_idx_t                 get_hold_idx_q;
  mshr_idx_t                 get_idx;
  logic                      get_accept;
  logic       [CREDIT_W-1:0] get_credit_q;
  logic                      get_credit_two_q;
  logic                      spec_credit_ok;
  entry_vec_t                demand_pending;
  entry_vec_t                spec_pending;
  entry_vec_t                send_pending;

  // Non-binding Gets wait behind every demand Get and leave one Get credit
  // for a demand miss. The count mirrors the coherence controller's, which
  // spends a credit exactly on each accepted Get. A home that returns a
  // single credit gets no reserve, or a non-binding Get would never leave.
  assign spec_credit_ok = get_credit_two_q ? (get_credit_q >= CREDIT_W'(PF_GET_CREDITS)) :
      (get_credit_q != '0);
  assign demand_pending = get_pending & ~spec_q;
  assign spec_pending = spec_credit_ok ? (get_pending & spec_q) : '0;
  assign send_pending = (|demand_pending) ? demand_pending : spec_pending;

  // A request left waiting keeps its entry, so the handshake stays stable.
  // Each entry sends one Get, so the lowest-index pick cannot starve one.
  assign get_idx = get_hold_q ? get_hold_idx_q : lowest(send_pending);
  assign get_accept = mshr_coh_req_valid_o && coh_mshr_req_ready_i;

  assign mshr_coh_req_valid_o = get_hold_q || (|send_pending);
  assign mshr_coh_req_o.msg = msg_q[get_idx];
  assign mshr_coh_req_o.line = line_q[get_idx];
  assign mshr_coh_req_o.txn = txn_id_t'(get_idx);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      get_hold_q     <= 1'b0;
      get_hold_idx_q <= '0;
    end else begin
      get_hold_q <= mshr_coh_req_valid_o && !coh_mshr_req_ready_i;
      if (mshr_coh_req_valid_o) get_hold_idx_q <= get_idx;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      get_credit_q     <= '0;
      get_credit_two_q <= 1'b0;
    end else begin
      if (home_mshr_get_credit_i || get_accept) begin
        get_credit_q <= get_credit_q + CREDIT_W'(home_mshr_get_credit_i) - CREDIT_W'(get_accept);
      end
      if (get_credit_q >= CREDIT_W'(PF_GET_CREDITS)) get_credit_two_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Installs
  // --------------------------------------------------------------------------

  logic      install_hold_q;
  mshr_idx_t install_hold_idx_q;
  mshr_idx_t install_idx;
  logic      install_accept;

  assign install_idx = install_hold_q ? install_hold_idx_q : lowest(install_ready);
  assign install_accept = mshr_up_install_valid_o && up_mshr_install_ready_i;

  always_comb begin
    mshr_up_install_valid_o   = |install_ready;
    mshr_up_install_o.mshr    = install_idx;
    mshr_up_install_o.line    = line_q[install_idx];
    mshr_up_install_o.grant   = grant_q[install_idx];
    mshr_up_install_o.upgrade = acked_q[install_idx];
    mshr_up_install_o.poison  = poison_q[install_idx];
    mshr_up_install_o.sb_head = sb_head_q[install_idx];
    mshr_up_install_o.amo     = amo_q[install_idx];
    mshr_up_install_o.data    = fill_q[install_idx];
    mshr_up_install_o.utag    = utag_q[install_idx];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      install_hold_q     <= 1'b0;
      install_hold_idx_q <= '0;
      install_u1_valid_q <= 1'b0;
      install_u1_set_q   <= '0;
    end else begin
      install_hold_q     <= mshr_up_install_valid_o && !up_mshr_install_ready_i;
      install_u1_valid_q <= install_accept;
      if (mshr_up_install_valid_o) install_hold_idx_q <= install_idx;
      if (install_accept) install_u1_set_q <= line_q[install_idx][SET_W-1:0];
    end
  end

  // --------------------------------------------------------------------------
  // Retirement
  // --------------------------------------------------------------------------

  mshr_idx_t retire_idx;

  assign retire_idx = lowest(retire_ready);

  always_comb begin
    for (int entry = 0; entry < MSHR_N; entry++) begin
      retiring[entry] = retire_ready[entry] && (retire_idx == mshr_idx_t'(entry));
    end
  end

  always_comb begin
    mshr_retire_o.valid = |retire_ready;
    mshr_retire_o.mshr  = retire_idx;
    mshr_retire_o.line  = line_q[retire_idx];
  end

  // --------------------------------------------------------------------------
  // Entry next state
  // --------------------------------------------------------------------------

  logic rspi_data;
  logic rspi_ack;

  assign rspi_data = coh_mshr_rspi_valid_i && (coh_mshr_rspi_i.msg == RSPI_DATA);
  assign rspi_ack  = coh_mshr_rspi_valid_i && (coh_mshr_rspi_i.msg == RSPI_UPGRADE_ACK);

  always_comb begin
    for (int entry = 0; entry < MSHR_N; entry++) begin
      logic own_rspi;
      logic lost;
      own_rspi = coh_mshr_rspi_i.txn == txn_id_t'(entry);
      lost = up_mshr_inv_u4_i.valid && (up_mshr_inv_u4_i.line == line_q[entry]);

      state_d[entry] = state_q[entry];
      beats_d[entry] = beats_q[entry];
      if (rspi_data && own_rspi) beats_d[entry][coh_mshr_rspi_i.beat] = 1'b1;

      case (state_q[entry])
        MS_FREE: begin
          if (alloc_read[entry]) begin
            state_d[entry] = MS_IS_D;
          end else if (alloc[entry]) begin
            state_d[entry] = alloc_upgrade[entry] ? MS_SM_A : MS_IM_D;
          end
          beats_d[entry] = '0;
        end

        // An Upgrade that loses its S copy is answered with Data
        MS_SM_A: begin
          if (rspi_ack && own_rspi) state_d[entry] = MS_READY;
          else if (&beats_d[entry]) state_d[entry] = MS_READY;
          else if (lost) state_d[entry] = MS_IM_D;
        end

        MS_IS_D, MS_IM_D: begin
          if (&beats_d[entry]) state_d[entry] = MS_READY;
        end

        MS_READY: begin
          if (install_accept && (install_idx == mshr_idx_t'(entry))) begin
            state_d[entry] = MS_INSTALL;
          end
        end

        MS_INSTALL: begin
          if (up_mshr_installed_u4_i.valid && (up_mshr_installed_u4_i.mshr == mshr_idx_t'(entry)))
          begin
            state_d[entry] = MS_DONE;
          end
        end

        MS_DONE: begin
          if (mshr_retire_o.valid && (retire_idx == mshr_idx_t'(entry))) begin
            state_d[entry] = MS_FREE;
          end
        end

        default: state_d[entry] = MS_FREE;
      endcase

      // The merge set wins over the free clear, since a freed index cannot
      // reach LW again within four cycles of its free pulse.
      if (alloc[entry]) begin
        lq_mask_d[entry] = join_mask[entry];
        count_d[entry]   = join_count[entry];
      end else begin
        lq_mask_d[entry] = (lq_mask_q[entry] & ~lq_mshr_free_i) | join_mask[entry];
        count_d[entry]   = count_q[entry] + join_count[entry];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Entry registers
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= '{default: MS_FREE};
      line_q    <= '0;
      utag_q    <= '0;
      msg_q     <= '{default: REQ_GETS};
      sent_q    <= '0;
      beats_q   <= '0;
      grant_q   <= '{default: COH_I};
      acked_q   <= '0;
      compack_q <= '0;
      poison_q  <= '0;
      sb_head_q <= '0;
      amo_q     <= '0;
      spec_q    <= '0;
      count_q   <= '0;
      lq_mask_q <= '0;
    end else begin
      state_q   <= state_d;
      beats_q   <= beats_d;
      count_q   <= count_d;
      lq_mask_q <= lq_mask_d;

      for (int entry = 0; entry < MSHR_N; entry++) begin
        if (alloc[entry]) begin
          line_q[entry] <= alloc_line[entry];
          utag_q[entry] <= alloc_utag[entry];
          msg_q[entry]     <= alloc_read[entry] ? REQ_GETS :
                              alloc_upgrade[entry] ? REQ_UPGRADE : REQ_GETM;
          sent_q[entry] <= 1'b0;
          acked_q[entry] <= 1'b0;
          compack_q[entry] <= 1'b0;
          poison_q[entry] <= 1'b0;
          grant_q[entry] <= COH_I;
          sb_head_q[entry] <= alloc_sb[entry] && sb_mshr_req_i.head;
          amo_q[entry] <= alloc_amo[entry];
          spec_q[entry] <= alloc_pf[entry];
        end else begin
          if (demanded[entry] || take_sb[entry] || take_amo[entry]) spec_q[entry] <= 1'b0;

          if (get_accept && (get_idx == mshr_idx_t'(entry))) sent_q[entry] <= 1'b1;

          if (coh_mshr_rspi_valid_i && (coh_mshr_rspi_i.txn == txn_id_t'(entry))) begin
            if (rspi_ack) begin
              acked_q[entry] <= 1'b1;
              grant_q[entry] <= COH_M;
            end
            if (rspi_data) begin
              grant_q[entry]  <= coh_mshr_rspi_i.grant;
              poison_q[entry] <= poison_q[entry] | coh_mshr_rspi_i.poison;
            end
          end

          if (take_sb[entry]) sb_head_q[entry] <= 1'b1;
          if (take_amo[entry]) amo_q[entry] <= 1'b1;

          // CompAck on the wires
          if (coh_mshr_compack_i.valid && (coh_mshr_compack_i.mshr == mshr_idx_t'(entry))) begin
            compack_q[entry] <= 1'b1;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Fill buffer
  // --------------------------------------------------------------------------

  logic       [MSHR_N-1:0][BEATS-1:0] beat_we;
  line_mask_t [MSHR_N-1:0]            update_we;

  // Stores reach an entry only once its install has entered the update pipe,
  // starting with the SB head or AMO store that the install performs.
  always_comb begin
    for (int entry = 0; entry < MSHR_N; entry++) begin
      for (int beat = 0; beat < BEATS; beat++) begin
        beat_we[entry][beat] = rspi_data && (coh_mshr_rspi_i.txn == txn_id_t'(entry)) &&
            (coh_mshr_rspi_i.beat == beat[0]);
      end
      update_we[entry] = '0;
      if (up_mshr_fill_upd_u4_i.valid && (up_mshr_fill_upd_u4_i.line == line_q[entry]) &&
          ((state_q[entry] == MS_INSTALL) || (state_q[entry] == MS_DONE))) begin
        update_we[entry] = up_mshr_fill_upd_u4_i.mask;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < MSHR_N; entry++) begin
      for (int beat = 0; beat < BEATS; beat++) begin
        if (beat_we[entry][beat]) fill_q[entry][beat*BEAT_W+:BEAT_W] <= coh_mshr_rspi_i.data;
      end
      for (int byte_idx = 0; byte_idx < LINE_BYTES; byte_idx++) begin
        if (update_we[entry][byte_idx]) begin
          fill_q[entry][byte_idx*8+:8] <= up_mshr_fill_upd_u4_i.data[byte_idx*8+:8];
        end
      end
    end
  end

  // Word reads of merged loads
  always_comb begin
    for (int pipe = 0; pipe < LP_N; pipe++) begin
      mshr_lp_fill_data_lm_o[pipe] =
          fill_q[lp_mshr_fill_rd_lm_i[pipe].mshr][lp_mshr_fill_rd_lm_i[pipe].bank*XLEN+:XLEN];
      mshr_lp_fill_poison_lm_o[pipe] = poison_q[lp_mshr_fill_rd_lm_i[pipe].mshr];
    end
  end

  // --------------------------------------------------------------------------
  // Barred lines
  // --------------------------------------------------------------------------

  // Every GetM line is barred with the Upgrades, because a GetM may be sent
  // for a line that is still in the array in S.
  always_comb begin
    mshr_up_barred_o.valid = barred;
    mshr_up_barred_o.line  = line_q;
  end

  // Fields that the MSHR file does not need
  logic [LP_N-1:0] fill_rd_valid;

  always_comb begin
    for (int pipe = 0; pipe < LP_N; pipe++) fill_rd_valid[pipe] = lp_mshr_fill_rd_lm_i[pipe].valid;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{fill_rd_valid, up_mshr_installed_u4_i.line, coh_mshr_compack_i.line};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
