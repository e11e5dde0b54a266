// ----------------------------------------------------------------------------
// lgh_ssp_tb.sv
// Flat-port wrapper of the store-set predictor
// ----------------------------------------------------------------------------

module lgh_ssp_tb
  import lgh_pkg::*;
#(
    parameter int unsigned SP_N = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Dispatch
    input logic [DISP_N-1:0]                disp_valid_i,
    input logic [DISP_N-1:0][          2:0] disp_op_i,
    input logic [DISP_N-1:0][DISP_PC_W-1:0] disp_pc_i,
    input logic                             disp_ready_i,
    input logic [DISP_N-1:0][   LQ_IDX_W:0] disp_lq_i,
    input logic [DISP_N-1:0][   SQ_IDX_W:0] disp_sq_i,

    // Flush
    input logic              flush_valid_i,
    input logic [SQ_IDX_W:0] flush_sq_i,

    // Store addresses and violations, one of each per store pipe
    input  logic [  SP_N-1:0]             addr_valid_i,
    input  logic [  SP_N-1:0]             addr_park_i,
    input  logic [  SP_N-1:0][SQ_IDX_W:0] addr_sq_i,
    input  logic [  SP_N-1:0]             viol_valid_i,
    input  logic [  SP_N-1:0][SQ_IDX_W:0] viol_sq_i,
    input  logic [  SP_N-1:0][LQ_IDX_W:0] viol_lq_younger_i,
    input  logic [  LQ_N-1:0]             viol_marks0_i,
    input  logic [  LQ_N-1:0]             viol_marks1_i,
    input  logic [  PA_W-1:0]             viol_pa0_i,
    input  logic [  PA_W-1:0]             viol_pa1_i,
    input  logic [  SP_N-1:0][       7:0] viol_mask_i,
    input  logic [  PA_W-1:0]             viol_second_pa0_i,
    input  logic [  PA_W-1:0]             viol_second_pa1_i,
    input  logic [  SP_N-1:0][       7:0] viol_second_mask_i,
    output logic                          train_valid_o,
    output logic [LQ_IDX_W:0]             train_lq_o,
    output logic [SQ_IDX_W:0]             train_sq_o,

    // Loads leaving LW, with a hit by a store in SM
    input logic [LP_N-1:0]             wb_valid_i,
    input logic [LP_N-1:0]             wb_hit_i,
    input logic [LP_N-1:0][LQ_IDX_W:0] wb_lq_i,
    input logic [LP_N-1:0][       2:0] wb_size_i,
    input logic [PA_W-1:0]             wb_pa0_i,
    input logic [PA_W-1:0]             wb_pa1_i,

    // Load pipes
    input  logic [LP_N-1:0][LQ_IDX_W:0] la_lq_i,
    output logic [LP_N-1:0]             wait_valid_o,
    output logic [LP_N-1:0][SQ_IDX_W:0] wait_sq_o,

    // Store pipes and store queue
    input  logic [SP_N-1:0][SQ_IDX_W:0] st_sq_i,
    output logic [SP_N-1:0]             hold_o,
    output logic [SQ_N-1:0]             store_wait_o,

    // Registers
    input  logic                   enable_i,
    input  logic [REG_COUNT_W-1:0] interval_i,
    output logic [            1:0] stat_waits_o,
    output logic [            1:0] stat_violations_o
);

  disp_t     [DISP_N-1:0] disp;
  lq_pos_t   [DISP_N-1:0] disp_lq;
  sq_pos_t   [DISP_N-1:0] disp_sq;
  sp_sq_wr_t [  SP_N-1:0] addr;
  sp_viol_t  [  SP_N-1:0] viol;
  lq_vec_t   [  SP_N-1:0] marks;
  sq_pos_t   [  SP_N-1:0] st_sq;
  paddr_t    [  SP_N-1:0] viol_pa;
  paddr_t    [  SP_N-1:0] viol_second_pa;
  paddr_t    [  LP_N-1:0] wb_pa;
  lp_lq_wb_t [  LP_N-1:0] wb;
  lq_pos_t   [  LP_N-1:0] la_lq;
  ssp_wait_t [  LP_N-1:0] wait_la;
  ssp_stat_t              stat;

  always_comb begin
    for (int slot = 0; slot < DISP_N; slot++) begin
      disp[slot]    = '0;
      disp[slot].op = mem_op_e'(disp_op_i[slot]);
      disp[slot].pc = disp_pc_i[slot];
      disp_lq[slot] = disp_lq_i[slot];
      disp_sq[slot] = disp_sq_i[slot];
    end
    addr = '0;
    viol = '0;
    marks = {viol_marks1_i, viol_marks0_i};
    viol_pa = {viol_pa1_i, viol_pa0_i};
    viol_second_pa = {viol_second_pa1_i, viol_second_pa0_i};
    wb_pa = {wb_pa1_i, wb_pa0_i};
    for (int pipe = 0; pipe < SP_N; pipe++) begin
      addr[pipe].valid       = addr_valid_i[pipe];
      addr[pipe].park        = addr_park_i[pipe];
      addr[pipe].sq          = addr_sq_i[pipe];
      viol[pipe].valid       = viol_valid_i[pipe];
      viol[pipe].sq          = viol_sq_i[pipe];
      viol[pipe].lq_younger  = viol_lq_younger_i[pipe];
      viol[pipe].pa          = viol_pa[pipe][PA_W-1:WORD_OFF_W];
      viol[pipe].mask        = viol_mask_i[pipe];
      viol[pipe].second_pa   = viol_second_pa[pipe][PA_W-1:WORD_OFF_W];
      viol[pipe].second_mask = viol_second_mask_i[pipe];
      st_sq[pipe]            = st_sq_i[pipe];
    end
    wb = '0;
    for (int pipe = 0; pipe < LP_N; pipe++) begin
      wb[pipe].valid    = wb_valid_i[pipe];
      wb[pipe].outcome  = LDO_DONE;
      wb[pipe].viol_hit = wb_hit_i[pipe];
      wb[pipe].lq       = wb_lq_i[pipe];
      wb[pipe].size     = size_e'(wb_size_i[pipe]);
      wb[pipe].pa       = wb_pa[pipe];
    end
    for (int pipe = 0; pipe < LP_N; pipe++) begin
      la_lq[pipe]        = la_lq_i[pipe];
      wait_valid_o[pipe] = wait_la[pipe].valid;
      wait_sq_o[pipe]    = wait_la[pipe].sq;
    end
    stat_waits_o      = stat.waits;
    stat_violations_o = stat.violations;
  end

  lgh_ssp #(
      .SP_N(SP_N)
  ) u_ssp (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .core_ssp_disp_valid_i (disp_valid_i),
      .core_ssp_disp_i       (disp),
      .lsu_ssp_disp_ready_i  (disp_ready_i),
      .lq_ssp_disp_pos_i     (disp_lq),
      .sq_ssp_disp_pos_i     (disp_sq),
      .core_ssp_flush_valid_i(flush_valid_i),
      .core_ssp_flush_sq_i   (flush_sq_i),
      .sp_ssp_addr_sm_i      (addr),
      .sp_ssp_viol_sm_i      (viol),
      .lq_ssp_viol_i         (marks),
      .lp_ssp_wb_lw_i        (wb),
      .lp_ssp_idx_la_i       (la_lq),
      .ssp_lp_wait_la_o      (wait_la),
      .sp_ssp_sq_st_i        (st_sq),
      .ssp_sp_hold_sm_o      (hold_o),
      .ssp_sq_wait_o         (store_wait_o),
      .regs_ssp_enable_i     (enable_i),
      .regs_ssp_cfg_i        ('{interval: interval_i}),
      .ssp_regs_stat_o       (stat)
  );

  // Violation chosen for training
  assign train_valid_o = u_ssp.viol.valid;
  assign train_lq_o    = u_ssp.viol.lq;
  assign train_sq_o    = u_ssp.viol.sq;

endmodule
