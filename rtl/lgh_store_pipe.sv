// ----------------------------------------------------------------------------
// lgh_store_pipe.sv
// Store-address pipe for stores, atomics and SFENCE.VMA
// ----------------------------------------------------------------------------

module lgh_store_pipe
  import lgh_pkg::*;
#(
    parameter bit MISALIGN_EN = MISALIGN_EN_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,

    // Flush and context
    input logic   core_sp_flush_valid_i,
    input flush_t core_sp_flush_i,
    input ctx_t   core_sp_ctx_i,

    // Issue and replay
    input  logic       core_sp_issue_valid_i,
    input  st_issue_t  core_sp_issue_i,
    output logic       sp_core_issue_ready_o,
    input  logic       sq_sp_replay_soon_i,
    input  sq_replay_t sq_sp_replay_sa_i,
    output sq_pos_t    sp_sq_info_idx_sa_o,
    input  sq_info_t   sq_sp_info_sa_i,

    // Translation
    output tlb_lookup_t   sp_tlb_lookup_st_o,
    input  tlb_result_t   tlb_sp_result_st_i,
    output tlb_miss_t     sp_tlb_miss_sm_o,
    input  tlb_miss_rsp_t tlb_sp_miss_sm_i,

    // Store-set hold
    output sq_pos_t sp_ssp_sq_st_o,
    input  logic    ssp_sp_hold_sm_i,

    // Store queue and ordering checks
    output sp_sq_wr_t  sp_sq_wr_sm_o,
    output sp_bypass_t sp_lp_bypass_sm_o,
    output sp_viol_t   sp_viol_sm_o,

    // Completion
    output logic     sp_core_done_valid_o,
    output st_done_t sp_core_done_o
);

  typedef struct packed {
    sq_pos_t    sq;
    rob_id_t    rob_id;
    lq_pos_t    lq_younger;
    mem_op_e    op;
    logic       replay;
    xlat_t      xlat;
    vaddr_t     va;
    size_e      size;
    byte_mask_t mask;
    logic       fault;
    cause_e     cause;
    vaddr_t     pass_va;
    logic       split;
    logic       second;
    logic       cross_page;
    byte_mask_t second_mask;
    paddr_t     first_pa;
  } st_stage_t;

  typedef struct packed {
    sq_pos_t    sq;
    rob_id_t    rob_id;
    lq_pos_t    lq_younger;
    mem_op_e    op;
    vaddr_t     va;
    paddr_t     pa;
    size_e      size;
    byte_mask_t mask;
    logic       fault;
    cause_e     cause;
    logic       miss;
    logic       split;
    logic       second;
    logic       second_pending;
    word_addr_t second_pa;
    byte_mask_t second_mask;
    vaddr_t     pass_va;
  } sm_stage_t;

  typedef struct packed {
    sq_pos_t sq;
    rob_id_t rob_id;
    vaddr_t  va;
    logic    fault;
    cause_e  cause;
  } sw_stage_t;

  function automatic logic flushed(logic flush_valid, sq_pos_t flush, sq_pos_t pos);
    return flush_valid && !sq_older(pos, flush);
  endfunction

  // --------------------------------------------------------------------------
  // SA: select and address generation
  // --------------------------------------------------------------------------

  logic                   issue_ready_q;
  logic                   replay_sa;
  logic                   second_sa;
  logic                   issue_sa;
  sq_pos_t                sq_sa;
  mem_op_e                op_sa;
  xlen_t                  base_sa;
  logic       [IMM_W-1:0] imm_sa;
  size_e                  size_sa;
  vaddr_t                 va_sa;
  vaddr_t                 pass_va_sa;
  byte_mask_t             mask_sa;
  byte_mask_t             second_mask_sa;
  logic                   agu_split_sa;
  logic                   agu_cross_sa;
  logic                   split_sa;
  logic                   quad_sa;
  /* verilator lint_off UNUSEDSIGNAL */
  exc_t                   agu_exc_sa;  // tval is the VA, carried on its own
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   valid_sa;
  st_stage_t              stage_sa;

  // Issue is refused in a cycle the SQ will replay. Reset is folded in so
  // ready is low during reset and high in the first cycle after it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_ready_q <= 1'b1;
    end else begin
      issue_ready_q <= ~sq_sp_replay_soon_i;
    end
  end

  assign sp_core_issue_ready_o = issue_ready_q & rst_ni;

  assign replay_sa             = sq_sp_replay_sa_i.valid;
  assign second_sa             = replay_sa && sq_sp_replay_sa_i.second;
  assign issue_sa              = core_sp_issue_valid_i & sp_core_issue_ready_o;
  assign sq_sa                 = replay_sa ? sq_sp_replay_sa_i.sq : core_sp_issue_i.sq;
  assign sp_sq_info_idx_sa_o   = sq_sa;
  assign op_sa                 = sq_sp_info_sa_i.op;

  assign base_sa               = replay_sa ? sq_sp_replay_sa_i.va : core_sp_issue_i.base;
  assign imm_sa                = replay_sa ? '0 : core_sp_issue_i.imm;
  assign size_sa               = replay_sa ? sq_sp_replay_sa_i.size : core_sp_issue_i.size;

  lgh_agu #(
      .MISALIGN_EN(MISALIGN_EN)
  ) u_agu (
      .base_i       (base_sa),
      .imm_i        (imm_sa),
      .size_i       (size_sa),
      .store_i      (op_sa != MOP_LR),
      .atomic_i     (op_sa inside {MOP_AMO, MOP_LR, MOP_SC}),
      .second_i     (second_sa),
      .ctx_i        (core_sp_ctx_i),
      .va_o         (va_sa),
      .pass_va_o    (pass_va_sa),
      .mask_o       (mask_sa),
      .second_mask_o(second_mask_sa),
      .split_o      (agu_split_sa),
      .cross_page_o (agu_cross_sa),
      .exc_o        (agu_exc_sa)
  );

  // SFENCE.VMA carries an address that is never accessed, so only a store
  // splits
  assign split_sa = agu_split_sa && (op_sa == MOP_STORE);

  // A Q shows its upper doubleword as an unsplit second half, so the bypass,
  // the ordering search and the SQ see all 16 bytes in every build.
  assign quad_sa = size_sa == SIZE_Q;

  assign valid_sa = (replay_sa | issue_sa) & ~flushed(
      core_sp_flush_valid_i, core_sp_flush_i.sq, sq_sa
  );

  // SFENCE.VMA only carries its VA to the SQ, so it never faults
  assign stage_sa = '{
          sq: sq_sa,
          rob_id: sq_sp_info_sa_i.rob_id,
          lq_younger: sq_sp_info_sa_i.lq_younger,
          op: op_sa,
          replay: replay_sa,
          xlat: replay_sa ? sq_sp_replay_sa_i.xlat : '0,
          va: va_sa,
          size: size_sa,
          mask: mask_sa,
          fault: agu_exc_sa.valid && op_sa != MOP_SFENCE,
          cause: agu_exc_sa.cause,
          pass_va: pass_va_sa,
          split: split_sa,
          second: second_sa,
          cross_page: agu_cross_sa && split_sa,
          second_mask: quad_sa ? '1 : (split_sa ? second_mask_sa : '0),
          first_pa: sq_sp_replay_sa_i.first_pa
      };

  // --------------------------------------------------------------------------
  // ST: translation
  // --------------------------------------------------------------------------

  logic      st_valid_q;
  st_stage_t st_q;
  logic      store_st;
  logic      walked_st;
  paddr_t    walked_pa_st;
  paddr_t    pass_pa_st;
  /* verilator lint_off UNUSEDSIGNAL */
  exc_t      walked_exc_st;  // tval is the VA, carried on its own
  /* verilator lint_on UNUSEDSIGNAL */
  logic      valid_st;
  sm_stage_t stage_st;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_valid_q <= 1'b0;
    end else begin
      st_valid_q <= valid_sa;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_sa) st_q <= stage_sa;
  end

  assign store_st = st_q.op != MOP_LR;
  assign walked_st = st_q.replay && st_q.xlat.valid;

  assign sp_tlb_lookup_st_o = '{
          valid: st_valid_q && !st_q.fault && st_q.op != MOP_SFENCE && !walked_st,
          va: st_q.pass_va,
          store: store_st
      };

  // A replay that carries the walker's answer needs no second lookup
  assign walked_pa_st = compose_pa(st_q.xlat.ppn, st_q.xlat.size, st_q.pass_va);
  assign pass_pa_st = walked_st ? walked_pa_st : tlb_sp_result_st_i.pa;

  always_comb begin
    walked_exc_st = perm_check(st_q.xlat.perm, store_st, core_sp_ctx_i, st_q.pass_va);
    case (st_q.xlat.result)
      PTW_PAGE_FAULT: begin
        walked_exc_st.valid = 1'b1;
        walked_exc_st.cause = store_st ? CAUSE_ST_PAGE : CAUSE_LD_PAGE;
      end
      PTW_ACCESS_FAULT: begin
        walked_exc_st.valid = 1'b1;
        walked_exc_st.cause = store_st ? CAUSE_ST_ACCESS : CAUSE_LD_ACCESS;
      end
      default: ;
    endcase
  end

  always_comb begin
    stage_st = '{
        sq: st_q.sq,
        rob_id: st_q.rob_id,
        lq_younger: st_q.lq_younger,
        op: st_q.op,
        va: st_q.va,
        pa: st_q.va[PA_W-1:0],
        size: st_q.size,
        mask: st_q.mask,
        fault: st_q.fault,
        cause: st_q.cause,
        miss: 1'b0,
        split: st_q.split,
        second: st_q.second,
        second_pending: st_q.cross_page && !st_q.second,
        second_pa: '0,
        second_mask: st_q.second_mask,
        pass_va: st_q.pass_va
    };
    if (!st_q.fault && st_q.op != MOP_SFENCE) begin
      if (walked_st) begin
        stage_st.fault = walked_exc_st.valid;
        stage_st.cause = walked_exc_st.cause;
      end else begin
        stage_st.fault = tlb_sp_result_st_i.hit && tlb_sp_result_st_i.exc.valid;
        stage_st.cause = tlb_sp_result_st_i.exc.cause;
        stage_st.miss  = tlb_sp_result_st_i.miss;
      end

      // The second pass translates only the second half's page. A second
      // half in the same page takes the next word of the first half's page.
      if (st_q.second) begin
        stage_st.pa        = st_q.first_pa;
        stage_st.second_pa = pass_pa_st[PA_W-1:WORD_OFF_W];
      end else begin
        stage_st.pa = pass_pa_st;
        stage_st.second_pa = {
          pass_pa_st[PA_W-1:PAGE_OFF_W],
          pass_pa_st[PAGE_OFF_W-1:WORD_OFF_W] + (PAGE_OFF_W - WORD_OFF_W)'(1)
        };
      end
    end
  end

  assign valid_st = st_valid_q & ~flushed(core_sp_flush_valid_i, core_sp_flush_i.sq, st_q.sq);
  assign sp_ssp_sq_st_o = st_q.sq;

  // --------------------------------------------------------------------------
  // SM: queue write, walker request and ordering checks
  // --------------------------------------------------------------------------

  logic      sm_valid_q;
  sm_stage_t sm_q;
  logic      live_sm;
  logic      writes_sm;
  logic      hold_sm;
  logic      pending_sm;
  exc_t      exc_sm;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sm_valid_q <= 1'b0;
    end else begin
      sm_valid_q <= valid_st;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_st) sm_q <= stage_st;
  end

  assign live_sm = sm_valid_q & ~flushed(core_sp_flush_valid_i, core_sp_flush_i.sq, sm_q.sq);
  assign writes_sm = sm_q.op inside {MOP_STORE, MOP_AMO, MOP_SC};
  assign exc_sm = '{valid: sm_q.fault, cause: sm_q.cause, tval: sm_q.pass_va};

  // A store whose set has an older store without an address is parked in
  // the SQ like a DTLB miss, and the SQ replays it when that store is known.
  // A DTLB miss or a fault takes precedence.
  assign hold_sm = ssp_sp_hold_sm_i && sm_q.op == MOP_STORE && !sm_q.fault && !sm_q.miss;

  // First pass of a store whose second half is in another page
  assign pending_sm = sm_q.second_pending && !sm_q.fault && !sm_q.miss && !hold_sm;

  // The walker request leaves out the flush compare, as in the load pipe
  assign sp_tlb_miss_sm_o = '{
          valid: sm_valid_q && sm_q.miss,
          vpn: sm_q.pass_va[VA_W-1:PAGE_OFF_W]
      };

  assign sp_sq_wr_sm_o = '{
          valid: live_sm,
          sq: sm_q.sq,
          va: sm_q.va,
          pa: sm_q.pa,
          size: sm_q.size,
          mask: sm_q.mask,
          exc: exc_sm,
          park: sm_q.miss || hold_sm,
          hold: hold_sm,
          walk: tlb_sp_miss_sm_i.slot,
          split: sm_q.split,
          second: sm_q.second,
          second_pending: pending_sm,
          second_pa: sm_q.second_pa,
          second_mask: sm_q.second_mask
      };

  // Loads in LT see every address-carrying operation, LR included, on VA.
  // A store that waits for its second translation is not yet usable, and
  // its second pass shows and checks both halves.
  assign sp_lp_bypass_sm_o = '{
          valid: live_sm && !sm_q.fault && sm_q.op != MOP_SFENCE && !pending_sm,
          sq: sm_q.sq,
          va: sm_q.va[XLEN-1:WORD_OFF_W],
          mask: sm_q.mask,
          second_va: sm_q.va[XLEN-1:WORD_OFF_W] + VWORD_ADDR_W'(1),
          second_mask: sm_q.second_mask
      };

  // A store that missed searches the loads when its replay has a PA
  assign sp_viol_sm_o = '{
          valid: live_sm && writes_sm && !sm_q.fault && !sm_q.miss && !hold_sm && !pending_sm,
          sq: sm_q.sq,
          lq_younger: sm_q.lq_younger,
          pa: sm_q.pa[PA_W-1:WORD_OFF_W],
          mask: sm_q.mask,
          second_pa: sm_q.second_pa,
          second_mask: sm_q.second_mask
      };

  // --------------------------------------------------------------------------
  // SW: completion
  // --------------------------------------------------------------------------

  logic      sw_valid_q;
  sw_stage_t sw_q;
  logic      done_sm;

  assign done_sm = live_sm & ~sm_q.miss & ~hold_sm & ~pending_sm;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sw_valid_q <= 1'b0;
    end else begin
      sw_valid_q <= done_sm;
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_sm) begin
      sw_q <= '{
          sq: sm_q.sq,
          rob_id: sm_q.rob_id,
          va: sm_q.pass_va,
          fault: sm_q.fault,
          cause: sm_q.cause
      };
    end
  end

  assign sp_core_done_valid_o = sw_valid_q & ~flushed(
      core_sp_flush_valid_i, core_sp_flush_i.sq, sw_q.sq
  );
  assign sp_core_done_o = '{
          rob_id: sw_q.rob_id,
          sq: sw_q.sq,
          exc: '{valid: sw_q.fault, cause: sw_q.cause, tval: sw_q.va}
      };

  // --------------------------------------------------------------------------
  // Unused inputs
  // --------------------------------------------------------------------------

  // The DTLB grants every store-pipe miss, joining another walk when all
  // slots are busy, so the grant flag carries no information here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_bits;
  assign unused_bits = ^{core_sp_flush_i.lq, tlb_sp_miss_sm_i.granted};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
