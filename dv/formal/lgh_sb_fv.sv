// ----------------------------------------------------------------------------
// lgh_sb_fv.sv
// Store buffer proof harness and properties
// ----------------------------------------------------------------------------

module lgh_sb_fv
  import lgh_pkg::*;
(
    input logic   clk_i,
    input logic   rst_ni,
    input logic   sq_sb_valid_i,
    input sq_sb_t sq_sb_i,
    input logic   drain_ready_i,
    input logic   fail_i,
    input logic   shared_i,
    input logic   install_i,
    input logic   writable_i,
    input logic   mshr_ready_i,
    input logic   retire_i
);

  typedef struct packed {
    logic    valid;
    logic    drain;
    sb_idx_t idx;
  } stage_t;

  logic         sb_up_drain_valid;
  sb_drain_t    sb_up_drain;
  logic         up_sb_drain_ready;
  up_sb_fail_t  up_sb_fail_u2;
  up_sb_done_t  up_sb_done_u4;
  logic         sb_up_head_valid;
  sb_drain_t    sb_up_head;
  logic         sb_mshr_req_valid;
  sb_mshr_req_t sb_mshr_req;
  stage_t       u1_q;
  stage_t       u2_q;
  stage_t       u3_q;
  stage_t       u4_q;
  logic         own_pending_q;
  logic         install_start;
  logic         fail_now;
  logic         reset_seen_q;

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

  // Four lines are enough to reach every merge and no-merge case
  always_comb begin
    if (rst_ni) assume (sq_sb_i.pa[WORD_ADDR_W-1:LINE_OFF_W-WORD_OFF_W+2] == '0);
  end

  // Pairs come freely, each in the line of its older store by PA and VA
  always_comb begin
    if (rst_ni && sq_sb_i.pair) begin
      assume (sq_sb_i.pair_pa[WORD_ADDR_W-1:LINE_OFF_W-WORD_OFF_W] ==
              sq_sb_i.pa[WORD_ADDR_W-1:LINE_OFF_W-WORD_OFF_W]);
      assume (sq_sb_i.pair_va[VA_W-WORD_OFF_W-1:LINE_OFF_W-WORD_OFF_W] ==
              sq_sb_i.va[VA_W-WORD_OFF_W-1:LINE_OFF_W-WORD_OFF_W]);
    end
  end

  // --------------------------------------------------------------------------
  // Update pipe model
  // --------------------------------------------------------------------------

  // A drain is taken in U0, may fail in U2, and is performed in U4. A failing
  // drain drops the drain behind it in U1 and blocks U0, as the pipe does.
  assign fail_now          = u2_q.valid && u2_q.drain && fail_i;
  assign install_start     = own_pending_q && install_i;
  assign up_sb_drain_ready = drain_ready_i && !fail_now && !install_start;

  always_comb begin
    up_sb_fail_u2        = '0;
    up_sb_fail_u2.valid  = fail_now;
    up_sb_fail_u2.idx    = u2_q.idx;
    up_sb_fail_u2.shared = shared_i;
    up_sb_done_u4        = '0;
    up_sb_done_u4.valid  = u4_q.valid;
    up_sb_done_u4.idx    = u4_q.idx;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u1_q          <= '0;
      u2_q          <= '0;
      u3_q          <= '0;
      u4_q          <= '0;
      own_pending_q <= 1'b0;
    end else begin
      u1_q <= '0;
      if (sb_up_drain_valid && up_sb_drain_ready) begin
        u1_q <= '{valid: 1'b1, drain: 1'b1, idx: sb_up_drain.idx};
      end else if (install_start) begin
        u1_q <= '{valid: sb_up_head_valid && writable_i, drain: 1'b0, idx: sb_up_head.idx};
      end

      u2_q       <= u1_q;
      u2_q.valid <= u1_q.valid && !(fail_now && u1_q.drain);
      u3_q       <= u2_q;
      u3_q.valid <= u2_q.valid && !fail_now;
      u4_q       <= u3_q;

      if (sb_mshr_req_valid && mshr_ready_i) own_pending_q <= 1'b1;
      else if (install_start) own_pending_q <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Unit under proof
  // --------------------------------------------------------------------------

  lgh_sb u_sb (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .sq_sb_valid_i         (sq_sb_valid_i),
      .sq_sb_i               (sq_sb_i),
      .sb_sq_ready_o         (),
      .sb_sq_empty_o         (),
      .lp_sb_fwd_lt_i        ('0),
      .lp_sb_fwd_lm_i        ('0),
      .sb_lp_fwd_lm_o        (),
      .sb_up_drain_valid_o   (sb_up_drain_valid),
      .sb_up_drain_o         (sb_up_drain),
      .up_sb_drain_ready_i   (up_sb_drain_ready),
      .up_sb_fail_u2_i       (up_sb_fail_u2),
      .up_sb_done_u4_i       (up_sb_done_u4),
      .sb_up_head_valid_o    (sb_up_head_valid),
      .sb_up_head_o          (sb_up_head),
      .sb_mshr_req_valid_o   (sb_mshr_req_valid),
      .sb_mshr_req_o         (sb_mshr_req),
      .mshr_sb_req_ready_i   (mshr_ready_i),
      .mshr_sb_retire_valid_i(retire_i)
  );


  // --------------------------------------------------------------------------
  // Induction invariants
  // --------------------------------------------------------------------------

  // These tie the shadow entries and the pipe model to the store buffer
  // pointers so that the order properties close under induction.
  localparam int unsigned PTR_W = SB_IDX_W + 1;
  localparam int unsigned SEQ_W = SB_IDX_W + 2;

  // Encodings of own_state_e, which is local to lgh_sb
  localparam logic [1:0] OWN_IDLE = 2'd0;
  localparam logic [1:0] OWN_WAIT = 2'd3;

  localparam int unsigned STORE_W = SB_IDX_W + 3;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [STORE_W-1:0] store_t;

  stage_t [     3:0] stages;
  ptr_t              to_head;
  ptr_t              to_send;
  ptr_t              to_tail;
  ptr_t              in_flight;
  ptr_t              installs;
  logic              stage_order;
  logic              entry_match;
  logic              store_match;
  logic              sent_sealed;
  logic              install_alone;
  logic   [SB_N-1:0] drain_idx_vec;

  assign stages  = {u1_q, u2_q, u3_q, u4_q};
  assign to_head = u_sb.head_q - u_sb.retire_q;
  assign to_send = u_sb.send_q - u_sb.retire_q;
  assign to_tail = u_sb.tail_q - u_sb.retire_q;

  always_comb begin
    in_flight     = '0;
    stage_order   = 1'b1;
    install_alone = 1'b1;
    drain_idx_vec = '0;
    for (int stage = 0; stage < 4; stage++) begin
      if (stages[stage].valid && stages[stage].drain) begin
        if (stages[stage].idx != u_sb.head_idx + sb_idx_t'(in_flight)) stage_order = 1'b0;
        drain_idx_vec[stages[stage].idx] = 1'b1;
        in_flight = in_flight + ptr_t'(1);
      end
      if (stages[stage].valid && !stages[stage].drain) begin
        if (stages[stage].idx != u_sb.head_idx || u_sb.own_state_q != OWN_WAIT)
          install_alone = 1'b0;
      end
    end
    installs = '0;
    for (int stage = 0; stage < 4; stage++) begin
      if (stages[stage].valid && !stages[stage].drain) installs = installs + ptr_t'(1);
    end
    if (installs > ptr_t'(1) || (installs != '0 && in_flight != '0)) install_alone = 1'b0;

    sent_sealed = 1'b1;
    for (int entry = 0; entry < SB_N; entry++) begin
      if ({1'b0, u_sb.retire_offset[entry]} < to_send && !u_sb.sealed_q[entry]) begin
        sent_sealed = 1'b0;
      end
    end

    entry_match = 1'b1;
    for (int entry = 0; entry < SB_N; entry++) begin
      if (u_sb.pending[entry]) begin
        if (u_sb.u_lgh_sb_order_fv.seq_q[entry] != u_sb.u_lgh_sb_order_fv.done_count_q +
            seq_t'(u_sb.head_offset[entry])) begin
          entry_match = 1'b0;
        end
        if (u_sb.u_lgh_sb_order_fv.taken_q[entry] != u_sb.sealed_q[entry]) entry_match = 1'b0;
      end
    end

    // Store runs of the waiting entries follow one another from the next
    // store to be performed up to the youngest store taken in
    store_match = 1'b1;
    for (int entry = 0; entry < SB_N; entry++) begin
      if (u_sb.pending[entry]) begin
        if (sb_idx_t'(entry) == u_sb.head_idx) begin
          if (u_sb.u_lgh_sb_order_fv.first_q[entry] != u_sb.u_lgh_sb_order_fv.performed_q) begin
            store_match = 1'b0;
          end
        end else if (u_sb.u_lgh_sb_order_fv.first_q[entry] !=
                     u_sb.u_lgh_sb_order_fv.last_q[sb_idx_t'(entry) - sb_idx_t'(1)] +
                     store_t'(1)) begin
          store_match = 1'b0;
        end
      end
    end
    if (u_sb.head_q == u_sb.tail_q) begin
      if (u_sb.u_lgh_sb_order_fv.store_count_q != u_sb.u_lgh_sb_order_fv.performed_q) begin
        store_match = 1'b0;
      end
    end else if (u_sb.u_lgh_sb_order_fv.last_q[u_sb.young_idx] + store_t'(1) !=
                 u_sb.u_lgh_sb_order_fv.store_count_q) begin
      store_match = 1'b0;
    end
  end

  always_comb begin
    if (rst_ni) begin
      i_pointers : assert (to_head <= to_send && to_send <= to_tail && to_tail <= ptr_t'(SB_N));
      i_stored : assert (u_sb.u_lgh_sb_order_fv.stored_q == u_sb.pending);
      i_count :
      assert (u_sb.u_lgh_sb_order_fv.alloc_count_q - u_sb.u_lgh_sb_order_fv.done_count_q
                        == seq_t'(ptr_t'(u_sb.tail_q - u_sb.head_q)));
      i_entries : assert (entry_match);
      i_stores : assert (store_match);
      i_stage_order : assert (stage_order);
      i_in_flight : assert (ptr_t'(u_sb.send_q - u_sb.head_q) == in_flight);
      i_sent : assert (u_sb.sent_q == drain_idx_vec);
      i_install : assert (install_alone);
      i_own_pending :
      assert (!own_pending_q || (u_sb.own_state_q == OWN_WAIT &&
                                                 !(u1_q.valid || u2_q.valid || u3_q.valid ||
                                                   u4_q.valid)));
      i_written_sealed : assert ((u_sb.live & ~u_sb.pending & ~u_sb.sealed_q) == '0);
      i_sent_sealed : assert (sent_sealed);
      i_owner_sealed :
      assert (u_sb.own_state_q == OWN_IDLE ||
                               (u_sb.send_q != u_sb.tail_q && u_sb.sealed_q[u_sb.send_idx]));
    end
  end

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------

  always_comb begin
    if (rst_ni) begin
      c_store_allocated : cover (u_sb.alloc);
      c_store_merged : cover (u_sb.merge);
      c_pair_allocated : cover (u_sb.alloc && u_sb.in_pair);
      c_pair_merged : cover (u_sb.merge && u_sb.in_pair);
      c_pair_at_drain :
      cover (sq_sb_valid_i && u_sb.in_pair && u_sb.alloc && u_sb.used != '0 &&
             u_sb.line_q[u_sb.young_idx] == u_sb.in_line && !u_sb.sealed_q[u_sb.young_idx]);
      c_pair_refused : cover (sq_sb_valid_i && u_sb.in_pair && !u_sb.sb_sq_ready_o);
      c_buffer_full : cover (to_tail == ptr_t'(SB_N));
      c_drain_taken : cover (sb_up_drain_valid && up_sb_drain_ready);
      c_drain_failed : cover (fail_now);
      c_drain_dropped : cover (fail_now && u1_q.valid && u1_q.drain);
      c_drain_done : cover (up_sb_done_u4.valid);
      c_owner_request : cover (sb_mshr_req_valid && mshr_ready_i);
      c_owner_install : cover (install_start && sb_up_head_valid && writable_i);
      c_install_done : cover (up_sb_done_u4.valid && !u4_q.drain);
    end
  end

endmodule
