// ----------------------------------------------------------------------------
// lgh_lq_squash_sva.sv
// Load queue invalidation squash assertions
// ----------------------------------------------------------------------------

// Assertions read single fields of wide structs and sample the reset
// synchronously in disable iff, which lint would otherwise report.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module lgh_lq_squash_sva
  import lgh_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic        [DISP_N-1:0] core_lq_disp_valid_i,
    input disp_t       [DISP_N-1:0] core_lq_disp_i,
    input sq_pos_t     [DISP_N-1:0] sq_lq_disp_pos_i,
    input commit_t                  core_lq_commit_i,
    input logic                     core_lq_flush_valid_i,
    input flush_t                   core_lq_flush_i,
    input lp_lq_wb_t   [  LP_N-1:0] lp_lq_wb_le_i,
    input mshr_event_t              up_lq_installed_u4_i,
    input line_event_t              up_lq_inv_u4_i,
    input set_event_t               up_lq_lost_u4_i,
    input sq_order_t                sq_lq_order_i,
    input logic                     core_lq_rvwmo_i,
    input sq_rd_order_t             sq_lq_rd_order_i,
    input logic        [  LQ_N-1:0] inv_mark,
    input logic        [  LQ_N-1:0] tso_mark,
    input logic                     lq_core_squash_valid_o,
    input squash_t                  lq_core_squash_o
);

  // verilog_format: off
  localparam int unsigned PTR_W      = LQ_IDX_W + 1;
  localparam int unsigned WAKE_TAG_W = 6;
  // verilog_format: on

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [LQ_IDX_W-1:0] idx_t;
  typedef logic [WAKE_TAG_W-1:0] wake_tag_t;

  // --------------------------------------------------------------------------
  // Queue positions
  // --------------------------------------------------------------------------

  ptr_t              head_q;
  ptr_t              tail_q;
  ptr_t              used;
  ptr_t              flush_offset;
  ptr_t              squash_offset;
  logic [DISP_N-1:0] disp_load;
  ptr_t [DISP_N-1:0] disp_ptr;
  ptr_t              disp_count;

  assign used          = tail_q - head_q;
  assign flush_offset  = ptr_t'(core_lq_flush_i.lq) - head_q;
  assign squash_offset = ptr_t'(lq_core_squash_o.lq) - head_q;

  always_comb begin
    disp_count = '0;
    for (int slot = 0; slot < DISP_N; slot++) begin
      disp_load[slot] = core_lq_disp_valid_i[slot] && core_lq_disp_i[slot].op == MOP_LOAD;
      disp_ptr[slot]  = tail_q + disp_count;
      disp_count      = disp_count + ptr_t'(disp_load[slot]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
    end else begin
      head_q <= head_q + ptr_t'(core_lq_commit_i.ld_count);
      tail_q <= core_lq_flush_valid_i ? ptr_t'(core_lq_flush_i.lq) : tail_q + disp_count;
    end
  end

  // --------------------------------------------------------------------------
  // Every entry
  // --------------------------------------------------------------------------

  // Only a load written back with its address and no second half counts.
  // Rule 3 makes a load parked on its fill executed once the line is installed.
  // A load that holds the line gives it up and is no longer executed when it
  // parks again.
  logic       [LQ_N-1:0] valid_q;
  lq_pos_t    [LQ_N-1:0] pos_q;
  sq_pos_t    [LQ_N-1:0] sq_q;
  logic       [LQ_N-1:0] exec_q;
  logic       [LQ_N-1:0] fill_q;
  logic       [LQ_N-1:0] wait_q;
  logic       [LQ_N-1:0] held_q;
  wake_tag_t  [LQ_N-1:0] tag_q;
  logic       [LQ_N-1:0] filled;
  logic       [LQ_N-1:0] install;
  logic       [LQ_N-1:0] wb_fill;
  line_addr_t [LQ_N-1:0] line_q;
  logic       [LQ_N-1:0] mark_q;
  logic       [LQ_N-1:0] due_q;
  ptr_t       [LQ_N-1:0] offset;
  logic       [LQ_N-1:0] free;
  logic       [LQ_N-1:0] exempt;
  logic       [LQ_N-1:0] hit;
  logic       [LQ_N-1:0] wb_hit;
  logic       [LQ_N-1:0] wb_seen;
  lp_lq_wb_t  [LQ_N-1:0] wb_data;
  logic                  due_missed;

  // RVWMO mode: the LQ's mode is registered, and a split load without its
  // value counts as having an unknown address
  logic                  mode_q;
  logic       [LQ_N-1:0] value_q;
  logic       [LQ_N-1:0] known_q;
  logic       [LQ_N-1:0] split_q;
  line_addr_t [LQ_N-1:0] known_line_q;
  logic       [LQ_N-1:0] wmo_rule;
  logic       [LQ_N-1:0] wmo_keep;

  always_comb begin
    due_missed = 1'b0;
    for (int entry = 0; entry < LQ_N; entry++) begin
      offset[entry] = ptr_t'(pos_q[entry]) - head_q;
      free[entry] = valid_q[entry] &&
          (offset[entry] < ptr_t'(core_lq_commit_i.ld_count) ||
           (core_lq_flush_valid_i && offset[entry] >= flush_offset));
      exempt[entry] = offset[entry] == ptr_t'(core_lq_commit_i.ld_count) &&
          !(sq_lq_order_i.valid && sq_older(sq_lq_order_i.sq, sq_q[entry]));
      hit[entry] = (up_lq_inv_u4_i.valid && up_lq_inv_u4_i.line == line_q[entry]) ||
          (up_lq_lost_u4_i.valid && up_lq_lost_u4_i.set == line_q[entry][SET_W-1:0]);

      wb_seen[entry] = 1'b0;
      wb_data[entry] = '0;
      for (int pipe = 0; pipe < LP_N; pipe++) begin
        if (lp_lq_wb_le_i[pipe].valid && lp_lq_wb_le_i[pipe].lq == pos_q[entry]) begin
          wb_seen[entry] = valid_q[entry] && !free[entry];
          wb_data[entry] = lp_lq_wb_le_i[pipe];
        end
      end

      // A load written back with its value in the cycle of a broadcast for
      // its line is marked as if it had executed before
      wb_hit[entry] = wb_seen[entry] && wb_data[entry].outcome == LDO_DONE && (
          (up_lq_inv_u4_i.valid && up_lq_inv_u4_i.line == wb_data[entry].pa[PA_W-1:LINE_OFF_W]) ||
          (up_lq_lost_u4_i.valid &&
           up_lq_lost_u4_i.set == wb_data[entry].pa[LINE_OFF_W+:SET_W]));

      install[entry] = wait_q[entry] && up_lq_installed_u4_i.valid &&
          tag_q[entry] == wake_tag_t'(up_lq_installed_u4_i.mshr);
      filled[entry] = fill_q[entry] && install[entry];
      wb_fill[entry] = up_lq_installed_u4_i.valid &&
          wb_data[entry].wake_tag == wake_tag_t'(up_lq_installed_u4_i.mshr);

      if (due_q[entry] && !(lq_core_squash_valid_o && squash_offset <= offset[entry])) begin
        due_missed = 1'b1;
      end
    end
  end

  // Rule of the RVWMO mode over every older entry
  always_comb begin
    for (int entry = 0; entry < LQ_N; entry++) begin
      logic on_line;
      logic in_set;
      on_line = up_lq_inv_u4_i.valid && up_lq_inv_u4_i.line == line_q[entry];
      in_set = up_lq_lost_u4_i.valid && up_lq_lost_u4_i.set == line_q[entry][SET_W-1:0];
      wmo_rule[entry] = sq_lq_rd_order_i.valid && sq_older(sq_lq_rd_order_i.sq, sq_q[entry]);
      for (int other = 0; other < LQ_N; other++) begin
        if (valid_q[other] && offset[other] < offset[entry] &&
            offset[other] >= ptr_t'(core_lq_commit_i.ld_count) && !value_q[other] &&
            ((!known_q[other] || split_q[other]) ||
             (on_line && known_line_q[other] == up_lq_inv_u4_i.line) ||
             (in_set && known_line_q[other][SET_W-1:0] == up_lq_lost_u4_i.set))) begin
          wmo_rule[entry] = 1'b1;
        end
      end
      wmo_keep[entry] = mode_q && valid_q[entry] && !free[entry] && exec_q[entry] &&
          !split_q[entry] && hit[entry] && !wmo_rule[entry];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q       <= 1'b0;
      value_q      <= '0;
      known_q      <= '0;
      split_q      <= '0;
      known_line_q <= '0;
    end else begin
      mode_q <= core_lq_rvwmo_i;
      for (int entry = 0; entry < LQ_N; entry++) begin
        if (wb_seen[entry]) begin
          if (wb_data[entry].outcome inside {LDO_DONE, LDO_FAULT}) value_q[entry] <= 1'b1;
          if (wb_data[entry].split) split_q[entry] <= 1'b1;
          if (wb_data[entry].pa_valid && !wb_data[entry].second) begin
            known_q[entry]      <= 1'b1;
            known_line_q[entry] <= wb_data[entry].pa[PA_W-1:LINE_OFF_W];
          end
        end
        if (free[entry]) begin
          value_q[entry] <= 1'b0;
          known_q[entry] <= 1'b0;
          split_q[entry] <= 1'b0;
        end
      end
      for (int slot = 0; slot < DISP_N; slot++) begin
        if (disp_load[slot] && !core_lq_flush_valid_i) begin
          value_q[disp_ptr[slot][LQ_IDX_W-1:0]] <= 1'b0;
          known_q[disp_ptr[slot][LQ_IDX_W-1:0]] <= 1'b0;
          split_q[disp_ptr[slot][LQ_IDX_W-1:0]] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      pos_q   <= '0;
      sq_q    <= '0;
      exec_q  <= '0;
      fill_q  <= '0;
      wait_q  <= '0;
      held_q  <= '0;
      tag_q   <= '0;
      line_q  <= '0;
      mark_q  <= '0;
      due_q   <= '0;
    end else begin
      for (int entry = 0; entry < LQ_N; entry++) begin
        mark_q[entry] <= (mark_q[entry] ||
                          (exec_q[entry] && hit[entry] && (mode_q ? wmo_rule[entry] : !exempt[entry])) ||
                          (wb_hit[entry] && !exempt[entry])) && valid_q[entry] && !free[entry];
        due_q[entry] <= mark_q[entry] && valid_q[entry] && !free[entry];

        if (install[entry]) begin
          wait_q[entry] <= 1'b0;
          held_q[entry] <= 1'b1;
        end

        if (filled[entry]) begin
          exec_q[entry] <= 1'b1;
          fill_q[entry] <= 1'b0;
        end

        if (wb_seen[entry]) begin
          exec_q[entry] <= 1'b0;
          fill_q[entry] <= 1'b0;
          tag_q[entry]  <= wb_data[entry].wake_tag;
          line_q[entry] <= wb_data[entry].pa[PA_W-1:LINE_OFF_W];

          // A writeback in the cycle of the install wins, and the line is not taken
          if (wb_data[entry].outcome == LDO_PARK) begin
            wait_q[entry] <= wb_data[entry].wake == WAKE_FILL && !wb_fill[entry];
            held_q[entry] <= !held_q[entry] && wb_data[entry].wake == WAKE_FILL &&
                wb_fill[entry] && !wb_data[entry].half_done;
          end else begin
            wait_q[entry] <= 1'b0;
            held_q[entry] <= held_q[entry];
          end

          if (wb_data[entry].pa_valid && !wb_data[entry].second) begin
            if (wb_data[entry].outcome == LDO_DONE) begin
              exec_q[entry] <= 1'b1;
            end else if (wb_data[entry].outcome == LDO_PARK && wb_data[entry].wake == WAKE_FILL)
            begin
              exec_q[entry] <= wb_fill[entry] && !held_q[entry];
              fill_q[entry] <= !wb_fill[entry];
            end
          end
        end

        if (free[entry]) begin
          valid_q[entry] <= 1'b0;
          exec_q[entry]  <= 1'b0;
          fill_q[entry]  <= 1'b0;
          wait_q[entry]  <= 1'b0;
          held_q[entry]  <= 1'b0;
        end
      end

      for (int slot = 0; slot < DISP_N; slot++) begin
        if (disp_load[slot] && !core_lq_flush_valid_i) begin
          valid_q[disp_ptr[slot][LQ_IDX_W-1:0]] <= 1'b1;
          pos_q[disp_ptr[slot][LQ_IDX_W-1:0]]   <= lq_pos_t'(disp_ptr[slot]);
          sq_q[disp_ptr[slot][LQ_IDX_W-1:0]]    <= sq_lq_disp_pos_i[slot];
          exec_q[disp_ptr[slot][LQ_IDX_W-1:0]]  <= 1'b0;
          fill_q[disp_ptr[slot][LQ_IDX_W-1:0]] <= 1'b0;
          wait_q[disp_ptr[slot][LQ_IDX_W-1:0]] <= 1'b0;
          held_q[disp_ptr[slot][LQ_IDX_W-1:0]] <= 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  a_squash_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lq_core_squash_valid_o |-> squash_offset < used);

  a_squash_marked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !due_missed);

  // In RVWMO mode a load is marked only where TSO mode marks it, and a load
  // that the rule keeps is not marked
  a_wmo_subset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (inv_mark & ~tso_mark) == '0);

  a_wmo_keep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (inv_mark & wmo_keep) == '0);

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind lgh_lq lgh_lq_squash_sva u_lgh_lq_squash_sva (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .core_lq_disp_valid_i  (core_lq_disp_valid_i),
    .core_lq_disp_i        (core_lq_disp_i),
    .sq_lq_disp_pos_i      (sq_lq_disp_pos_i),
    .core_lq_commit_i      (core_lq_commit_i),
    .core_lq_flush_valid_i (core_lq_flush_valid_i),
    .core_lq_flush_i       (core_lq_flush_i),
    .lp_lq_wb_le_i         (lp_lq_wb_le_i),
    .up_lq_installed_u4_i  (up_lq_installed_u4_i),
    .up_lq_inv_u4_i        (up_lq_inv_u4_i),
    .up_lq_lost_u4_i       (up_lq_lost_u4_i),
    .sq_lq_order_i         (sq_lq_order_i),
    .core_lq_rvwmo_i       (core_lq_rvwmo_i),
    .sq_lq_rd_order_i      (sq_lq_rd_order_i),
    .inv_mark              (u_squash.inv_mark),
    .tso_mark              (u_squash.tso_mark),
    .lq_core_squash_valid_o(lq_core_squash_valid_o),
    .lq_core_squash_o      (lq_core_squash_o)
);
