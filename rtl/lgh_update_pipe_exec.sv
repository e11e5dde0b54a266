// ----------------------------------------------------------------------------
// lgh_update_pipe_exec.sv
// Update pipe U3 atomic, merge, errors and U4 controls
// ----------------------------------------------------------------------------

module lgh_update_pipe_exec
  import lgh_pkg::*;
#(
    parameter bit ECC_EN = 1'b1
) (
    // U3 registers; U3 reads only part of the operation
    /* verilator lint_off UNUSEDSIGNAL */
    input up_op_t    u3_i,
    input up_look_t  u3_look_i,
    input up_check_t u3_check_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Writeback entry found by the snoop lookup in U2
    input wb_match_t coh_up_wb_match_u3_i,

    // Array write, writeback release and U4 controls
    output up_dc_wr_t   up_dc_wr_u3_o,
    output wb_release_t up_coh_wb_release_u3_o,
    output up_u4_t      u4_o
);

  localparam int unsigned TAG_LAST_POS = TAG_W + ecc_hamming_w(TAG_W);

  logic                     atom_bad;
  logic                     atom_fault;
  logic                     line_stays;
  logic                     scrub_ok;
  logic                     scrub_tag_bad;
  logic                     tag_rewritten;
  logic                     lost_way;
  logic          [WAYS-1:0] own_state_way;
  logic                     poison_set;
  line_mask_t               word_mask;
  bank_idx_t                atom_bank;
  bank_idx_t                atom_bank_hi;
  logic                     atom_quad;
  logic                     atom_perform;
  logic                     atom_store;
  logic                     atom_equal;
  logic                     atom_writes;
  xlen_t                    atom_result;
  xlen_t                    atom_result_hi;
  xlen_t                    atom_new;
  xlen_t                    atom_new_hi;
  xlen_t                    atom_lane;
  xlen_t                    atom_old;
  xlen_t                    atom_old_hi;
  line_mask_t               atom_select;
  line_mask_t               atom_select_hi;
  line_mask_t               atom_mask;
  line_mask_t               base_mask;
  line_data_t               write_data;
  line_mask_t               write_mask;
  logic                     snoop_owner;
  logic                     snoop_kill;
  ecc_event_t               u4_event_d;
  scrub_req_t               u4_scrub_req_d;
  up_dc_wr_t                u4_wr_d;
  up_evict_ctl_t            u4_evict_d;
  line_event_t              u4_inv_d;
  mshr_event_t              u4_installed_d;
  up_sb_done_t              u4_sb_done_d;
  up_fill_ctl_t             u4_fill_d;
  plru_touch_t              u4_touch_d;
  up_snp_ctl_t              u4_snp_d;
  up_amo_rsp_t              u4_amo_d;

  // --------------------------------------------------------------------------
  // U3 atomic
  // --------------------------------------------------------------------------

  assign atom_bank    = u3_i.req.pa[LINE_OFF_W-1:WORD_OFF_W];
  assign atom_bank_hi = {u3_i.req.pa[LINE_OFF_W-1:WORD_OFF_W+1], 1'b1};
  assign atom_quad    = (u3_i.req.size == SIZE_Q);
  assign atom_perform = u3_i.atom && u3_look_i.perform;

  // An atomic on poisoned data faults and writes nothing
  always_comb begin
    atom_bad = (u3_check_i.bad[atom_bank] || (atom_quad && u3_check_i.bad[atom_bank_hi])) &&
        (u3_i.req.kind != ATOM_SC);
    if ((u3_i.kind == KIND_INSTALL) && !u3_i.upgrade) begin
      atom_fault = u3_i.poison;
    end else begin
      atom_fault = u3_look_i.poison || atom_bad;
    end
    atom_fault = atom_perform && atom_fault;
  end

  assign atom_store = atom_perform && (u3_i.req.kind != ATOM_LR) && !atom_fault;

  lgh_amo_alu u_alu (
      .amo_i      (u3_i.req.amo),
      .size_i     (u3_i.req.size),
      .offset_i   (u3_i.req.pa[WORD_OFF_W-1:0]),
      .mem_i      (u3_check_i.word),
      .mem_hi_i   (u3_check_i.word_hi),
      .src_i      (u3_i.req.data),
      .src_hi_i   (u3_i.req.data_hi),
      .cmp_i      (u3_i.req.cmp),
      .cmp_hi_i   (u3_i.req.cmp_hi),
      .result_o   (atom_result),
      .result_hi_o(atom_result_hi),
      .equal_o    (atom_equal)
  );

  // Loaded value, sign-extended below a doubleword
  always_comb begin
    atom_lane = u3_check_i.word >> {u3_i.req.pa[WORD_OFF_W-1:0], 3'b000};
    case (u3_i.req.size)
      SIZE_B:  atom_old = {{(XLEN - 8) {atom_lane[7]}}, atom_lane[7:0]};
      SIZE_H:  atom_old = {{(XLEN - 16) {atom_lane[15]}}, atom_lane[15:0]};
      SIZE_W:  atom_old = {{(XLEN - 32) {atom_lane[31]}}, atom_lane[31:0]};
      default: atom_old = atom_lane;
    endcase
    atom_old_hi = atom_quad ? u3_check_i.word_hi : '0;
  end

  // The merge selects the atomic's bytes before the compare is known, and a
  // failed AMOCAS only drops their write enables. The bytes selected then hold
  // the loaded value, so a word rewritten for its correction stays intact.
  always_comb begin
    if (u3_i.req.kind == ATOM_SC) begin
      atom_new    = u3_i.req.data;
      atom_new_hi = u3_i.req.data_hi;
    end else begin
      atom_new    = atom_result;
      atom_new_hi = atom_result_hi;
    end

    atom_select    = '0;
    atom_select_hi = '0;
    if (atom_store) begin
      atom_select[atom_bank*WORD_BYTES+:WORD_BYTES] =
          size_mask(u3_i.req.size, u3_i.req.pa[WORD_OFF_W-1:0]);
      if (atom_quad) begin
        atom_select_hi[atom_bank_hi*WORD_BYTES+:WORD_BYTES] = '1;
      end
    end

    atom_writes = (u3_i.req.kind != ATOM_AMO) || (u3_i.req.amo != AMO_CAS) || atom_equal;
    atom_mask   = (atom_select | atom_select_hi) & {LINE_BYTES{atom_writes}};
  end

  // --------------------------------------------------------------------------
  // U3 merge
  // --------------------------------------------------------------------------

  always_comb begin
    base_mask = '0;
    if (u3_look_i.perform) begin
      case (u3_i.kind)
        KIND_INSTALL: base_mask = u3_i.upgrade ? u3_i.store_mask : '1;
        KIND_DRAIN:   base_mask = u3_i.store_mask;
        default:      base_mask = '0;
      endcase
    end

    for (int byte_idx = 0; byte_idx < LINE_BYTES; byte_idx++) begin
      if (atom_select[byte_idx]) begin
        write_data[byte_idx*8+:8] = atom_new[(byte_idx%WORD_BYTES)*8+:8];
      end else if (atom_select_hi[byte_idx]) begin
        write_data[byte_idx*8+:8] = atom_new_hi[(byte_idx%WORD_BYTES)*8+:8];
      end else if (base_mask[byte_idx]) begin
        write_data[byte_idx*8+:8] = u3_i.data[byte_idx*8+:8];
      end else begin
        write_data[byte_idx*8+:8] = u3_check_i.rdata[byte_idx*8+:8];
      end
    end
    write_mask = base_mask | atom_mask;
  end

  // --------------------------------------------------------------------------
  // U3 error handling
  // --------------------------------------------------------------------------

  assign scrub_ok = (u3_i.kind == KIND_SCRUB) && u3_look_i.hit && !u3_look_i.tag_bad;
  assign tag_rewritten = (u3_i.kind == KIND_INSTALL) && !u3_i.upgrade;

  // A load pipe's tag copy is classed by the syndrome its load reported
  assign scrub_tag_bad = ecc_uncorrectable(u3_i.scrub.syndrome, TAG_LAST_POS);

  always_comb begin
    case (u3_i.kind)
      KIND_SNOOP:            line_stays = u3_look_i.hit && (u3_i.snp_msg == SNP_FWDGETS);
      KIND_ATOM, KIND_DRAIN: line_stays = u3_look_i.perform;
      KIND_INSTALL:          line_stays = u3_i.upgrade && u3_look_i.perform;
      KIND_SCRUB:            line_stays = scrub_ok && !u3_look_i.evict;
      default:               line_stays = 1'b0;
    endcase

    // Whole words are written, including corrected ones the line keeps
    word_mask = write_mask;
    if (ECC_EN) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        word_mask[bank*WORD_BYTES+:WORD_BYTES] = {WORD_BYTES{
          (|write_mask[bank*WORD_BYTES+:WORD_BYTES]) || (u3_check_i.fix[bank] && line_stays)
        }};
      end
    end

    // Uncorrectable data that the line keeps
    poison_set = 1'b0;
    case (u3_i.kind)
      KIND_SNOOP: poison_set = line_stays && (|u3_check_i.bad);
      KIND_ATOM: poison_set = atom_store && (|u3_check_i.bad);
      KIND_DRAIN: poison_set = u3_look_i.perform && (|u3_check_i.bad);
      KIND_INSTALL:
      poison_set = u3_i.upgrade && u3_look_i.perform && (|write_mask) && (|u3_check_i.bad);
      KIND_SCRUB: poison_set = line_stays && (u3_look_i.state == COH_M) && (|u3_check_i.bad);
      default: poison_set = 1'b0;
    endcase

    lost_way = ECC_EN && u3_i.valid && (|u3_look_i.lost);
  end

  // A scrub for what this operation leaves behind: its own uncorrectable
  // word, a tag it matched at distance one, or another way with a tag error
  always_comb begin
    u4_scrub_req_d     = '0;
    u4_scrub_req_d.set = u3_i.line[SET_W-1:0];
    u4_scrub_req_d.way = u3_look_i.way;
    if (ECC_EN && u3_i.valid) begin
      if ((u3_i.kind == KIND_SNOOP && poison_set) || (atom_perform && atom_bad)) begin
        u4_scrub_req_d.valid = 1'b1;
      end else if ((u3_i.kind != KIND_SCRUB) && !tag_rewritten && u3_look_i.hit &&
                   u3_look_i.tag_error && !u3_look_i.tag_bad) begin
        u4_scrub_req_d.valid = 1'b1;
      end else if (u3_look_i.other_error) begin
        u4_scrub_req_d.valid = 1'b1;
        u4_scrub_req_d.way   = u3_look_i.other_way;
      end
    end
  end

  // Event of the operation, with the first error found
  always_comb begin
    u4_event_d       = '0;
    u4_event_d.way   = u3_look_i.way;
    u4_event_d.array = ECC_ARR_TAG_UP;
    u4_event_d.addr  = {u3_look_i.tag, u3_i.line[SET_W-1:0], 6'b0};

    if (ECC_EN && u3_i.valid) begin
      if (lost_way) begin
        u4_event_d.way      = u3_look_i.lost_way;
        u4_event_d.addr     = {u3_look_i.lost_tag, u3_i.line[SET_W-1:0], 6'b0};
        u4_event_d.syndrome = u3_look_i.lost_syndrome;
      end else if ((scrub_ok || tag_rewritten) && u3_look_i.tag_error) begin
        u4_event_d.corrected = 1'b1;
        u4_event_d.syndrome  = u3_look_i.tag_syndrome;
      end else if (scrub_ok && u3_i.scrub.tag_error) begin
        u4_event_d.array    = u3_i.scrub.array;
        u4_event_d.syndrome = u3_i.scrub.syndrome;
      end else begin
        u4_event_d.array = ECC_ARR_DATA;
        u4_event_d.addr  = {u3_i.line, 6'b0};
        for (int bank = BANKS - 1; bank >= 0; bank--) begin
          if (u3_check_i.fix[bank] || u3_check_i.bad[bank]) begin
            u4_event_d.syndrome = u3_check_i.syndrome[bank];
            u4_event_d.addr     = {u3_i.line, bank_idx_t'(bank), 3'b0};
          end
        end
        // Victim words belong to the victim's line
        if ((u3_i.kind == KIND_INSTALL) && u3_look_i.evict &&
            (|(u3_check_i.fix | u3_check_i.bad))) begin
          u4_event_d.addr[PA_W-1:PAGE_OFF_W] = u3_look_i.tag;
        end
      end

      u4_event_d.corrected     = u4_event_d.corrected || (|u3_check_i.fix) ||
          (scrub_ok && u3_i.scrub.tag_error && !scrub_tag_bad) ||
          ((scrub_ok || tag_rewritten) && u3_look_i.tag_error && !u3_look_i.tag_bad);
      u4_event_d.uncorrectable = (|u3_check_i.bad) || lost_way ||
          (scrub_ok && u3_i.scrub.tag_error && scrub_tag_bad);
      u4_event_d.tag = lost_way;
      u4_event_d.poisoned      = poison_set ||
          ((u3_i.kind == KIND_INSTALL) && !u3_i.upgrade && u3_i.poison);
    end
  end

  // --------------------------------------------------------------------------
  // U3 snoop answer
  // --------------------------------------------------------------------------

  assign snoop_owner = u3_look_i.hit && ((u3_look_i.state == COH_M) || (u3_look_i.state == COH_E));
  assign snoop_kill  = u3_look_i.hit && (u3_i.snp_msg != SNP_FWDGETS);

  always_comb begin
    u4_snp_d       = '0;
    u4_snp_d.valid = u3_i.valid && (u3_i.kind == KIND_SNOOP);
    u4_snp_d.idx   = u3_i.snp_idx;
    if (u3_i.snp_msg == SNP_INV) begin
      u4_snp_d.msg = RSPO_INV_ACK;
    end else if (snoop_owner) begin
      u4_snp_d.msg   = RSPO_SNOOP_DATA;
      u4_snp_d.dirty = (u3_look_i.state == COH_M);
    end else if (!u3_look_i.hit && coh_up_wb_match_u3_i.hit) begin
      // The coherence controller settles message, dirty flag and data from
      // the entry, because only it knows the writeback state.
      u4_snp_d.msg = RSPO_SNOOP_DATA;
    end else begin
      u4_snp_d.msg = RSPO_SNOOP_ACK;
    end
    u4_snp_d.from_wb = !u3_look_i.hit && coh_up_wb_match_u3_i.hit;
    u4_snp_d.wb      = coh_up_wb_match_u3_i.wb;
    u4_snp_d.poison  = u3_look_i.hit && (u3_look_i.poison || (|u3_check_i.bad));
  end

  // --------------------------------------------------------------------------
  // U3 array write and events
  // --------------------------------------------------------------------------

  always_comb begin
    u4_wr_d      = '0;
    u4_wr_d.set  = u3_i.line[SET_W-1:0];
    u4_wr_d.way  = u3_look_i.way;
    u4_wr_d.tag  = u3_i.line[LINE_W-1:SET_W];
    u4_wr_d.data = write_data;

    if (u3_i.valid) begin
      case (u3_i.kind)
        KIND_INSTALL: begin
          u4_wr_d.valid     = u3_look_i.perform;
          u4_wr_d.tag_we    = !u3_i.upgrade;
          u4_wr_d.state_we  = 1'b1;
          u4_wr_d.state     = (u3_i.upgrade || u3_i.head_store || atom_store) ? COH_M : u3_i.grant;
          u4_wr_d.data_we   = word_mask;
          u4_wr_d.poison_we = !u3_i.upgrade || poison_set;
          u4_wr_d.poison    = u3_i.upgrade || u3_i.poison;
        end
        KIND_DRAIN, KIND_ATOM: begin
          u4_wr_d.valid     = u3_look_i.perform && ((|word_mask) || (u3_look_i.state == COH_E));
          u4_wr_d.state_we  = (u3_look_i.state == COH_E);
          u4_wr_d.state     = COH_M;
          u4_wr_d.data_we   = word_mask;
          u4_wr_d.poison_we = poison_set;
          u4_wr_d.poison    = 1'b1;
        end
        KIND_SCRUB: begin
          u4_wr_d.valid     = u3_look_i.hit;
          u4_wr_d.tag_we    = line_stays;
          u4_wr_d.state_we  = !line_stays;
          u4_wr_d.state     = COH_I;
          u4_wr_d.data_we   = word_mask;
          u4_wr_d.poison_we = poison_set;
          u4_wr_d.poison    = 1'b1;
        end
        KIND_PREFETCH: ;
        default: begin
          u4_wr_d.valid     = u3_look_i.hit && (snoop_kill || snoop_owner || (|word_mask));
          u4_wr_d.state_we  = snoop_kill || snoop_owner;
          u4_wr_d.state     = snoop_kill ? COH_I : COH_S;
          u4_wr_d.data_we   = word_mask;
          u4_wr_d.poison_we = poison_set;
          u4_wr_d.poison    = 1'b1;
        end
      endcase
    end

    // Lost ways go to I, except a way that the operation writes itself
    own_state_way = '0;
    own_state_way[u3_look_i.way] = u4_wr_d.valid && u4_wr_d.state_we;
    if (ECC_EN && u3_i.valid) begin
      u4_wr_d.lost = u3_look_i.lost & ~own_state_way;
    end
  end

  // The cache keeps its own copies of the U4 write register, one per bank and
  // tag copy, because one register cannot drive every array pin in time.
  assign up_dc_wr_u3_o = u4_wr_d;

  always_comb begin
    u4_evict_d.valid = u3_i.valid && ((u3_i.kind == KIND_INSTALL) || (u3_i.kind == KIND_SCRUB)) &&
        u3_look_i.evict;
    u4_evict_d.wb = u3_i.wb;
    u4_evict_d.line = {u3_look_i.victim_tag, u3_i.line[SET_W-1:0]};
    u4_evict_d.state = u3_look_i.victim_state;
    u4_evict_d.poison = u3_look_i.poison || (|u3_check_i.bad);

    // Every Inv and FwdGetM is broadcast, held or not, so a load forwarded
    // from the SB after its line left for the writeback buffer is squashed
    u4_inv_d.valid = u4_evict_d.valid ||
        (u3_i.valid && (u3_i.kind == KIND_SNOOP) && (u3_i.snp_msg != SNP_FWDGETS));
    u4_inv_d.line = u4_evict_d.valid ? u4_evict_d.line : u3_i.line;

    u4_installed_d.valid = u3_i.valid && (u3_i.kind == KIND_INSTALL);
    u4_installed_d.mshr = u3_i.mshr;
    u4_installed_d.line = u3_i.line;

    u4_sb_done_d.valid = u3_i.valid && u3_look_i.perform &&
        ((u3_i.kind == KIND_DRAIN) || ((u3_i.kind == KIND_INSTALL) && u3_i.head_store));
    u4_sb_done_d.idx = u3_i.sb_idx;

    u4_fill_d.mask = (u3_look_i.perform ? u3_i.store_mask : '0) | atom_mask;
    u4_fill_d.valid = u3_i.valid && (|u4_fill_d.mask);
    u4_fill_d.line = u3_i.line;

    u4_touch_d.valid = u3_i.valid && u3_look_i.perform && (u3_i.kind != KIND_SNOOP);
    u4_touch_d.set = u3_i.line[SET_W-1:0];
    u4_touch_d.way = u3_look_i.way;

    u4_amo_d.valid = u3_i.valid && u3_i.atom_answer;
    u4_amo_d.performed = atom_perform;
    u4_amo_d.shared = u3_look_i.hit && (u3_look_i.state == COH_S) && (u3_i.kind == KIND_ATOM);
    u4_amo_d.data = (u3_i.req.kind == ATOM_SC) ? '0 : atom_old;
    u4_amo_d.data_hi = atom_old_hi;
    u4_amo_d.poison = u3_i.poison || atom_fault;
  end

  // --------------------------------------------------------------------------
  // Writeback release and U4 controls
  // --------------------------------------------------------------------------

  // An install or scrub that evicts nothing gives back its writeback entry,
  // including one a scrub named in U2 and then kept
  always_comb begin
    up_coh_wb_release_u3_o.valid = u3_i.valid &&
        ((u3_i.kind == KIND_INSTALL) || (u3_i.kind == KIND_SCRUB)) && u3_i.wb_held &&
        !u3_look_i.evict;
    up_coh_wb_release_u3_o.wb = u3_i.wb;
  end

  always_comb begin
    u4_o            = '0;
    u4_o.valid      = u3_i.valid;
    u4_o.set        = u3_i.line[SET_W-1:0];
    u4_o.wr         = u4_wr_d;
    u4_o.evict      = u4_evict_d;
    u4_o.inv        = u4_inv_d;
    u4_o.lost       = '{valid: lost_way, set: u3_i.line[SET_W-1:0]};
    u4_o.installed  = u4_installed_d;
    u4_o.sb_done    = u4_sb_done_d;
    u4_o.fill       = u4_fill_d;
    u4_o.touch      = u4_touch_d;
    u4_o.snp        = u4_snp_d;
    u4_o.amo        = u4_amo_d;
    u4_o.ecc        = u4_event_d;
    u4_o.scrub_req  = u4_scrub_req_d;
    u4_o.scrub_done = u3_i.valid && (u3_i.kind == KIND_SCRUB);
  end

endmodule
