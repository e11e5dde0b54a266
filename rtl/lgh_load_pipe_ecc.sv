// ----------------------------------------------------------------------------
// lgh_load_pipe_ecc.sv
// Load-pipe tag near match, data check and poison
// ----------------------------------------------------------------------------

module lgh_load_pipe_ecc
  import lgh_pkg::*;
#(
    parameter bit         ECC_EN = 1'b1,
    parameter ecc_array_e ARRAY  = ECC_ARR_TAG_LP0
) (
    input logic clk_i,
    input logic rst_ni,

    // LT
    input logic      lt_valid_i,
    // Only the check bits and poison flags are taken here
    /* verilator lint_off UNUSEDSIGNAL */
    input dc_lp_rd_t dc_lp_rd_lt_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // LM
    input  logic                        lm_valid_i,
    input  logic                        lm_read_ok_i,
    input  logic  [WAYS-1:0][TAG_W-1:0] lm_tag_i,
    input  logic  [WAYS-1:0][      1:0] lm_state_i,
    input  tag_t                        lm_pa_tag_i,
    input  logic  [WAYS-1:0]            lm_way_hit_i,
    input  logic                        mshr_lp_fill_poison_lm_i,
    input  logic  [WAYS-1:0]            lm_pred_i,
    input  xlen_t                       lm_pred_word_i,
    output logic  [WAYS-1:0]            ecc_lm_near_o,
    output logic  [WAYS-1:0]            ecc_lm_exact_o,
    output logic                        ecc_lm_tag_park_o,
    output logic                        ecc_lm_clean_o,

    // LW
    input  logic       lw_valid_i,
    input  xlen_t      lw_data_i,
    input  logic       lw_hit_i,
    input  logic       lw_fill_i,
    input  byte_mask_t lw_uncovered_i,
    input  set_idx_t   lw_set_i,
    output logic       ecc_lw_park_o,
    output logic       ecc_lw_fault_o,
    output scrub_req_t lp_up_scrub_o
);

  // --------------------------------------------------------------------------
  // LM tag check
  // --------------------------------------------------------------------------

  way_tag_check_t                            lm_tag_check_q;
  way_data_check_t                           lm_data_check_q;
  logic            [WAYS-1:0]                lm_poison_q;
  tag_check_t                                pa_check;
  logic            [WAYS-1:0]                way_valid;
  logic            [WAYS-1:0]                tag_error;
  logic            [WAYS-1:0][ECC_SYN_W-1:0] tag_syndrome;
  logic                                      error_any;
  way_idx_t                                  error_way;
  way_idx_t                                  hit_way;
  word_check_t                               hit_check;
  logic                                      hit_poison;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lm_tag_check_q  <= '0;
      lm_data_check_q <= '0;
      lm_poison_q     <= '0;
    end else if (lt_valid_i) begin
      lm_tag_check_q  <= dc_lp_rd_lt_i.tag_check;
      lm_data_check_q <= dc_lp_rd_lt_i.data_check;
      lm_poison_q     <= dc_lp_rd_lt_i.poison;
    end
  end

  if (ECC_EN) begin : g_tag
    lgh_ecc_enc #(
        .DATA_W(TAG_W)
    ) u_enc (
        .data_i (lm_pa_tag_i),
        .check_o(pa_check)
    );

    for (genvar way = 0; way < WAYS; way++) begin : g_way
      logic [ECC_TAG_CW_W-1:0] diff;
      logic [ECC_TAG_CW_W-1:0] below;
      logic                    correctable;
      logic                    uncorrectable;

      // Only the syndrome is needed, the corrected tag is not
      /* verilator lint_off UNUSEDSIGNAL */
      tag_t                    fixed;
      /* verilator lint_on UNUSEDSIGNAL */

      lgh_ecc_dec #(
          .DATA_W(TAG_W)
      ) u_dec (
          .data_i         (lm_tag_i[way]),
          .check_i        (lm_tag_check_q[way]),
          .data_o         (fixed),
          .syndrome_o     (tag_syndrome[way]),
          .correctable_o  (correctable),
          .uncorrectable_o(uncorrectable)
      );

      assign way_valid[way]      = coh_state_e'(lm_state_i[way]) != COH_I;
      assign tag_error[way]      = lm_read_ok_i && way_valid[way] && (correctable || uncorrectable);
      assign diff                = {lm_tag_i[way], lm_tag_check_q[way]} ^ {lm_pa_tag_i, pa_check};
      assign below               = diff - 1'b1;
      assign ecc_lm_near_o[way]  = way_valid[way] && ((diff & below) == '0);
      assign ecc_lm_exact_o[way] = way_valid[way] && (diff == '0);
    end
  end else begin : g_no_tag
    assign pa_check  = '0;
    assign way_valid = '0;

    // Without ECC only the poison flags are used
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_tag;
    assign unused_tag = ^{
      lm_tag_i, lm_state_i, lm_pa_tag_i, lm_tag_check_q, pa_check, way_valid, lm_read_ok_i
    };
    /* verilator lint_on UNUSEDSIGNAL */
    assign tag_error = '0;
    assign tag_syndrome = '0;
    assign ecc_lm_near_o = '0;
    assign ecc_lm_exact_o = lm_way_hit_i;
  end

  always_comb begin
    error_any = |tag_error;
    error_way = '0;
    hit_way = '0;
    hit_check = '0;
    hit_poison = 1'b0;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (tag_error[way]) error_way = way_idx_t'(way);
    end
    for (int way = 0; way < WAYS; way++) begin
      if (lm_way_hit_i[way]) begin
        hit_way    = way_idx_t'(way);
        hit_check  = hit_check | lm_data_check_q[way];
        hit_poison = hit_poison | lm_poison_q[way];
      end
    end
  end

  // A tag error with no hit may hide the line, so no Get is sent
  assign ecc_lm_tag_park_o = error_any && !(|lm_way_hit_i);

  // --------------------------------------------------------------------------
  // LM check of the predicted word
  // --------------------------------------------------------------------------

  word_check_t pred_check;
  logic        pred_poison;

  always_comb begin
    pred_check = '0;
    for (int way = 0; way < WAYS; way++) begin
      if (lm_pred_i[way]) pred_check = pred_check | lm_data_check_q[way];
    end
  end

  assign pred_poison = |(lm_poison_q & lm_pred_i);

  if (ECC_EN) begin : g_pred
    logic                  correctable;
    logic                  uncorrectable;

    // A clean word needs neither the correction nor the syndrome
    /* verilator lint_off UNUSEDSIGNAL */
    xlen_t                 fixed;
    logic  [ECC_SYN_W-1:0] syndrome;
    /* verilator lint_on UNUSEDSIGNAL */

    lgh_ecc_dec #(
        .DATA_W(XLEN)
    ) u_dec (
        .data_i         (lm_pred_word_i),
        .check_i        (pred_check),
        .data_o         (fixed),
        .syndrome_o     (syndrome),
        .correctable_o  (correctable),
        .uncorrectable_o(uncorrectable)
    );

    assign ecc_lm_clean_o = !pred_poison && !correctable && !uncorrectable;
  end else begin : g_no_pred
    assign ecc_lm_clean_o = !pred_poison;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_pred;
    assign unused_pred = ^{lm_pred_word_i, pred_check};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // --------------------------------------------------------------------------
  // LW data check
  // --------------------------------------------------------------------------

  logic                        lw_error_any_q;
  way_idx_t                    lw_error_way_q;
  logic        [ECC_SYN_W-1:0] lw_error_syndrome_q;
  way_idx_t                    lw_hit_way_q;
  word_check_t                 lw_check_q;
  logic                        lw_poison_q;
  logic                        lw_fill_poison_q;
  logic                        word_error;
  logic                        from_array;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lw_error_any_q      <= 1'b0;
      lw_error_way_q      <= '0;
      lw_error_syndrome_q <= '0;
      lw_hit_way_q        <= '0;
      lw_check_q          <= '0;
      lw_poison_q         <= 1'b0;
      lw_fill_poison_q    <= 1'b0;
    end else if (lm_valid_i) begin
      lw_error_any_q      <= error_any;
      lw_error_way_q      <= error_way;
      lw_error_syndrome_q <= tag_syndrome[error_way];
      lw_hit_way_q        <= hit_way;
      lw_check_q          <= hit_check;
      lw_poison_q         <= hit_poison;
      lw_fill_poison_q    <= mshr_lp_fill_poison_lm_i;
    end
  end

  if (ECC_EN) begin : g_data
    logic                  correctable;
    logic                  uncorrectable;

    // The load never uses corrected data, it waits for the scrub
    /* verilator lint_off UNUSEDSIGNAL */
    xlen_t                 fixed;
    logic  [ECC_SYN_W-1:0] syndrome;
    /* verilator lint_on UNUSEDSIGNAL */

    lgh_ecc_dec #(
        .DATA_W(XLEN)
    ) u_dec (
        .data_i         (lw_data_i),
        .check_i        (lw_check_q),
        .data_o         (fixed),
        .syndrome_o     (syndrome),
        .correctable_o  (correctable),
        .uncorrectable_o(uncorrectable)
    );

    assign word_error = correctable || uncorrectable;
  end else begin : g_no_data
    assign word_error = 1'b0;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_data;
    assign unused_data = ^{lw_data_i, lw_check_q};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  assign from_array = lw_valid_i && lw_hit_i && !lw_fill_i && (|lw_uncovered_i);
  assign ecc_lw_fault_o = (from_array && lw_poison_q) ||
      (lw_fill_i && lw_fill_poison_q && (|lw_uncovered_i));
  assign ecc_lw_park_o = from_array && !lw_poison_q && word_error;

  // --------------------------------------------------------------------------
  // Scrub request
  // --------------------------------------------------------------------------

  always_comb begin
    lp_up_scrub_o     = '0;
    lp_up_scrub_o.set = lw_set_i;
    lp_up_scrub_o.way = lw_hit_way_q;
    if (ecc_lw_park_o) begin
      lp_up_scrub_o.valid = 1'b1;
    end else if (lw_valid_i && lw_error_any_q) begin
      lp_up_scrub_o.valid     = 1'b1;
      lp_up_scrub_o.way       = lw_error_way_q;
      lp_up_scrub_o.tag_error = 1'b1;
      lp_up_scrub_o.array     = ARRAY;
      lp_up_scrub_o.syndrome  = lw_error_syndrome_q;
    end
  end

endmodule
