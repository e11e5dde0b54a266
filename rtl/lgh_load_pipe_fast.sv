// ----------------------------------------------------------------------------
// lgh_load_pipe_fast.sv
// Load-pipe way prediction and fast result
// ----------------------------------------------------------------------------

module lgh_load_pipe_fast
  import lgh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // LA
    input logic       la_valid_i,
    input set_utags_t wp_lp_utags_la_i,

    // LT
    input  logic   lt_valid_i,
    // The hash folds the virtual tag bits alone
    /* verilator lint_off UNUSEDSIGNAL */
    input  vaddr_t lt_va_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic   lt_pred_valid_o,

    // LM
    input  logic                          regs_lp_wp_off_i,
    input  logic                          lm_valid_i,
    input  logic                          lm_live_i,
    // Fields of the load record that the fast path does not take
    /* verilator lint_off UNUSEDSIGNAL */
    input  ld_ctl_t                       lm_ctl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          lm_pa_valid_i,
    input  logic                          lm_inv_hit_i,
    input  logic                          lm_viol_hit_i,
    input  logic     [WAYS-1:0][XLEN-1:0] lm_data_i,
    input  logic     [WAYS-1:0]           lm_way_hit_i,
    input  logic     [WAYS-1:0]           ecc_lm_exact_i,
    input  logic                          ecc_lm_clean_i,
    // The replay wake-up of a forwarding answer belongs to the slow path
    /* verilator lint_off UNUSEDSIGNAL */
    input  fwd_rsp_t                      sq_lp_fwd_lm_i,
    input  fwd_rsp_t                      sb_lp_fwd_lm_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     [WAYS-1:0]           lm_pred_o,
    output xlen_t                         lm_pred_word_o,
    output logic                          lm_fast_o,

    // Fast result, on the port in LW
    output logic       fast_valid_o,
    output ld_result_t fast_result_o
);

  // --------------------------------------------------------------------------
  // LT: hash compare
  // --------------------------------------------------------------------------

  set_utags_t            lt_utags_q;
  utag_hash_t            lt_hash;
  logic       [WAYS-1:0] lt_match;
  logic       [WAYS-1:0] lt_pred;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lt_utags_q <= '0;
    end else if (la_valid_i) begin
      lt_utags_q <= wp_lp_utags_la_i;
    end
  end

  assign lt_hash = utag_hash(lt_va_i);

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      lt_match[way] = lt_utags_q[way].valid && (lt_utags_q[way].hash == lt_hash);
    end
  end

  // The predictor keeps the hashes of a set unique, and the lowest way wins
  // should two ever match
  assign lt_pred         = lt_match & (~lt_match + 1'b1);
  assign lt_pred_valid_o = |lt_match;

  // LT to LM register
  logic [WAYS-1:0] lm_pred_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lm_pred_q <= '0;
    end else if (lt_valid_i) begin
      lm_pred_q <= lt_pred;
    end
  end

  assign lm_pred_o = lm_pred_q;

  // --------------------------------------------------------------------------
  // LM: predicted word and fast decision
  // --------------------------------------------------------------------------

  xlen_t      lm_pred_word;
  logic       lm_pred_hit;
  byte_mask_t lm_uncovered;
  logic       lm_fast;

  always_comb begin
    lm_pred_word = '0;
    for (int unsigned way = 0; way < WAYS; way++) begin
      if (lm_pred_q[way]) lm_pred_word = lm_pred_word | lm_data_i[way];
    end
  end

  assign lm_pred_word_o = lm_pred_word;

  // The predicted way must be the only way whose tag matches, and match exactly
  assign lm_pred_hit = (|lm_pred_q) && (lm_way_hit_i == lm_pred_q) &&
      (|(ecc_lm_exact_i & lm_pred_q));

  assign lm_uncovered = lm_ctl_i.mask & ~(sq_lp_fwd_lm_i.mask | sb_lp_fwd_lm_i.mask);

  assign lm_fast = !regs_lp_wp_off_i && lm_live_i && !lm_ctl_i.split && !lm_ctl_i.fill &&
      !lm_ctl_i.exc.valid && lm_pa_valid_i && !lm_ctl_i.park && !lm_inv_hit_i &&
      !lm_viol_hit_i && !sq_lp_fwd_lm_i.replay && !sb_lp_fwd_lm_i.replay &&
      ((lm_uncovered == '0) || (lm_pred_hit && ecc_lm_clean_i));

  assign lm_fast_o = lm_fast;

  // --------------------------------------------------------------------------
  // LM: merge, align, sign extension
  // --------------------------------------------------------------------------

  // The forwarding answers arrive late in LM, so the rotate and the sign
  // extension take one-hot selects decoded from the LM flops, and only the
  // byte selects sit in front of them.
  logic [WORD_OFF_W-1:0]                 offset;
  logic [WORD_OFF_W-1:0]                 top_byte;
  logic [WORD_BYTES-1:0][WORD_BYTES-1:0] rotate_sel;
  logic [WORD_BYTES-1:0]                 keep_byte;
  logic [WORD_BYTES-1:0]                 sign_sel;
  logic [WORD_BYTES-1:0][           7:0] lane_byte;
  logic                                  sign_bit;
  logic [WORD_BYTES-1:0][           7:0] value_byte;

  assign offset = lm_ctl_i.load_va[WORD_OFF_W-1:0];

  always_comb begin
    case (lm_ctl_i.size)
      SIZE_B:  top_byte = WORD_OFF_W'(0);
      SIZE_H:  top_byte = WORD_OFF_W'(1);
      SIZE_W:  top_byte = WORD_OFF_W'(3);
      default: top_byte = WORD_OFF_W'(7);
    endcase
    rotate_sel = '0;
    sign_sel   = '0;
    for (int unsigned index = 0; index < WORD_BYTES; index++) begin
      rotate_sel[index][offset+WORD_OFF_W'(index)] = 1'b1;
      keep_byte[index] = WORD_OFF_W'(index) <= top_byte;
    end
    sign_sel[offset+top_byte] = lm_ctl_i.sign;
  end

  always_comb begin
    for (int unsigned lane = 0; lane < WORD_BYTES; lane++) begin
      if (sq_lp_fwd_lm_i.mask[lane]) begin
        lane_byte[lane] = sq_lp_fwd_lm_i.data[8*lane+:8];
      end else if (sb_lp_fwd_lm_i.mask[lane]) begin
        lane_byte[lane] = sb_lp_fwd_lm_i.data[8*lane+:8];
      end else begin
        lane_byte[lane] = lm_pred_word[8*lane+:8];
      end
    end
  end

  always_comb begin
    sign_bit = 1'b0;
    for (int unsigned lane = 0; lane < WORD_BYTES; lane++) begin
      sign_bit = sign_bit | (sign_sel[lane] & lane_byte[lane][7]);
    end
    for (int unsigned index = 0; index < WORD_BYTES; index++) begin
      value_byte[index] = '0;
      for (int unsigned lane = 0; lane < WORD_BYTES; lane++) begin
        value_byte[index] = value_byte[index] | ({8{rotate_sel[index][lane]}} & lane_byte[lane]);
      end
      if (!keep_byte[index]) value_byte[index] = {8{sign_bit}};
    end
  end

  // --------------------------------------------------------------------------
  // Fast result register
  // --------------------------------------------------------------------------

  logic       fast_valid_q;
  ld_result_t fast_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fast_valid_q <= 1'b0;
    end else begin
      fast_valid_q <= lm_fast;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fast_q <= '0;
    end else if (lm_valid_i) begin
      fast_q <= '{rob_id: lm_ctl_i.rob_id, lq: lm_ctl_i.lq, data: value_byte, exc: '0};
    end
  end

  assign fast_valid_o  = fast_valid_q;
  assign fast_result_o = fast_q;

endmodule
