// ----------------------------------------------------------------------------
// lgh_agu.sv
// Address generation with alignment and canonical checks
// ----------------------------------------------------------------------------

module lgh_agu
  import lgh_pkg::*;
#(
    parameter bit MISALIGN_EN = MISALIGN_EN_DEFAULT
) (
    input  xlen_t                  base_i,
    input  logic       [IMM_W-1:0] imm_i,
    input  size_e                  size_i,
    input  logic                   store_i,
    input  logic                   atomic_i,
    input  logic                   second_i,
    input  ctx_t                   ctx_i,
    output vaddr_t                 va_o,
    output vaddr_t                 pass_va_o,
    output byte_mask_t             mask_o,
    output byte_mask_t             second_mask_o,
    output logic                   split_o,
    output logic                   cross_page_o,
    output exc_t                   exc_o
);

  localparam int unsigned LOW_W = PAGE_OFF_W;

  xlen_t                       imm_ext;
  logic  [          LOW_W-1:0] low_sum;
  logic  [     WORD_OFF_W-1:0] offset;
  logic  [XLEN-WORD_OFF_W-1:0] next_va_word;
  logic                        translate;
  logic                        quad_misaligned;
  logic                        unaligned;
  logic                        misaligned_access;
  logic                        non_canonical;
  logic                        above_pa;

  // --------------------------------------------------------------------------
  // Adders
  // --------------------------------------------------------------------------

  assign imm_ext           = {{(XLEN - IMM_W) {imm_i[IMM_W-1]}}, imm_i};
  assign va_o              = base_i + imm_ext;

  // The offset and the page-crossing test come from their own 12-bit adder,
  // ahead of the carry chain of the full add
  assign low_sum           = base_i[LOW_W-1:0] + imm_i[LOW_W-1:0];
  assign offset            = low_sum[WORD_OFF_W-1:0];
  assign mask_o            = size_mask(size_i, offset);

  // --------------------------------------------------------------------------
  // Split
  // --------------------------------------------------------------------------

  // Only a replay asks for the second half, and a replay has a zero offset,
  // so the increment of the full word address starts from a flop.
  assign split_o           = MISALIGN_EN && !atomic_i && crosses_word(size_i, offset);
  assign second_mask_o     = split_o ? second_mask(size_i, offset) : '0;
  assign cross_page_o      = split_o && (&low_sum[LOW_W-1:WORD_OFF_W]);
  assign next_va_word      = va_o[XLEN-1:WORD_OFF_W] + (XLEN - WORD_OFF_W)'(1);
  assign pass_va_o         = second_i ? {next_va_word, WORD_OFF_W'(0)} : va_o;

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

  assign translate         = ctx_i.sv48 && (ctx_i.priv != PRIV_M);
  // A Q covers two words, so its alignment also needs address bit 3
  assign quad_misaligned   = (size_i == SIZE_Q) && low_sum[WORD_OFF_W];
  assign unaligned         = misaligned(size_i, offset) || quad_misaligned;
  assign misaligned_access = (!MISALIGN_EN || atomic_i) && unaligned;
  assign non_canonical     = (pass_va_o[XLEN-1:VA_W-1] != '0) && (pass_va_o[XLEN-1:VA_W-1] != '1);
  assign above_pa          = |pass_va_o[XLEN-1:PA_W];

  // SUM, MXR and the ASID belong to the DTLB
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ctx_i.rvwmo ^ ctx_i.sum ^ ctx_i.mxr ^ (^ctx_i.asid);
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Fault priority
  // --------------------------------------------------------------------------

  always_comb begin
    exc_o.valid = 1'b0;
    exc_o.cause = store_i ? CAUSE_ST_MISALIGNED : CAUSE_LD_MISALIGNED;
    exc_o.tval  = pass_va_o;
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
