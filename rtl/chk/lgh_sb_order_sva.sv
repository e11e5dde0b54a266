// ----------------------------------------------------------------------------
// lgh_sb_order_sva.sv
// Store buffer order assertions for simulation
// ----------------------------------------------------------------------------

// Assertions sample the reset synchronously in disable iff, which lint would
// otherwise report.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module lgh_sb_order_sva
  import lgh_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input sb_idx_t     tail_idx,
    input sb_idx_t     young_idx,
    input sb_idx_t     send_idx,
    input sb_idx_t     head_idx,
    input logic        alloc,
    input logic        merge,
    input logic        in_pair,
    input logic        drain_valid,
    input logic        up_sb_drain_ready_i,
    input logic        sb_mshr_req_valid_o,
    input up_sb_done_t up_sb_done_u4_i
);

  localparam int unsigned SEQ_W = SB_IDX_W + 2;
  localparam int unsigned STORE_W = SB_IDX_W + 3;

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [STORE_W-1:0] store_t;

  logic   [SB_N-1:0] stored_q;
  logic   [SB_N-1:0] taken_q;
  seq_t   [SB_N-1:0] seq_q;
  seq_t              alloc_count_q;
  seq_t              done_count_q;
  store_t [SB_N-1:0] first_q;
  store_t [SB_N-1:0] last_q;
  store_t            store_count_q;
  store_t            performed_q;
  store_t            in_last;
  logic              drain_take;

  assign drain_take = drain_valid && up_sb_drain_ready_i;
  assign in_last    = store_count_q + store_t'(in_pair);

  // --------------------------------------------------------------------------
  // Shadow entries
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_q      <= '0;
      taken_q       <= '0;
      seq_q         <= '0;
      alloc_count_q <= '0;
      done_count_q  <= '0;
    end else begin
      if (up_sb_done_u4_i.valid) begin
        stored_q[up_sb_done_u4_i.idx] <= 1'b0;
        done_count_q                  <= done_count_q + seq_t'(1);
      end

      if (drain_take) taken_q[send_idx] <= 1'b1;

      if (sb_mshr_req_valid_o) taken_q[head_idx] <= 1'b1;

      if (alloc) begin
        stored_q[tail_idx] <= 1'b1;
        taken_q[tail_idx]  <= 1'b0;
        seq_q[tail_idx]    <= alloc_count_q;
        alloc_count_q      <= alloc_count_q + seq_t'(1);
      end
    end
  end

  // Stores numbered in program order, a pair taking two numbers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q       <= '0;
      last_q        <= '0;
      store_count_q <= '0;
      performed_q   <= '0;
    end else begin
      if (up_sb_done_u4_i.valid) performed_q <= last_q[up_sb_done_u4_i.idx] + store_t'(1);

      if (alloc || merge) store_count_q <= in_last + store_t'(1);

      if (alloc) begin
        first_q[tail_idx] <= store_count_q;
        last_q[tail_idx]  <= in_last;
      end else if (merge) begin
        last_q[young_idx] <= in_last;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stores performed once and in order
  // --------------------------------------------------------------------------

  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc |-> !stored_q[tail_idx]);

  a_done_stored :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   up_sb_done_u4_i.valid |-> stored_q[up_sb_done_u4_i.idx]);

  a_done_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   up_sb_done_u4_i.valid |-> seq_q[up_sb_done_u4_i.idx] == done_count_q);

  a_done_next_store :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   up_sb_done_u4_i.valid |-> first_q[up_sb_done_u4_i.idx] == performed_q);

  // --------------------------------------------------------------------------
  // Merges
  // --------------------------------------------------------------------------

  a_merge_next_store :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   merge |-> last_q[young_idx] + store_t'(1) == store_count_q);

  a_merge_young :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   merge |-> stored_q[young_idx] && seq_q[young_idx] == alloc_count_q - seq_t'(1));

  a_merge_untaken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) merge |-> !taken_q[young_idx]);

  a_merge_not_now :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   merge && drain_take |-> send_idx != young_idx);

  // --------------------------------------------------------------------------
  // Drains and ownership requests
  // --------------------------------------------------------------------------

  a_drain_stored :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_take |-> stored_q[send_idx]);

  a_request_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sb_mshr_req_valid_o |-> stored_q[head_idx] && seq_q[head_idx] == done_count_q);

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind lgh_sb lgh_sb_order_sva u_lgh_sb_order_sva (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .tail_idx           (tail_idx),
    .young_idx          (young_idx),
    .send_idx           (send_idx),
    .head_idx           (head_idx),
    .alloc              (alloc),
    .merge              (merge),
    .in_pair            (in_pair),
    .drain_valid        (drain_valid),
    .up_sb_drain_ready_i(up_sb_drain_ready_i),
    .sb_mshr_req_valid_o(sb_mshr_req_valid_o),
    .up_sb_done_u4_i    (up_sb_done_u4_i)
);
