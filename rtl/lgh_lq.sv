// ----------------------------------------------------------------------------
// lgh_lq.sv
// Load queue with replay scheduling and squash tracking
// ----------------------------------------------------------------------------

module lgh_lq
  import lgh_pkg::*;
#(
    parameter int unsigned SP_N = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Memory model
    input logic core_lq_rvwmo_i,

    // Dispatch
    input  logic    [DISP_N-1:0] core_lq_disp_valid_i,
    input  disp_t   [DISP_N-1:0] core_lq_disp_i,
    input  sq_pos_t [DISP_N-1:0] sq_lq_disp_pos_i,
    output lq_pos_t [DISP_N-1:0] lq_disp_pos_o,
    output logic                 lq_disp_ready_o,

    // Commit and flush
    input commit_t core_lq_commit_i,
    input logic    core_lq_flush_valid_i,
    input flush_t  core_lq_flush_i,

    // Load pipes
    input  lq_pos_t    [LP_N-1:0] lp_lq_info_idx_la_i,
    output lq_info_t   [LP_N-1:0] lq_lp_info_la_o,
    output logic       [LP_N-1:0] lq_lp_replay_soon_o,
    output lq_replay_t [LP_N-1:0] lq_lp_replay_la_o,
    input  lp_lq_wb_t  [LP_N-1:0] lp_lq_wb_le_i,

    // Squash sources
    input line_event_t up_lq_inv_u4_i,
    input set_event_t  up_lq_lost_u4_i,
    input sp_viol_t    [SP_N-1:0] sp_lq_viol_sm_i,

    // Wake-up events
    input sp_sq_wr_t   [SP_N-1:0] sp_lq_addr_sm_i,
    input logic        [SP_N-1:0] core_lq_std_valid_i,
    input st_data_t    [SP_N-1:0] core_lq_std_i,
    input tlb_wake_t              tlb_lq_wake_i,
    input mshr_event_t            up_lq_installed_u4_i,
    input mshr_event_t            mshr_lq_retire_i,
    input logic                   coh_lq_wb_retire_i,
    input up_sb_done_t            up_lq_drain_done_u4_i,
    input logic                   up_lq_scrub_done_u4_i,
    input sq_order_t              sq_lq_order_i,
    input logic                   sq_lq_ord_done_i,

    // Oldest incomplete operation that orders reads, for RVWMO mode
    input sq_rd_order_t sq_lq_rd_order_i,

    // MSHR release and squash request
    output lq_vec_t lq_mshr_free_o,
    output logic    lq_core_squash_valid_o,
    output squash_t lq_core_squash_o,

    // Loads marked by the store in SM of each pipe, for predictor training
    output lq_vec_t [SP_N-1:0] lq_ssp_viol_o
);

  localparam int unsigned PTR_W = LQ_IDX_W + 1;
  localparam int unsigned SUB_N = LQ_N / LP_N;
  localparam int unsigned SUB_W = $clog2(SUB_N);
  localparam int unsigned PIPE_W = $clog2(LP_N);
  localparam int unsigned WAKE_TAG_W = 6;
  localparam int unsigned LIMIT = LQ_N - DISP_N;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [LQ_IDX_W-1:0] idx_t;
  typedef logic [WAKE_TAG_W-1:0] wake_tag_t;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  ptr_t                                    head_q;
  ptr_t                                    tail_q;
  logic                                    ready_q;

  logic       [      LQ_N-1:0]             valid_q;
  logic       [      LQ_N-1:0]             wrap_q;
  logic       [      LQ_N-1:0]             exec_q;
  logic       [      LQ_N-1:0]             wait_q;
  logic       [      LQ_N-1:0]             woken_q;
  logic       [      LQ_N-1:0]             flight_q;
  logic       [      LQ_N-1:0]             fill_q;
  logic       [      LQ_N-1:0]             marks;

  rob_id_t    [      LQ_N-1:0]             rob_id_q;
  sq_pos_t    [      LQ_N-1:0]             sq_older_q;
  wake_e      [      LQ_N-1:0]             wake_q;
  wake_tag_t  [      LQ_N-1:0]             tag_q;
  vaddr_t     [      LQ_N-1:0]             va_q;
  size_e      [      LQ_N-1:0]             size_q;
  logic       [      LQ_N-1:0]             sign_q;
  xlat_t      [      LQ_N-1:0]             xlat_q;
  mshr_idx_t  [      LQ_N-1:0]             mshr_q;
  word_addr_t [      LQ_N-1:0]             word_q;
  byte_mask_t [      LQ_N-1:0]             bytes_q;

  lq_replay_t [      LP_N-1:0]             replay_q;
  lq_vec_t                                 free_q;

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------

  logic       [    DISP_N-1:0]             disp_load;
  logic       [DISP_CNT_W-1:0]             disp_count;
  logic       [      LQ_N-1:0]             alloc;
  logic       [      LQ_N-1:0][DISP_N-1:0] alloc_slot;

  always_comb begin
    disp_count = '0;
    for (int slot = 0; slot < DISP_N; slot++) begin
      disp_load[slot]     = core_lq_disp_valid_i[slot] && core_lq_disp_i[slot].op == MOP_LOAD;
      lq_disp_pos_o[slot] = lq_pos_t'(tail_q + ptr_t'(disp_count));
      disp_count          = disp_count + DISP_CNT_W'(disp_load[slot]);
    end
  end

  always_comb begin
    for (int entry = 0; entry < LQ_N; entry++) begin
      for (int slot = 0; slot < DISP_N; slot++) begin
        alloc_slot[entry][slot] = disp_load[slot] && !core_lq_flush_valid_i &&
            lq_disp_pos_o[slot].idx == idx_t'(entry);
      end
      alloc[entry] = |alloc_slot[entry];
    end
  end

  // --------------------------------------------------------------------------
  // Commit and flush
  // --------------------------------------------------------------------------

  logic [LQ_N-1:0] commit_free;
  logic [LQ_N-1:0] flush_from;
  logic [LQ_N-1:0] flush_free;
  logic [LQ_N-1:0] free;
  ptr_t            head_d;
  ptr_t            tail_d;
  ptr_t            used_d;

  idx_t [LQ_N-1:0] head_offset;

  // The flush position is compared with the position of each entry rather
  // than as a distance from the head, to keep a subtraction off the flush
  // port. The flush lies between the head and the tail, so an entry is
  // flushed at or above the flushed index when its wrap bit matches, and
  // below it otherwise.
  always_comb begin
    for (int entry = 0; entry < LQ_N; entry++) begin
      head_offset[entry] = idx_t'(entry) - head_q[LQ_IDX_W-1:0];
      commit_free[entry] = valid_q[entry] &&
          {1'b0, head_offset[entry]} < PTR_W'(core_lq_commit_i.ld_count);
      flush_from[entry] = idx_t'(entry) >= core_lq_flush_i.lq.idx;
      flush_free[entry] = valid_q[entry] && core_lq_flush_valid_i &&
          (flush_from[entry] ^ wrap_q[entry] ^ core_lq_flush_i.lq.wrap);
    end
    free   = commit_free | flush_free;
    head_d = head_q + ptr_t'(core_lq_commit_i.ld_count);
    tail_d = core_lq_flush_valid_i ? ptr_t'(core_lq_flush_i.lq) : tail_q + ptr_t'(disp_count);
    used_d = tail_d - head_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      ready_q <= 1'b1;
      free_q  <= '0;
    end else begin
      head_q  <= head_d;
      tail_q  <= tail_d;
      ready_q <= used_d <= PTR_W'(LIMIT);
      free_q  <= free;
    end
  end

  assign lq_disp_ready_o = ready_q;


  // The SQ side of the flush and commit belongs to the SQ
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^core_lq_commit_i.st_count ^ ^core_lq_flush_i.sq;
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Info read
  // --------------------------------------------------------------------------

  always_comb begin
    for (int pipe = 0; pipe < LP_N; pipe++) begin
      lq_lp_info_la_o[pipe].rob_id   = rob_id_q[lp_lq_info_idx_la_i[pipe].idx];
      lq_lp_info_la_o[pipe].sq_older = sq_older_q[lp_lq_info_idx_la_i[pipe].idx];
    end
  end

  // --------------------------------------------------------------------------
  // Writeback decode
  // --------------------------------------------------------------------------

  lp_lq_wb_t [LP_N-1:0]             wb_in;
  logic      [LP_N-1:0]             wb_inv_now;
  logic      [LP_N-1:0]             wb_viol_now;
  logic      [LP_N-1:0]             wb_live;
  logic      [LQ_N-1:0][  LP_N-1:0] wb_match;
  logic      [LQ_N-1:0][  LP_N-1:0] wb_hit;
  logic      [LQ_N-1:0]             wb_write;
  logic      [LQ_N-1:0]             wb_seen;
  logic      [LQ_N-1:0][PIPE_W-1:0] wb_pipe;
  lp_lq_wb_t [LQ_N-1:0]             wb_entry;

  // Broadcasts of the register cycle count as if the load had met them in
  // LW. A first half that meets one runs again instead of handing its bytes.
  always_comb begin
    for (int pipe = 0; pipe < LP_N; pipe++) begin
      wb_in[pipe] = lp_lq_wb_le_i[pipe];
      wb_in[pipe].inv_hit = lp_lq_wb_le_i[pipe].inv_hit || wb_inv_now[pipe];
      wb_in[pipe].viol_hit = lp_lq_wb_le_i[pipe].viol_hit || wb_viol_now[pipe];
      wb_in[pipe].half_done = lp_lq_wb_le_i[pipe].half_done && !wb_inv_now[pipe] &&
          !wb_viol_now[pipe];
    end
  end

  // Each entry matches the writebacks against its own state, which keeps the
  // free vector and wide index muxes off the path from the register to the
  // entries.
  always_comb begin
    wb_live = '0;
    for (int entry = 0; entry < LQ_N; entry++) begin
      wb_pipe[entry] = '0;
      for (int pipe = 0; pipe < LP_N; pipe++) begin
        wb_match[entry][pipe] = wb_in[pipe].lq.idx == idx_t'(entry) && valid_q[entry] &&
            wrap_q[entry] == wb_in[pipe].lq.wrap;
        wb_hit[entry][pipe] = wb_in[pipe].valid && wb_match[entry][pipe];
        if (wb_hit[entry][pipe]) wb_pipe[entry] = PIPE_W'(pipe);
        if (wb_hit[entry][pipe] && !free[entry]) wb_live[pipe] = 1'b1;
      end
      wb_seen[entry]  = |wb_hit[entry];
      wb_write[entry] = wb_seen[entry] && !free[entry];
      wb_entry[entry] = wb_in[wb_pipe[entry]];
    end
  end

  // --------------------------------------------------------------------------
  // Wake-up events
  // --------------------------------------------------------------------------

  logic  [LQ_N-1:0] event_wake;
  logic  [LQ_N-1:0] event_fill;
  logic  [LQ_N-1:0] event_walk;
  logic  [LP_N-1:0] wb_woken;
  logic  [LP_N-1:0] wb_fill;
  xlat_t [LP_N-1:0] wb_xlat;

  lgh_lq_wake #(
      .SP_N(SP_N)
  ) u_wake (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .sp_lq_addr_sm_i      (sp_lq_addr_sm_i),
      .core_lq_std_valid_i  (core_lq_std_valid_i),
      .core_lq_std_i        (core_lq_std_i),
      .tlb_lq_wake_i        (tlb_lq_wake_i),
      .up_lq_installed_u4_i (up_lq_installed_u4_i),
      .mshr_lq_retire_i     (mshr_lq_retire_i),
      .coh_lq_wb_retire_i   (coh_lq_wb_retire_i),
      .up_lq_drain_done_u4_i(up_lq_drain_done_u4_i),
      .up_lq_scrub_done_u4_i(up_lq_scrub_done_u4_i),
      .sq_lq_ord_done_i     (sq_lq_ord_done_i),
      .wait_i               (wait_q),
      .wake_i               (wake_q),
      .tag_i                (tag_q),
      .wb_i                 (wb_in),
      .event_wake_o         (event_wake),
      .event_fill_o         (event_fill),
      .event_walk_o         (event_walk),
      .wb_woken_o           (wb_woken),
      .wb_fill_o            (wb_fill),
      .wb_xlat_o            (wb_xlat)
  );

  // A load that read its fill buffer releases its MSHR at once, whether it
  // finished or parked. Holding the entry until commit could leave an older
  // load with no MSHR while younger merged loads wait for it to commit, and a
  // load parked behind an older SC or store would keep the entry, and with it
  // the SB head's ownership request for the line, from ever retiring.
  logic [LQ_N-1:0] fill_release;
  logic [LQ_N-1:0] fill_release_q;

  always_comb begin
    for (int entry = 0; entry < LQ_N; entry++) begin
      fill_release[entry] = wb_write[entry] && fill_q[entry];
    end
  end

  // --------------------------------------------------------------------------
  // Split loads
  // --------------------------------------------------------------------------

  logic       [LQ_N-1:0]           split_half;
  xlen_t      [LQ_N-1:0]           split_held;
  logic       [LQ_N-1:0]           split_inv;
  logic       [SP_N-1:0][LQ_N-1:0] split_viol;

  logic       [LQ_N-1:0]           wb_half;
  logic       [LQ_N-1:0]           wb_second;
  logic       [LQ_N-1:0]           wb_done;
  logic       [LQ_N-1:0]           wb_pa_valid;
  word_addr_t [LQ_N-1:0]           wb_word;
  byte_mask_t [LQ_N-1:0]           wb_bytes;
  xlen_t      [LQ_N-1:0]           wb_held;

  always_comb begin
    for (int entry = 0; entry < LQ_N; entry++) begin
      wb_half[entry]     = wb_entry[entry].half_done;
      wb_second[entry]   = wb_entry[entry].second;
      wb_done[entry]     = wb_entry[entry].outcome == LDO_DONE;
      wb_pa_valid[entry] = wb_entry[entry].pa_valid;
      wb_word[entry]     = wb_entry[entry].pa[PA_W-1:WORD_OFF_W];
      wb_bytes[entry]    = wb_entry[entry].pass_mask;
      wb_held[entry]     = wb_entry[entry].held_data;
    end
  end

  lgh_lq_split #(
      .SP_N(SP_N)
  ) u_split (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .lq_split_alloc_i      (alloc),
      .lq_split_wb_write_i   (wb_write),
      .lq_split_wb_half_i    (wb_half),
      .lq_split_wb_second_i  (wb_second),
      .lq_split_wb_done_i    (wb_done),
      .lq_split_wb_pa_valid_i(wb_pa_valid),
      .lq_split_wb_word_i    (wb_word),
      .lq_split_wb_bytes_i   (wb_bytes),
      .lq_split_wb_held_i    (wb_held),
      .lq_split_word_i       (word_q),
      .lq_split_bytes_i      (bytes_q),
      .lq_split_fill_i       (fill_q),
      .up_split_inv_u4_i     (up_lq_inv_u4_i),
      .up_split_lost_u4_i    (up_lq_lost_u4_i),
      .sp_split_viol_sm_i    (sp_lq_viol_sm_i),
      .split_lq_half_o       (split_half),
      .split_lq_held_o       (split_held),
      .split_lq_inv_o        (split_inv),
      .split_lq_viol_o       (split_viol)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fill_release_q <= '0;
    else fill_release_q <= fill_release;
  end

  assign lq_mshr_free_o = free_q | fill_release_q;

  // --------------------------------------------------------------------------
  // Replay pick
  // --------------------------------------------------------------------------

  // Pipe p serves the entries whose index is p modulo LP_N, oldest first.
  logic    [LQ_N-1:0]            pickable;
  logic    [LP_N-1:0][SUB_N-1:0] pick_request;
  logic    [LP_N-1:0][SUB_N-1:0] pick_upper;
  idx_t    [LP_N-1:0]            pick_start;
  logic    [LP_N-1:0][SUB_W-1:0] pick_low;
  logic    [LP_N-1:0][SUB_W-1:0] pick_high;
  logic    [LP_N-1:0][SUB_W-1:0] pick_sub;
  logic    [LP_N-1:0]            pick_found;
  idx_t    [LP_N-1:0]            pick_idx;
  idx_t    [LP_N-1:0]            pick_offset;
  lq_pos_t [LP_N-1:0]            pick_pos;
  logic    [LP_N-1:0]            pick_free;
  logic    [LQ_N-1:0]            picked;

  always_comb begin
    pickable = woken_q & ~flight_q & valid_q;
    picked   = '0;
    for (int pipe = 0; pipe < LP_N; pipe++) begin
      pick_start[pipe] = (head_q[LQ_IDX_W-1:0] + idx_t'(LP_N - 1 - pipe)) >> PIPE_W;
      for (int sub = 0; sub < SUB_N; sub++) begin
        pick_request[pipe][sub] = pickable[sub*LP_N+pipe];
        pick_upper[pipe][sub]   = pickable[sub*LP_N+pipe] && idx_t'(sub) >= pick_start[pipe];
      end
      pick_low[pipe]  = '0;
      pick_high[pipe] = '0;
      for (int sub = SUB_N - 1; sub >= 0; sub--) begin
        if (pick_request[pipe][sub]) pick_low[pipe] = SUB_W'(sub);
        if (pick_upper[pipe][sub]) pick_high[pipe] = SUB_W'(sub);
      end
      pick_found[pipe] = |pick_request[pipe];
      pick_sub[pipe] = |pick_upper[pipe] ? pick_high[pipe] : pick_low[pipe];
      pick_idx[pipe] = idx_t'({pick_sub[pipe], PIPE_W'(pipe)});
      pick_offset[pipe] = pick_idx[pipe] - head_q[LQ_IDX_W-1:0];
      pick_pos[pipe] = lq_pos_t'({wrap_q[pick_idx[pipe]], pick_idx[pipe]});
      pick_free[pipe] = {1'b0, pick_offset[pipe]} < PTR_W'(core_lq_commit_i.ld_count) ||
          (core_lq_flush_valid_i && !lq_older(pick_pos[pipe], core_lq_flush_i.lq));
      if (pick_found[pipe] && !pick_free[pipe]) picked[pick_idx[pipe]] = 1'b1;
    end
  end

  // The commit and flush test is made again on the picked entry alone, to keep
  // the free vector of the whole queue off the path from the commit port to
  // the replay request. The flush compares its position with that of the
  // pick, so the flush port meets one compare on its way to the load pipes.
  always_comb begin
    for (int pipe = 0; pipe < LP_N; pipe++) begin
      lq_lp_replay_soon_o[pipe] = pick_found[pipe] && !pick_free[pipe];
    end
  end

  // Replay read, each pipe muxing only the entries it serves
  lq_replay_t [LP_N-1:0][SUB_N-1:0] replay_entry;

  always_comb begin
    for (int pipe = 0; pipe < LP_N; pipe++) begin
      for (int sub = 0; sub < SUB_N; sub++) begin
        replay_entry[pipe][sub].valid = 1'b1;
        replay_entry[pipe][sub].lq = lq_pos_t'({wrap_q[sub*LP_N+pipe], idx_t'(sub * LP_N + pipe)});
        replay_entry[pipe][sub].sq_older = sq_older_q[sub*LP_N+pipe];
        replay_entry[pipe][sub].va = va_q[sub*LP_N+pipe];
        replay_entry[pipe][sub].size = size_q[sub*LP_N+pipe];
        replay_entry[pipe][sub].sign = sign_q[sub*LP_N+pipe];
        replay_entry[pipe][sub].xlat = xlat_q[sub*LP_N+pipe];
        replay_entry[pipe][sub].fill = fill_q[sub*LP_N+pipe];
        replay_entry[pipe][sub].mshr = mshr_q[sub*LP_N+pipe];
        replay_entry[pipe][sub].second = split_half[sub*LP_N+pipe];
        replay_entry[pipe][sub].held_data = split_held[sub*LP_N+pipe];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_q <= '0;
    end else begin
      for (int pipe = 0; pipe < LP_N; pipe++) begin
        if (lq_lp_replay_soon_o[pipe]) replay_q[pipe] <= replay_entry[pipe][pick_sub[pipe]];
        else replay_q[pipe].valid <= 1'b0;
      end
    end
  end

  assign lq_lp_replay_la_o = replay_q;

  // --------------------------------------------------------------------------
  // Entry control
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      wrap_q   <= '0;
      exec_q   <= '0;
      wait_q   <= '0;
      woken_q  <= '0;
      flight_q <= '0;
      fill_q   <= '0;
    end else begin
      for (int entry = 0; entry < LQ_N; entry++) begin
        if (free[entry]) begin
          valid_q[entry]  <= 1'b0;
          exec_q[entry]   <= 1'b0;
          wait_q[entry]   <= 1'b0;
          woken_q[entry]  <= 1'b0;
          flight_q[entry] <= 1'b0;
          fill_q[entry]   <= 1'b0;
        end else if (alloc[entry]) begin
          valid_q[entry]  <= 1'b1;
          wrap_q[entry]   <= tail_q[LQ_IDX_W] ^ (idx_t'(entry) < tail_q[LQ_IDX_W-1:0]);
          exec_q[entry]   <= 1'b0;
          wait_q[entry]   <= 1'b0;
          woken_q[entry]  <= 1'b0;
          flight_q[entry] <= 1'b0;
          fill_q[entry]   <= 1'b0;
        end else if (wb_write[entry]) begin
          flight_q[entry] <= 1'b0;
          case (wb_entry[entry].outcome)
            LDO_DONE: begin
              exec_q[entry]  <= 1'b1;
              wait_q[entry]  <= 1'b0;
              woken_q[entry] <= 1'b0;
            end
            // A load that parks after reading its fill gives the fill up and
            // reads the cache when it replays, as a new execution
            LDO_PARK: begin
              exec_q[entry] <= (!fill_q[entry] && wb_fill[wb_pipe[entry]]) || split_half[entry] ||
                  wb_entry[entry].half_done;
              fill_q[entry] <= !fill_q[entry] && wb_fill[wb_pipe[entry]] &&
                  !wb_entry[entry].half_done;
              wait_q[entry] <= !wb_woken[wb_pipe[entry]];
              woken_q[entry] <= wb_woken[wb_pipe[entry]];
            end
            default: begin
              exec_q[entry]  <= 1'b0;
              wait_q[entry]  <= 1'b0;
              woken_q[entry] <= 1'b0;
            end
          endcase
        end else begin
          if (event_wake[entry]) begin
            wait_q[entry]  <= 1'b0;
            woken_q[entry] <= 1'b1;
          end
          if (event_fill[entry]) begin
            exec_q[entry] <= 1'b1;
            fill_q[entry] <= 1'b1;
          end
          if (picked[entry]) begin
            woken_q[entry]  <= 1'b0;
            flight_q[entry] <= 1'b1;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Entry payload
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < LQ_N; entry++) begin
      if (alloc[entry]) begin
        for (int slot = 0; slot < DISP_N; slot++) begin
          if (alloc_slot[entry][slot]) begin
            rob_id_q[entry]   <= core_lq_disp_i[slot].rob_id;
            sq_older_q[entry] <= sq_lq_disp_pos_i[slot];
          end
        end
      end

      if (wb_write[entry]) begin
        if (wb_entry[entry].pa_valid && !wb_entry[entry].second) begin
          word_q[entry]  <= wb_entry[entry].pa[PA_W-1:WORD_OFF_W];
          bytes_q[entry] <= wb_entry[entry].pass_mask;
        end
      end

      if (wb_write[entry] && wb_entry[entry].outcome == LDO_PARK) begin
        wake_q[entry] <= wb_entry[entry].wake;
        tag_q[entry]  <= wb_entry[entry].wake_tag;
        va_q[entry]   <= wb_entry[entry].va;
        size_q[entry] <= wb_entry[entry].size;
        sign_q[entry] <= wb_entry[entry].sign;
        xlat_q[entry] <= wb_xlat[wb_pipe[entry]];
        if (wb_fill[wb_pipe[entry]]) mshr_q[entry] <= up_lq_installed_u4_i.mshr;
      end else begin
        if (event_walk[entry]) xlat_q[entry] <= tlb_lq_wake_i.xlat;
        if (event_fill[entry]) mshr_q[entry] <= up_lq_installed_u4_i.mshr;
      end
    end
  end

  // --------------------------------------------------------------------------
  // RVWMO flags
  // --------------------------------------------------------------------------

  // The context is stable while any memory operation is held, so the mode is
  // registered to keep the port off the mark path.
  logic            rvwmo_q;
  logic [LQ_N-1:0] value_q;
  logic [LQ_N-1:0] known_q;
  logic [LQ_N-1:0] split_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rvwmo_q <= 1'b0;
    end else begin
      rvwmo_q <= core_lq_rvwmo_i;
    end
  end

  // A load has its value from its result or fault until it leaves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_q <= '0;
      known_q <= '0;
      split_q <= '0;
    end else begin
      for (int entry = 0; entry < LQ_N; entry++) begin
        if (free[entry] || alloc[entry]) begin
          value_q[entry] <= 1'b0;
          known_q[entry] <= 1'b0;
          split_q[entry] <= 1'b0;
        end else if (wb_write[entry]) begin
          if (wb_entry[entry].outcome inside {LDO_DONE, LDO_FAULT}) value_q[entry] <= 1'b1;
          if (wb_entry[entry].pa_valid && !wb_entry[entry].second) known_q[entry] <= 1'b1;
          if (wb_entry[entry].split) split_q[entry] <= 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Squash marks and request
  // --------------------------------------------------------------------------

  lgh_lq_squash #(
      .SP_N(SP_N)
  ) u_squash (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .head_q_i              (head_q),
      .valid_i               (valid_q),
      .wrap_i                (wrap_q),
      .exec_i                (exec_q),
      .head_offset_i         (head_offset),
      .word_i                (word_q),
      .bytes_i               (bytes_q),
      .sq_older_i            (sq_older_q),
      .rob_id_i              (rob_id_q),
      .split_inv_i           (split_inv),
      .split_viol_i          (split_viol),
      .core_lq_commit_i      (core_lq_commit_i),
      .flush_free_i          (flush_free),
      .lp_lq_wb_le_i         (lp_lq_wb_le_i),
      .squash_wb_inv_o       (wb_inv_now),
      .squash_wb_viol_o      (wb_viol_now),
      .wb_match_i            (wb_match),
      .up_lq_inv_u4_i        (up_lq_inv_u4_i),
      .up_lq_lost_u4_i       (up_lq_lost_u4_i),
      .sp_lq_viol_sm_i       (sp_lq_viol_sm_i),
      .sq_lq_order_i         (sq_lq_order_i),
      .rvwmo_i               (rvwmo_q),
      .value_i               (value_q),
      .known_i               (known_q),
      .split_i               (split_q),
      .sq_lq_rd_order_i      (sq_lq_rd_order_i),
      .squash_mark_o         (marks),
      .lq_ssp_viol_o         (lq_ssp_viol_o),
      .lq_core_squash_valid_o(lq_core_squash_valid_o),
      .lq_core_squash_o      (lq_core_squash_o)
  );

endmodule
