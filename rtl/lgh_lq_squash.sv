// ----------------------------------------------------------------------------
// lgh_lq_squash.sv
// Load queue squash marks and squash request
// ----------------------------------------------------------------------------

module lgh_lq_squash
  import lgh_pkg::*;
#(
    parameter int unsigned SP_N = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Queue state
    input logic       [LQ_IDX_W:0]               head_q_i,
    input logic       [  LQ_N-1:0]               valid_i,
    input logic       [  LQ_N-1:0]               wrap_i,
    input logic       [  LQ_N-1:0]               exec_i,
    input logic       [  LQ_N-1:0][LQ_IDX_W-1:0] head_offset_i,
    input word_addr_t [  LQ_N-1:0]               word_i,
    input byte_mask_t [  LQ_N-1:0]               bytes_i,
    input sq_pos_t    [  LQ_N-1:0]               sq_older_i,
    input rob_id_t    [  LQ_N-1:0]               rob_id_i,
    input logic       [  LQ_N-1:0]               split_inv_i,
    input logic       [  SP_N-1:0][    LQ_N-1:0] split_viol_i,

    // Commit of this cycle and the entries its flush frees
    input commit_t            core_lq_commit_i,
    input logic    [LQ_N-1:0] flush_free_i,

    // Registered writebacks, the entries they name and those they write
    input  lp_lq_wb_t [LP_N-1:0]           lp_lq_wb_le_i,
    output logic      [LP_N-1:0]           squash_wb_inv_o,
    output logic      [LP_N-1:0]           squash_wb_viol_o,
    input  logic      [LQ_N-1:0][LP_N-1:0] wb_match_i,

    // Squash sources
    input line_event_t up_lq_inv_u4_i,
    input set_event_t  up_lq_lost_u4_i,
    input sp_viol_t    [SP_N-1:0] sp_lq_viol_sm_i,
    input sq_order_t   sq_lq_order_i,

    // RVWMO mode, entry flags and the oldest operation that orders reads
    input logic                    rvwmo_i,
    input logic         [LQ_N-1:0] value_i,
    input logic         [LQ_N-1:0] known_i,
    input logic         [LQ_N-1:0] split_i,
    input sq_rd_order_t            sq_lq_rd_order_i,

    // Marks and squash request
    output logic    [LQ_N-1:0] squash_mark_o,
    output lq_vec_t [SP_N-1:0] lq_ssp_viol_o,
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
  logic [SP_N-1:0][LP_N-1:0] wb_port_viol;

  function automatic logic overlap(word_addr_t word, byte_mask_t bytes, word_addr_t store_word,
                                   byte_mask_t store_bytes);
    return word == store_word && |(bytes & store_bytes);
  endfunction

  always_comb begin
    for (int pipe = 0; pipe < LP_N; pipe++) begin
      word_addr_t wb_word;
      byte_mask_t wb_bytes;
      logic       wb_younger;
      squash_wb_inv_o[pipe] =
          (up_lq_inv_u4_i.valid &&
           lp_lq_wb_le_i[pipe].pa[PA_W-1:LINE_OFF_W] == up_lq_inv_u4_i.line) ||
          (up_lq_lost_u4_i.valid &&
           lp_lq_wb_le_i[pipe].pa[LINE_OFF_W+:SET_W] == up_lq_lost_u4_i.set);

      wb_word = lp_lq_wb_le_i[pipe].pa[PA_W-1:WORD_OFF_W];
      wb_bytes = lp_lq_wb_le_i[pipe].pass_mask;
      for (int port = 0; port < SP_N; port++) begin
        wb_younger = !lq_older(lp_lq_wb_le_i[pipe].lq, sp_lq_viol_sm_i[port].lq_younger);
        wb_port_viol[port][pipe] = sp_lq_viol_sm_i[port].valid && wb_younger &&
            (overlap(wb_word, wb_bytes, sp_lq_viol_sm_i[port].pa, sp_lq_viol_sm_i[port].mask) ||
             overlap(wb_word, wb_bytes, sp_lq_viol_sm_i[port].second_pa,
                     sp_lq_viol_sm_i[port].second_mask));
      end
    end
  end

  always_comb begin
    squash_wb_viol_o = '0;
    for (int port = 0; port < SP_N; port++) begin
      squash_wb_viol_o = squash_wb_viol_o | wb_port_viol[port];
    end
  end

  // Each entry takes its flags from the pipe that writes it, by an AND-OR
  // over the pipes rather than through the LQ's writeback mux, whose select
  // drives every field of the entry.
  logic [LP_N-1:0] wb_done;
  logic [LP_N-1:0] wb_inv;
  logic [LP_N-1:0] wb_viol;

  always_comb begin
    for (int pipe = 0; pipe < LP_N; pipe++) begin
      wb_done[pipe] = lp_lq_wb_le_i[pipe].outcome == LDO_DONE;
      wb_inv[pipe]  = lp_lq_wb_le_i[pipe].inv_hit || squash_wb_inv_o[pipe];
      wb_viol[pipe] = lp_lq_wb_le_i[pipe].viol_hit || squash_wb_viol_o[pipe];
    end
  end

  // The hits are gated here rather than taken from the LQ, whose hit net
  // also selects the writeback mux of the entry and is buffered for that
  // load ahead of the marks.
  logic [LQ_N-1:0][LP_N-1:0] wb_hit;

  always_comb begin
    for (int entry = 0; entry < LQ_N; entry++) begin
      for (int pipe = 0; pipe < LP_N; pipe++) begin
        wb_hit[entry][pipe] = lp_lq_wb_le_i[pipe].valid && wb_match_i[entry][pipe];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Freed entries
  // --------------------------------------------------------------------------

  // Commits take at most DISP_N entries at the head, so their compare is
  // short. The flush compare stays off the pick.
  logic [LQ_N-1:0] commit_head;
  logic [LQ_N-1:0] next_head;
  logic [LQ_N-1:0] commit_free;
  logic [LQ_N-1:0] free;

  always_comb begin
    for (int entry = 0; entry < LQ_N; entry++) begin
      commit_head[entry] = {1'b0, head_offset_i[entry]} < PTR_W'(core_lq_commit_i.ld_count);
      next_head[entry]   = {1'b0, head_offset_i[entry]} == PTR_W'(core_lq_commit_i.ld_count);
      commit_free[entry] = valid_i[entry] && commit_head[entry];
    end
    free = commit_free | flush_free_i;
  end

  // --------------------------------------------------------------------------
  // Marks
  // --------------------------------------------------------------------------

  logic [LQ_N-1:0] order_older;
  logic [LQ_N-1:0] exempt;
  logic [LQ_N-1:0] line_hit;
  logic [LQ_N-1:0] set_hit;
  logic [LQ_N-1:0] tso_mark;
  logic [LQ_N-1:0] inv_mark;
  logic [LQ_N-1:0] viol_mark;
  logic [SP_N-1:0][LQ_N-1:0] port_mark;
  logic [SP_N-1:0][LQ_N-1:0] port_train;
  logic [LQ_N-1:0] wb_inv_mark;
  logic [LQ_N-1:0] wb_viol_mark;
  logic [LQ_N-1:0] wb_mark;
  logic [LQ_N-1:0] mark_q;
  ptr_t [SP_N-1:0] viol_offset;

  always_comb begin
    for (int port = 0; port < SP_N; port++) begin
      viol_offset[port] = ptr_t'(sp_lq_viol_sm_i[port].lq_younger) - head_q_i;
    end
  end

  // The exemption goes to the oldest load left after this cycle's commits.
  // Every entry compares its own SQ position, to keep the commit count off
  // an index mux. A lost way squashes every load of its set, since its line
  // is unknown.
  always_comb begin
    for (int entry = 0; entry < LQ_N; entry++) begin
      order_older[entry] = sq_lq_order_i.valid && sq_older(sq_lq_order_i.sq, sq_older_i[entry]);
      exempt[entry] = next_head[entry] && !order_older[entry];

      line_hit[entry] = up_lq_inv_u4_i.valid &&
          word_i[entry][WORD_ADDR_W-1:LINE_LO] == up_lq_inv_u4_i.line;
      set_hit[entry] = up_lq_lost_u4_i.valid &&
          word_i[entry][LINE_LO+:SET_W] == up_lq_lost_u4_i.set;

      tso_mark[entry] = exec_i[entry] && !exempt[entry] &&
          (split_inv_i[entry] || line_hit[entry] || set_hit[entry]);

      // Both search ports mark in the same cycle, and only their OR reaches
      // the mark register
      for (int port = 0; port < SP_N; port++) begin
        port_mark[port][entry] = sp_lq_viol_sm_i[port].valid && exec_i[entry] &&
            {1'b0, head_offset_i[entry]} >= viol_offset[port] &&
            ((word_i[entry] == sp_lq_viol_sm_i[port].pa &&
              |(bytes_i[entry] & sp_lq_viol_sm_i[port].mask)) ||
             split_viol_i[port][entry]);
        port_train[port][entry] = |(wb_hit[entry] & wb_done & wb_port_viol[port]);
      end
      viol_mark[entry] = 1'b0;
      for (int port = 0; port < SP_N; port++) begin
        viol_mark[entry] = viol_mark[entry] || port_mark[port][entry];
      end

      wb_inv_mark[entry] = |(wb_hit[entry] & wb_done & wb_inv);
      wb_viol_mark[entry] = |(wb_hit[entry] & wb_done & wb_viol);
      wb_mark[entry] = wb_viol_mark[entry] || (wb_inv_mark[entry] && !exempt[entry]);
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
      .lq_wmo_commit_i     (commit_free),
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
  // off the path to the predictor. Each store pipe gets its own marks.
  always_comb begin
    for (int port = 0; port < SP_N; port++) begin
      lq_ssp_viol_o[port] = port_mark[port] | port_train[port];
    end
  end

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

  // The request is taken from the marks held at the start of the cycle and
  // the writeback marks of the cycle, less the entries freed in it, so the
  // registered output never names a load that has committed. Writeback marks
  // are taken at once because the load's result reaches the core in the same
  // cycle and the load can commit in the next.
  //
  // The oldest entry left after the commits is picked apart from the rest,
  // because only its writeback mark waits for the exemption. The flush is
  // left out of the pick. It removes a suffix of the queue, so the oldest
  // mark survives it whenever any mark does, and the request is made only
  // then.
  //
  // A writeback valid is cleared by a flush in the load pipe and arrives
  // late, so the pick runs over the held marks alone and each writeback is
  // placed against it by age, with its valid applied last.
  localparam int unsigned SQUASH_W = $bits(squash_t);

  logic    [    LQ_N-1:0]           rest_area;
  logic    [    LQ_N-1:0]           head_held;
  logic    [    LQ_N-1:0]           rest_held;
  logic    [    LQ_N-1:0]           rest_older;
  logic    [    LQ_N-1:0]           rest_first;
  squash_t [    LQ_N-1:0]           entry_squash;
  logic    [SQUASH_W-1:0][LQ_N-1:0] head_bits;
  logic    [SQUASH_W-1:0][LQ_N-1:0] rest_bits;
  squash_t                          head_squash;
  squash_t                          held_squash;
  squash_t                          rest_squash;

  logic    [    LP_N-1:0]           wb_inv_done;
  logic    [    LP_N-1:0]           wb_viol_done;
  logic    [    LQ_N-1:0][LP_N-1:0] wb_head_hit;
  logic    [    LQ_N-1:0][LP_N-1:0] wb_rest_hit;
  logic    [    LP_N-1:0]           wb_head;
  logic    [    LP_N-1:0]           wb_rest;
  logic    [    LP_N-1:0]           wb_behind;
  logic    [    LP_N-1:0]           wb_kept;
  logic    [    LP_N-1:0]           wb_rest_live;
  logic    [    LP_N-1:0]           wb_first;
  logic    [    LP_N-1:0][LP_N-1:0] wb_ahead;
  squash_t [    LP_N-1:0]           wb_squash;

  logic                             head_found;
  logic                             squash_found;
  logic                             squash_kept;
  logic                             squash_valid_q;
  squash_t                          squash_q;

  always_comb begin
    for (int entry = 0; entry < LQ_N; entry++) begin
      rest_area[entry] = !commit_head[entry] && !next_head[entry];
      head_held[entry] = next_head[entry] && mark_q[entry];
      rest_held[entry] = rest_area[entry] && mark_q[entry];
    end
  end

  lgh_age_prefix #(
      .ENTRIES(LQ_N)
  ) u_rest_older (
      .flag_i (rest_held),
      .head_i (head_q_i[LQ_IDX_W-1:0]),
      .older_o(rest_older)
  );

  assign rest_first = rest_held & ~rest_older;

  // One-hot selects, each bit an OR over the queue
  always_comb begin
    for (int entry = 0; entry < LQ_N; entry++) begin
      entry_squash[entry].rob_id = rob_id_i[entry];
      entry_squash[entry].lq     = lq_pos_t'({wrap_i[entry], idx_t'(entry)});
      for (int bit_idx = 0; bit_idx < SQUASH_W; bit_idx++) begin
        head_bits[bit_idx][entry] = next_head[entry] && entry_squash[entry][bit_idx];
        rest_bits[bit_idx][entry] = rest_first[entry] && entry_squash[entry][bit_idx];
      end
    end
    for (int bit_idx = 0; bit_idx < SQUASH_W; bit_idx++) begin
      head_squash[bit_idx] = |head_bits[bit_idx];
      held_squash[bit_idx] = |rest_bits[bit_idx];
    end
  end

  // Writeback marks without the valid, one entry for each pipe
  always_comb begin
    for (int pipe = 0; pipe < LP_N; pipe++) begin
      wb_inv_done[pipe]  = wb_done[pipe] && wb_inv[pipe];
      wb_viol_done[pipe] = wb_done[pipe] && wb_viol[pipe];
      wb_squash[pipe]    = '0;
      wb_squash[pipe].lq = lp_lq_wb_le_i[pipe].lq;
      for (int entry = 0; entry < LQ_N; entry++) begin
        wb_head_hit[entry][pipe] = wb_match_i[entry][pipe] && next_head[entry] &&
            (wb_viol_done[pipe] || (wb_inv_done[pipe] && !exempt[entry]));
        wb_rest_hit[entry][pipe] = wb_match_i[entry][pipe] && rest_area[entry] &&
            (wb_viol_done[pipe] || wb_inv_done[pipe]);
        if (wb_match_i[entry][pipe]) wb_squash[pipe].rob_id |= rob_id_i[entry];
      end
      wb_head[pipe]   = 1'b0;
      wb_rest[pipe]   = 1'b0;
      wb_behind[pipe] = 1'b0;
      wb_kept[pipe]   = 1'b0;
      for (int entry = 0; entry < LQ_N; entry++) begin
        wb_head[pipe] = wb_head[pipe] || wb_head_hit[entry][pipe];
        wb_rest[pipe] = wb_rest[pipe] || wb_rest_hit[entry][pipe];
        wb_behind[pipe] = wb_behind[pipe] || (wb_match_i[entry][pipe] && rest_older[entry]);
        wb_kept[pipe]   = wb_kept[pipe] || ((wb_head_hit[entry][pipe] ||
            wb_rest_hit[entry][pipe]) && !flush_free_i[entry]);
      end
    end
  end

  // A writeback is first when no held mark and no other live writeback is
  // older. Two pipes naming one entry give the same request, and the lower
  // pipe is taken.
  always_comb begin
    for (int pipe = 0; pipe < LP_N; pipe++) begin
      wb_rest_live[pipe] = lp_lq_wb_le_i[pipe].valid && wb_rest[pipe];
      for (int other = 0; other < LP_N; other++) begin
        wb_ahead[other][pipe] = lq_older(lp_lq_wb_le_i[other].lq, lp_lq_wb_le_i[pipe].lq) ||
            (other < pipe && !lq_older(lp_lq_wb_le_i[pipe].lq, lp_lq_wb_le_i[other].lq));
      end
    end
    for (int pipe = 0; pipe < LP_N; pipe++) begin
      wb_first[pipe] = wb_rest_live[pipe] && !wb_behind[pipe];
      for (int other = 0; other < LP_N; other++) begin
        if (other != pipe && wb_rest_live[other] && wb_ahead[other][pipe]) wb_first[pipe] = 1'b0;
      end
    end
    rest_squash = held_squash;
    for (int pipe = LP_N - 1; pipe >= 0; pipe--) begin
      if (wb_first[pipe]) rest_squash = wb_squash[pipe];
    end
  end

  always_comb begin
    head_found   = |head_held;
    squash_found = |head_held || |rest_held;
    squash_kept  = |((head_held | rest_held) & ~flush_free_i);
    for (int pipe = 0; pipe < LP_N; pipe++) begin
      head_found = head_found || (lp_lq_wb_le_i[pipe].valid && wb_head[pipe]);
      squash_found = squash_found ||
          (lp_lq_wb_le_i[pipe].valid && (wb_head[pipe] || wb_rest[pipe]));
      squash_kept = squash_kept || (lp_lq_wb_le_i[pipe].valid && wb_kept[pipe]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      squash_valid_q <= 1'b0;
      squash_q       <= '0;
    end else begin
      squash_valid_q <= squash_kept;
      if (squash_found) squash_q <= head_found ? head_squash : rest_squash;
    end
  end

  assign lq_core_squash_valid_o = squash_valid_q;
  assign lq_core_squash_o       = squash_q;

  // Only some fields of the writebacks are read here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  logic [SP_N-1:0] unused_sq;

  for (genvar port = 0; port < SP_N; port++) begin : g_unused
    assign unused_sq[port] = ^sp_lq_viol_sm_i[port].sq;
  end

  assign unused_inputs = ^{lp_lq_wb_le_i, unused_sq, core_lq_commit_i.st_count};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
