// ----------------------------------------------------------------------------
// lgh_mshr_fv.sv
// MSHR file proof harness with home and pipe models
// ----------------------------------------------------------------------------

module lgh_mshr_fv
  import lgh_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input lp_mshr_req_t [LP_N-1:0] lp_req_i,
    input logic                    sb_valid_i,
    input sb_mshr_req_t            sb_req_i,
    input logic                    sb_head_valid_i,
    input line_addr_t              sb_head_line_i,
    input logic                    amo_valid_i,
    input sb_mshr_req_t            amo_req_i,
    input amo_hold_t               amo_hold_i,
    input pf_mshr_req_t            pf_req_i,
    input logic                    get_credit_i,
    input wb_lines_t               wb_lines_i,
    input logic                    req_ready_i,
    input logic                    rspi_valid_i,
    input home_rspi_t              rspi_i,
    input logic                    install_ready_i,
    input line_event_t             inv_i,
    input lq_vec_t                 lq_free_i,
    input mshr_event_t             compack_i
);

  // verilog_format: off
  localparam int unsigned GET_GRANT  = 4;
  localparam int unsigned COUNT_W    = 8;
  localparam int unsigned INSTALL_U4 = 4;
  localparam int unsigned LINE_LOW_W = 3;
  // verilog_format: on

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [MSHR_N-1:0] entry_vec_t;

  mshr_lp_rsp_t  [LP_N-1:0] lp_rsp;
  logic                     sb_ready;
  logic                     sb_retry;
  logic                     amo_ready;
  logic                     pf_ready;
  logic                     req_valid;
  home_req_t                req;
  logic                     install_valid;
  mshr_install_t            install;
  mshr_event_t              installed_u4;
  mshr_event_t              retire;
  logic                     reset_seen_q;

  // --------------------------------------------------------------------------
  // Reset in the first cycle only
  // --------------------------------------------------------------------------

  initial reset_seen_q = 1'b0;

  always_ff @(posedge clk_i) reset_seen_q <= 1'b1;

  always_comb begin
    if (!reset_seen_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // Eight lines are enough for merges, takeovers and capacity refusals
  always_comb begin
    if (rst_ni) begin
      for (int pipe = 0; pipe < LP_N; pipe++) begin
        assume (lp_req_i[pipe].line[LINE_W-1:LINE_LOW_W] == '0);
      end
      assume (sb_req_i.line[LINE_W-1:LINE_LOW_W] == '0);
      assume (amo_req_i.line[LINE_W-1:LINE_LOW_W] == '0);
      assume (pf_req_i.line[LINE_W-1:LINE_LOW_W] == '0);
    end
  end

  // --------------------------------------------------------------------------
  // Home model
  // --------------------------------------------------------------------------

  // The home returns its Get buffer depth as credits in the first cycles
  // after reset, then one credit for each Get it has taken. The coherence
  // controller passes a Get on only while it holds a credit.
  count_t                  held_q;
  count_t                  grant_left_q;
  count_t                  owed_q;
  logic                    get_accept;
  entry_vec_t              out_q;
  entry_vec_t              beat_q;
  entry_vec_t              lost_q;
  entry_vec_t              got_q;
  req_msg_e   [MSHR_N-1:0] out_msg_q;
  line_addr_t [MSHR_N-1:0] out_line_q;
  mshr_idx_t               rspi_entry;
  logic                    rspi_last;
  logic                    two_seen_q;

  assign get_accept = req_valid && req_ready_i;
  assign rspi_entry = mshr_idx_t'(rspi_i.txn);
  assign rspi_last  = rspi_valid_i && (rspi_i.msg == RSPI_UPGRADE_ACK || rspi_i.beat);

  always_comb begin
    if (rst_ni) begin
      assume (!get_credit_i || grant_left_q != '0 || owed_q != '0);
      assume (get_credit_i || grant_left_q == '0);
      assume (!req_ready_i || held_q != '0);

      // One answer per Get, Data in beat order with the grant it asked for
      if (rspi_valid_i) begin
        assume (rspi_i.msg == RSPI_DATA || rspi_i.msg == RSPI_UPGRADE_ACK);
        assume (out_q[rspi_entry]);
        if (rspi_i.msg == RSPI_DATA) begin
          assume (rspi_i.beat == beat_q[rspi_entry]);
          assume (rspi_i.grant != COH_I);
          assume (out_msg_q[rspi_entry] == REQ_GETS || rspi_i.grant == COH_M);
        end else begin
          // An Upgrade whose line was invalidated first is answered with Data
          assume (out_msg_q[rspi_entry] == REQ_UPGRADE && !beat_q[rspi_entry]);
          assume (!lost_q[rspi_entry]);
          assume (!(inv_i.valid && inv_i.line == out_line_q[rspi_entry]));
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= '0;
      grant_left_q <= count_t'(GET_GRANT);
      owed_q       <= '0;
      two_seen_q   <= 1'b0;
    end else begin
      if (held_q >= count_t'(PF_GET_CREDITS)) two_seen_q <= 1'b1;
      held_q <= held_q + count_t'(get_credit_i) - count_t'(get_accept);
      if (get_credit_i && grant_left_q != '0) begin
        grant_left_q <= grant_left_q - count_t'(1);
        owed_q       <= owed_q + count_t'(get_accept);
      end else begin
        owed_q <= owed_q + count_t'(get_accept) - count_t'(get_credit_i);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Update pipe model
  // --------------------------------------------------------------------------

  // An install taken in U0 is reported by U4 four cycles later
  mshr_event_t [INSTALL_U4-1:0] pipe_q;
  logic                         install_accept;

  assign install_accept = install_valid && install_ready_i;
  assign installed_u4   = pipe_q[INSTALL_U4-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_q <= '0;
    end else begin
      pipe_q[0] <= '{valid: install_accept, mshr: install.mshr, line: install.line};
      for (int stage = 1; stage < INSTALL_U4; stage++) pipe_q[stage] <= pipe_q[stage-1];
    end
  end

  // --------------------------------------------------------------------------
  // Unit under proof
  // --------------------------------------------------------------------------

  lgh_mshr u_mshr (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .lp_mshr_req_lw_i        (lp_req_i),
      .mshr_lp_rsp_lw_o        (lp_rsp),
      .lp_mshr_fill_rd_lm_i    ('0),
      .mshr_lp_fill_data_lm_o  (),
      .mshr_lp_fill_poison_lm_o(),
      .sb_mshr_req_valid_i     (sb_valid_i),
      .sb_mshr_req_i           (sb_req_i),
      .mshr_sb_req_ready_o     (sb_ready),
      .mshr_sb_retry_o         (sb_retry),
      .sb_mshr_head_valid_i    (sb_head_valid_i),
      .sb_mshr_head_line_i     (sb_head_line_i),
      .amo_mshr_req_valid_i    (amo_valid_i),
      .amo_mshr_req_i          (amo_req_i),
      .mshr_amo_req_ready_o    (amo_ready),
      .amo_mshr_hold_i         (amo_hold_i),
      .up_mshr_pf_req_u2_i     (pf_req_i),
      .mshr_up_pf_ready_o      (pf_ready),
      .home_mshr_get_credit_i  (get_credit_i),
      .coh_mshr_wb_lines_i     (wb_lines_i),
      .mshr_coh_req_valid_o    (req_valid),
      .mshr_coh_req_o          (req),
      .coh_mshr_req_ready_i    (req_ready_i),
      .coh_mshr_rspi_valid_i   (rspi_valid_i),
      .coh_mshr_rspi_i         (rspi_i),
      .coh_mshr_compack_i      (compack_i),
      .mshr_up_install_valid_o (install_valid),
      .mshr_up_install_o       (install),
      .up_mshr_install_ready_i (install_ready_i),
      .up_mshr_installed_u4_i  (installed_u4),
      .up_mshr_fill_upd_u4_i   ('0),
      .up_mshr_inv_u4_i        (inv_i),
      .mshr_up_barred_o        (),
      .lq_mshr_free_i          (lq_free_i),
      .mshr_retire_o           (retire)
  );

  // --------------------------------------------------------------------------
  // Entry life seen at the ports
  // --------------------------------------------------------------------------

  // A Get opens a transaction. Its last response beat completes the grant,
  // the install is taken and reported by U4, its CompAck leaves, and the
  // retire pulse closes it.
  entry_vec_t                   taken_q;
  entry_vec_t                   installed_q;
  entry_vec_t                   csent_q;
  count_t     [MSHR_N-1:0]      merged_q;
  logic       [MSHR_N-1:0][1:0] joins;

  // The CompAck of an install leaves the coherence controller at some later
  // cycle, after any number of snoop answers, and names its entry once
  always_comb begin
    if (rst_ni && compack_i.valid) begin
      assume (installed_q[compack_i.mshr] && !csent_q[compack_i.mshr]);
    end
  end

  always_comb begin
    for (int entry = 0; entry < MSHR_N; entry++) begin
      joins[entry] = '0;
      for (int pipe = 0; pipe < LP_N; pipe++) begin
        if (lp_rsp[pipe].accepted && lp_rsp[pipe].mshr == mshr_idx_t'(entry)) begin
          joins[entry] = joins[entry] + 2'd1;
        end
      end
      // The load that opens the entry is not a merge
      if (!u_mshr.busy[entry] && joins[entry] != '0) joins[entry] = joins[entry] - 2'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q       <= '0;
      beat_q      <= '0;
      lost_q      <= '0;
      got_q       <= '0;
      taken_q     <= '0;
      installed_q <= '0;
      csent_q     <= '0;
      out_msg_q   <= '{default: REQ_GETS};
      out_line_q  <= '0;
      merged_q    <= '0;
    end else begin
      for (int entry = 0; entry < MSHR_N; entry++) begin
        if (u_mshr.busy[entry]) merged_q[entry] <= merged_q[entry] + count_t'(joins[entry]);
        else merged_q[entry] <= count_t'(joins[entry]);

        // The home has ordered an Inv of the line before an Upgrade sent later
        if (u_mshr.alloc[entry]) begin
          lost_q[entry] <= inv_i.valid && inv_i.line == u_mshr.alloc_line[entry];
        end else if (inv_i.valid && inv_i.line == u_mshr.line_q[entry]) begin
          lost_q[entry] <= 1'b1;
        end
      end

      if (get_accept) begin
        out_q[req.txn[MSHR_IDX_W-1:0]]      <= 1'b1;
        beat_q[req.txn[MSHR_IDX_W-1:0]]     <= 1'b0;
        out_msg_q[req.txn[MSHR_IDX_W-1:0]]  <= req.msg;
        out_line_q[req.txn[MSHR_IDX_W-1:0]] <= req.line;
      end

      if (rspi_valid_i) beat_q[rspi_entry] <= 1'b1;

      if (rspi_last) begin
        out_q[rspi_entry] <= 1'b0;
        got_q[rspi_entry] <= 1'b1;
      end

      if (install_accept) taken_q[install.mshr] <= 1'b1;

      if (installed_u4.valid) installed_q[installed_u4.mshr] <= 1'b1;

      if (compack_i.valid) csent_q[compack_i.mshr] <= 1'b1;

      if (retire.valid) begin
        got_q[retire.mshr]       <= 1'b0;
        taken_q[retire.mshr]     <= 1'b0;
        installed_q[retire.mshr] <= 1'b0;
        csent_q[retire.mshr]     <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  logic       line_twice;
  logic       merge_over;
  logic       get_owed;
  entry_vec_t retire_ready;
  entry_vec_t install_wait;

  always_comb begin
    line_twice = 1'b0;
    merge_over = 1'b0;
    get_owed   = 1'b0;
    for (int entry = 0; entry < MSHR_N; entry++) begin
      for (int other = entry + 1; other < MSHR_N; other++) begin
        if (u_mshr.busy[entry] && u_mshr.busy[other] &&
            u_mshr.line_q[entry] == u_mshr.line_q[other]) begin
          line_twice = 1'b1;
        end
      end
      if (merged_q[entry] > count_t'(MSHR_SEC_N)) merge_over = 1'b1;
      install_wait[entry] = got_q[entry] && !taken_q[entry];
      retire_ready[entry] = installed_q[entry] && csent_q[entry] && u_mshr.lq_mask_q[entry] == '0;

      // A Get on the index or the line of a grant whose CompAck is unsent
      if (get_accept && installed_q[entry] && !csent_q[entry] &&
          (req.txn == txn_id_t'(entry) || req.line == u_mshr.line_q[entry])) begin
        get_owed = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      p_one_primary : assert (!line_twice);
      p_merge_limit : assert (!merge_over);

      // Get credits
      p_credit_mirror : assert (count_t'(u_mshr.get_credit_q) == held_q);
      p_credit_limit : assert (u_mshr.get_credit_q <= CREDIT_W'(GET_GRANT));
      p_spec_reserve :
      assert (!(get_accept && u_mshr.spec_q[req.txn[MSHR_IDX_W-1:0]]) || !two_seen_q ||
              held_q >= count_t'(PF_GET_CREDITS));

      // From a complete grant to retirement
      p_install_offered : assert (install_wait == '0 || install_valid);
      p_install_granted : assert (!install_valid || install_wait[install.mshr]);
      p_retire_prompt : assert (retire_ready == '0 || retire.valid);
      p_retire_installed : assert (!retire.valid || retire_ready[retire.mshr]);
      p_get_after_compack : assert (!get_owed);
    end
  end

  // --------------------------------------------------------------------------
  // Room
  // --------------------------------------------------------------------------

  // A load miss is refused for room only with fewer than two entries free
  // after pipe 0's allocation, and never takes the last one. A head or
  // atomic request is refused while an entry is free only for its line, its
  // set or a cause of its own cycle, which is answered by a retry pulse.
  localparam int unsigned BARRED_LIMIT = WAYS - 2;

  logic [MSHR_IDX_W:0] free_now;
  logic [    LP_N-1:0] lp_miss;
  logic [         1:0] lp_allocs;
  logic                amo_cause;
  logic                sb_lasting;
  logic                sb_passing;
  logic                sb_refused_q;

  always_comb begin
    free_now  = '0;
    lp_allocs = '0;
    for (int entry = 0; entry < MSHR_N; entry++) begin
      free_now = free_now + (MSHR_IDX_W + 1)'(!u_mshr.busy[entry]);
    end
    for (int pipe = 0; pipe < LP_N; pipe++) begin
      lp_miss[pipe] = lp_req_i[pipe].valid && !u_mshr.u_alloc.lp_wb[pipe] &&
          !u_mshr.u_alloc.lp_found[pipe];
      lp_allocs = lp_allocs + 2'(u_mshr.lp_alloc[pipe]);
    end
    amo_cause = u_mshr.u_alloc.amo_wb || u_mshr.u_alloc.amo_found || u_mshr.u_alloc.amo_lp_line ||
        u_mshr.u_alloc.amo_u1_set || u_mshr.u_alloc.amo_load >= (MSHR_IDX_W + 2)'(BARRED_LIMIT);
    sb_lasting = u_mshr.u_alloc.sb_wb || u_mshr.u_alloc.sb_found ||
        u_mshr.u_alloc.sb_load >= (MSHR_IDX_W + 2)'(BARRED_LIMIT);
    sb_passing = amo_valid_i || u_mshr.u_alloc.sb_lp_line || u_mshr.u_alloc.sb_u1_set;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sb_refused_q <= 1'b0;
    end else begin
      sb_refused_q <= sb_valid_i && sb_req_i.head && !sb_ready && free_now != '0 && !sb_lasting;
    end
  end

  always_comb begin
    if (rst_ni) begin
      p_load_room_first : assert (!(lp_miss[0] && free_now >= 2) || u_mshr.lp_alloc[0]);
      p_load_room_second :
      assert (!(lp_miss[1] && !u_mshr.u_alloc.lp_same_line &&
                free_now >= 2 + (MSHR_IDX_W + 1)'(u_mshr.lp_alloc[0])) || u_mshr.lp_alloc[1]);
      p_load_leaves_one : assert (lp_allocs == '0 || free_now > (MSHR_IDX_W + 1)'(lp_allocs));
      p_amo_room :
      assert (!(amo_valid_i && amo_req_i.head && free_now != '0 && !amo_cause) || amo_ready);
      p_head_room :
      assert (!(sb_valid_i && sb_req_i.head && free_now != '0 && !sb_lasting && !sb_passing) ||
              sb_ready);
      p_head_retry : assert (sb_retry == sb_refused_q);
    end
  end

  // --------------------------------------------------------------------------
  // Induction invariants
  // --------------------------------------------------------------------------

  // These tie the port view of each entry, the home and the pipe model to
  // the entry state so that the properties close under induction.

  // Encodings of the entry states, which are local to lgh_mshr
  // verilog_format: off
  localparam logic [2:0] MS_IS_D    = 3'd1;
  localparam logic [2:0] MS_IM_D    = 3'd2;
  localparam logic [2:0] MS_SM_A    = 3'd3;
  localparam logic [2:0] MS_READY   = 3'd4;
  localparam logic [2:0] MS_INSTALL = 3'd5;
  localparam logic [2:0] MS_DONE    = 3'd6;
  // verilog_format: on

  logic [14:0] entry_bad;
  logic        pipe_match;
  logic [ 2:0] in_pipe;

  always_comb begin
    entry_bad  = '0;
    pipe_match = 1'b1;
    for (int entry = 0; entry < MSHR_N; entry++) begin
      logic [2:0] state;
      logic       waiting;
      state   = u_mshr.state_q[entry];
      waiting = state == MS_IS_D || state == MS_IM_D || state == MS_SM_A;

      if (state > MS_DONE) entry_bad[0] = 1'b1;
      if (out_q[entry] != (waiting && u_mshr.sent_q[entry])) entry_bad[1] = 1'b1;
      if (waiting && u_mshr.beats_q[entry] != {1'b0, out_q[entry] && beat_q[entry]}) begin
        entry_bad[2] = 1'b1;
      end
      if (out_q[entry] && (out_msg_q[entry] != u_mshr.msg_q[entry] ||
                           out_line_q[entry] != u_mshr.line_q[entry])) begin
        entry_bad[3] = 1'b1;
      end
      if (waiting && (state == MS_IS_D) != (u_mshr.msg_q[entry] == REQ_GETS)) begin
        entry_bad[4] = 1'b1;
      end
      if (state == MS_IM_D && u_mshr.msg_q[entry] == REQ_UPGRADE && !lost_q[entry]) begin
        entry_bad[5] = 1'b1;
      end
      if (state == MS_SM_A && u_mshr.msg_q[entry] != REQ_UPGRADE) begin
        entry_bad[6] = 1'b1;
      end
      if (waiting && got_q[entry]) entry_bad[7] = 1'b1;
      if ((got_q[entry] && !taken_q[entry]) != (state == MS_READY)) entry_bad[8] = 1'b1;
      if ((taken_q[entry] && !installed_q[entry]) != (state == MS_INSTALL)) entry_bad[9] = 1'b1;
      if (installed_q[entry] != (state == MS_DONE)) entry_bad[10] = 1'b1;
      if (taken_q[entry] && !got_q[entry]) entry_bad[11] = 1'b1;
      if (installed_q[entry] && !taken_q[entry]) entry_bad[12] = 1'b1;
      if (u_mshr.busy[entry] && merged_q[entry] != count_t'(u_mshr.count_q[entry])) begin
        entry_bad[13] = 1'b1;
      end

      if (u_mshr.busy[entry] && u_mshr.line_q[entry][LINE_W-1:LINE_LOW_W] != '0) begin
        entry_bad[14] = 1'b1;
      end

      in_pipe = '0;
      for (int stage = 0; stage < INSTALL_U4; stage++) begin
        if (pipe_q[stage].valid && pipe_q[stage].mshr == mshr_idx_t'(entry)) begin
          in_pipe = in_pipe + 3'd1;
          if (pipe_q[stage].line != u_mshr.line_q[entry]) pipe_match = 1'b0;
        end
      end
      if (in_pipe != {2'b0, state == MS_INSTALL}) pipe_match = 1'b0;
    end
  end

  // The allocator offers exactly the free entries, and its registered picks
  // are those of the offered vector
  entry_vec_t                free;
  entry_vec_t                free_first;
  entry_vec_t                free_last;
  entry_vec_t                free_middle;
  mshr_idx_t                 free_first_idx;
  mshr_idx_t                 free_last_idx;
  logic       [MSHR_IDX_W:0] free_count;
  logic                      picks_match;

  always_comb begin
    free           = u_mshr.u_alloc.free_q;
    free_first     = '0;
    free_last      = '0;
    free_middle    = '0;
    free_first_idx = '0;
    free_last_idx  = '0;
    free_count     = '0;
    for (int entry = MSHR_N - 1; entry >= 0; entry--) begin
      if (free[entry]) begin
        free_first     = entry_vec_t'(1) << entry;
        free_first_idx = mshr_idx_t'(entry);
      end
    end
    for (int entry = 0; entry < MSHR_N; entry++) begin
      if (free[entry]) begin
        free_last     = entry_vec_t'(1) << entry;
        free_last_idx = mshr_idx_t'(entry);
      end
      free_count = free_count + (MSHR_IDX_W + 1)'(free[entry]);
    end
    for (int entry = MSHR_N - 1; entry >= 0; entry--) begin
      if (free[entry] && !free_first[entry] && !free_last[entry]) begin
        free_middle = entry_vec_t'(1) << entry;
      end
    end
    picks_match = free == ~u_mshr.busy && u_mshr.u_alloc.free_first_q == free_first &&
        u_mshr.u_alloc.free_last_q == free_last &&
        u_mshr.u_alloc.free_middle_q == free_middle &&
        u_mshr.u_alloc.free_first_idx_q == free_first_idx &&
        u_mshr.u_alloc.free_last_idx_q == free_last_idx &&
        u_mshr.u_alloc.free_any_q == (free_count >= 1) &&
        u_mshr.u_alloc.free_two_q == (free_count >= 2) &&
        u_mshr.u_alloc.free_three_q == (free_count >= 3);
  end

  logic compack_match;

  always_comb begin
    compack_match = 1'b1;
    for (int entry = 0; entry < MSHR_N; entry++) begin
      if (csent_q[entry] && !installed_q[entry]) compack_match = 1'b0;
      if (u_mshr.busy[entry] && u_mshr.compack_q[entry] != csent_q[entry]) compack_match = 1'b0;
    end
  end

  always_comb begin
    if (rst_ni) begin
      i_free_picks : assert (picks_match);
      i_compack : assert (compack_match);
      i_entries : assert (entry_bad == '0);
      i_pipe : assert (pipe_match);
      i_credit_total : assert (held_q + owed_q + grant_left_q == count_t'(GET_GRANT));
      i_home_bound : assert (owed_q <= count_t'(GET_GRANT) && grant_left_q <= count_t'(GET_GRANT));
      i_install_hold :
      assert (!u_mshr.install_hold_q || u_mshr.state_q[u_mshr.install_hold_idx_q] == MS_READY);
      i_two_seen : assert (u_mshr.get_credit_two_q == two_seen_q);
      i_spec_hold :
      assert (!(u_mshr.get_hold_q && u_mshr.spec_q[u_mshr.get_hold_idx_q]) || !two_seen_q ||
              held_q >= count_t'(PF_GET_CREDITS));
      i_get_hold : assert (!u_mshr.get_hold_q || u_mshr.get_pending[u_mshr.get_hold_idx_q]);
    end
  end

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------

  logic load_merged;
  logic load_refused;
  logic compack_wait;

  always_comb begin
    load_merged  = 1'b0;
    load_refused = 1'b0;
    compack_wait = 1'b0;
    for (int entry = 0; entry < MSHR_N; entry++) begin
      if (u_mshr.busy[entry] && joins[entry] != '0) load_merged = 1'b1;
      // Installed with every merged load released, and held by its CompAck
      if (installed_q[entry] && !csent_q[entry] && u_mshr.lq_mask_q[entry] == '0) begin
        compack_wait = 1'b1;
      end
    end
    for (int pipe = 0; pipe < LP_N; pipe++) begin
      if (lp_rsp[pipe].full) load_refused = 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      c_entry_opened : cover (|u_mshr.alloc_load);
      c_load_merged : cover (load_merged);
      c_load_refused : cover (load_refused);
      c_store_takeover : cover (u_mshr.sb_takeover);
      c_upgrade_sent : cover (get_accept && req.msg == REQ_UPGRADE);
      c_prefetch_sent : cover (get_accept && u_mshr.spec_q[req.txn[MSHR_IDX_W-1:0]]);
      c_upgrade_lost :
      cover (rspi_valid_i && rspi_i.msg == RSPI_DATA && out_msg_q[rspi_entry] == REQ_UPGRADE);
      c_install_taken : cover (install_accept);
      c_entry_retired : cover (retire.valid);
      c_compack_waits : cover (compack_wait);
      c_head_retry : cover (sb_retry);
      c_merged_retired : cover (retire.valid && merged_q[retire.mshr] != '0);
    end
  end

endmodule
