// ----------------------------------------------------------------------------
// lgh_coh_rspo_fv.sv
// CompAck credit and queue proof harness
// ----------------------------------------------------------------------------

module lgh_coh_rspo_fv
  import lgh_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       credit_i,
    input logic       reserve_i,
    input logic       snoop_valid_i,
    input home_rspo_t snoop_beat_i,
    input logic       wb_valid_i,
    input home_rspo_t wb_beat_i
);

  // verilog_format: off
  localparam int unsigned GRANT     = 4;
  localparam int unsigned COMPACK_N = 8;
  localparam int unsigned COUNT_W   = 8;
  localparam int unsigned PIPE_N    = 5;
  // verilog_format: on

  typedef logic [COUNT_W-1:0] count_t;

  logic                     compack_ready;
  logic                     reserve;
  mshr_event_t              compack_u5;
  logic                     rspo_valid;
  home_rspo_t               rspo;
  logic                     compack_out;
  mshr_event_t              compack_sent;
  logic        [PIPE_N-1:0] pipe_q;
  count_t                   grant_left_q;
  count_t                   owed_q;
  count_t                   reserved_q;
  mshr_idx_t                push_seq_q;
  mshr_idx_t                send_seq_q;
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

  // --------------------------------------------------------------------------
  // Home and update pipe models
  // --------------------------------------------------------------------------

  // The home returns its grant in the first cycles after reset and then one
  // credit per CompAck received. A reservation in U0 becomes a CompAck in U5,
  // numbered in order so that the queue order can be read at the output.
  assign reserve     = reserve_i && compack_ready;
  assign compack_out = rspo_valid && rspo.msg == RSPO_COMP_ACK;

  always_comb begin
    if (rst_ni) begin
      assume (!credit_i || grant_left_q != '0 || owed_q != '0);
      assume (credit_i || grant_left_q == '0);
      assume (!snoop_valid_i || snoop_beat_i.msg != RSPO_COMP_ACK);
      assume (!wb_valid_i || wb_beat_i.msg != RSPO_COMP_ACK);
    end
  end

  always_comb begin
    compack_u5       = '0;
    compack_u5.valid = pipe_q[PIPE_N-1];
    compack_u5.mshr  = push_seq_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_q       <= '0;
      grant_left_q <= count_t'(GRANT);
      owed_q       <= '0;
      push_seq_q   <= '0;
    end else begin
      pipe_q <= {pipe_q[PIPE_N-2:0], reserve};
      if (compack_u5.valid) push_seq_q <= push_seq_q + mshr_idx_t'(1);
      if (credit_i && grant_left_q != '0) begin
        grant_left_q <= grant_left_q - count_t'(1);
        owed_q       <= owed_q + count_t'(compack_out);
      end else begin
        owed_q <= owed_q + count_t'(compack_out) - count_t'(credit_i);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Unit under proof
  // --------------------------------------------------------------------------

  lgh_coh_rspo u_rspo (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .credit_i             (credit_i),
      .compack_ready_o      (compack_ready),
      .compack_reserve_i    (reserve),
      .up_coh_compack_u5_i  (compack_u5),
      .snoop_valid_i        (snoop_valid_i),
      .snoop_beat_i         (snoop_beat_i),
      .wb_valid_i           (wb_valid_i),
      .wb_beat_i            (wb_beat_i),
      .wb_taken_o           (),
      .coh_home_rspo_valid_o(rspo_valid),
      .coh_home_rspo_o      (rspo),
      .compack_sent_o       (compack_sent)
  );

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
      send_seq_q <= '0;
    end else begin
      reserved_q <= reserved_q + count_t'(reserve) - count_t'(compack_out);
      if (compack_out) send_seq_q <= send_seq_q + mshr_idx_t'(1);
    end
  end

  always_comb begin
    if (rst_ni) begin
      p_credit_bound : assert (u_rspo.credit_q <= CREDIT_W'(GRANT));
      p_credit_spent : assert (!reserve || u_rspo.credit_q != '0);
      p_queue_bound : assert (reserved_q <= count_t'(COMPACK_N));
      p_compack_order : assert (!compack_out || rspo.tag == home_tag_t'(send_seq_q));
      p_compack_sent : assert (!compack_out || reserved_q != '0);

      // The MSHR file sees each CompAck in the cycle it is on the wires
      p_sent_event :
      assert (compack_sent.valid == compack_out &&
              (!compack_out || (home_tag_t'(compack_sent.mshr) == rspo.tag &&
                                compack_sent.line == rspo.line)));

      // Credit and queue accounting
      p_home_bound : assert (owed_q <= count_t'(GRANT) && grant_left_q <= count_t'(GRANT));
      p_credit_total :
      assert (count_t'(u_rspo.credit_q) + reserved_q + owed_q + grant_left_q == count_t'(GRANT));
      p_reserved_total : assert (reserved_q == count_t'(u_rspo.owed_q) + count_t'(compack_out));
      p_owed_total : assert (u_rspo.owed_q == 4'($countones(pipe_q)) + u_rspo.count_q);
      p_queue_seq :
      assert (push_seq_q - send_seq_q - mshr_idx_t'(compack_out) == mshr_idx_t'(u_rspo.count_q));
      p_queue_tail : assert (3'(u_rspo.tail_q - u_rspo.head_q) == 3'(u_rspo.count_q));
      for (int slot = 0; slot < COMPACK_N; slot++) begin
        assert (4'(slot) >= u_rspo.count_q ||
                u_rspo.compack_mshr_q[3'(u_rspo.head_q + 3'(slot))] ==
                send_seq_q + mshr_idx_t'(compack_out) + mshr_idx_t'(slot));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------

  always_comb begin
    if (rst_ni) begin
      c_compack_reserved : cover (reserve);
      c_compack_sent : cover (compack_out);
      c_credits_spent : cover (reserved_q == count_t'(GRANT));
      c_credit_reused : cover (compack_out && send_seq_q == mshr_idx_t'(GRANT));
      c_snoop_data_sent : cover (rspo_valid && rspo.msg == RSPO_SNOOP_DATA);
      c_wb_data_sent : cover (rspo_valid && rspo.msg == RSPO_WB_DATA);
      c_compack_waits : cover (u_rspo.count_q != '0 && rspo_valid && !compack_out);
    end
  end

endmodule
