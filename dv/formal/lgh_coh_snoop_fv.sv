// ----------------------------------------------------------------------------
// lgh_coh_snoop_fv.sv
// Snoop buffer proof harness with home and pipe models
// ----------------------------------------------------------------------------

module lgh_coh_snoop_fv
  import lgh_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        snoop_i,
    input home_snp_t   home_snp_i,
    input logic        credit_i,
    input logic        ready_i,
    input up_snp_rsp_t answer_i,
    input logic        wb_owner_i,
    input logic        wb_dirty_i,
    input amo_hold_t   hold_i
);

  // verilog_format: off
  localparam int unsigned GRANT   = SNP_N;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned PIPE_N  = 5;
  // verilog_format: on

  // Encoding of SNP_ISSUED, which is local to lgh_coh_snoop
  localparam logic [2:0] SNP_ISSUED = 3'd2;

  typedef logic [COUNT_W-1:0] count_t;

  typedef struct packed {
    logic     valid;
    snp_idx_t idx;
  } stage_t;

  logic        coh_home_snp_credit;
  logic        coh_up_snp_valid;
  coh_snp_t    coh_up_snp;
  up_snp_rsp_t up_coh_snp_rsp_u5;
  logic        beat_valid;
  home_rspo_t  beat;
  stage_t      pipe_q              [PIPE_N];
  count_t      snoop_credits_q;
  count_t      grant_left_q;
  count_t      owed_q;
  logic        last_beat;
  logic        reset_seen_q;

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

  // --------------------------------------------------------------------------
  // Home model
  // --------------------------------------------------------------------------

  // The home sends a snoop only on a snoop credit it holds. It returns its
  // response buffer depth as credits in the first cycles after reset, then
  // one credit per answer after the answer's last beat.
  assign last_beat = beat_valid && (beat.beat || beat.msg != RSPO_SNOOP_DATA);

  always_comb begin
    if (rst_ni) begin
      assume (!snoop_i || snoop_credits_q != '0);
      assume (!credit_i || grant_left_q != '0 || owed_q != '0);
      // With LATE_GRANT defined the grant may trickle in, and p_release_returned
      // then fails because a grant credit frees an entry whose own credit is
      // still at the home.
`ifndef LATE_GRANT
      assume (credit_i || grant_left_q == '0);
`endif
      assume (home_snp_i.line[LINE_W-1:2] == '0);
      assume (!hold_i.valid || hold_i.line[LINE_W-1:2] == '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_credits_q <= '0;
      grant_left_q    <= count_t'(GRANT);
      owed_q          <= '0;
    end else begin
      snoop_credits_q <= snoop_credits_q + count_t'(coh_home_snp_credit) - count_t'(snoop_i);
      if (credit_i && grant_left_q != '0) begin
        grant_left_q <= grant_left_q - count_t'(1);
        owed_q       <= owed_q + count_t'(last_beat);
      end else begin
        owed_q <= owed_q + count_t'(last_beat) - count_t'(credit_i);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Update pipe model
  // --------------------------------------------------------------------------

  // An accepted snoop is answered in U5 with free message and data
  always_comb begin
    up_coh_snp_rsp_u5       = answer_i;
    up_coh_snp_rsp_u5.valid = pipe_q[PIPE_N-1].valid;
    up_coh_snp_rsp_u5.idx   = pipe_q[PIPE_N-1].idx;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < PIPE_N; stage++) pipe_q[stage] <= '0;
    end else begin
      pipe_q[0] <= '{valid: coh_up_snp_valid && ready_i, idx: coh_up_snp.idx};
      for (int stage = 1; stage < PIPE_N; stage++) pipe_q[stage] <= pipe_q[stage-1];
    end
  end

  // --------------------------------------------------------------------------
  // Unit under proof
  // --------------------------------------------------------------------------

  lgh_coh_snoop u_snoop (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .home_coh_snp_valid_i (snoop_i),
      .home_coh_snp_i       (home_snp_i),
      .coh_home_snp_credit_o(coh_home_snp_credit),
      .credit_i             (credit_i),
      .coh_up_snp_valid_o   (coh_up_snp_valid),
      .coh_up_snp_o         (coh_up_snp),
      .up_coh_snp_ready_i   (ready_i),
      .up_coh_snp_rsp_u5_i  (up_coh_snp_rsp_u5),
      .wb_owner_i           (wb_owner_i),
      .wb_dirty_i           (wb_dirty_i),
      .wb_poison_i          (1'b0),
      .wb_data_i            ('0),
      .amo_coh_hold_i       (hold_i),
      .coh_amo_snp_wait_o   (),
      .beat_valid_o         (beat_valid),
      .beat_o               (beat)
  );

  // --------------------------------------------------------------------------
  // Credit properties
  // --------------------------------------------------------------------------

  logic   [ SNP_N-1:0] valid_entries;
  count_t              held_snoops;
  count_t              sending_answers;
  count_t              done_answers;
  count_t              answers_back_q;
  logic                issued_match;
  logic                age_order;
  count_t              in_pipe;
  logic   [PIPE_N-1:0] pipe_valid;

  // Response credits returned for answers, less entries released on them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answers_back_q <= '0;
    end else begin
      answers_back_q <= answers_back_q + count_t'(credit_i && grant_left_q == '0) -
          count_t'(u_snoop.release_entry);
    end
  end

  always_comb begin
    valid_entries   = u_snoop.entry_valid;
    held_snoops     = '0;
    sending_answers = '0;
    done_answers    = '0;
    for (int entry = 0; entry < SNP_N; entry++) begin
      held_snoops     = held_snoops + count_t'(valid_entries[entry]);
      sending_answers = sending_answers + count_t'(u_snoop.entry_sending[entry]);
      done_answers    = done_answers + count_t'(u_snoop.entry_done[entry]);
    end

    for (int stage = 0; stage < PIPE_N; stage++) pipe_valid[stage] = pipe_q[stage].valid;

    // An issued entry is in the pipe model exactly once
    issued_match = 1'b1;
    for (int entry = 0; entry < SNP_N; entry++) begin
      in_pipe = '0;
      for (int stage = 0; stage < PIPE_N; stage++) begin
        in_pipe = in_pipe + count_t'(pipe_q[stage].valid && pipe_q[stage].idx == snp_idx_t'(entry));
      end
      if (in_pipe != count_t'(u_snoop.state_q[entry] == SNP_ISSUED)) issued_match = 1'b0;
    end

    // Valid entries are totally ordered by age
    age_order = 1'b1;
    for (int first = 0; first < SNP_N; first++) begin
      for (int second = 0; second < SNP_N; second++) begin
        if (first != second && valid_entries[first] && valid_entries[second] &&
            u_snoop.older_q[first][second] == u_snoop.older_q[second][first]) begin
          age_order = 1'b0;
        end
        for (int third = 0; third < SNP_N; third++) begin
          if (valid_entries[first] && valid_entries[second] && valid_entries[third] &&
              u_snoop.older_q[first][second] && u_snoop.older_q[second][third] &&
              !u_snoop.older_q[first][third]) begin
            age_order = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      p_credit_bound : assert (u_snoop.credit_q <= CREDIT_W'(GRANT));
      p_credit_spent : assert (!u_snoop.first_beat || u_snoop.credit_q != '0);
      p_snoop_credits :
      assert (snoop_credits_q + held_snoops +
                                count_t'(u_snoop.owed_q) + count_t'(u_snoop.credit_out_q) ==
                                count_t'(SNP_CREDITS));
      p_snoop_has_entry : assert (!snoop_i || valid_entries != '1);
      p_release_returned :
      assert (!u_snoop.release_entry || (credit_i && grant_left_q == '0) || answers_back_q != '0);

      // Credit accounting
      p_home_bound :
      assert (owed_q <= count_t'(GRANT) && grant_left_q <= count_t'(GRANT) &&
                             answers_back_q <= count_t'(SNP_N));
      p_credit_total :
      assert (count_t'(u_snoop.credit_q) + sending_answers + owed_q +
                               grant_left_q == count_t'(GRANT));
      p_done_total : assert (done_answers == owed_q + answers_back_q);
      p_issued : assert (issued_match);
      p_age_order : assert (age_order);
      p_one_sending : assert (sending_answers <= count_t'(1));

`ifndef LATE_GRANT
      p_answer_has_credit :
      assert (!(up_coh_snp_rsp_u5.valid || (|u_snoop.entry_queued)) ||
                                    u_snoop.credit_q != '0 || u_snoop.send_sending);

      // No answer can end before the home has returned its grant
      p_grant_first :
      assert (grant_left_q != count_t'(GRANT) || (snoop_credits_q == '0 && valid_entries == '0));
      p_grant_second : assert (grant_left_q < count_t'(GRANT - 1) || valid_entries == '0);
      p_grant_third : assert (grant_left_q < count_t'(GRANT - 2) || !(|pipe_valid));
      p_grant_fourth :
      assert (grant_left_q == '0 ||
                               (pipe_valid[PIPE_N-1:1] == '0 && done_answers == '0 &&
                                sending_answers == '0 && u_snoop.entry_queued == '0 &&
                                owed_q == '0 && answers_back_q == '0));
`endif
    end
  end

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------

  logic released_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) released_q <= 1'b0;
    else if (u_snoop.release_entry) released_q <= 1'b1;
  end

  always_comb begin
    if (rst_ni) begin
      c_snoop_accepted : cover (snoop_i);
      c_snoop_issued : cover (coh_up_snp_valid && ready_i);
      c_buffer_full : cover (valid_entries == '1);
      c_atomic_wait : cover (|u_snoop.entry_on_atomic_line);
      c_answer_queued : cover (|u_snoop.entry_queued);
      c_data_answer : cover (beat_valid && beat.msg == RSPO_SNOOP_DATA && beat.beat);
      c_entry_released : cover (u_snoop.release_entry);
      c_credit_returned : cover (released_q && coh_home_snp_credit);
    end
  end

endmodule
