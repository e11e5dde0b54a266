// ----------------------------------------------------------------------------
// lgh_lq_fv.sv
// Load queue squash proof harness with core model
// ----------------------------------------------------------------------------

module lgh_lq_fv
  import lgh_pkg::*;
#(
    parameter int unsigned SP_N = 2
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic        [  DISP_N-1:0] disp_valid_i,
    input disp_t       [  DISP_N-1:0] disp_i,
    input sq_pos_t     [  DISP_N-1:0] disp_sq_i,
    input commit_t                    commit_i,
    input logic                       flush_valid_i,
    input flush_t                     flush_i,
    input lq_pos_t     [    LP_N-1:0] info_idx_i,
    input lp_lq_wb_t   [    LP_N-1:0] wb_i,
    input line_event_t                inv_i,
    input set_event_t                 lost_i,
    input sp_viol_t    [    SP_N-1:0] viol_i,
    input sp_sq_wr_t   [    SP_N-1:0] addr_i,
    input logic        [    SP_N-1:0] std_valid_i,
    input st_data_t    [    SP_N-1:0] std_i,
    input tlb_wake_t                  tlb_wake_i,
    input mshr_event_t                installed_i,
    input mshr_event_t                retire_i,
    input logic                       wb_retire_i,
    input up_sb_done_t                drain_done_i,
    input logic                       scrub_done_i,
    input sq_order_t                  order_i,
    input logic                       order_done_i,
    input logic                       rvwmo_i,
    input sq_rd_order_t               rd_order_i,
    input logic        [LQ_IDX_W-1:0] watch_i
);

  // verilog_format: off
  localparam int unsigned PTR_W      = LQ_IDX_W + 1;
  localparam int unsigned LIMIT      = LQ_N - DISP_N;
  localparam int unsigned WAKE_TAG_W = 6;
  // verilog_format: on

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [LQ_IDX_W-1:0] idx_t;
  typedef logic [WAKE_TAG_W-1:0] wake_tag_t;

  lq_pos_t [DISP_N-1:0] disp_pos;
  logic                 disp_ready;
  logic                 squash_valid;
  squash_t              squash;
  logic                 reset_seen_q;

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
  // Core model
  // --------------------------------------------------------------------------

  // The core dispatches only while the LQ is ready, commits loads that it
  // holds, flushes no committed load, and commits no load at or after the
  // one a squash names. Load pipes never write back one entry from both
  // pipes in a cycle, and a first half that hands its bytes over parks with
  // WAKE_NEXT, as the load pipe checker asserts.
  ptr_t              head_q;
  ptr_t              tail_q;
  logic              mode_q;
  ptr_t              used;
  ptr_t              flush_offset;
  ptr_t              squash_offset;
  ptr_t [  SP_N-1:0] viol_offset;
  logic [DISP_N-1:0] disp_load;
  ptr_t [DISP_N-1:0] disp_ptr;
  ptr_t              disp_count;

  assign used          = tail_q - head_q;
  assign flush_offset  = ptr_t'(flush_i.lq) - head_q;
  assign squash_offset = ptr_t'(squash.lq) - head_q;

  always_comb begin
    for (int port = 0; port < SP_N; port++) begin
      viol_offset[port] = ptr_t'(viol_i[port].lq_younger) - head_q;
    end
  end

  always_comb begin
    disp_count = '0;
    for (int slot = 0; slot < DISP_N; slot++) begin
      disp_load[slot] = disp_valid_i[slot] && disp_i[slot].op == MOP_LOAD;
      disp_ptr[slot]  = tail_q + disp_count;
      disp_count      = disp_count + ptr_t'(disp_load[slot]);
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (disp_ready || disp_valid_i == '0);
      assume (ptr_t'(commit_i.ld_count) <= used);
      assume (!flush_valid_i ||
              (flush_offset >= ptr_t'(commit_i.ld_count) && flush_offset <= used));
      assume (!squash_valid || ptr_t'(commit_i.ld_count) <= squash_offset);
      assume (!(wb_i[0].valid && wb_i[1].valid && wb_i[0].lq.idx == wb_i[1].lq.idx));

      // Each store in SM names the first load younger than itself, which
      // lies in the queue or at its tail
      for (int port = 0; port < SP_N; port++) begin
        assume (!viol_i[port].valid || viol_offset[port] <= used);
      end

      // The mode changes only with the LQ empty and no dispatch, the oldest
      // read-ordering operation is an ordering operation, and the halves of a
      // split load say so
      assume (rvwmo_i == mode_q || (used == '0 && disp_valid_i == '0));
      for (int pipe = 0; pipe < LP_N; pipe++) begin
        assume (!(wb_i[pipe].second || wb_i[pipe].half_done) || wb_i[pipe].split);
        assume (!(wb_i[pipe].valid && wb_i[pipe].half_done) ||
                (wb_i[pipe].outcome == LDO_PARK && wb_i[pipe].wake == WAKE_NEXT));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= 1'b0;
    end else begin
      mode_q <= rvwmo_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
    end else begin
      head_q <= head_q + ptr_t'(commit_i.ld_count);
      tail_q <= flush_valid_i ? ptr_t'(flush_i.lq) : tail_q + disp_count;
    end
  end

  // --------------------------------------------------------------------------
  // Unit under proof
  // --------------------------------------------------------------------------

  lgh_lq #(
      .SP_N(SP_N)
  ) u_lq (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .core_lq_rvwmo_i       (rvwmo_i),
      .core_lq_disp_valid_i  (disp_valid_i),
      .core_lq_disp_i        (disp_i),
      .sq_lq_disp_pos_i      (disp_sq_i),
      .lq_disp_pos_o         (disp_pos),
      .lq_disp_ready_o       (disp_ready),
      .core_lq_commit_i      (commit_i),
      .core_lq_flush_valid_i (flush_valid_i),
      .core_lq_flush_i       (flush_i),
      .lp_lq_info_idx_la_i   (info_idx_i),
      .lq_lp_info_la_o       (),
      .lq_lp_replay_soon_o   (),
      .lq_lp_replay_la_o     (),
      .lp_lq_wb_le_i         (wb_i),
      .up_lq_inv_u4_i        (inv_i),
      .up_lq_lost_u4_i       (lost_i),
      .sp_lq_viol_sm_i       (viol_i),
      .sp_lq_addr_sm_i       (addr_i),
      .core_lq_std_valid_i   (std_valid_i),
      .core_lq_std_i         (std_i),
      .tlb_lq_wake_i         (tlb_wake_i),
      .up_lq_installed_u4_i  (installed_i),
      .mshr_lq_retire_i      (retire_i),
      .coh_lq_wb_retire_i    (wb_retire_i),
      .up_lq_drain_done_u4_i (drain_done_i),
      .up_lq_scrub_done_u4_i (scrub_done_i),
      .sq_lq_order_i         (order_i),
      .sq_lq_ord_done_i      (order_done_i),
      .sq_lq_rd_order_i      (rd_order_i),
      .lq_mshr_free_o        (),
      .lq_core_squash_valid_o(squash_valid),
      .lq_core_squash_o      (squash),
      .lq_ssp_viol_o         ()
  );

  // --------------------------------------------------------------------------
  // Watched load
  // --------------------------------------------------------------------------

  // One entry, chosen freely and held, stands for every entry
  idx_t       watch_q;
  logic       watch_valid_q;
  lq_pos_t    watch_pos_q;
  sq_pos_t    watch_sq_q;
  logic       watch_exec_q;
  logic       watch_fill_q;
  logic       watch_wait_q;
  logic       watch_held_q;
  wake_tag_t  watch_tag_q;
  logic       watch_filled;
  logic       watch_install;
  logic       wb_fill;
  line_addr_t watch_line_q;
  word_addr_t watch_word_q;
  byte_mask_t watch_bytes_q;
  logic       [SP_N-1:0] watch_viol;
  logic       [SP_N-1:0] watch_wb_viol;
  logic       watch_viol_any;
  logic       watch_wb_viol_any;
  logic       watch_mark_q;
  logic       watch_due_q;
  ptr_t       watch_offset;
  logic       watch_free;
  logic       watch_oldest;
  logic       watch_exempt;
  logic       watch_hit;
  logic       watch_wb_hit;
  logic       watch_wb;
  lp_lq_wb_t  watch_wb_data;
  logic       watch_value_q;
  logic       watch_known_q;
  logic       watch_split_q;
  logic       watch_rule;
  logic       watch_keep;

  assign watch_offset = ptr_t'(watch_pos_q) - head_q;
  assign watch_free = watch_valid_q && (watch_offset < ptr_t'(commit_i.ld_count) ||
                                        (flush_valid_i && watch_offset >= flush_offset));

  // Rule 2 exempts the oldest load left after this cycle's commits
  assign watch_oldest = watch_offset == ptr_t'(commit_i.ld_count);
  assign watch_exempt = watch_oldest && !(order_i.valid && sq_older(order_i.sq, watch_sq_q));

  assign watch_hit = (inv_i.valid && inv_i.line == watch_line_q) ||
      (lost_i.valid && lost_i.set == watch_line_q[SET_W-1:0]);

  // RVWMO rule over the older entries of the queue. A split load without its
  // value counts as having an unknown address.
  always_comb begin
    logic on_line;
    logic in_set;
    on_line = inv_i.valid && inv_i.line == watch_line_q;
    in_set = lost_i.valid && lost_i.set == watch_line_q[SET_W-1:0];
    watch_rule = rd_order_i.valid && sq_older(rd_order_i.sq, watch_sq_q);
    for (int entry = 0; entry < LQ_N; entry++) begin
      ptr_t offset;
      offset = ptr_t'(idx_t'(idx_t'(entry) - head_q[LQ_IDX_W-1:0]));
      if (offset < watch_offset && offset >= ptr_t'(commit_i.ld_count) && offset < used &&
          !u_lq.value_q[entry] &&
          (!u_lq.known_q[entry] || u_lq.split_q[entry] ||
           (on_line && u_lq.word_q[entry][WORD_ADDR_W-1:LINE_OFF_W-WORD_OFF_W] == inv_i.line) ||
           (in_set && u_lq.word_q[entry][LINE_OFF_W-WORD_OFF_W+:SET_W] == lost_i.set))) begin
        watch_rule = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (!(rd_order_i.valid && sq_older(rd_order_i.sq, watch_sq_q)) ||
              (order_i.valid && sq_older(order_i.sq, watch_sq_q)));
    end
  end

  assign watch_keep = mode_q && watch_valid_q && !watch_free && watch_exec_q && !watch_split_q &&
      watch_hit && !watch_rule;

  // A load written back with its value in the cycle of a broadcast for its
  // line is marked as if it had executed before
  assign watch_wb_hit = watch_wb && watch_wb_data.outcome == LDO_DONE && (
      (inv_i.valid && inv_i.line == watch_wb_data.pa[PA_W-1:LINE_OFF_W]) ||
      (lost_i.valid && lost_i.set == watch_wb_data.pa[LINE_OFF_W+:SET_W]));

  always_comb begin
    watch_wb      = 1'b0;
    watch_wb_data = '0;
    for (int pipe = 0; pipe < LP_N; pipe++) begin
      if (wb_i[pipe].valid && wb_i[pipe].lq == watch_pos_q) begin
        watch_wb      = watch_valid_q && !watch_free;
        watch_wb_data = wb_i[pipe];
      end
    end
  end

  // Rule 5 from each search port, on the first word of the load. The second
  // words of split loads are left out, which only drops marks.
  always_comb begin
    watch_viol_any    = 1'b0;
    watch_wb_viol_any = 1'b0;
    for (int port = 0; port < SP_N; port++) begin
      watch_viol[port] = watch_exec_q && viol_i[port].valid &&
          watch_offset >= viol_offset[port] && watch_word_q == viol_i[port].pa &&
          |(watch_bytes_q & viol_i[port].mask);
      watch_wb_viol[port] = watch_wb && watch_wb_data.outcome == LDO_DONE &&
          viol_i[port].valid && watch_offset >= viol_offset[port] &&
          ((watch_wb_data.pa[PA_W-1:WORD_OFF_W] == viol_i[port].pa &&
            |(watch_wb_data.pass_mask & viol_i[port].mask)) ||
           (watch_wb_data.pa[PA_W-1:WORD_OFF_W] == viol_i[port].second_pa &&
            |(watch_wb_data.pass_mask & viol_i[port].second_mask)));
      watch_viol_any    = watch_viol_any || watch_viol[port];
      watch_wb_viol_any = watch_wb_viol_any || watch_wb_viol[port];
    end
  end

  // Rule 3 makes a load parked on its fill executed once the line is
  // installed, and a load that holds the line gives it up when it parks again
  assign watch_install = watch_wait_q && installed_i.valid &&
      watch_tag_q == wake_tag_t'(installed_i.mshr);
  assign watch_filled = watch_fill_q && watch_install;
  assign wb_fill = installed_i.valid && watch_wb_data.wake_tag == wake_tag_t'(installed_i.mshr);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) watch_q <= watch_i;
  end

  always_comb begin
    if (rst_ni) assume (watch_i == watch_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_valid_q <= 1'b0;
      watch_value_q <= 1'b0;
      watch_known_q <= 1'b0;
      watch_split_q <= 1'b0;
      watch_pos_q   <= '0;
      watch_sq_q    <= '0;
      watch_exec_q  <= 1'b0;
      watch_fill_q  <= 1'b0;
      watch_wait_q  <= 1'b0;
      watch_held_q  <= 1'b0;
      watch_tag_q   <= '0;
      watch_line_q  <= '0;
      watch_word_q  <= '0;
      watch_bytes_q <= '0;
      watch_mark_q  <= 1'b0;
      watch_due_q   <= 1'b0;
    end else begin
      watch_mark_q <= (watch_mark_q ||
                       (watch_exec_q && watch_hit && (mode_q ? watch_rule : !watch_exempt)) ||
                       (watch_wb_hit && !watch_exempt) || watch_viol_any || watch_wb_viol_any ||
                       (watch_wb && watch_wb_data.outcome == LDO_DONE && watch_wb_data.viol_hit)) &&
          watch_valid_q && !watch_free;
      watch_due_q <= watch_mark_q && watch_valid_q && !watch_free;

      if (watch_install) begin
        watch_wait_q <= 1'b0;
        watch_held_q <= 1'b1;
      end

      // Only a load written back with its address and no second half counts
      if (watch_filled) begin
        watch_exec_q <= 1'b1;
        watch_fill_q <= 1'b0;
      end

      if (watch_wb) begin
        if (watch_wb_data.outcome inside {LDO_DONE, LDO_FAULT}) watch_value_q <= 1'b1;
        if (watch_wb_data.pa_valid && !watch_wb_data.second) watch_known_q <= 1'b1;
        if (watch_wb_data.split) watch_split_q <= 1'b1;
        watch_exec_q <= 1'b0;
        watch_fill_q <= 1'b0;
        watch_tag_q  <= watch_wb_data.wake_tag;
        watch_line_q <= watch_wb_data.pa[PA_W-1:LINE_OFF_W];
        watch_word_q <= watch_wb_data.pa[PA_W-1:WORD_OFF_W];
        watch_bytes_q <= watch_wb_data.pass_mask;

        // A writeback in the cycle of the install wins, and the line is not taken
        if (watch_wb_data.outcome == LDO_PARK) begin
          watch_wait_q <= watch_wb_data.wake == WAKE_FILL && !wb_fill;
          watch_held_q <= !watch_held_q && watch_wb_data.wake == WAKE_FILL && wb_fill &&
              !watch_wb_data.half_done;
        end else begin
          watch_wait_q <= 1'b0;
          watch_held_q <= watch_held_q;
        end

        if (watch_wb_data.pa_valid && !watch_wb_data.second) begin
          if (watch_wb_data.outcome == LDO_DONE) begin
            watch_exec_q <= 1'b1;
          end else if (watch_wb_data.outcome == LDO_PARK && watch_wb_data.wake == WAKE_FILL) begin
            watch_exec_q <= wb_fill && !watch_held_q;
            watch_fill_q <= !wb_fill;
          end
        end
      end

      if (watch_free) begin
        watch_value_q <= 1'b0;
        watch_known_q <= 1'b0;
        watch_split_q <= 1'b0;
        watch_valid_q <= 1'b0;
        watch_exec_q  <= 1'b0;
        watch_fill_q  <= 1'b0;
        watch_wait_q  <= 1'b0;
        watch_held_q  <= 1'b0;
      end

      for (int slot = 0; slot < DISP_N; slot++) begin
        if (disp_load[slot] && !flush_valid_i && disp_ptr[slot][LQ_IDX_W-1:0] == watch_q) begin
          watch_valid_q <= 1'b1;
          watch_pos_q   <= lq_pos_t'(disp_ptr[slot]);
          watch_sq_q    <= disp_sq_i[slot];
          watch_value_q <= 1'b0;
          watch_known_q <= 1'b0;
          watch_split_q <= 1'b0;
          watch_exec_q  <= 1'b0;
          watch_fill_q  <= 1'b0;
          watch_wait_q  <= 1'b0;
          watch_held_q  <= 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  always_comb begin
    if (rst_ni) begin
      p_squash_live : assert (!squash_valid || squash_offset < used);
      p_squash_marked : assert (!watch_due_q || (squash_valid && squash_offset <= watch_offset));
      p_wmo_subset : assert (!u_lq.u_squash.inv_mark[watch_q] || u_lq.u_squash.tso_mark[watch_q]);
      p_wmo_keep : assert (!(watch_keep && u_lq.u_squash.inv_mark[watch_q]));
    end
  end

  // --------------------------------------------------------------------------
  // Induction invariants
  // --------------------------------------------------------------------------

  // These tie the core model and the watched load to the queue state so that
  // the properties close under induction.
  logic queue_match;

  always_comb begin
    queue_match = 1'b1;
    for (int entry = 0; entry < LQ_N; entry++) begin
      ptr_t offset;
      ptr_t position;
      offset   = ptr_t'(idx_t'(idx_t'(entry) - head_q[LQ_IDX_W-1:0]));
      position = head_q + offset;
      if (u_lq.valid_q[entry] != (offset < used)) queue_match = 1'b0;
      if (u_lq.valid_q[entry] && u_lq.wrap_q[entry] != position[LQ_IDX_W]) queue_match = 1'b0;
    end
  end

  always_comb begin
    if (rst_ni) begin
      i_pointers : assert (u_lq.head_q == head_q && u_lq.tail_q == tail_q && used <= ptr_t'(LQ_N));
      i_ready : assert (u_lq.ready_q == (used <= ptr_t'(LIMIT)));
      i_queue : assert (queue_match);
      i_marks : assert ((u_lq.u_squash.mark_q & ~u_lq.valid_q) == '0);
      i_squash :
      assert (!u_lq.u_squash.squash_valid_q || (u_lq.valid_q[u_lq.u_squash.squash_q.lq.idx] &&
                                       u_lq.wrap_q[u_lq.u_squash.squash_q.lq.idx] == u_lq.u_squash.squash_q.lq.wrap));
      i_watch_valid :
      assert (watch_valid_q == u_lq.valid_q[watch_q] &&
              (!watch_valid_q || (watch_pos_q == {u_lq.wrap_q[watch_q], watch_q} &&
                                  watch_sq_q == u_lq.sq_older_q[watch_q])));
      i_watch_exec :
      assert (!watch_exec_q || (u_lq.exec_q[watch_q] &&
                                u_lq.word_q[watch_q][WORD_ADDR_W-1:LINE_OFF_W-WORD_OFF_W] ==
                                watch_line_q && u_lq.word_q[watch_q] == watch_word_q &&
                                u_lq.bytes_q[watch_q] == watch_bytes_q));
      i_watch_wait :
      assert (watch_wait_q == (u_lq.wait_q[watch_q] && u_lq.wake_q[watch_q] == WAKE_FILL) &&
              (!watch_wait_q || u_lq.tag_q[watch_q] == watch_tag_q) &&
              (!watch_fill_q || watch_wait_q));
      i_watch_held : assert (watch_held_q == u_lq.fill_q[watch_q]);
      i_mode : assert (u_lq.rvwmo_q == mode_q);
      i_watch_flags :
      assert (!watch_valid_q || (watch_value_q == u_lq.value_q[watch_q] &&
                                 watch_known_q == u_lq.known_q[watch_q] &&
                                 watch_split_q == u_lq.split_q[watch_q]));
      i_split_flags :
      assert (((u_lq.u_split.half_q | u_lq.u_split.second_seen_q) & u_lq.valid_q &
               ~u_lq.split_q) == '0);
      i_watch_mark : assert (!watch_mark_q || u_lq.u_squash.mark_q[watch_q]);
      i_recent_fill :
      assert (!u_lq.u_wake.recent_q[0].fill && !u_lq.u_wake.recent_q[1].fill && !u_lq.u_wake.recent_q[2].fill);
      i_watch_fill :
      assert (!watch_fill_q || (u_lq.wait_q[watch_q] && u_lq.wake_q[watch_q] == WAKE_FILL &&
                                u_lq.tag_q[watch_q] == watch_tag_q &&
                                u_lq.word_q[watch_q][WORD_ADDR_W-1:LINE_OFF_W-WORD_OFF_W] ==
                                watch_line_q && u_lq.word_q[watch_q] == watch_word_q &&
                                u_lq.bytes_q[watch_q] == watch_bytes_q));
      i_watch_line :
      assert (watch_word_q[WORD_ADDR_W-1:LINE_OFF_W-WORD_OFF_W] == watch_line_q);
    end
  end

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------

  always_comb begin
    if (rst_ni) begin
      c_squash_request : cover (squash_valid);
      c_load_marked : cover (watch_mark_q);
      c_marked_squashed : cover (watch_due_q && squash_valid && squash_offset == watch_offset);
      c_marked_committed : cover (watch_mark_q && watch_offset < ptr_t'(commit_i.ld_count));
      c_marked_flushed : cover (watch_mark_q && flush_valid_i && watch_offset >= flush_offset);
      c_writeback_marked : cover (watch_wb_hit && !watch_exempt);
      c_fill_executed : cover (watch_filled);
      c_wmo_marked : cover (mode_q && watch_mark_q);
      c_wmo_kept : cover (watch_keep);
      c_viol_port0 : cover (watch_viol[0] && !watch_mark_q);
      c_viol_port1 : cover (watch_viol[SP_N-1] && !watch_viol[0] && !watch_mark_q);
      c_viol_wb_port1 : cover (watch_wb_viol[SP_N-1] && !watch_wb_viol[0]);
      c_viol_both : cover (viol_i[0].valid && viol_i[SP_N-1].valid && watch_viol[SP_N-1] &&
                           u_lq.u_squash.viol_mark != '0 &&
                           (u_lq.u_squash.viol_mark & ~u_lq.u_squash.port_mark[SP_N-1]) != '0);
    end
  end

endmodule
