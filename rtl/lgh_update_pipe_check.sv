// ----------------------------------------------------------------------------
// lgh_update_pipe_check.sv
// Update pipe U2 data check, scrub decision and requests
// ----------------------------------------------------------------------------

module lgh_update_pipe_check
  import lgh_pkg::*;
#(
    parameter bit ECC_EN = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Operation in U2
    input up_op_t   u2_i,
    input up_look_t u2_look_i,

    // Data read and barred lines
    input line_data_t   dc_up_data_u2_i,
    input line_check_t  dc_up_check_u2_i,
    input mshr_barred_t mshr_up_barred_i,

    // Requests from U2 registers
    output logic         drain_fail_u2_o,
    output up_sb_fail_t  up_sb_fail_u2_o,
    output line_event_t  up_coh_wb_lookup_u2_o,
    output line_event_t  up_coh_victim_u2_o,
    output pf_mshr_req_t up_mshr_pf_req_u2_o,

    // U3 registers
    output up_op_t    u3_o,
    output up_look_t  u3_look_o,
    output up_check_t u3_check_o
);

  logic       [BANKS-1:0] u2_checked;
  line_data_t             fixed_line;
  logic       [BANKS-1:0] word_correctable;
  logic       [BANKS-1:0] word_uncorrectable;
  bank_syn_t              word_syndrome;
  logic                   scrub_clean_u2;
  logic                   scrub_barred_u2;
  logic                   scrub_evict_u2;
  up_look_t               u2_look_next;
  line_data_t             atom_line;
  xlen_t                  atom_word;
  xlen_t                  atom_word_hi;
  up_op_t                 u3_q;
  up_look_t               u3_look_q;
  up_check_t              u3_check_q;

  // --------------------------------------------------------------------------
  // Data check
  // --------------------------------------------------------------------------

  // Words read from a line that is held
  always_comb begin
    u2_checked = '0;
    if (ECC_EN) begin
      case (u2_i.kind)
        KIND_SNOOP, KIND_ATOM: u2_checked = {BANKS{u2_look_i.hit}};
        KIND_INSTALL: begin
          u2_checked = u2_i.upgrade ? {BANKS{u2_look_i.perform}} : {BANKS{u2_look_i.evict}};
        end
        KIND_DRAIN: u2_checked = {BANKS{u2_look_i.perform}};
        KIND_SCRUB: u2_checked = {BANKS{u2_look_i.hit && !u2_look_i.tag_bad}};
        default: u2_checked = '0;
      endcase
      u2_checked = u2_checked & u2_i.rd_banks;
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_word
    if (ECC_EN) begin : g_ecc
      logic correctable;
      logic uncorrectable;

      lgh_ecc_dec #(
          .DATA_W(XLEN)
      ) u_dec (
          .data_i         (dc_up_data_u2_i[bank*XLEN+:XLEN]),
          .check_i        (dc_up_check_u2_i[bank]),
          .data_o         (fixed_line[bank*XLEN+:XLEN]),
          .syndrome_o     (word_syndrome[bank]),
          .correctable_o  (correctable),
          .uncorrectable_o(uncorrectable)
      );

      assign word_correctable[bank]   = correctable && u2_checked[bank];
      assign word_uncorrectable[bank] = uncorrectable && u2_checked[bank];
    end else begin : g_plain
      assign fixed_line[bank*XLEN+:XLEN] = dc_up_data_u2_i[bank*XLEN+:XLEN];
      assign word_syndrome[bank]         = '0;
      assign word_correctable[bank]      = 1'b0;
      assign word_uncorrectable[bank]    = 1'b0;
    end
  end

  if (!ECC_EN) begin : g_no_check
    // Without ECC no check bits arrive
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_check;
    assign unused_check = ^dc_up_check_u2_i;
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // --------------------------------------------------------------------------
  // Scrub decision
  // --------------------------------------------------------------------------

  // A scrub drops a clean line with a word it cannot correct. The line is
  // named to the writeback buffer here before the words are checked, and U3
  // releases the entry when the check finds nothing to drop, which keeps the
  // data decode off the buffer's line list.
  assign scrub_clean_u2 = u2_i.valid && (u2_i.kind == KIND_SCRUB) && u2_look_i.hit &&
      !u2_look_i.tag_bad && ((u2_look_i.state == COH_S) || (u2_look_i.state == COH_E)) &&
      !scrub_barred_u2;

  // A line with an Upgrade or GetM entry is left to its install, whose data
  // replaces the word, because a Put beside that request would open a
  // second transaction for the line
  always_comb begin
    scrub_barred_u2 = 1'b0;
    for (int entry = 0; entry < MSHR_N; entry++) begin
      if (mshr_up_barred_i.valid[entry] &&
          (mshr_up_barred_i.line[entry] == {u2_look_i.victim_tag, u2_i.line[SET_W-1:0]})) begin
        scrub_barred_u2 = 1'b1;
      end
    end
  end

  assign scrub_evict_u2 = scrub_clean_u2 && (|word_uncorrectable);

  always_comb begin
    u2_look_next = u2_look_i;
    if (u2_i.kind == KIND_SCRUB) begin
      u2_look_next.evict = scrub_evict_u2;
    end
  end

  // --------------------------------------------------------------------------
  // Requests
  // --------------------------------------------------------------------------

  // A drain that fails in U2 holds off new drains, since the SB is rewinding
  assign drain_fail_u2_o = u2_i.valid && (u2_i.kind == KIND_DRAIN) && !u2_look_i.perform;

  always_comb begin
    up_sb_fail_u2_o.valid = drain_fail_u2_o;
    up_sb_fail_u2_o.idx = u2_i.sb_idx;
    up_sb_fail_u2_o.shared = u2_look_i.hit && (u2_look_i.state == COH_S);

    up_coh_wb_lookup_u2_o.valid = u2_i.valid && (u2_i.kind == KIND_SNOOP);
    up_coh_wb_lookup_u2_o.line = u2_i.line;

    up_coh_victim_u2_o.valid = (u2_i.valid && (u2_i.kind == KIND_INSTALL) && u2_look_i.evict) ||
        scrub_clean_u2;
    up_coh_victim_u2_o.line = {u2_look_i.victim_tag, u2_i.line[SET_W-1:0]};
  end

  // Prefetch or probe request from the U1 lookup
  always_comb begin
    up_mshr_pf_req_u2_o.valid = u2_i.valid && (u2_i.kind == KIND_PREFETCH);
    up_mshr_pf_req_u2_o.probe = u2_i.pf_probe;
    up_mshr_pf_req_u2_o.line  = u2_i.line;
    up_mshr_pf_req_u2_o.utag  = u2_i.utag;
    if (!u2_i.pf_write) begin
      up_mshr_pf_req_u2_o.ask = !u2_look_i.hit;
      up_mshr_pf_req_u2_o.msg = REQ_GETS;
    end else begin
      up_mshr_pf_req_u2_o.ask = !u2_look_i.hit || (u2_look_i.state == COH_S);
      up_mshr_pf_req_u2_o.msg = u2_look_i.hit ? REQ_UPGRADE : REQ_GETM;
    end
  end

  // --------------------------------------------------------------------------
  // U3 registers
  // --------------------------------------------------------------------------

  // Atomic word from the fill data or the array
  assign atom_line = (u2_i.kind == KIND_INSTALL && !u2_i.upgrade) ? u2_i.data : fixed_line;
  assign atom_word = atom_line[u2_i.req.pa[LINE_OFF_W-1:WORD_OFF_W]*XLEN+:XLEN];
  assign atom_word_hi = atom_line[{u2_i.req.pa[LINE_OFF_W-1:WORD_OFF_W+1], 1'b1}*XLEN+:XLEN];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u3_q       <= '0;
      u3_look_q  <= '0;
      u3_check_q <= '0;
    end else begin
      u3_q.valid <= u2_i.valid;
      if (u2_i.valid) begin
        u3_q                <= u2_i;
        u3_look_q           <= u2_look_next;
        u3_check_q.rdata    <= fixed_line;
        u3_check_q.word     <= atom_word;
        u3_check_q.word_hi  <= atom_word_hi;
        u3_check_q.fix      <= word_correctable;
        u3_check_q.bad      <= word_uncorrectable;
        u3_check_q.syndrome <= word_syndrome;
      end
    end
  end

  assign u3_o       = u3_q;
  assign u3_look_o  = u3_look_q;
  assign u3_check_o = u3_check_q;

endmodule
