// ----------------------------------------------------------------------------
// lgh_coh_snoop.sv
// Snoop buffer, snoop answers and snoop credits
// ----------------------------------------------------------------------------

module lgh_coh_snoop
  import lgh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Home snoop channel
    input  logic      home_coh_snp_valid_i,
    input  home_snp_t home_coh_snp_i,
    output logic      coh_home_snp_credit_o,
    input  logic      credit_i,

    // Update pipe
    output logic        coh_up_snp_valid_o,
    output coh_snp_t    coh_up_snp_o,
    input  logic        up_coh_snp_ready_i,
    // The writeback index is used by the writeback buffer
    /* verilator lint_off UNUSEDSIGNAL */
    input  up_snp_rsp_t up_coh_snp_rsp_u5_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Writeback entry of an answer with from_wb set
    input logic       wb_owner_i,
    input logic       wb_dirty_i,
    input logic       wb_poison_i,
    input line_data_t wb_data_i,

    // An LR and an AMO hold alike
    /* verilator lint_off UNUSEDSIGNAL */
    input  amo_hold_t   amo_coh_hold_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output line_event_t coh_amo_snp_wait_o,

    // Response-out beat
    output logic       beat_valid_o,
    output home_rspo_t beat_o
);

  // verilog_format: off
  localparam int unsigned OWED_W = $clog2(SNP_N + 1);
  // verilog_format: on

  typedef enum logic [2:0] {
    SNP_FREE     = 3'd0,
    SNP_WAIT     = 3'd1,
    SNP_ISSUED   = 3'd2,
    SNP_ANSWERED = 3'd3,
    SNP_SENDING  = 3'd4,
    SNP_DONE     = 3'd5
  } snp_state_e;

  typedef struct packed {
    rspo_msg_e  msg;
    logic       dirty;
    logic       poison;
    line_data_t data;
  } answer_t;

  // Entries, with older_q[a][b] set when entry a arrived before entry b
  snp_state_e                           state_q              [SNP_N];
  snp_msg_e                             msg_q                [SNP_N];
  line_addr_t                           line_q               [SNP_N];
  home_tag_t                            tag_q                [SNP_N];
  answer_t                              answer_q             [SNP_N];
  logic       [   SNP_N-1:0][SNP_N-1:0] older_q;

  logic       [   SNP_N-1:0]            entry_free;
  logic       [   SNP_N-1:0]            entry_valid;
  logic       [   SNP_N-1:0]            entry_waiting;
  logic       [   SNP_N-1:0]            entry_queued;
  logic       [   SNP_N-1:0]            entry_sending;
  logic       [   SNP_N-1:0]            entry_done;
  snp_idx_t                             alloc_idx;

  // Presentation to U0
  logic       [   SNP_N-1:0]            entry_held;
  logic       [   SNP_N-1:0]            entry_behind;
  logic       [   SNP_N-1:0]            entry_on_atomic_line;
  logic       [   SNP_N-1:0]            entry_eligible;
  logic       [   SNP_N-1:0]            issue_pick;
  snp_idx_t                             issue_idx;
  logic                                 issue;

  // Answers
  answer_t                              u5_answer;
  logic       [   SNP_N-1:0]            queued_pick;
  snp_idx_t                             queued_idx;
  snp_idx_t                             sending_idx;
  logic       [CREDIT_W-1:0]            credit_q;
  logic                                 send_sending;
  logic                                 send_queued;
  logic                                 send_bypass;
  logic                                 first_beat;
  snp_idx_t                             send_idx;
  answer_t                              send_answer;
  logic                                 send_two_beats;

  // Release and credit return
  logic       [   SNP_N-1:0]            release_pick;
  logic                                 release_entry;
  logic       [  OWED_W-1:0]            owed_q;
  logic       [  OWED_W-1:0]            owed_total;
  logic                                 credit_out_q;

  // --------------------------------------------------------------------------
  // Entry status
  // --------------------------------------------------------------------------

  function automatic logic [SNP_N-1:0] oldest(logic [SNP_N-1:0] candidates,
                                              logic [SNP_N-1:0][SNP_N-1:0] older);
    logic [SNP_N-1:0] pick;
    for (int entry = 0; entry < SNP_N; entry++) begin
      pick[entry] = candidates[entry];
      for (int other = 0; other < SNP_N; other++) begin
        if (candidates[other] && older[other][entry]) begin
          pick[entry] = 1'b0;
        end
      end
    end
    return pick;
  endfunction

  function automatic snp_idx_t encode(logic [SNP_N-1:0] onehot);
    snp_idx_t idx;
    idx = '0;
    for (int entry = 0; entry < SNP_N; entry++) begin
      if (onehot[entry]) begin
        idx = snp_idx_t'(entry);
      end
    end
    return idx;
  endfunction

  always_comb begin
    for (int entry = 0; entry < SNP_N; entry++) begin
      entry_free[entry]    = (state_q[entry] == SNP_FREE);
      entry_waiting[entry] = (state_q[entry] == SNP_WAIT);
      entry_queued[entry]  = (state_q[entry] == SNP_ANSWERED);
      entry_sending[entry] = (state_q[entry] == SNP_SENDING);
      entry_done[entry]    = (state_q[entry] == SNP_DONE);
    end
    entry_valid = ~entry_free;
  end

  always_comb begin
    alloc_idx = '0;
    for (int entry = SNP_N - 1; entry >= 0; entry--) begin
      if (entry_free[entry]) begin
        alloc_idx = snp_idx_t'(entry);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Presentation to U0
  // --------------------------------------------------------------------------

  // A snoop waits for a hold on its own line and for older snoops to that
  // line, and for nothing else.
  always_comb begin
    for (int entry = 0; entry < SNP_N; entry++) begin
      entry_held[entry]   = amo_coh_hold_i.valid && (amo_coh_hold_i.line == line_q[entry]);
      entry_behind[entry] = 1'b0;
      for (int other = 0; other < SNP_N; other++) begin
        if (entry_waiting[other] && older_q[other][entry] && (line_q[other] == line_q[entry])) begin
          entry_behind[entry] = 1'b1;
        end
      end
    end
    entry_eligible = entry_waiting & ~entry_held & ~entry_behind;
    issue_pick     = oldest(entry_eligible, older_q);
    issue_idx      = encode(issue_pick);
  end

  assign coh_up_snp_valid_o = |entry_eligible;
  assign coh_up_snp_o.idx   = issue_idx;
  assign coh_up_snp_o.msg   = msg_q[issue_idx];
  assign coh_up_snp_o.line  = line_q[issue_idx];
  assign issue              = coh_up_snp_valid_o && up_coh_snp_ready_i;

  // Any waiting snoop to the atomic unit's line counts, held or not, so that
  // an AMO or LR never starts to hold a line a snoop has asked for.
  always_comb begin
    entry_on_atomic_line = '0;
    for (int entry = 0; entry < SNP_N; entry++) begin
      entry_on_atomic_line[entry] = entry_waiting[entry] && (line_q[entry] == amo_coh_hold_i.line);
    end
  end

  assign coh_amo_snp_wait_o.valid = |entry_on_atomic_line;
  assign coh_amo_snp_wait_o.line  = amo_coh_hold_i.line;

  // --------------------------------------------------------------------------
  // Answer from U5
  // --------------------------------------------------------------------------

  // With from_wb set the writeback entry settles the message
  always_comb begin
    u5_answer.msg    = up_coh_snp_rsp_u5_i.msg;
    u5_answer.dirty  = up_coh_snp_rsp_u5_i.dirty;
    u5_answer.poison = up_coh_snp_rsp_u5_i.poison;
    u5_answer.data   = up_coh_snp_rsp_u5_i.data;
    if (up_coh_snp_rsp_u5_i.from_wb) begin
      if (up_coh_snp_rsp_u5_i.msg == RSPO_INV_ACK) begin
        u5_answer.msg = RSPO_INV_ACK;
      end else if (wb_owner_i) begin
        u5_answer.msg = RSPO_SNOOP_DATA;
      end else begin
        u5_answer.msg = RSPO_SNOOP_ACK;
      end
      u5_answer.dirty  = wb_dirty_i && (u5_answer.msg == RSPO_SNOOP_DATA);
      u5_answer.poison = wb_poison_i;
      u5_answer.data   = wb_data_i;
    end
  end

  // --------------------------------------------------------------------------
  // Answer beats
  // --------------------------------------------------------------------------

  // The second beat of an answer goes first, then answers queued behind it,
  // then a fresh answer straight from U5. A first beat takes the credit.
  always_comb begin
    queued_pick = oldest(entry_queued, older_q);
    queued_idx = encode(queued_pick);
    sending_idx = encode(entry_sending);

    send_sending = |entry_sending;
    send_queued = !send_sending && (|entry_queued) && (credit_q != '0);
    send_bypass  = !send_sending && !(|entry_queued) && up_coh_snp_rsp_u5_i.valid &&
        (credit_q != '0);

    send_idx = sending_idx;
    send_answer = answer_q[sending_idx];
    if (send_queued) begin
      send_idx    = queued_idx;
      send_answer = answer_q[queued_idx];
    end else if (send_bypass) begin
      send_idx    = up_coh_snp_rsp_u5_i.idx;
      send_answer = u5_answer;
    end
    send_two_beats = (send_answer.msg == RSPO_SNOOP_DATA);
  end

  assign first_beat   = send_queued || send_bypass;
  assign beat_valid_o = send_sending || first_beat;

  always_comb begin
    beat_o        = '0;
    beat_o.msg    = send_answer.msg;
    beat_o.line   = line_q[send_idx];
    beat_o.tag    = tag_q[send_idx];
    beat_o.beat   = send_sending;
    beat_o.dirty  = send_answer.dirty;
    beat_o.poison = send_answer.poison;
    beat_o.data   = send_sending ? send_answer.data[BEAT_W+:BEAT_W] : send_answer.data[0+:BEAT_W];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else if (credit_i || first_beat) begin
      credit_q <= credit_q + CREDIT_W'(credit_i) - CREDIT_W'(first_beat);
    end
  end

  // --------------------------------------------------------------------------
  // Release and snoop credit
  // --------------------------------------------------------------------------

  // Each returned snoop-response credit frees the oldest entry whose answer
  // has left. Credits granted after reset find no such entry and free none.
  assign release_pick = oldest(entry_done, older_q) & {SNP_N{credit_i}};
  assign release_entry = |release_pick;

  // The flop resets to 1 so that the first credit leaves in the first cycle
  // after reset, and the output is gated while reset is asserted.
  assign owed_total = owed_q + OWED_W'(release_entry);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q       <= OWED_W'(SNP_CREDITS - 1);
      credit_out_q <= 1'b1;
    end else begin
      credit_out_q <= (owed_total != '0);
      owed_q       <= owed_total - OWED_W'(owed_total != '0);
    end
  end

  assign coh_home_snp_credit_o = credit_out_q && rst_ni;

  // --------------------------------------------------------------------------
  // Entry state
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < SNP_N; entry++) begin
        state_q[entry] <= SNP_FREE;
        msg_q[entry]   <= SNP_INV;
        line_q[entry]  <= '0;
        tag_q[entry]   <= '0;
      end
      older_q <= '0;
    end else begin
      for (int entry = 0; entry < SNP_N; entry++) begin
        // Arrival
        if (home_coh_snp_valid_i && (alloc_idx == snp_idx_t'(entry))) begin
          state_q[entry] <= SNP_WAIT;
          msg_q[entry]   <= home_coh_snp_i.msg;
          line_q[entry]  <= home_coh_snp_i.line;
          tag_q[entry]   <= home_coh_snp_i.tag;
          older_q[entry] <= '0;
          for (int other = 0; other < SNP_N; other++) begin
            if (other != entry) begin
              older_q[other][entry] <= entry_valid[other];
            end
          end
        end

        if (issue && (issue_idx == snp_idx_t'(entry))) begin
          state_q[entry] <= SNP_ISSUED;
        end

        if (up_coh_snp_rsp_u5_i.valid && (up_coh_snp_rsp_u5_i.idx == snp_idx_t'(entry))) begin
          state_q[entry] <= SNP_ANSWERED;
        end

        // First beat sent
        if (first_beat && (send_idx == snp_idx_t'(entry))) begin
          state_q[entry] <= send_two_beats ? SNP_SENDING : SNP_DONE;
        end

        if (send_sending && entry_sending[entry]) begin
          state_q[entry] <= SNP_DONE;
        end

        if (release_pick[entry]) begin
          state_q[entry] <= SNP_FREE;
        end
      end
    end
  end

  // Answer data is not reset
  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < SNP_N; entry++) begin
      if (up_coh_snp_rsp_u5_i.valid && (up_coh_snp_rsp_u5_i.idx == snp_idx_t'(entry))) begin
        answer_q[entry] <= u5_answer;
      end
    end
  end

endmodule
