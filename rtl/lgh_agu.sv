// ----------------------------------------------------------------------------
// lgh_agu.sv
// Address generation with alignment and canonical checks
// ----------------------------------------------------------------------------

module lgh_agu
  import lgh_pkg::*;
(
    input  xlen_t                  base_i,
    input  logic       [IMM_W-1:0] imm_i,
    input  size_e                  size_i,
    input  logic                   store_i,
    input  logic                   atomic_i,
    input  ctx_t                   ctx_i,
    output vaddr_t                 va_o,
    output set_idx_t               set_o,
    output bank_idx_t              bank_o,
    output byte_mask_t             mask_o,
    output exc_t                   exc_o
);

  localparam int unsigned LOW_W = PAGE_OFF_W;

  xlen_t             imm_ext;
  logic  [LOW_W-1:0] low_sum;
  logic              translate;
  logic              misaligned_access;
  logic              non_canonical;
  logic              above_pa;

  // --------------------------------------------------------------------------
  // Adders
  // --------------------------------------------------------------------------

  assign imm_ext           = {{(XLEN - IMM_W) {imm_i[IMM_W-1]}}, imm_i};
  assign va_o              = base_i + imm_ext;

  // The index and bank come from their own 12-bit adder so the bank request
  // does not wait for the carry chain of the full add.
  assign low_sum           = base_i[LOW_W-1:0] + imm_i[LOW_W-1:0];
  assign set_o             = low_sum[LINE_OFF_W+:SET_W];
  assign bank_o            = low_sum[WORD_OFF_W+:BANK_W];
  assign mask_o            = size_mask(size_i, low_sum[WORD_OFF_W-1:0]);

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

  assign translate         = ctx_i.sv48 && (ctx_i.priv != PRIV_M);
  assign misaligned_access = misaligned(size_i, low_sum[WORD_OFF_W-1:0]);
  assign non_canonical     = (va_o[XLEN-1:VA_W-1] != '0) && (va_o[XLEN-1:VA_W-1] != '1);
  assign above_pa          = |va_o[XLEN-1:PA_W];

  // Misaligned accesses fault in every build, atomics included, so the
  // atomic flag does not change the outcome. SUM, MXR and the ASID belong to
  // the DTLB.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = atomic_i ^ ctx_i.sum ^ ctx_i.mxr ^ (^ctx_i.asid);
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Fault priority
  // --------------------------------------------------------------------------

  always_comb begin
    exc_o.valid = 1'b0;
    exc_o.cause = store_i ? CAUSE_ST_MISALIGNED : CAUSE_LD_MISALIGNED;
    exc_o.tval  = va_o;
    if (misaligned_access) begin
      exc_o.valid = 1'b1;
    end else if (translate && non_canonical) begin
      exc_o.valid = 1'b1;
      exc_o.cause = store_i ? CAUSE_ST_PAGE : CAUSE_LD_PAGE;
    end else if (!translate && above_pa) begin
      exc_o.valid = 1'b1;
      exc_o.cause = store_i ? CAUSE_ST_ACCESS : CAUSE_LD_ACCESS;
    end
  end

endmodule
