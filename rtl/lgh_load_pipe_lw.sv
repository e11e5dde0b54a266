// ----------------------------------------------------------------------------
// lgh_load_pipe_lw.sv
// Load pipe LW stage, writeback and result registers
// ----------------------------------------------------------------------------

module lgh_load_pipe_lw
  import lgh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Flush of the registered writeback
    input logic   core_lp_flush_valid_i,
    input flush_t core_lp_flush_i,

    // LW registers and checks
    input logic       lw_live_i,
    input ld_ctl_t    lw_ctl_i,
    input paddr_t     lw_pa_i,
    input logic       lw_pa_valid_i,
    input logic       lw_hit_i,
    input xlen_t      lw_data_i,
    input fwd_rsp_t   lw_sq_i,
    input fwd_rsp_t   lw_sb_i,
    input byte_mask_t lw_uncovered_i,
    input logic       lw_inv_hit_i,
    input logic       lw_viol_hit_i,
    input logic       ecc_lw_park_i,
    input logic       ecc_lw_fault_i,

    // Way prediction
    input  logic       [WAYS-1:0] lw_pred_i,
    input  way_idx_t              lw_way_i,
    input  logic                  fast_valid_i,
    input  ld_result_t            fast_result_i,
    output wp_fix_t               lp_wp_fix_lw_o,
    output logic                  lp_regs_slow_hit_o,

    // MSHR file
    output lp_mshr_req_t lp_mshr_req_lw_o,
    input  mshr_lp_rsp_t mshr_lp_rsp_lw_i,

    // Writeback and result
    output lp_lq_wb_t  lw_wb_o,
    output lp_lq_wb_t  lp_lq_wb_le_o,
    output logic       lp_core_result_valid_o,
    output ld_result_t lp_core_result_o
);

  xlen_t      lw_merged;
  xlen_t      lw_shifted;
  xlen_t      lw_value;
  logic       lw_fwd_replay;
  logic       lw_miss;
  logic       lw_first_half;
  lp_lq_wb_t  lw_wb;
  utag_hash_t lw_hash;

  // --------------------------------------------------------------------------
  // Merge and align
  // --------------------------------------------------------------------------

  always_comb begin
    for (int unsigned lane = 0; lane < WORD_BYTES; lane++) begin
      if (lw_ctl_i.held_mask[lane]) begin
        lw_merged[8*lane+:8] = lw_ctl_i.held_data[8*lane+:8];
      end else if (lw_sq_i.mask[lane]) begin
        lw_merged[8*lane+:8] = lw_sq_i.data[8*lane+:8];
      end else if (lw_sb_i.mask[lane]) begin
        lw_merged[8*lane+:8] = lw_sb_i.data[8*lane+:8];
      end else begin
        lw_merged[8*lane+:8] = lw_data_i[8*lane+:8];
      end
    end
  end

  // The rotate brings the second half's bytes, which sit in the low lanes,
  // above those of the first half.
  assign lw_shifted = value_from_lanes(lw_merged, lw_ctl_i.load_va[WORD_OFF_W-1:0]);

  always_comb begin
    case (lw_ctl_i.size)
      SIZE_B:  lw_value = {{(XLEN - 8) {lw_ctl_i.sign & lw_shifted[7]}}, lw_shifted[7:0]};
      SIZE_H:  lw_value = {{(XLEN - 16) {lw_ctl_i.sign & lw_shifted[15]}}, lw_shifted[15:0]};
      SIZE_W:  lw_value = {{(XLEN - 32) {lw_ctl_i.sign & lw_shifted[31]}}, lw_shifted[31:0]};
      default: lw_value = lw_shifted;
    endcase
  end

  // --------------------------------------------------------------------------
  // Miss request and outcome
  // --------------------------------------------------------------------------

  assign lw_fwd_replay = lw_sq_i.replay || lw_sb_i.replay;
  assign lw_miss = !lw_ctl_i.fill && !lw_hit_i && (|lw_uncovered_i);
  assign lw_first_half = lw_ctl_i.split && !lw_ctl_i.second;

  // Hash of the pass's VA, for the fill's µtag and for a correction
  assign lw_hash = utag_hash(lw_ctl_i.va);

  assign lp_mshr_req_lw_o = '{
          valid: lw_live_i && !lw_ctl_i.exc.valid && !lw_ctl_i.park && !lw_fwd_replay && lw_miss,
          line: lw_pa_i[PA_W-1:LINE_OFF_W],
          lq: lw_ctl_i.lq,
          utag: '{valid: 1'b1, hash: lw_hash}
      };

  always_comb begin
    lw_wb = '0;
    lw_wb.valid = lw_live_i;
    lw_wb.lq = lw_ctl_i.lq;
    lw_wb.va = lw_ctl_i.load_va;
    lw_wb.size = lw_ctl_i.size;
    lw_wb.sign = lw_ctl_i.sign;
    lw_wb.pa_valid = lw_pa_valid_i;
    lw_wb.pa = lw_pa_i;
    lw_wb.xlat = lw_ctl_i.xlat;
    lw_wb.inv_hit = lw_inv_hit_i;
    lw_wb.viol_hit = lw_viol_hit_i;
    lw_wb.pass_mask = lw_ctl_i.mask;
    lw_wb.split = lw_ctl_i.split;
    lw_wb.second = lw_ctl_i.second;
    lw_wb.held_data = lw_merged;
    lw_wb.outcome = LDO_DONE;
    lw_wb.wake = WAKE_NEXT;
    lw_wb.wake_tag = '0;
    if (lw_ctl_i.exc.valid) begin
      lw_wb.outcome = LDO_FAULT;
    end else if (lw_ctl_i.park) begin
      lw_wb.outcome  = LDO_PARK;
      lw_wb.wake     = lw_ctl_i.wake;
      lw_wb.wake_tag = lw_ctl_i.wake_tag;
    end else if (lw_sq_i.replay) begin
      lw_wb.outcome  = LDO_PARK;
      lw_wb.wake     = lw_sq_i.wake;
      lw_wb.wake_tag = lw_sq_i.wake_tag;
    end else if (lw_sb_i.replay) begin
      lw_wb.outcome  = LDO_PARK;
      lw_wb.wake     = lw_sb_i.wake;
      lw_wb.wake_tag = lw_sb_i.wake_tag;
    end else if (lw_miss) begin
      lw_wb.outcome = LDO_PARK;
      if (mshr_lp_rsp_lw_i.accepted) begin
        lw_wb.wake     = WAKE_FILL;
        lw_wb.wake_tag = 6'(mshr_lp_rsp_lw_i.mshr);
      end else begin
        lw_wb.wake = WAKE_MSHR_FREE;
      end
    end else if (ecc_lw_fault_i) begin
      lw_wb.outcome = LDO_FAULT;
    end else if (ecc_lw_park_i) begin
      lw_wb.outcome = LDO_PARK;
      lw_wb.wake    = WAKE_SCRUB;
    end else if (lw_first_half) begin
      // The first half hands its bytes to the LQ and replays for the second.
      // One that met an Inv or an older store runs again instead.
      lw_wb.outcome   = LDO_PARK;
      lw_wb.half_done = !lw_wb.inv_hit && !lw_wb.viol_hit;
      lw_wb.xlat      = '0;
    end
  end

  assign lw_wb_o = lw_wb;

  // --------------------------------------------------------------------------
  // Writeback register
  // --------------------------------------------------------------------------

  // The LQ takes the outcome a cycle after LW, from this register alone
  logic      le_valid_q;
  lp_lq_wb_t le_wb_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      le_valid_q <= 1'b0;
    end else begin
      le_valid_q <= lw_wb.valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      le_wb_q <= '0;
    end else if (lw_wb.valid) begin
      le_wb_q <= lw_wb;
    end
  end

  always_comb begin
    lp_lq_wb_le_o = le_wb_q;
    lp_lq_wb_le_o.valid = le_valid_q &&
        !(core_lp_flush_valid_i && !lq_older(le_wb_q.lq, core_lp_flush_i.lq));
  end

  // --------------------------------------------------------------------------
  // Result register
  // --------------------------------------------------------------------------

  // A fast result meets the slow result of the load ahead when both are ready
  // for one cycle. The slow one is driven, and the fast one, whose load is in
  // LW then, is held here for a cycle. A held result is dropped when its load
  // is flushed in LW.
  logic       result_valid_q;
  ld_result_t result_q;
  logic       lw_final;
  logic       lw_slow_final;
  logic       held;

  assign lw_final      = lw_wb.valid && (lw_wb.outcome != LDO_PARK);
  assign lw_slow_final = lw_final && !fast_valid_i;
  assign held          = fast_valid_i && result_valid_q && lw_live_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= lw_slow_final || held;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
    end else if (held) begin
      result_q <= fast_result_i;
    end else if (lw_slow_final) begin
      result_q.rob_id <= lw_ctl_i.rob_id;
      result_q.lq     <= lw_ctl_i.lq;
      result_q.data   <= lw_ctl_i.exc.valid ? '0 : lw_value;
      result_q.exc    <= lw_ctl_i.exc;
      if (ecc_lw_fault_i && !lw_ctl_i.exc.valid) begin
        result_q.exc <= '{valid: 1'b1, cause: CAUSE_LD_ACCESS, tval: lw_ctl_i.load_va};
      end
    end
  end

  assign lp_core_result_valid_o = result_valid_q || fast_valid_i;
  assign lp_core_result_o       = result_valid_q ? result_q : fast_result_i;

  // --------------------------------------------------------------------------
  // Correction and slow hit
  // --------------------------------------------------------------------------

  logic [WAYS-1:0] lw_hit_onehot;
  logic            slow_hit_q;

  assign lw_hit_onehot = WAYS'(1) << lw_way_i;

  assign lp_wp_fix_lw_o = '{
          valid: lw_live_i && lw_hit_i && !lw_ctl_i.fill && (lw_pred_i != lw_hit_onehot),
          lq: lw_ctl_i.lq,
          set: lw_pa_i[LINE_OFF_W+:SET_W],
          way: lw_way_i,
          hash: lw_hash
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slow_hit_q <= 1'b0;
    end else begin
      slow_hit_q <= lw_wb.valid && (lw_wb.outcome == LDO_DONE) && lw_hit_i && !lw_ctl_i.fill &&
          !fast_valid_i;
    end
  end

  assign lp_regs_slow_hit_o = slow_hit_q;

  // The SQ age and the MSHR index are no longer read in LW, and a full MSHR
  // file parks the same way as any other refusal
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{
          mshr_lp_rsp_lw_i.full,
          lw_ctl_i.sq_older,
          lw_ctl_i.va,
          lw_ctl_i.mshr,
          lw_ctl_i.cross_page,
          core_lp_flush_i.sq
      };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
