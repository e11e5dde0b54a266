// ----------------------------------------------------------------------------
// lgh_lq_squash.sv
// Load queue squash marks and squash request
// ----------------------------------------------------------------------------

module lgh_lq_squash
  import lgh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Queue state
    input logic       [  LQ_IDX_W:0]               head_q_i,
    input logic       [LQ_IDX_W-1:0]               head_next_idx_i,
    input logic       [    LQ_N-1:0]               valid_i,
    input logic       [    LQ_N-1:0]               wrap_i,
    input logic       [    LQ_N-1:0]               exec_i,
    input logic       [    LQ_N-1:0][LQ_IDX_W-1:0] head_offset_i,
    input word_addr_t [    LQ_N-1:0]               word_i,
    input byte_mask_t [    LQ_N-1:0]               bytes_i,
    input sq_pos_t    [    LQ_N-1:0]               sq_older_i,
    input rob_id_t    [    LQ_N-1:0]               rob_id_i,
    input logic       [    LQ_N-1:0]               split_inv_i,
    input logic       [    LQ_N-1:0]               split_viol_i,

    // Commit and flush of this cycle
    input commit_t core_lq_commit_i,
    input logic    core_lq_flush_valid_i,
    input flush_t  core_lq_flush_i,

    // Registered writebacks, and each entry's writeback once selected
    input  lp_lq_wb_t [LP_N-1:0] lp_lq_wb_le_i,
    output logic      [LP_N-1:0] squash_wb_inv_o,
    output logic      [LP_N-1:0] squash_wb_viol_o,
    input  logic      [LQ_N-1:0] wb_write_i,
    input  logic      [LQ_N-1:0] wb_seen_i,
    input  logic      [LQ_N-1:0] wb_done_i,
    input  logic      [LQ_N-1:0] wb_inv_i,
    input  logic      [LQ_N-1:0] wb_viol_i,
    input  logic      [LQ_N-1:0] wb_viol_now_i,

    // Squash sources
    input line_event_t up_lq_inv_u4_i,
    input set_event_t  up_lq_lost_u4_i,
    input sp_viol_t    sp_lq_viol_sm_i,
    input sq_order_t   sq_lq_order_i,

    // RVWMO mode, entry flags and the oldest operation that orders reads
    input logic                    rvwmo_i,
    input logic         [LQ_N-1:0] commit_i,
    input logic         [LQ_N-1:0] value_i,
    input logic         [LQ_N-1:0] known_i,
    input logic         [LQ_N-1:0] split_i,
    input sq_rd_order_t            sq_lq_rd_order_i,

    // Marks and squash request
    output logic    [LQ_N-1:0] squash_mark_o,
    output lq_vec_t            lq_ssp_viol_o,
    output logic               lq_core_squash_valid_o,
    output squash_t            lq_core_squash_o
);

  localparam int unsigned PTR_W = LQ_IDX_W + 1;
  localparam int unsigned LINE_LO = LINE_OFF_W - WORD_OFF_W;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [LQ_IDX_W-1:0] idx_t;

  // --------------------------------------------------------------------------
  // Writebacks in their register cycle
  // --------------------------------------------------------------------------

  // A load is not yet executed in the LQ while its outcome sits in the load
  // pipe's register, so the broadcasts of that cycle are compared here with
  // the registered address and added to its own flags.
  always_comb begin
    for (int pipe = 0; pipe < LP_N; pipe++) begin
      squash_wb_inv_o[pipe] =
          (up_lq_inv_u4_i.valid &&
           lp_lq_wb_le_i[pipe].pa[PA_W-1:LINE_OFF_W] == up_lq_inv_u4_i.line) ||
          (up_lq_lost_u4_i.valid &&
           lp_lq_wb_le_i[pipe].pa[LINE_OFF_W+:SET_W] == up_lq_lost_u4_i.set);

      squash_wb_viol_o[pipe] = sp_lq_viol_sm_i.valid &&
          !lq_older(lp_lq_wb_le_i[pipe].lq, sp_lq_viol_sm_i.lq_younger) &&
          ((lp_lq_wb_le_i[pipe].pa[PA_W-1:WORD_OFF_W] == sp_lq_viol_sm_i.pa &&
            |(lp_lq_wb_le_i[pipe].pass_mask & sp_lq_viol_sm_i.mask)) ||
           (lp_lq_wb_le_i[pipe].pa[PA_W-1:WORD_OFF_W] == sp_lq_viol_sm_i.second_pa &&
            |(lp_lq_wb_le_i[pipe].pass_mask & sp_lq_viol_sm_i.second_mask)));
    end
  end

  // --------------------------------------------------------------------------
  // Freed entries
  // --------------------------------------------------------------------------

  // The freed entries are decoded here again from the queue flops and the
  // commit and flush ports, so the flush compare and the squash pick are
  // synthesized together.
  ptr_t            flush_offset;
  logic [LQ_N-1:0] free;

  assign flush_offset = ptr_t'(core_lq_flush_i.lq) - head_q_i;

  always_comb begin
    for (int entry = 0; entry < LQ_N; entry++) begin
      free[entry] = valid_i[entry] &&
          ({1'b0, head_offset_i[entry]} < PTR_W'(core_lq_commit_i.ld_count) ||
           (core_lq_flush_valid_i && {1'b0, head_offset_i[entry]} >= flush_offset));
    end
  end

  // --------------------------------------------------------------------------
  // Marks
  // --------------------------------------------------------------------------

  idx_t               oldest_idx;
  ptr_t               viol_offset;
  sq_pos_t            oldest_sq_older;
  logic               oldest_exempt;
  logic    [LQ_N-1:0] exempt;
  logic    [LQ_N-1:0] line_hit;
  logic    [LQ_N-1:0] set_hit;
  logic    [LQ_N-1:0] tso_mark;
  logic    [LQ_N-1:0] inv_mark;
  logic    [LQ_N-1:0] viol_mark;
  logic    [LQ_N-1:0] wb_mark;
  logic    [LQ_N-1:0] mark_q;

  // The exemption goes to the oldest load left after this cycle's commits
  assign oldest_idx = head_next_idx_i;
  assign viol_offset = ptr_t'(sp_lq_viol_sm_i.lq_younger) - head_q_i;
  assign oldest_sq_older = sq_older_i[oldest_idx];

  assign oldest_exempt = !(sq_lq_order_i.valid && sq_older(sq_lq_order_i.sq, oldest_sq_older));

  // A lost way squashes every load of its set, since its line is unknown
  always_comb begin
    for (int entry = 0; entry < LQ_N; entry++) begin
      line_hit[entry] = up_lq_inv_u4_i.valid &&
          word_i[entry][WORD_ADDR_W-1:LINE_LO] == up_lq_inv_u4_i.line;
      set_hit[entry] = up_lq_lost_u4_i.valid &&
          word_i[entry][LINE_LO+:SET_W] == up_lq_lost_u4_i.set;

      exempt[entry] = oldest_exempt && oldest_idx == idx_t'(entry);

      tso_mark[entry] = exec_i[entry] && !exempt[entry] &&
          (split_inv_i[entry] || line_hit[entry] || set_hit[entry]);

      viol_mark[entry] = sp_lq_viol_sm_i.valid && exec_i[entry] &&
          {1'b0, head_offset_i[entry]} >= viol_offset &&
          ((word_i[entry] == sp_lq_viol_sm_i.pa && |(bytes_i[entry] & sp_lq_viol_sm_i.mask)) ||
           split_viol_i[entry]);

      wb_mark[entry] = wb_write_i[entry] && wb_done_i[entry] &&
          (wb_viol_i[entry] || (wb_inv_i[entry] && !exempt[entry]));
    end
  end

  // --------------------------------------------------------------------------
  // RVWMO decision
  // --------------------------------------------------------------------------

  // The split module reports the second half's match for the invalidated line
  // and the lost set together, so a second half counts for both when both
  // broadcasts meet in one cycle. A split load without its value counts as
  // having an unknown address, because the second half's address is kept in
  // the split module and not compared here. Both only add squashes.
  logic [LQ_N-1:0][1:0] wmo_armed;
  logic [LQ_N-1:0][1:0] wmo_line;
  logic [LQ_N-1:0][1:0] wmo_set;
  logic [LQ_N-1:0]      wmo_mark;

  always_comb begin
    for (int entry = 0; entry < LQ_N; entry++) begin
      wmo_armed[entry] = {exec_i[entry] && split_inv_i[entry], exec_i[entry]};
      wmo_line[entry]  = {split_inv_i[entry] && up_lq_inv_u4_i.valid, line_hit[entry]};
      wmo_set[entry]   = {split_inv_i[entry] && up_lq_lost_u4_i.valid, set_hit[entry]};
    end
  end

  lgh_lq_wmo u_wmo (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .lq_wmo_rvwmo_i      (rvwmo_i),
      .lq_wmo_head_i       (head_q_i[LQ_IDX_W-1:0]),
      .lq_wmo_valid_i      (valid_i),
      .lq_wmo_commit_i     (commit_i),
      .lq_wmo_armed_i      (wmo_armed),
      .lq_wmo_value_i      (value_i),
      .lq_wmo_pa_known_i   (known_i & ~split_i),
      .lq_wmo_sq_older_i   (sq_older_i),
      .lq_wmo_line_hit_u4_i(wmo_line),
      .lq_wmo_set_hit_u4_i (wmo_set),
      .sq_wmo_rd_order_i   (sq_lq_rd_order_i),
      .wmo_lq_squash_u4_o  (wmo_mark)
  );

  // The decision replaces rules 1 and 2 for loads in the queue in RVWMO mode
  assign inv_mark = rvwmo_i ? wmo_mark : tso_mark;

  // Training takes a writeback whether or not the load is freed in this
  // cycle, as it takes the marks of the SM store, to keep the flush compare
  // off the path to the predictor.
  assign lq_ssp_viol_o = viol_mark | (wb_seen_i & wb_done_i & wb_viol_now_i);

  // A commit in the same cycle frees the entry first, so a load that
  // commits is never marked.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_q <= '0;
    end else begin
      mark_q <= (mark_q | inv_mark | viol_mark | wb_mark) & valid_i & ~free;
    end
  end

  assign squash_mark_o = mark_q;

  // --------------------------------------------------------------------------
  // Squash request
  // --------------------------------------------------------------------------

  // The request is taken from the marks held at the start of the cycle less
  // the entries freed in it, so the registered output never names a load
  // that has committed. New marks are reported one cycle later, except those
  // of a writeback, which are taken at once because the load's result
  // reaches the core in the same cycle and the load can commit in the next.
  idx_t               head_idx;
  logic    [LQ_N-1:0] squash_live;
  logic    [LQ_N-1:0] squash_upper;
  idx_t               squash_low_idx;
  idx_t               squash_upper_idx;
  idx_t               squash_idx;
  logic               squash_valid_q;
  squash_t            squash_q;

  assign head_idx = head_q_i[LQ_IDX_W-1:0];

  always_comb begin
    squash_live      = (mark_q | wb_mark) & ~free;
    squash_low_idx   = '0;
    squash_upper_idx = '0;
    for (int entry = 0; entry < LQ_N; entry++) begin
      squash_upper[entry] = squash_live[entry] && idx_t'(entry) >= head_idx;
    end
    for (int entry = LQ_N - 1; entry >= 0; entry--) begin
      if (squash_live[entry]) squash_low_idx = idx_t'(entry);
      if (squash_upper[entry]) squash_upper_idx = idx_t'(entry);
    end
    squash_idx = |squash_upper ? squash_upper_idx : squash_low_idx;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      squash_valid_q <= 1'b0;
      squash_q       <= '0;
    end else begin
      squash_valid_q <= |squash_live;
      if (|squash_live) begin
        squash_q.rob_id <= rob_id_i[squash_idx];
        squash_q.lq     <= lq_pos_t'({wrap_i[squash_idx], squash_idx});
      end
    end
  end

  assign lq_core_squash_valid_o = squash_valid_q;
  assign lq_core_squash_o       = squash_q;

  // Only the positions, addresses and masks of the writebacks are compared
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{
          lp_lq_wb_le_i,
          sp_lq_viol_sm_i.sq,
          core_lq_commit_i.st_count,
          core_lq_flush_i.sq
      };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
