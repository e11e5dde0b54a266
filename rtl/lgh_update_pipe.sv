// ----------------------------------------------------------------------------
// lgh_update_pipe.sv
// In-order pipe that writes L1 tags, state and data
// ----------------------------------------------------------------------------

module lgh_update_pipe
  import lgh_pkg::*;
#(
    parameter bit ECC_EN = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Snoops
    input  logic        coh_up_snp_valid_i,
    input  coh_snp_t    coh_up_snp_i,
    output logic        up_coh_snp_ready_o,
    output up_snp_rsp_t up_coh_snp_rsp_u5_o,

    // Atomics
    input  logic        amo_up_req_valid_i,
    input  amo_up_req_t amo_up_req_i,
    output logic        up_amo_req_ready_o,
    output up_amo_rsp_t up_amo_rsp_u5_o,

    // Installs
    input  logic          mshr_up_install_valid_i,
    input  mshr_install_t mshr_up_install_i,
    output logic          up_mshr_install_ready_o,
    output mshr_event_t   up_installed_u4_o,
    output mshr_event_t   up_coh_compack_u5_o,
    output fill_update_t  up_mshr_fill_upd_u4_o,
    input  mshr_barred_t  mshr_up_barred_i,
    input  amo_hold_t     amo_up_hold_i,

    // Store buffer
    input  logic        sb_up_drain_valid_i,
    input  sb_drain_t   sb_up_drain_i,
    output logic        up_sb_drain_ready_o,
    output up_sb_fail_t up_sb_fail_u2_o,
    output up_sb_done_t up_sb_done_u4_o,
    input  logic        sb_up_head_valid_i,
    input  sb_drain_t   sb_up_head_i,

    // Prefetches and probes
    input  logic         sb_up_probe_valid_i,
    input  line_addr_t   sb_up_probe_i,
    output logic         up_sb_probe_ready_o,
    input  logic         pf_up_req_valid_i,
    input  pf_req_t      pf_up_req_i,
    output logic         up_pf_req_ready_o,
    output pf_mshr_req_t up_mshr_pf_req_u2_o,

    // Coherence controller
    output up_reserve_t  up_coh_reserve_u0_o,
    input  coh_reserve_t coh_up_reserve_u0_i,
    output wb_release_t  up_coh_wb_release_o,
    output up_evict_t    up_coh_evict_u4_o,
    output line_event_t  up_coh_wb_lookup_u2_o,
    output line_event_t  up_coh_victim_u2_o,
    input  wb_match_t    coh_up_wb_match_u2_i,
    output line_event_t  up_inv_u4_o,
    output set_event_t   up_lost_u4_o,

    // Cache arrays
    output up_tag_rd_t  up_dc_tag_rd_u0_o,
    input  dc_up_tag_t  dc_up_tag_u1_i,
    output up_dc_rd_t   up_dc_data_rd_u1_o,
    output way_idx_t    up_dc_data_way_u2_o,
    input  line_data_t  dc_up_data_u2_i,
    input  line_check_t dc_up_check_u2_i,
    output up_dc_wr_t   up_dc_wr_u3_o,
    output plru_touch_t up_dc_touch_u4_o,

    // Scrubs and error events
    input  logic                  regs_up_scrub_en_i,
    input  scrub_req_t [LP_N-1:0] lp_up_scrub_i,
    output logic                  up_lq_scrub_done_u4_o,
    output ecc_event_t            up_regs_event_u4_o
);

  // verilog_format: off
  localparam int unsigned SRC_N        = 6;
  localparam int unsigned SRC_SNOOP    = 0;
  localparam int unsigned SRC_ATOM     = 1;
  localparam int unsigned SRC_INSTALL  = 2;
  localparam int unsigned SRC_DRAIN    = 3;
  localparam int unsigned SRC_SCRUB    = 4;
  localparam int unsigned SRC_PREFETCH = 5;
  localparam int unsigned BUSY_N       = 4;
  localparam int unsigned STARVE_W     = $clog2(DRAIN_STARVE + 1);
  // verilog_format: on

  typedef enum logic [2:0] {
    KIND_SNOOP    = 3'd0,
    KIND_ATOM     = 3'd1,
    KIND_INSTALL  = 3'd2,
    KIND_DRAIN    = 3'd3,
    KIND_SCRUB    = 3'd4,
    KIND_PREFETCH = 3'd5
  } up_kind_e;

  // Operation carried from U1 to U3
  typedef struct packed {
    logic        valid;
    up_kind_e    kind;
    line_addr_t  line;
    snp_idx_t    snp_idx;
    snp_msg_e    snp_msg;
    mshr_idx_t   mshr;
    coh_state_e  grant;
    logic        upgrade;
    logic        poison;
    logic        wb_held;
    wb_idx_t     wb;
    logic        head_store;
    logic        atom;
    logic        atom_answer;
    logic        pf_probe;
    logic        pf_write;
    amo_up_req_t req;
    sb_idx_t     sb_idx;
    line_mask_t  store_mask;
    line_data_t  data;
    bank_mask_t  rd_banks;
    scrub_req_t  scrub;
  } up_op_t;

  // U1 decision carried to U3
  typedef struct packed {
    logic            hit;
    way_idx_t        way;
    coh_state_e      state;
    logic            evict;
    tag_t            victim_tag;
    coh_state_e      victim_state;
    logic            perform;
    tag_t            tag;
    logic            poison;
    logic            tag_error;
    logic            tag_bad;
    ecc_syn_t        tag_syndrome;
    logic            other_error;
    way_idx_t        other_way;
    logic [WAYS-1:0] lost;
    way_idx_t        lost_way;
    tag_t            lost_tag;
    ecc_syn_t        lost_syndrome;
  } up_look_t;

  typedef struct packed {
    logic       valid;
    wb_idx_t    wb;
    line_addr_t line;
    coh_state_e state;
    logic       poison;
  } evict_ctl_t;

  typedef struct packed {
    logic       valid;
    line_addr_t line;
    line_mask_t mask;
  } fill_ctl_t;

  typedef struct packed {
    logic      valid;
    snp_idx_t  idx;
    rspo_msg_e msg;
    logic      dirty;
    logic      from_wb;
    wb_idx_t   wb;
    logic      poison;
  } snp_ctl_t;

  // U0
  logic        [   SRC_N-1:0] src_valid;
  set_idx_t    [   SRC_N-1:0] src_set;
  logic        [   SRC_N-1:0] src_eligible;
  logic        [   SRC_N-1:0] src_pick;
  logic        [   SRC_N-1:0] src_accept;
  logic        [  BUSY_N-1:0] busy_valid;
  set_idx_t    [  BUSY_N-1:0] busy_set;
  logic                       drain_first;
  logic                       pf_probe_pick;
  line_addr_t                 pf_line;
  logic                       reserve_needed;
  logic                       install_writable;
  logic        [STARVE_W-1:0] starve_q;
  up_op_t                     u1_d;
  logic                       scrub_valid;
  scrub_req_t                 scrub_head;
  scrub_req_t  [      LP_N:0] scrub_req;
  scrub_req_t  [    LP_N-1:0] lp_scrub_q;
  scrub_req_t  [         5:0] scrub_flight;
  scrub_req_t                 u4_scrub_flight_q;
  scrub_req_t                 u5_scrub_flight_q;
  scrub_req_t                 u6_scrub_flight_q;
  scrub_req_t                 u4_scrub_req_q;
  line_mask_t                 partial_mask;
  logic        [   BANKS-1:0] partial_banks;

  // U1
  up_op_t                     u1_q;
  logic                       look_hit;
  way_idx_t                   look_hit_way;
  coh_state_e                 look_hit_state;
  logic                       look_free;
  way_idx_t                   look_free_way;
  way_idx_t                   look_victim_way;
  // Read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       look_victim_ok;
  /* verilator lint_on UNUSEDSIGNAL */
  up_look_t                   u1_look;
  logic                       u1_cancel;
  tag_t        [    WAYS-1:0] look_tag_fixed;
  logic        [    WAYS-1:0] look_tag_error;
  logic        [    WAYS-1:0] look_tag_bad;
  way_syn_t                   look_tag_syndrome;
  logic                       look_way_valid;
  way_idx_t                   data_way_u1;

  // U2
  up_op_t                     u2_q;
  way_idx_t                   u2_data_way_q;
  up_look_t                   u2_look_q;
  logic                       drain_fail_u2;
  line_data_t                 atom_line;
  xlen_t                      atom_word;
  line_data_t                 fixed_line;
  logic        [   BANKS-1:0] word_correctable;
  logic        [   BANKS-1:0] word_uncorrectable;
  bank_syn_t                  word_syndrome;
  logic        [   BANKS-1:0] u2_checked;
  logic                       scrub_evict_u2;
  logic                       scrub_line_barred_u2;
  up_look_t                   u2_look_next;

  // U3 reads only part of the operation
  /* verilator lint_off UNUSEDSIGNAL */
  up_op_t                     u3_q;
  /* verilator lint_on UNUSEDSIGNAL */
  up_look_t                   u3_look_q;
  line_data_t                 u3_rdata_q;
  xlen_t                      u3_word_q;
  logic                       u3_wb_hit_q;
  wb_idx_t                    u3_wb_q;
  logic        [   BANKS-1:0] u3_fix_q;
  logic        [   BANKS-1:0] u3_bad_q;
  bank_syn_t                  u3_syn_q;
  logic                       atom_bad;
  logic                       atom_fault;
  logic                       line_stays;
  logic                       scrub_ok;
  logic                       tag_rewritten;
  logic                       lost_way;
  logic        [    WAYS-1:0] own_state_way;
  logic                       poison_set;
  line_mask_t                 word_mask;
  ecc_event_t                 u4_event_d;
  ecc_event_t                 u4_event_q;
  scrub_req_t                 u4_scrub_req_d;
  logic                       u4_scrub_done_q;
  logic                       atom_word_size;
  logic                       atom_perform;
  logic                       atom_store;
  logic        [        31:0] atom_half;
  xlen_t                      atom_mem;
  xlen_t                      atom_result;
  xlen_t                      atom_new;
  xlen_t                      atom_old;
  line_mask_t                 atom_mask;
  line_mask_t                 base_mask;
  line_data_t                 write_data;
  line_mask_t                 write_mask;
  logic                       snoop_owner;
  logic                       snoop_kill;
  up_dc_wr_t                  u4_wr_d;
  evict_ctl_t                 u4_evict_d;
  line_event_t                u4_inv_d;
  mshr_event_t                u4_installed_d;
  up_sb_done_t                u4_sb_done_d;
  fill_ctl_t                  u4_fill_d;
  plru_touch_t                u4_touch_d;
  snp_ctl_t                   u4_snp_d;
  mshr_event_t                u4_compack_d;
  up_amo_rsp_t                u4_amo_d;

  // U4
  logic                       u4_busy_q;
  set_idx_t                   u4_set_q;
  up_dc_wr_t                  u4_wr_q;
  evict_ctl_t                 u4_evict_q;
  line_event_t                u4_inv_q;
  set_event_t                 u4_lost_q;
  mshr_event_t                u4_installed_q;
  up_sb_done_t                u4_sb_done_q;
  fill_ctl_t                  u4_fill_q;
  plru_touch_t                u4_touch_q;
  snp_ctl_t                   u4_snp_q;
  mshr_event_t                u4_compack_q;
  up_amo_rsp_t                u4_amo_q;
  line_data_t                 u4_rdata_q;

  // U5
  up_snp_rsp_t                u5_snp_q;
  mshr_event_t                u5_compack_q;
  up_amo_rsp_t                u5_amo_q;

  // --------------------------------------------------------------------------
  // U0 arbitration
  // --------------------------------------------------------------------------

  // A drain that fails in U2 holds off new drains, since the SB is rewinding
  assign drain_fail_u2 = u2_q.valid && (u2_q.kind == KIND_DRAIN) && !u2_look_q.perform;

  always_comb begin
    src_valid[SRC_SNOOP] = coh_up_snp_valid_i;
    src_valid[SRC_ATOM] = amo_up_req_valid_i;
    src_valid[SRC_INSTALL] = mshr_up_install_valid_i;
    src_valid[SRC_DRAIN] = sb_up_drain_valid_i && !drain_fail_u2;
    src_valid[SRC_SCRUB] = ECC_EN && scrub_valid && regs_up_scrub_en_i;
    src_valid[SRC_PREFETCH] = sb_up_probe_valid_i || pf_up_req_valid_i;

    src_set[SRC_SNOOP] = coh_up_snp_i.line[SET_W-1:0];
    src_set[SRC_ATOM] = amo_up_req_i.pa[LINE_OFF_W+:SET_W];
    src_set[SRC_INSTALL] = mshr_up_install_i.line[SET_W-1:0];
    src_set[SRC_DRAIN] = sb_up_drain_i.line[SET_W-1:0];
    src_set[SRC_SCRUB] = scrub_head.set;
    src_set[SRC_PREFETCH] = pf_line[SET_W-1:0];

    busy_valid = {u4_busy_q, u3_q.valid, u2_q.valid, u1_q.valid};
    busy_set = {u4_set_q, u3_q.line[SET_W-1:0], u2_q.line[SET_W-1:0], u1_q.line[SET_W-1:0]};
  end

  // Same-set interlock
  always_comb begin
    for (int src = 0; src < SRC_N; src++) begin
      src_eligible[src] = src_valid[src];
      for (int stage = 0; stage < BUSY_N; stage++) begin
        if (busy_valid[stage] && (busy_set[stage] == src_set[src])) begin
          src_eligible[src] = 1'b0;
        end
      end
    end
  end

  // Priority
  assign drain_first = starve_q >= STARVE_W'(DRAIN_STARVE);

  always_comb begin
    src_pick = '0;
    if (src_eligible[SRC_SNOOP]) begin
      src_pick[SRC_SNOOP] = 1'b1;
    end else if (src_eligible[SRC_ATOM]) begin
      src_pick[SRC_ATOM] = 1'b1;
    end else if (src_eligible[SRC_DRAIN] && drain_first) begin
      src_pick[SRC_DRAIN] = 1'b1;
    end else if (src_eligible[SRC_INSTALL]) begin
      src_pick[SRC_INSTALL] = 1'b1;
    end else if (src_eligible[SRC_DRAIN]) begin
      src_pick[SRC_DRAIN] = 1'b1;
    end else if (src_eligible[SRC_SCRUB]) begin
      src_pick[SRC_SCRUB] = 1'b1;
    end else if (src_eligible[SRC_PREFETCH] && !(|src_valid[SRC_SCRUB:SRC_SNOOP])) begin
      src_pick[SRC_PREFETCH] = 1'b1;
    end
  end

  // Probes go ahead of prefetches
  assign pf_probe_pick = sb_up_probe_valid_i;
  assign pf_line = pf_probe_pick ? sb_up_probe_i : pf_up_req_i.line;

  // Resources
  always_comb begin
    up_coh_reserve_u0_o = '0;
    up_coh_reserve_u0_o.wb = (src_pick[SRC_INSTALL] && !mshr_up_install_i.upgrade) ||
        src_pick[SRC_SCRUB];
    up_coh_reserve_u0_o.put = (src_pick[SRC_INSTALL] && !mshr_up_install_i.upgrade) ||
        src_pick[SRC_SCRUB];
    up_coh_reserve_u0_o.compack = src_pick[SRC_INSTALL];
    reserve_needed = |up_coh_reserve_u0_o;
    src_accept = src_pick & {SRC_N{!reserve_needed || coh_up_reserve_u0_i.granted}};
  end

  assign up_coh_snp_ready_o      = src_accept[SRC_SNOOP];
  assign up_amo_req_ready_o      = src_accept[SRC_ATOM];
  assign up_mshr_install_ready_o = src_accept[SRC_INSTALL];
  assign up_sb_drain_ready_o     = src_accept[SRC_DRAIN];
  assign up_sb_probe_ready_o     = src_accept[SRC_PREFETCH] && pf_probe_pick;
  assign up_pf_req_ready_o       = src_accept[SRC_PREFETCH] && !pf_probe_pick;

  // Tag read for the picked source
  always_comb begin
    up_dc_tag_rd_u0_o.valid = |src_pick;
    up_dc_tag_rd_u0_o.set   = '0;
    for (int src = 0; src < SRC_N; src++) begin
      if (src_pick[src]) begin
        up_dc_tag_rd_u0_o.set = src_set[src];
      end
    end
  end

  // Drain starvation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      starve_q <= '0;
    end else if (src_accept[SRC_DRAIN]) begin
      starve_q <= '0;
    end else if (sb_up_drain_valid_i && !drain_first) begin
      starve_q <= starve_q + 1'b1;
    end
  end

  // Scrub queue. The load pipes' requests come from the LW word check late in
  // the cycle, so they are registered before they reach the queue.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lp_scrub_q <= '0;
    end else begin
      lp_scrub_q <= lp_up_scrub_i;
    end
  end

  assign scrub_req = {u4_scrub_req_q, lp_scrub_q};

  // Scrubs from U1 to two cycles after U4. A load may report the way until the
  // cycle after U4, and its request then waits one cycle in lp_scrub_q.
  function automatic scrub_req_t scrub_stage(logic valid, up_kind_e kind, scrub_req_t scrub);
    scrub_req_t stage;
    stage       = scrub;
    stage.valid = valid && (kind == KIND_SCRUB);
    return stage;
  endfunction

  assign scrub_flight = {
    u6_scrub_flight_q,
    u5_scrub_flight_q,
    u4_scrub_flight_q,
    scrub_stage(u3_q.valid, u3_q.kind, u3_q.scrub),
    scrub_stage(u2_q.valid, u2_q.kind, u2_q.scrub),
    scrub_stage(u1_q.valid, u1_q.kind, u1_q.scrub)
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u4_scrub_flight_q <= '0;
      u5_scrub_flight_q <= '0;
      u6_scrub_flight_q <= '0;
    end else begin
      u4_scrub_flight_q <= scrub_flight[2];
      u5_scrub_flight_q <= u4_scrub_flight_q;
      u6_scrub_flight_q <= u5_scrub_flight_q;
    end
  end

  if (ECC_EN) begin : g_scrub
    lgh_ecc_scrub u_scrub (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .scrub_req_i   (scrub_req),
        .scrub_flight_i(scrub_flight),
        .scrub_valid_o (scrub_valid),
        .scrub_head_o  (scrub_head),
        .scrub_pop_i   (src_accept[SRC_SCRUB])
    );
  end else begin : g_no_scrub
    assign scrub_valid = 1'b0;
    assign scrub_head  = '0;

    // Without ECC no check bits or scrub requests arrive
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_ecc;
    assign unused_ecc = ^{scrub_req, scrub_flight, dc_up_check_u2_i};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // --------------------------------------------------------------------------
  // U0 operation capture
  // --------------------------------------------------------------------------

  // With ECC a partly written word is read, merged and encoded whole
  always_comb begin
    partial_mask = (src_accept[SRC_DRAIN]) ? sb_up_drain_i.mask : sb_up_head_i.mask;
    for (int bank = 0; bank < BANKS; bank++) begin
      partial_banks[bank] = ECC_EN && (|partial_mask[bank*WORD_BYTES+:WORD_BYTES]) &&
          !(&partial_mask[bank*WORD_BYTES+:WORD_BYTES]);
    end
  end

  assign install_writable = mshr_up_install_i.upgrade ||
      (mshr_up_install_i.grant == COH_M) || (mshr_up_install_i.grant == COH_E);

  always_comb begin
    u1_d       = '0;
    u1_d.valid = |src_accept;
    u1_d.req   = amo_up_req_i;

    case (1'b1)
      src_accept[SRC_SNOOP]: begin
        u1_d.kind     = KIND_SNOOP;
        u1_d.line     = coh_up_snp_i.line;
        u1_d.snp_idx  = coh_up_snp_i.idx;
        u1_d.snp_msg  = coh_up_snp_i.msg;
        u1_d.rd_banks = {BANKS{coh_up_snp_i.msg != SNP_INV}};
      end
      src_accept[SRC_ATOM]: begin
        u1_d.kind        = KIND_ATOM;
        u1_d.line        = amo_up_req_i.pa[PA_W-1:LINE_OFF_W];
        u1_d.atom        = 1'b1;
        u1_d.atom_answer = 1'b1;
        u1_d.rd_banks    = '1;
      end
      src_accept[SRC_INSTALL]: begin
        u1_d.kind        = KIND_INSTALL;
        u1_d.line        = mshr_up_install_i.line;
        u1_d.mshr        = mshr_up_install_i.mshr;
        u1_d.grant       = mshr_up_install_i.grant;
        u1_d.upgrade     = mshr_up_install_i.upgrade;
        u1_d.poison      = mshr_up_install_i.poison;
        u1_d.wb_held     = up_coh_reserve_u0_o.wb;
        u1_d.wb          = coh_up_reserve_u0_i.wb;
        u1_d.head_store  = mshr_up_install_i.sb_head && install_writable;
        u1_d.atom        = mshr_up_install_i.amo && install_writable;
        u1_d.atom_answer = mshr_up_install_i.amo;
        u1_d.sb_idx      = sb_up_head_i.idx;
        u1_d.store_mask  = u1_d.head_store ? sb_up_head_i.mask : '0;
        if (!mshr_up_install_i.upgrade || u1_d.atom) begin
          u1_d.rd_banks = '1;
        end else if (u1_d.head_store) begin
          u1_d.rd_banks = partial_banks;
        end
        for (int byte_idx = 0; byte_idx < LINE_BYTES; byte_idx++) begin
          u1_d.data[byte_idx*8+:8] = u1_d.store_mask[byte_idx] ?
              sb_up_head_i.data[byte_idx*8+:8] : mshr_up_install_i.data[byte_idx*8+:8];
        end
      end
      src_accept[SRC_DRAIN]: begin
        u1_d.kind       = KIND_DRAIN;
        u1_d.line       = sb_up_drain_i.line;
        u1_d.sb_idx     = sb_up_drain_i.idx;
        u1_d.store_mask = sb_up_drain_i.mask;
        u1_d.data       = sb_up_drain_i.data;
        u1_d.rd_banks   = partial_banks;
      end
      src_accept[SRC_SCRUB]: begin
        u1_d.kind     = KIND_SCRUB;
        u1_d.line     = line_addr_t'(scrub_head.set);
        u1_d.scrub    = scrub_head;
        u1_d.wb_held  = 1'b1;
        u1_d.wb       = coh_up_reserve_u0_i.wb;
        u1_d.rd_banks = '1;
      end
      src_accept[SRC_PREFETCH]: begin
        u1_d.kind     = KIND_PREFETCH;
        u1_d.line     = pf_line;
        u1_d.pf_probe = pf_probe_pick;
        u1_d.pf_write = pf_probe_pick || pf_up_req_i.write;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u1_q <= '0;
    end else begin
      u1_q.valid <= u1_d.valid;
      if (u1_d.valid) begin
        u1_q <= u1_d;
      end
    end
  end

  // --------------------------------------------------------------------------
  // U1 lookup
  // --------------------------------------------------------------------------

  lgh_update_pipe_lookup #(
      .ECC_EN(ECC_EN)
  ) u_lookup (
      .dc_up_tag_u1_i    (dc_up_tag_u1_i),
      .line_i            (u1_q.line),
      .mshr_up_barred_i  (mshr_up_barred_i),
      .sb_up_head_valid_i(sb_up_head_valid_i),
      .sb_up_head_line_i (sb_up_head_i.line),
      .amo_up_hold_i     (amo_up_hold_i),
      .hit_o             (look_hit),
      .hit_way_o         (look_hit_way),
      .hit_state_o       (look_hit_state),
      .free_o            (look_free),
      .free_way_o        (look_free_way),
      .victim_way_o      (look_victim_way),
      .victim_ok_o       (look_victim_ok),
      .tag_fixed_o       (look_tag_fixed),
      .tag_error_o       (look_tag_error),
      .tag_bad_o         (look_tag_bad),
      .tag_syndrome_o    (look_tag_syndrome)
  );

  always_comb begin
    u1_look              = '0;
    u1_look.hit          = look_hit;
    u1_look.way          = look_hit_way;
    u1_look.state        = look_hit_state;
    u1_look.victim_tag   = look_tag_fixed[look_victim_way];
    u1_look.victim_state = coh_state_e'(dc_up_tag_u1_i.state[look_victim_way]);

    case (u1_q.kind)
      KIND_INSTALL: begin
        if (u1_q.upgrade) begin
          u1_look.perform = look_hit;
        end else begin
          u1_look.perform = 1'b1;
          if (!look_hit && look_free) begin
            u1_look.way = look_free_way;
          end else if (!look_hit) begin
            u1_look.way   = look_victim_way;
            u1_look.evict = 1'b1;
          end
        end
      end
      KIND_DRAIN, KIND_ATOM: begin
        u1_look.perform = look_hit && ((look_hit_state == COH_M) || (look_hit_state == COH_E));
      end
      KIND_SCRUB: begin
        u1_look.way          = u1_q.scrub.way;
        u1_look.hit          = look_way_valid;
        u1_look.state        = coh_state_e'(dc_up_tag_u1_i.state[u1_q.scrub.way]);
        u1_look.victim_tag   = look_tag_fixed[u1_q.scrub.way];
        u1_look.victim_state = u1_look.state;
      end
      default: ;
    endcase

    // Tag check of the chosen way, and the first other way needing a scrub
    u1_look.tag          = look_tag_fixed[u1_look.way];
    u1_look.poison       = dc_up_tag_u1_i.poison[u1_look.way];
    u1_look.tag_error    = look_tag_error[u1_look.way];
    u1_look.tag_bad      = look_tag_bad[u1_look.way];
    u1_look.tag_syndrome = look_tag_syndrome[u1_look.way];
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (look_tag_error[way] && ((way_idx_t'(way) != u1_look.way) ||
          !(u1_look.hit || (u1_q.kind == KIND_INSTALL) || (u1_q.kind == KIND_SCRUB)))) begin
        u1_look.other_error = 1'b1;
        u1_look.other_way   = way_idx_t'(way);
      end
    end

    // Every valid way with an uncorrectable tag is lost, and the lowest is logged
    u1_look.lost = look_tag_bad;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (look_tag_bad[way]) begin
        u1_look.lost_way      = way_idx_t'(way);
        u1_look.lost_tag      = dc_up_tag_u1_i.tag[way];
        u1_look.lost_syndrome = look_tag_syndrome[way];
      end
    end
  end

  assign look_way_valid = coh_state_e'(dc_up_tag_u1_i.state[u1_q.scrub.way]) != COH_I;

  // Line read across the claimed banks. The banks are claimed from the
  // operation alone, so the load grant does not wait for the tag compare.
  // Every way is read, and the way below selects the line in U2.
  always_comb begin
    up_dc_data_rd_u1_o.valid = u1_q.valid && (|u1_q.rd_banks);
    up_dc_data_rd_u1_o.set   = u1_q.line[SET_W-1:0];
    up_dc_data_rd_u1_o.banks = u1_q.rd_banks;
  end

  // A data install reads only for its victim, so it takes the victim way even
  // when it writes a hit or free way, which keeps that choice off the select.
  always_comb begin
    data_way_u1 = look_hit_way;
    if (u1_q.kind == KIND_INSTALL && !u1_q.upgrade) begin
      data_way_u1 = look_victim_way;
    end
    if (u1_q.kind == KIND_SCRUB) begin
      data_way_u1 = u1_q.scrub.way;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u2_data_way_q <= '0;
    end else if (up_dc_data_rd_u1_o.valid) begin
      u2_data_way_q <= data_way_u1;
    end
  end

  assign up_dc_data_way_u2_o = u2_data_way_q;

  // Drains younger than a drain failing in U2 are dropped on their way out of U1
  assign u1_cancel = drain_fail_u2 && (u1_q.kind == KIND_DRAIN);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u2_q      <= '0;
      u2_look_q <= '0;
    end else begin
      u2_q.valid <= u1_q.valid && !u1_cancel;
      if (u1_q.valid) begin
        u2_q       <= u1_q;
        u2_q.valid <= !u1_cancel;
        u2_look_q  <= u1_look;
        if (u1_q.kind == KIND_SCRUB) begin
          u2_q.line <= {u1_look.tag, u1_q.line[SET_W-1:0]};
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // U2 store-buffer check, writeback lookup and data read
  // --------------------------------------------------------------------------

  // Data check of the words read from a line that is held
  always_comb begin
    u2_checked = '0;
    if (ECC_EN) begin
      case (u2_q.kind)
        KIND_SNOOP, KIND_ATOM: u2_checked = {BANKS{u2_look_q.hit}};
        KIND_INSTALL: begin
          u2_checked = u2_q.upgrade ? {BANKS{u2_look_q.perform}} : {BANKS{u2_look_q.evict}};
        end
        KIND_DRAIN: u2_checked = {BANKS{u2_look_q.perform}};
        KIND_SCRUB: u2_checked = {BANKS{u2_look_q.hit && !u2_look_q.tag_bad}};
        default: u2_checked = '0;
      endcase
      u2_checked = u2_checked & u2_q.rd_banks;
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

  // A line with an Upgrade or GetM entry is left to its install, whose data
  // replaces the word, because a Put beside that request would open a
  // second transaction for the line
  always_comb begin
    scrub_line_barred_u2 = 1'b0;
    for (int entry = 0; entry < MSHR_N; entry++) begin
      if (mshr_up_barred_i.valid[entry] &&
          (mshr_up_barred_i.line[entry] == {u2_look_q.victim_tag, u2_q.line[SET_W-1:0]})) begin
        scrub_line_barred_u2 = 1'b1;
      end
    end
  end

  // A scrub drops a clean line with a word it cannot correct
  assign scrub_evict_u2 = u2_q.valid && (u2_q.kind == KIND_SCRUB) && (|word_uncorrectable) &&
      ((u2_look_q.state == COH_S) || (u2_look_q.state == COH_E)) && !scrub_line_barred_u2;

  always_comb begin
    u2_look_next = u2_look_q;
    if (u2_q.kind == KIND_SCRUB) begin
      u2_look_next.evict = scrub_evict_u2;
    end
  end

  always_comb begin
    up_sb_fail_u2_o.valid = drain_fail_u2;
    up_sb_fail_u2_o.idx = u2_q.sb_idx;
    up_sb_fail_u2_o.shared = u2_look_q.hit && (u2_look_q.state == COH_S);

    up_coh_wb_lookup_u2_o.valid = u2_q.valid && (u2_q.kind == KIND_SNOOP);
    up_coh_wb_lookup_u2_o.line = u2_q.line;

    up_coh_victim_u2_o.valid = (u2_q.valid && (u2_q.kind == KIND_INSTALL) && u2_look_q.evict) ||
        scrub_evict_u2;
    up_coh_victim_u2_o.line = {u2_look_q.victim_tag, u2_q.line[SET_W-1:0]};

    up_coh_wb_release_o.valid = u2_q.valid &&
        ((u2_q.kind == KIND_INSTALL) || (u2_q.kind == KIND_SCRUB)) && u2_q.wb_held &&
        !u2_look_next.evict;
    up_coh_wb_release_o.wb = u2_q.wb;
  end

  // Prefetch or probe request from the U1 lookup
  always_comb begin
    up_mshr_pf_req_u2_o.valid = u2_q.valid && (u2_q.kind == KIND_PREFETCH);
    up_mshr_pf_req_u2_o.probe = u2_q.pf_probe;
    up_mshr_pf_req_u2_o.line  = u2_q.line;
    if (!u2_q.pf_write) begin
      up_mshr_pf_req_u2_o.ask = !u2_look_q.hit;
      up_mshr_pf_req_u2_o.msg = REQ_GETS;
    end else begin
      up_mshr_pf_req_u2_o.ask = !u2_look_q.hit || (u2_look_q.state == COH_S);
      up_mshr_pf_req_u2_o.msg = u2_look_q.hit ? REQ_UPGRADE : REQ_GETM;
    end
  end

  // Atomic word from the fill data or the array
  assign atom_line = (u2_q.kind == KIND_INSTALL && !u2_q.upgrade) ? u2_q.data : fixed_line;
  assign atom_word = atom_line[u2_q.req.pa[LINE_OFF_W-1:WORD_OFF_W]*XLEN+:XLEN];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u3_q        <= '0;
      u3_look_q   <= '0;
      u3_rdata_q  <= '0;
      u3_word_q   <= '0;
      u3_wb_hit_q <= 1'b0;
      u3_wb_q     <= '0;
      u3_fix_q    <= '0;
      u3_bad_q    <= '0;
      u3_syn_q    <= '0;
    end else begin
      u3_q.valid <= u2_q.valid;
      if (u2_q.valid) begin
        u3_q        <= u2_q;
        u3_look_q   <= u2_look_next;
        u3_rdata_q  <= fixed_line;
        u3_fix_q    <= word_correctable;
        u3_bad_q    <= word_uncorrectable;
        u3_syn_q    <= word_syndrome;
        u3_word_q   <= atom_word;
        u3_wb_hit_q <= coh_up_wb_match_u2_i.hit;
        u3_wb_q     <= coh_up_wb_match_u2_i.wb;
      end
    end
  end

  // --------------------------------------------------------------------------
  // U3 atomic
  // --------------------------------------------------------------------------

  assign atom_word_size = (u3_q.req.size == SIZE_W);
  assign atom_half      = u3_q.req.pa[WORD_OFF_W-1] ? u3_word_q[63:32] : u3_word_q[31:0];
  assign atom_mem       = atom_word_size ? {{32{atom_half[31]}}, atom_half} : u3_word_q;
  assign atom_perform   = u3_q.atom && u3_look_q.perform;

  // An atomic on poisoned data faults and writes nothing
  always_comb begin
    atom_bad = u3_bad_q[u3_q.req.pa[LINE_OFF_W-1:WORD_OFF_W]] && (u3_q.req.kind != ATOM_SC);
    if ((u3_q.kind == KIND_INSTALL) && !u3_q.upgrade) begin
      atom_fault = u3_q.poison;
    end else begin
      atom_fault = u3_look_q.poison || atom_bad;
    end
    atom_fault = atom_perform && atom_fault;
  end

  assign atom_store = atom_perform && (u3_q.req.kind != ATOM_LR) && !atom_fault;

  lgh_amo_alu u_alu (
      .amo_i   (u3_q.req.amo),
      .word_i  (atom_word_size),
      .mem_i   (atom_mem),
      .src_i   (u3_q.req.data),
      .result_o(atom_result)
  );

  always_comb begin
    if (u3_q.req.kind == ATOM_SC) begin
      atom_new = u3_q.req.data;
      atom_old = '0;
    end else begin
      atom_new = atom_result;
      atom_old = atom_mem;
    end
    if (atom_word_size) begin
      atom_new = {2{atom_new[31:0]}};
    end

    atom_mask = '0;
    if (atom_store) begin
      atom_mask[u3_q.req.pa[LINE_OFF_W-1:WORD_OFF_W]*WORD_BYTES+:WORD_BYTES] =
          size_mask(u3_q.req.size, u3_q.req.pa[WORD_OFF_W-1:0]);
    end
  end

  // --------------------------------------------------------------------------
  // U3 merge
  // --------------------------------------------------------------------------

  always_comb begin
    base_mask = '0;
    if (u3_look_q.perform) begin
      case (u3_q.kind)
        KIND_INSTALL: base_mask = u3_q.upgrade ? u3_q.store_mask : '1;
        KIND_DRAIN:   base_mask = u3_q.store_mask;
        default:      base_mask = '0;
      endcase
    end

    for (int byte_idx = 0; byte_idx < LINE_BYTES; byte_idx++) begin
      if (atom_mask[byte_idx]) begin
        write_data[byte_idx*8+:8] = atom_new[(byte_idx%WORD_BYTES)*8+:8];
      end else if (base_mask[byte_idx]) begin
        write_data[byte_idx*8+:8] = u3_q.data[byte_idx*8+:8];
      end else begin
        write_data[byte_idx*8+:8] = u3_rdata_q[byte_idx*8+:8];
      end
    end
    write_mask = base_mask | atom_mask;
  end

  // --------------------------------------------------------------------------
  // U3 error handling
  // --------------------------------------------------------------------------

  assign scrub_ok = (u3_q.kind == KIND_SCRUB) && u3_look_q.hit && !u3_look_q.tag_bad;
  assign tag_rewritten = (u3_q.kind == KIND_INSTALL) && !u3_q.upgrade;

  always_comb begin
    case (u3_q.kind)
      KIND_SNOOP:            line_stays = u3_look_q.hit && (u3_q.snp_msg == SNP_FWDGETS);
      KIND_ATOM, KIND_DRAIN: line_stays = u3_look_q.perform;
      KIND_INSTALL:          line_stays = u3_q.upgrade && u3_look_q.perform;
      KIND_SCRUB:            line_stays = scrub_ok && !u3_look_q.evict;
      default:               line_stays = 1'b0;
    endcase

    // Whole words are written, including corrected ones the line keeps
    word_mask = write_mask;
    if (ECC_EN) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        word_mask[bank*WORD_BYTES+:WORD_BYTES] = {WORD_BYTES{
          (|write_mask[bank*WORD_BYTES+:WORD_BYTES]) || (u3_fix_q[bank] && line_stays)
        }};
      end
    end

    // Uncorrectable data that the line keeps
    poison_set = 1'b0;
    case (u3_q.kind)
      KIND_SNOOP:   poison_set = line_stays && (|u3_bad_q);
      KIND_ATOM:    poison_set = atom_store && (|u3_bad_q);
      KIND_DRAIN:   poison_set = u3_look_q.perform && (|u3_bad_q);
      KIND_INSTALL: poison_set = u3_q.upgrade && u3_look_q.perform && (|write_mask) && (|u3_bad_q);
      KIND_SCRUB:   poison_set = line_stays && (u3_look_q.state == COH_M) && (|u3_bad_q);
      default:      poison_set = 1'b0;
    endcase

    lost_way = ECC_EN && u3_q.valid && (|u3_look_q.lost);
  end

  // A scrub for what this operation leaves behind: its own uncorrectable
  // word, a tag it matched at distance one, or another way with a tag error
  always_comb begin
    u4_scrub_req_d     = '0;
    u4_scrub_req_d.set = u3_q.line[SET_W-1:0];
    u4_scrub_req_d.way = u3_look_q.way;
    if (ECC_EN && u3_q.valid) begin
      if ((u3_q.kind == KIND_SNOOP && poison_set) || (atom_perform && atom_bad)) begin
        u4_scrub_req_d.valid = 1'b1;
      end else if ((u3_q.kind != KIND_SCRUB) && !tag_rewritten && u3_look_q.hit &&
                   u3_look_q.tag_error && !u3_look_q.tag_bad) begin
        u4_scrub_req_d.valid = 1'b1;
      end else if (u3_look_q.other_error) begin
        u4_scrub_req_d.valid = 1'b1;
        u4_scrub_req_d.way   = u3_look_q.other_way;
      end
    end
  end

  // Event of the operation, with the first error found
  always_comb begin
    u4_event_d       = '0;
    u4_event_d.way   = u3_look_q.way;
    u4_event_d.array = ECC_ARR_TAG_UP;
    u4_event_d.addr  = {u3_look_q.tag, u3_q.line[SET_W-1:0], 6'b0};

    if (ECC_EN && u3_q.valid) begin
      if (lost_way) begin
        u4_event_d.way      = u3_look_q.lost_way;
        u4_event_d.addr     = {u3_look_q.lost_tag, u3_q.line[SET_W-1:0], 6'b0};
        u4_event_d.syndrome = u3_look_q.lost_syndrome;
      end else if ((scrub_ok || tag_rewritten) && u3_look_q.tag_error) begin
        u4_event_d.corrected = 1'b1;
        u4_event_d.syndrome  = u3_look_q.tag_syndrome;
      end else if (scrub_ok && u3_q.scrub.tag_error) begin
        u4_event_d.corrected = 1'b1;
        u4_event_d.array     = u3_q.scrub.array;
        u4_event_d.syndrome  = u3_q.scrub.syndrome;
      end else begin
        u4_event_d.array = ECC_ARR_DATA;
        u4_event_d.addr  = {u3_q.line, 6'b0};
        for (int bank = BANKS - 1; bank >= 0; bank--) begin
          if (u3_fix_q[bank] || u3_bad_q[bank]) begin
            u4_event_d.syndrome = u3_syn_q[bank];
            u4_event_d.addr     = {u3_q.line, bank_idx_t'(bank), 3'b0};
          end
        end
        // Victim words belong to the victim's line
        if ((u3_q.kind == KIND_INSTALL) && u3_look_q.evict && (|(u3_fix_q | u3_bad_q))) begin
          u4_event_d.addr[PA_W-1:PAGE_OFF_W] = u3_look_q.tag;
        end
      end

      u4_event_d.corrected     = u4_event_d.corrected || (|u3_fix_q) ||
          (scrub_ok && u3_q.scrub.tag_error) ||
          ((scrub_ok || tag_rewritten) && u3_look_q.tag_error && !u3_look_q.tag_bad);
      u4_event_d.uncorrectable = (|u3_bad_q) || lost_way;
      u4_event_d.tag = lost_way;
      u4_event_d.poisoned      = poison_set ||
          ((u3_q.kind == KIND_INSTALL) && !u3_q.upgrade && u3_q.poison);
    end
  end

  // --------------------------------------------------------------------------
  // U3 snoop answer
  // --------------------------------------------------------------------------

  assign snoop_owner = u3_look_q.hit && ((u3_look_q.state == COH_M) || (u3_look_q.state == COH_E));
  assign snoop_kill  = u3_look_q.hit && (u3_q.snp_msg != SNP_FWDGETS);

  always_comb begin
    u4_snp_d       = '0;
    u4_snp_d.valid = u3_q.valid && (u3_q.kind == KIND_SNOOP);
    u4_snp_d.idx   = u3_q.snp_idx;
    if (u3_q.snp_msg == SNP_INV) begin
      u4_snp_d.msg = RSPO_INV_ACK;
    end else if (snoop_owner) begin
      u4_snp_d.msg   = RSPO_SNOOP_DATA;
      u4_snp_d.dirty = (u3_look_q.state == COH_M);
    end else if (!u3_look_q.hit && u3_wb_hit_q) begin
      // The coherence controller settles message, dirty flag and data from
      // the entry, because only it knows the writeback state.
      u4_snp_d.msg = RSPO_SNOOP_DATA;
    end else begin
      u4_snp_d.msg = RSPO_SNOOP_ACK;
    end
    u4_snp_d.from_wb = !u3_look_q.hit && u3_wb_hit_q;
    u4_snp_d.wb      = u3_wb_q;
    u4_snp_d.poison  = u3_look_q.hit && (u3_look_q.poison || (|u3_bad_q));
  end

  // --------------------------------------------------------------------------
  // U3 array write and events
  // --------------------------------------------------------------------------

  always_comb begin
    u4_wr_d      = '0;
    u4_wr_d.set  = u3_q.line[SET_W-1:0];
    u4_wr_d.way  = u3_look_q.way;
    u4_wr_d.tag  = u3_q.line[LINE_W-1:SET_W];
    u4_wr_d.data = write_data;

    if (u3_q.valid) begin
      case (u3_q.kind)
        KIND_INSTALL: begin
          u4_wr_d.valid     = u3_look_q.perform;
          u4_wr_d.tag_we    = !u3_q.upgrade;
          u4_wr_d.state_we  = 1'b1;
          u4_wr_d.state     = (u3_q.upgrade || u3_q.head_store || atom_store) ? COH_M : u3_q.grant;
          u4_wr_d.data_we   = word_mask;
          u4_wr_d.poison_we = !u3_q.upgrade || poison_set;
          u4_wr_d.poison    = u3_q.upgrade || u3_q.poison;
        end
        KIND_DRAIN, KIND_ATOM: begin
          u4_wr_d.valid     = u3_look_q.perform && ((|word_mask) || (u3_look_q.state == COH_E));
          u4_wr_d.state_we  = (u3_look_q.state == COH_E);
          u4_wr_d.state     = COH_M;
          u4_wr_d.data_we   = word_mask;
          u4_wr_d.poison_we = poison_set;
          u4_wr_d.poison    = 1'b1;
        end
        KIND_SCRUB: begin
          u4_wr_d.valid     = u3_look_q.hit;
          u4_wr_d.tag_we    = line_stays;
          u4_wr_d.state_we  = !line_stays;
          u4_wr_d.state     = COH_I;
          u4_wr_d.data_we   = word_mask;
          u4_wr_d.poison_we = poison_set;
          u4_wr_d.poison    = 1'b1;
        end
        KIND_PREFETCH: ;
        default: begin
          u4_wr_d.valid     = u3_look_q.hit && (snoop_kill || snoop_owner || (|word_mask));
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
    own_state_way[u3_look_q.way] = u4_wr_d.valid && u4_wr_d.state_we;
    if (ECC_EN && u3_q.valid) begin
      u4_wr_d.lost = u3_look_q.lost & ~own_state_way;
    end
  end

  // The cache keeps its own copies of the U4 write register, one per bank and
  // tag copy, because one register cannot drive every array pin in time.
  assign up_dc_wr_u3_o = u4_wr_d;

  always_comb begin
    u4_evict_d.valid = u3_q.valid && ((u3_q.kind == KIND_INSTALL) || (u3_q.kind == KIND_SCRUB)) &&
        u3_look_q.evict;
    u4_evict_d.wb = u3_q.wb;
    u4_evict_d.line = {u3_look_q.victim_tag, u3_q.line[SET_W-1:0]};
    u4_evict_d.state = u3_look_q.victim_state;
    u4_evict_d.poison = u3_look_q.poison || (|u3_bad_q);

    // Every Inv and FwdGetM is broadcast, held or not, so a load forwarded
    // from the SB after its line left for the writeback buffer is squashed
    u4_inv_d.valid = u4_evict_d.valid ||
        (u3_q.valid && (u3_q.kind == KIND_SNOOP) && (u3_q.snp_msg != SNP_FWDGETS));
    u4_inv_d.line = u4_evict_d.valid ? u4_evict_d.line : u3_q.line;

    u4_installed_d.valid = u3_q.valid && (u3_q.kind == KIND_INSTALL);
    u4_installed_d.mshr = u3_q.mshr;
    u4_installed_d.line = u3_q.line;
    u4_compack_d = u4_installed_d;

    u4_sb_done_d.valid = u3_q.valid && u3_look_q.perform &&
        ((u3_q.kind == KIND_DRAIN) || ((u3_q.kind == KIND_INSTALL) && u3_q.head_store));
    u4_sb_done_d.idx = u3_q.sb_idx;

    u4_fill_d.mask = (u3_look_q.perform ? u3_q.store_mask : '0) | atom_mask;
    u4_fill_d.valid = u3_q.valid && (|u4_fill_d.mask);
    u4_fill_d.line = u3_q.line;

    u4_touch_d.valid = u3_q.valid && u3_look_q.perform && (u3_q.kind != KIND_SNOOP);
    u4_touch_d.set = u3_q.line[SET_W-1:0];
    u4_touch_d.way = u3_look_q.way;

    u4_amo_d.valid = u3_q.valid && u3_q.atom_answer;
    u4_amo_d.performed = atom_perform;
    u4_amo_d.shared = u3_look_q.hit && (u3_look_q.state == COH_S) && (u3_q.kind == KIND_ATOM);
    u4_amo_d.data = atom_old;
    u4_amo_d.poison = u3_q.poison || atom_fault;
  end

  // --------------------------------------------------------------------------
  // U4 registers
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u4_busy_q       <= 1'b0;
      u4_set_q        <= '0;
      u4_wr_q         <= '0;
      u4_evict_q      <= '0;
      u4_inv_q        <= '0;
      u4_lost_q       <= '0;
      u4_installed_q  <= '0;
      u4_sb_done_q    <= '0;
      u4_fill_q       <= '0;
      u4_touch_q      <= '0;
      u4_snp_q        <= '0;
      u4_compack_q    <= '0;
      u4_amo_q        <= '0;
      u4_rdata_q      <= '0;
      u4_event_q      <= '0;
      u4_scrub_req_q  <= '0;
      u4_scrub_done_q <= 1'b0;
    end else begin
      u4_event_q      <= u4_event_d;
      u4_scrub_req_q  <= u4_scrub_req_d;
      u4_scrub_done_q <= u3_q.valid && (u3_q.kind == KIND_SCRUB);
      u4_busy_q       <= u3_q.valid;
      u4_set_q        <= u3_q.line[SET_W-1:0];
      u4_wr_q         <= u4_wr_d;
      u4_evict_q      <= u4_evict_d;
      u4_inv_q        <= u4_inv_d;
      u4_lost_q       <= '{valid: lost_way, set: u3_q.line[SET_W-1:0]};
      u4_installed_q  <= u4_installed_d;
      u4_sb_done_q    <= u4_sb_done_d;
      u4_fill_q       <= u4_fill_d;
      u4_touch_q      <= u4_touch_d;
      u4_snp_q        <= u4_snp_d;
      u4_compack_q    <= u4_compack_d;
      u4_amo_q        <= u4_amo_d;
      if (u3_q.valid) begin
        u4_rdata_q <= u3_rdata_q;
      end
    end
  end

  assign up_dc_touch_u4_o  = u4_touch_q;
  assign up_inv_u4_o       = u4_inv_q;
  assign up_lost_u4_o      = u4_lost_q;
  assign up_installed_u4_o = u4_installed_q;
  assign up_sb_done_u4_o   = u4_sb_done_q;

  always_comb begin
    up_coh_evict_u4_o.valid     = u4_evict_q.valid;
    up_coh_evict_u4_o.wb        = u4_evict_q.wb;
    up_coh_evict_u4_o.line      = u4_evict_q.line;
    up_coh_evict_u4_o.state     = u4_evict_q.state;
    up_coh_evict_u4_o.poison    = u4_evict_q.poison;
    up_coh_evict_u4_o.data      = u4_rdata_q;

    up_mshr_fill_upd_u4_o.valid = u4_fill_q.valid;
    up_mshr_fill_upd_u4_o.line  = u4_fill_q.line;
    up_mshr_fill_upd_u4_o.mask  = u4_fill_q.mask;
    up_mshr_fill_upd_u4_o.data  = u4_wr_q.data;
  end

  // --------------------------------------------------------------------------
  // U5 responses
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u5_snp_q     <= '0;
      u5_compack_q <= '0;
      u5_amo_q     <= '0;
    end else begin
      u5_snp_q.valid <= u4_snp_q.valid;
      if (u4_snp_q.valid) begin
        u5_snp_q.idx     <= u4_snp_q.idx;
        u5_snp_q.msg     <= u4_snp_q.msg;
        u5_snp_q.dirty   <= u4_snp_q.dirty;
        u5_snp_q.poison  <= u4_snp_q.poison;
        u5_snp_q.from_wb <= u4_snp_q.from_wb;
        u5_snp_q.wb      <= u4_snp_q.wb;
        u5_snp_q.data    <= u4_rdata_q;
      end
      u5_compack_q <= u4_compack_q;
      u5_amo_q     <= u4_amo_q;
    end
  end

  assign up_coh_snp_rsp_u5_o   = u5_snp_q;
  assign up_coh_compack_u5_o   = u5_compack_q;
  assign up_amo_rsp_u5_o       = u5_amo_q;

  assign up_regs_event_u4_o    = u4_event_q;
  assign up_lq_scrub_done_u4_o = u4_scrub_done_q;

endmodule
