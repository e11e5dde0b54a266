// ----------------------------------------------------------------------------
// lgh_update_pipe_arb.sv
// Update pipe source arbitration and set interlock
// ----------------------------------------------------------------------------

module lgh_update_pipe_arb
  import lgh_pkg::*;
#(
    parameter bit ECC_EN = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Sources
    input  logic          coh_up_snp_valid_i,
    input  coh_snp_t      coh_up_snp_i,
    output logic          up_coh_snp_ready_o,
    input  logic          amo_up_req_valid_i,
    input  amo_up_req_t   amo_up_req_i,
    output logic          up_amo_req_ready_o,
    input  logic          mshr_up_install_valid_i,
    input  mshr_install_t mshr_up_install_i,
    output logic          up_mshr_install_ready_o,
    input  logic          sb_up_drain_valid_i,
    input  sb_drain_t     sb_up_drain_i,
    output logic          up_sb_drain_ready_o,
    // The head line is read by the U1 lookup
    /* verilator lint_off UNUSEDSIGNAL */
    input  sb_drain_t     sb_up_head_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          sb_up_probe_valid_i,
    // A probe always asks for ownership
    /* verilator lint_off UNUSEDSIGNAL */
    input  pf_req_t       sb_up_probe_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          up_sb_probe_ready_o,
    input  logic          pf_up_req_valid_i,
    input  pf_req_t       pf_up_req_i,
    output logic          up_pf_req_ready_o,

    // Resources and tag read
    output up_reserve_t  up_coh_reserve_u0_o,
    input  coh_reserve_t coh_up_reserve_u0_i,
    output up_tag_rd_t   up_dc_tag_rd_u0_o,

    // Scrubs
    input logic                  regs_up_scrub_en_i,
    input scrub_req_t [LP_N-1:0] lp_up_scrub_i,
    input scrub_req_t [     2:0] stage_scrub_i,
    input scrub_req_t            u4_scrub_req_i,

    // Later stages
    input  logic     [3:0] stage_busy_i,
    input  set_idx_t [3:0] stage_set_i,
    input  logic           drain_fail_u2_i,
    output up_op_t         u1_o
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

  logic        [   SRC_N-1:0] src_valid;
  set_idx_t    [   SRC_N-1:0] src_set;
  logic        [   SRC_N-1:0] src_eligible;
  logic        [   SRC_N-1:0] src_pick;
  logic        [   SRC_N-1:0] src_accept;
  logic                       drain_first;
  logic                       pf_probe_pick;
  line_addr_t                 pf_line;
  logic                       reserve_needed;
  logic                       install_writable;
  logic        [STARVE_W-1:0] starve_q;
  up_op_t                     u1_d;
  up_op_t                     u1_q;
  logic                       scrub_valid;
  scrub_req_t                 scrub_head;
  scrub_req_t  [      LP_N:0] scrub_req;
  scrub_req_t  [    LP_N-1:0] lp_scrub_q;
  scrub_req_t  [         5:0] scrub_flight;
  scrub_req_t                 u4_scrub_flight_q;
  scrub_req_t                 u5_scrub_flight_q;
  scrub_req_t                 u6_scrub_flight_q;
  line_mask_t                 partial_mask;
  logic        [   BANKS-1:0] partial_banks;
  amo_up_req_t                atom_req;

  // --------------------------------------------------------------------------
  // Sources
  // --------------------------------------------------------------------------

  always_comb begin
    src_valid[SRC_SNOOP] = coh_up_snp_valid_i;
    src_valid[SRC_ATOM] = amo_up_req_valid_i;
    src_valid[SRC_INSTALL] = mshr_up_install_valid_i;
    src_valid[SRC_DRAIN] = sb_up_drain_valid_i && !drain_fail_u2_i;
    src_valid[SRC_SCRUB] = ECC_EN && scrub_valid && regs_up_scrub_en_i;
    src_valid[SRC_PREFETCH] = sb_up_probe_valid_i || pf_up_req_valid_i;

    src_set[SRC_SNOOP] = coh_up_snp_i.line[SET_W-1:0];
    src_set[SRC_ATOM] = amo_up_req_i.pa[LINE_OFF_W+:SET_W];
    src_set[SRC_INSTALL] = mshr_up_install_i.line[SET_W-1:0];
    src_set[SRC_DRAIN] = sb_up_drain_i.line[SET_W-1:0];
    src_set[SRC_SCRUB] = scrub_head.set;
    src_set[SRC_PREFETCH] = pf_line[SET_W-1:0];
  end

  // Same-set interlock
  always_comb begin
    for (int src = 0; src < SRC_N; src++) begin
      src_eligible[src] = src_valid[src];
      for (int stage = 0; stage < BUSY_N; stage++) begin
        if (stage_busy_i[stage] && (stage_set_i[stage] == src_set[src])) begin
          src_eligible[src] = 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Priority and resources
  // --------------------------------------------------------------------------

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
  assign pf_line = pf_probe_pick ? sb_up_probe_i.line : pf_up_req_i.line;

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

  // --------------------------------------------------------------------------
  // Scrub queue
  // --------------------------------------------------------------------------

  // The load pipes' requests come from the LW word check late in the cycle,
  // so they are registered before they reach the queue.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lp_scrub_q <= '0;
    end else begin
      lp_scrub_q <= lp_up_scrub_i;
    end
  end

  assign scrub_req = {u4_scrub_req_i, lp_scrub_q};

  // Scrubs from U1 to two cycles after U4. A load may report the way until the
  // cycle after U4, and its request then waits one cycle in lp_scrub_q.
  assign scrub_flight = {u6_scrub_flight_q, u5_scrub_flight_q, u4_scrub_flight_q, stage_scrub_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u4_scrub_flight_q <= '0;
      u5_scrub_flight_q <= '0;
      u6_scrub_flight_q <= '0;
    end else begin
      u4_scrub_flight_q <= stage_scrub_i[2];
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

    // Without ECC no scrub requests arrive
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_scrub;
    assign unused_scrub = ^{scrub_req, scrub_flight};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // --------------------------------------------------------------------------
  // Operation capture
  // --------------------------------------------------------------------------

  // A narrow operand or compare value is copied into every lane of its word,
  // so U3 works on the loaded word in place without a shift
  function automatic xlen_t lane_copies(xlen_t value, size_e size);
    case (size)
      SIZE_B:  return {8{value[7:0]}};
      SIZE_H:  return {4{value[15:0]}};
      SIZE_W:  return {2{value[31:0]}};
      default: return value;
    endcase
  endfunction

  always_comb begin
    atom_req      = amo_up_req_i;
    atom_req.data = lane_copies(amo_up_req_i.data, amo_up_req_i.size);
    atom_req.cmp  = lane_copies(amo_up_req_i.cmp, amo_up_req_i.size);
  end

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
    u1_d.req   = atom_req;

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
        u1_d.utag        = mshr_up_install_i.utag;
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
        u1_d.utag     = pf_probe_pick ? sb_up_probe_i.utag : pf_up_req_i.utag;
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

  assign u1_o = u1_q;

endmodule
