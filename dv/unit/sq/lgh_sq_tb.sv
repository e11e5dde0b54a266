// ----------------------------------------------------------------------------
// lgh_sq_tb.sv
// Flat-port wrapper of the store queue for the unit test
// ----------------------------------------------------------------------------

module lgh_sq_tb
  import lgh_pkg::*;
#(
    parameter int unsigned SP_N = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Dispatch
    input  logic [DISP_N-1:0]      disp_valid_i,
    input  logic [DISP_N-1:0][2:0] disp_op_i,
    input  logic [DISP_N-1:0][3:0] disp_amo_i,
    input  logic [DISP_N-1:0][7:0] disp_rob_i,
    input  logic [DISP_N-1:0]      disp_sfence_va_i,
    input  logic [DISP_N-1:0]      disp_sfence_asid_i,
    input  logic [DISP_N-1:0][6:0] disp_lq_i,
    output logic [DISP_N-1:0][6:0] disp_pos_o,
    output logic                   disp_ready_o,

    // Commit and flush
    input logic [DISP_CNT_W-1:0] commit_count_i,
    input logic                  flush_valid_i,
    input logic [           6:0] flush_sq_i,

    // Store data, ports 0 and 1
    input logic        std_valid_i,
    input logic [ 6:0] std_sq_i,
    input logic [63:0] std_data_i,
    input logic        std1_valid_i,
    input logic [ 6:0] std1_sq_i,
    input logic [63:0] std1_data_i,

    // Store address
    input logic                   wr_valid_i,
    input logic [            6:0] wr_sq_i,
    input logic [           63:0] wr_va_i,
    input logic [       PA_W-1:0] wr_pa_i,
    input logic [            2:0] wr_size_i,
    input logic [            7:0] wr_mask_i,
    input logic                   wr_exc_i,
    input logic                   wr_park_i,
    input logic                   wr_hold_i,
    input logic [ WALK_IDX_W-1:0] wr_walk_i,
    input logic                   wr_split_i,
    input logic                   wr_second_i,
    input logic                   wr_second_pending_i,
    input logic [WORD_ADDR_W-1:0] wr_second_pa_i,
    input logic [            7:0] wr_second_mask_i,

    // Store address of pipe 1, which takes no replays
    input logic                   wr1_valid_i,
    input logic [            6:0] wr1_sq_i,
    input logic [           63:0] wr1_va_i,
    input logic [       PA_W-1:0] wr1_pa_i,
    input logic [            2:0] wr1_size_i,
    input logic [            7:0] wr1_mask_i,
    input logic                   wr1_park_i,
    input logic                   wr1_hold_i,
    input logic [ WALK_IDX_W-1:0] wr1_walk_i,
    input logic                   wr1_split_i,
    input logic                   wr1_second_pending_i,
    input logic [WORD_ADDR_W-1:0] wr1_second_pa_i,
    input logic [            7:0] wr1_second_mask_i,

    // Store pipe info reads
    input  logic [6:0] info_sq_i,
    output logic [7:0] info_rob_o,
    output logic [6:0] info_lq_o,
    output logic [2:0] info_op_o,
    input  logic [6:0] info1_sq_i,
    output logic [7:0] info1_rob_o,
    output logic [6:0] info1_lq_o,
    output logic [2:0] info1_op_o,

    // Walker wake-up and store pipe replay
    input  logic                  wake_valid_i,
    input  logic [WALK_IDX_W-1:0] wake_slot_i,
    input  logic                  wake_xlat_valid_i,
    input  logic [     PPN_W-1:0] wake_ppn_i,
    output logic                  replay_soon_o,
    output logic                  replay_valid_o,
    output logic [           6:0] replay_sq_o,
    output logic [          63:0] replay_va_o,
    output logic [           2:0] replay_size_o,
    output logic                  replay_xlat_valid_o,
    output logic [     PPN_W-1:0] replay_ppn_o,
    output logic                  replay_second_o,
    output logic [      PA_W-1:0] replay_first_pa_o,

    // Store-set waits
    input logic [SQ_N-1:0] ssp_wait_i,

    // Forwarding, pipe 0
    input  logic                    lt0_valid_i,
    input  logic [             6:0] lt0_sq_older_i,
    input  logic [VWORD_ADDR_W-1:0] lt0_va_i,
    input  logic [             7:0] lt0_mask_i,
    input  logic                    lm0_valid_i,
    input  logic [ WORD_ADDR_W-1:0] lm0_pa_i,
    output logic [             7:0] rsp0_mask_o,
    output logic [            63:0] rsp0_data_o,
    output logic                    rsp0_replay_o,
    output logic [             3:0] rsp0_wake_o,
    output logic [             5:0] rsp0_tag_o,

    // Forwarding, pipe 1
    input  logic                    lt1_valid_i,
    input  logic [             6:0] lt1_sq_older_i,
    input  logic [VWORD_ADDR_W-1:0] lt1_va_i,
    input  logic [             7:0] lt1_mask_i,
    input  logic                    lm1_valid_i,
    input  logic [ WORD_ADDR_W-1:0] lm1_pa_i,
    output logic [             7:0] rsp1_mask_o,
    output logic [            63:0] rsp1_data_o,
    output logic                    rsp1_replay_o,
    output logic [             3:0] rsp1_wake_o,
    output logic [             5:0] rsp1_tag_o,

    // Store buffer
    output logic                    sb_valid_o,
    output logic [ WORD_ADDR_W-1:0] sb_pa_o,
    output logic [VWORD_ADDR_W-1:0] sb_va_o,
    output logic [             7:0] sb_mask_o,
    output logic [            63:0] sb_data_o,
    output logic                    sb_pair_o,
    output logic [ WORD_ADDR_W-1:0] sb_pair_pa_o,
    output logic [VWORD_ADDR_W-1:0] sb_pair_va_o,
    output logic [             7:0] sb_pair_mask_o,
    output logic [            63:0] sb_pair_data_o,
    input  logic                    sb_ready_i,
    input  logic                    sb_empty_i,

    // Atomics
    output logic            amo_valid_o,
    output logic [     6:0] amo_sq_o,
    output logic [     7:0] amo_rob_o,
    output logic [PA_W-1:0] amo_pa_o,
    output logic [    63:0] amo_data_o,
    output logic [     3:0] amo_amo_o,
    output logic [     2:0] amo_size_o,
    output logic [     8:0] amo_utag_o,
    input  logic            amo_ready_i,
    output logic            opnd_valid_o,
    output logic [     1:0] opnd_slot_o,
    output logic [    63:0] opnd_data_o,
    input  logic            amo_done_valid_i,
    input  logic [     6:0] amo_done_sq_i,
    input  logic [    63:0] amo_done_data_i,
    input  logic [    63:0] amo_done_data_hi_i,

    // SFENCE.VMA
    output logic              sfence_valid_o,
    output logic              sfence_all_va_o,
    output logic              sfence_all_asid_o,
    output logic [ VPN_W-1:0] sfence_vpn_o,
    output logic [ASID_W-1:0] sfence_asid_o,
    input  logic              sfence_done_i,

    // Ordering
    output logic        order_valid_o,
    output logic [ 6:0] order_sq_o,
    output logic        ord_done_valid_o,
    output logic [ 7:0] ord_done_rob_o,
    output logic [ 6:0] ord_done_sq_o,
    output logic [63:0] ord_done_data_o,
    output logic        ord_done_refetch_o
);

  disp_t        [DISP_N-1:0] disp;
  lq_pos_t      [DISP_N-1:0] lq_pos;
  sq_pos_t      [DISP_N-1:0] sq_pos;
  commit_t                   commit;
  flush_t                    flush;
  st_data_t     [       1:0] store_data;
  sp_sq_wr_t    [       1:0] wr;
  tlb_wake_t                 wake;
  sq_replay_t                replay;
  sq_info_t     [       1:0] info;
  sq_pos_t      [       1:0] info_sq;
  logic         [       1:0] std_valid;
  lp_fwd_lt_t   [  LP_N-1:0] fwd_lt;
  lp_fwd_lm_t   [  LP_N-1:0] fwd_lm;
  fwd_rsp_t     [  LP_N-1:0] fwd_rsp;
  sq_sb_t                    sb;
  sq_order_t                 order;
  // Checked by the bound checker of the read-ordering search alone
  /* verilator lint_off UNUSEDSIGNAL */
  sq_rd_order_t              rd_order;
  /* verilator lint_on UNUSEDSIGNAL */
  sq_amo_t                   amo;
  sq_amo_opnd_t              opnd;
  sfence_req_t               sfence;
  amo_sq_done_t              amo_done;
  ord_done_t                 ord_done;

  always_comb begin
    for (int unsigned slot = 0; slot < DISP_N; slot++) begin
      disp[slot]             = '0;
      disp[slot].op          = mem_op_e'(disp_op_i[slot]);
      disp[slot].amo         = amo_op_e'(disp_amo_i[slot]);
      disp[slot].rob_id      = disp_rob_i[slot];
      disp[slot].sfence_va   = disp_sfence_va_i[slot];
      disp[slot].sfence_asid = disp_sfence_asid_i[slot];
      // The RVWMO fields follow the ROB ID, for the read-ordering checker
      disp[slot].aq          = disp_rob_i[slot][0];
      disp[slot].fence.succ  = disp_rob_i[slot][1] ? 4'b0010 : 4'b0000;
      disp[slot].fence.fm    = disp_rob_i[slot][2] ? FENCE_FM_TSO : '0;
      lq_pos[slot]           = disp_lq_i[slot];
      disp_pos_o[slot]       = sq_pos[slot];
    end
  end

  assign commit = '{ld_count: '0, st_count: commit_count_i};
  assign flush = '{lq: '0, sq: flush_sq_i};
  assign store_data[0] = '{sq: std_sq_i, data: std_data_i};
  assign store_data[1] = '{sq: std1_sq_i, data: std1_data_i};
  assign info_sq = {info1_sq_i, info_sq_i};
  assign std_valid = {std1_valid_i, std_valid_i};
  assign amo_done = '{
          sq: amo_done_sq_i,
          data: amo_done_data_i,
          data_hi: amo_done_data_hi_i,
          exc: '0
      };

  always_comb begin
    wr                   = '0;
    wr[0].valid          = wr_valid_i;
    wr[0].sq             = wr_sq_i;
    wr[0].va             = wr_va_i;
    wr[0].pa             = wr_pa_i;
    wr[0].size           = size_e'(wr_size_i);
    wr[0].mask           = wr_mask_i;
    wr[0].exc.valid      = wr_exc_i;
    wr[0].park           = wr_park_i;
    wr[0].hold           = wr_hold_i;
    wr[0].walk           = wr_walk_i;
    wr[0].split          = wr_split_i;
    wr[0].second         = wr_second_i;
    wr[0].second_pending = wr_second_pending_i;
    wr[0].second_pa      = wr_second_pa_i;
    wr[0].second_mask    = wr_second_mask_i;
    wr[1].valid          = wr1_valid_i;
    wr[1].sq             = wr1_sq_i;
    wr[1].va             = wr1_va_i;
    wr[1].pa             = wr1_pa_i;
    wr[1].size           = size_e'(wr1_size_i);
    wr[1].mask           = wr1_mask_i;
    wr[1].park           = wr1_park_i;
    wr[1].hold           = wr1_hold_i;
    wr[1].walk           = wr1_walk_i;
    wr[1].split          = wr1_split_i;
    wr[1].second_pending = wr1_second_pending_i;
    wr[1].second_pa      = wr1_second_pa_i;
    wr[1].second_mask    = wr1_second_mask_i;
    wake                 = '0;
    wake.valid        = wake_valid_i;
    wake.slot         = wake_slot_i;
    wake.xlat.valid   = wake_xlat_valid_i;
    wake.xlat.ppn     = wake_ppn_i;
  end

  assign fwd_lt[0] = '{
          valid: lt0_valid_i,
          lq: '0,
          sq_older: lt0_sq_older_i,
          va: lt0_va_i,
          mask: lt0_mask_i
      };
  assign fwd_lt[1] = '{
          valid: lt1_valid_i,
          lq: '0,
          sq_older: lt1_sq_older_i,
          va: lt1_va_i,
          mask: lt1_mask_i
      };
  assign fwd_lm[0] = '{valid: lm0_valid_i, pa: lm0_pa_i};
  assign fwd_lm[1] = '{valid: lm1_valid_i, pa: lm1_pa_i};

  lgh_sq #(
      .SP_N(SP_N)
  ) u_sq (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .core_sq_disp_valid_i    (disp_valid_i),
      .core_sq_disp_i          (disp),
      .lq_sq_disp_pos_i        (lq_pos),
      .sq_disp_pos_o           (sq_pos),
      .sq_disp_ready_o         (disp_ready_o),
      .core_sq_commit_i        (commit),
      .core_sq_flush_valid_i   (flush_valid_i),
      .core_sq_flush_i         (flush),
      .core_sq_std_valid_i     (std_valid[SP_N-1:0]),
      .core_sq_std_i           (store_data[SP_N-1:0]),
      .sp_sq_info_idx_sa_i     (info_sq[SP_N-1:0]),
      .sq_sp_info_sa_o         (info[SP_N-1:0]),
      .sp_sq_wr_sm_i           (wr[SP_N-1:0]),
      .tlb_sq_wake_i           (wake),
      .sq_sp_replay_soon_o     (replay_soon_o),
      .sq_sp_replay_sa_o       (replay),
      .ssp_sq_wait_i           (ssp_wait_i),
      .lp_sq_fwd_lt_i          (fwd_lt),
      .lp_sq_fwd_lm_i          (fwd_lm),
      .sq_lp_fwd_lm_o          (fwd_rsp),
      .sq_sb_valid_o           (sb_valid_o),
      .sq_sb_o                 (sb),
      .sb_sq_ready_i           (sb_ready_i),
      .sb_sq_empty_i           (sb_empty_i),
      .sq_lq_order_o           (order),
      .sq_lq_rd_order_o        (rd_order),
      .sq_amo_valid_o          (amo_valid_o),
      .sq_amo_o                (amo),
      .sq_amo_opnd_valid_o     (opnd_valid_o),
      .sq_amo_opnd_o           (opnd),
      .amo_sq_ready_i          (amo_ready_i),
      .amo_sq_done_valid_i     (amo_done_valid_i),
      .amo_sq_done_i           (amo_done),
      .sq_tlb_sfence_o         (sfence),
      .tlb_sq_sfence_done_i    (sfence_done_i),
      .sq_core_ord_done_valid_o(ord_done_valid_o),
      .sq_core_ord_done_o      (ord_done)
  );

  assign replay_valid_o      = replay.valid;
  assign replay_sq_o         = replay.sq;
  assign replay_va_o         = replay.va;
  assign replay_size_o       = replay.size;
  assign replay_xlat_valid_o = replay.xlat.valid;
  assign replay_ppn_o        = replay.xlat.ppn;
  assign replay_second_o     = replay.second;
  assign replay_first_pa_o   = replay.first_pa;

  assign rsp0_mask_o         = fwd_rsp[0].mask;
  assign rsp0_data_o         = fwd_rsp[0].data;
  assign rsp0_replay_o       = fwd_rsp[0].replay;
  assign rsp0_wake_o         = fwd_rsp[0].wake;
  assign rsp0_tag_o          = fwd_rsp[0].wake_tag;
  assign rsp1_mask_o         = fwd_rsp[1].mask;
  assign rsp1_data_o         = fwd_rsp[1].data;
  assign rsp1_replay_o       = fwd_rsp[1].replay;
  assign rsp1_wake_o         = fwd_rsp[1].wake;
  assign rsp1_tag_o          = fwd_rsp[1].wake_tag;

  assign sb_pa_o             = sb.pa;
  assign sb_va_o             = sb.va;
  assign sb_mask_o           = sb.mask;
  assign sb_data_o           = sb.data;
  assign sb_pair_o           = sb.pair;
  assign sb_pair_pa_o        = sb.pair_pa;
  assign sb_pair_va_o        = sb.pair_va;
  assign sb_pair_mask_o      = sb.pair_mask;
  assign sb_pair_data_o      = sb.pair_data;

  assign amo_sq_o            = amo.sq;
  assign amo_rob_o           = amo.rob_id;
  assign amo_pa_o            = amo.pa;
  assign amo_data_o          = amo.data;
  assign amo_amo_o           = amo.amo;
  assign amo_size_o          = amo.size;
  assign amo_utag_o          = amo.utag;
  assign opnd_slot_o         = opnd.slot;
  assign opnd_data_o         = opnd.data;

  assign info_rob_o          = info[0].rob_id;
  assign info_lq_o           = info[0].lq_younger;
  assign info_op_o           = info[0].op;
  assign info1_rob_o         = info[1].rob_id;
  assign info1_lq_o          = info[1].lq_younger;
  assign info1_op_o          = info[1].op;

  assign sfence_valid_o      = sfence.valid;
  assign sfence_all_va_o     = sfence.all_va;
  assign sfence_all_asid_o   = sfence.all_asid;
  assign sfence_vpn_o        = sfence.vpn;
  assign sfence_asid_o       = sfence.asid;

  assign order_valid_o       = order.valid;
  assign order_sq_o          = order.sq;
  assign ord_done_rob_o      = ord_done.rob_id;
  assign ord_done_sq_o       = ord_done.sq;
  assign ord_done_data_o     = ord_done.data;
  assign ord_done_refetch_o  = ord_done.refetch;

  // A single pipe leaves the inputs of pipe 1 open and reads as zero on its
  // info port
  if (SP_N == 1) begin : g_single
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_pipe1;
    assign unused_pipe1 = ^{std_valid[1], store_data[1], info_sq[1], wr[1]};
    /* verilator lint_on UNUSEDSIGNAL */
    assign info[1] = '0;
  end

  // The atomic's kind is passed through untouched
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_outputs;
  assign unused_outputs = ^{amo.op, ord_done.exc};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
