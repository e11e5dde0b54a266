// ----------------------------------------------------------------------------
// lgh_dtlb.sv
// Fully associative DTLB with load and store lookup ports
// ----------------------------------------------------------------------------

module lgh_dtlb
  import lgh_pkg::*;
#(
    parameter int unsigned SP_N = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input ctx_t core_tlb_ctx_i,

    // Load pipes
    input  tlb_lookup_t   [LP_N-1:0] lp_tlb_lookup_lt_i,
    output tlb_result_t   [LP_N-1:0] tlb_lp_result_lt_o,
    input  tlb_miss_t     [LP_N-1:0] lp_tlb_miss_lm_i,
    output tlb_miss_rsp_t [LP_N-1:0] tlb_lp_miss_lm_o,

    // Store pipes
    input  tlb_lookup_t   [SP_N-1:0] sp_tlb_lookup_st_i,
    output tlb_result_t   [SP_N-1:0] tlb_sp_result_st_o,
    input  tlb_miss_t     [SP_N-1:0] sp_tlb_miss_sm_i,
    output tlb_miss_rsp_t [SP_N-1:0] tlb_sp_miss_sm_o,

    // Walker
    output logic     tlb_ptw_req_valid_o,
    input  logic     ptw_tlb_req_ready_i,
    output ptw_req_t tlb_ptw_req_o,
    input  logic     ptw_tlb_rsp_valid_i,
    input  ptw_rsp_t ptw_tlb_rsp_i,

    // Wake-up and SFENCE.VMA
    output tlb_wake_t   tlb_wake_o,
    input  sfence_req_t sq_tlb_sfence_i,
    output logic        tlb_sq_sfence_done_o
);

  localparam int unsigned LOOKUP_N = LP_N + SP_N;
  localparam int unsigned LEVEL_W = 9;
  localparam int unsigned TLB_IDX_W = $clog2(TLB_N);

  typedef logic [TLB_N-1:0] entry_vec_t;
  typedef logic [TLB_IDX_W-1:0] tlb_idx_t;

  typedef struct packed {
    vpn_t       vpn;
    page_size_e size;
    asid_t      asid;
    ppn_t       ppn;
    pte_perm_t  perm;
  } entry_t;

  // VPN levels that an entry compares, decoded from its size at install
  typedef struct packed {
    logic middle;
    logic lower;
  } span_t;

  // Page of the given size holding the first VPN covers the second VPN
  function automatic logic page_covers(vpn_t page, page_size_e size, vpn_t vpn);
    logic upper;
    logic middle;
    logic lower;
    upper  = page[VPN_W-1:2*LEVEL_W] == vpn[VPN_W-1:2*LEVEL_W];
    middle = page[2*LEVEL_W-1:LEVEL_W] == vpn[2*LEVEL_W-1:LEVEL_W];
    lower  = page[LEVEL_W-1:0] == vpn[LEVEL_W-1:0];
    return upper && (middle || size == PAGE_1G) && (lower || size != PAGE_4K);
  endfunction

  function automatic tlb_idx_t first_entry(entry_vec_t entries);
    tlb_idx_t index;
    index = '0;
    for (int entry = TLB_N - 1; entry >= 0; entry--) begin
      if (entries[entry]) index = tlb_idx_t'(entry);
    end
    return index;
  endfunction

  // --------------------------------------------------------------------------
  // Entries
  // --------------------------------------------------------------------------

  entry_vec_t             valid_q;
  entry_t     [TLB_N-1:0] entry_q;
  span_t      [TLB_N-1:0] span_q;
  tlb_idx_t               victim_q;
  logic                   sfence_done_q;

  // --------------------------------------------------------------------------
  // Context
  // --------------------------------------------------------------------------

  // The context is registered before it reaches the entries. The core changes
  // it only while the block holds no uncommitted memory operation and
  // dispatches nothing, so no lookup or miss falls in the cycle of a change.
  ctx_t                   ctx_q;
  logic                   translate;
  entry_vec_t             live;
  entry_vec_t             load_fault;
  entry_vec_t             store_fault;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q <= '0;
    end else begin
      ctx_q <= core_tlb_ctx_i;
    end
  end

  assign translate = ctx_q.sv48 && (ctx_q.priv != PRIV_M);

  // ASID match and permission faults of every entry, ahead of the VPN compare
  for (genvar entry = 0; entry < TLB_N; entry++) begin : g_entry
    assign live[entry] = valid_q[entry] &&
        (entry_q[entry].perm.g || entry_q[entry].asid == ctx_q.asid);
    assign load_fault[entry] = perm_check(entry_q[entry].perm, 1'b0, ctx_q, '0).valid;
    assign store_fault[entry] = perm_check(entry_q[entry].perm, 1'b1, ctx_q, '0).valid;
  end

  // --------------------------------------------------------------------------
  // Lookups
  // --------------------------------------------------------------------------

  tlb_lookup_t [LOOKUP_N-1:0] lookup;
  tlb_result_t [LOOKUP_N-1:0] result;
  entry_vec_t  [LOOKUP_N-1:0] hit;

  assign lookup = {sp_tlb_lookup_st_i, lp_tlb_lookup_lt_i};

  for (genvar port = 0; port < LOOKUP_N; port++) begin : g_lookup
    vpn_t lookup_vpn;
    ppn_t hit_ppn;
    logic hit_super_2m;
    logic hit_super_1g;
    logic hit_load_fault;
    logic hit_store_fault;
    logic any_hit;

    assign lookup_vpn = lookup[port].va[VA_W-1:PAGE_OFF_W];

    for (genvar entry = 0; entry < TLB_N; entry++) begin : g_match
      assign hit[port][entry] = live[entry] &&
          entry_q[entry].vpn[VPN_W-1:2*LEVEL_W] == lookup_vpn[VPN_W-1:2*LEVEL_W] &&
          (!span_q[entry].middle ||
           entry_q[entry].vpn[2*LEVEL_W-1:LEVEL_W] == lookup_vpn[2*LEVEL_W-1:LEVEL_W]) &&
          (!span_q[entry].lower || entry_q[entry].vpn[LEVEL_W-1:0] == lookup_vpn[LEVEL_W-1:0]);
    end

    // AND-OR select, exact because an install removes every overlap
    always_comb begin
      hit_ppn         = '0;
      hit_super_2m    = 1'b0;
      hit_super_1g    = 1'b0;
      hit_load_fault  = 1'b0;
      hit_store_fault = 1'b0;
      for (int entry = 0; entry < TLB_N; entry++) begin
        hit_ppn |= entry_q[entry].ppn & {PPN_W{hit[port][entry]}};
        hit_super_2m |= hit[port][entry] && !span_q[entry].lower;
        hit_super_1g |= hit[port][entry] && !span_q[entry].middle;
        hit_load_fault |= hit[port][entry] && load_fault[entry];
        hit_store_fault |= hit[port][entry] && store_fault[entry];
      end
    end

    assign any_hit = |hit[port];

    always_comb begin
      result[port]      = '0;
      result[port].pa   = lookup[port].va[PA_W-1:0];
      result[port].hit  = lookup[port].valid && (!translate || any_hit);
      result[port].miss = lookup[port].valid && translate && !any_hit;
      if (translate) begin
        result[port].pa[PA_W-1:PAGE_OFF_W] = hit_ppn;
        if (hit_super_2m) begin
          result[port].pa[PAGE_OFF_W+:LEVEL_W] = lookup[port].va[PAGE_OFF_W+:LEVEL_W];
        end
        if (hit_super_1g) begin
          result[port].pa[PAGE_OFF_W+LEVEL_W+:LEVEL_W] =
              lookup[port].va[PAGE_OFF_W+LEVEL_W+:LEVEL_W];
        end
        result[port].exc.valid = lookup[port].valid &&
            (lookup[port].store ? hit_store_fault : hit_load_fault);
        result[port].exc.cause = lookup[port].store ? CAUSE_ST_PAGE : CAUSE_LD_PAGE;
        result[port].exc.tval = lookup[port].va;
      end
    end
  end

  assign tlb_lp_result_lt_o = result[LP_N-1:0];
  assign tlb_sp_result_st_o = result[LOOKUP_N-1:LP_N];

  // --------------------------------------------------------------------------
  // Walker slots
  // --------------------------------------------------------------------------

  tlb_miss_rsp_t [LOOKUP_N-1:0] miss_rsp;
  logic                         install;
  vpn_t                         install_vpn;
  asid_t                        install_asid;
  page_size_e                   install_size;
  ppn_t                         install_ppn;
  pte_perm_t                    install_perm;

  lgh_dtlb_walk #(
      .MISS_N     (LOOKUP_N),
      .STORE_FIRST(LP_N)
  ) u_walk (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .core_walk_asid_i       (ctx_q.asid),
      .tlb_walk_miss_i        ({sp_tlb_miss_sm_i, lp_tlb_miss_lm_i}),
      .walk_tlb_miss_rsp_o    (miss_rsp),
      .tlb_walk_sfence_i      (sq_tlb_sfence_i.valid),
      .walk_ptw_req_valid_o   (tlb_ptw_req_valid_o),
      .ptw_walk_req_ready_i   (ptw_tlb_req_ready_i),
      .walk_ptw_req_o         (tlb_ptw_req_o),
      .ptw_walk_rsp_valid_i   (ptw_tlb_rsp_valid_i),
      .ptw_walk_rsp_i         (ptw_tlb_rsp_i),
      .walk_wake_o            (tlb_wake_o),
      .walk_tlb_install_o     (install),
      .walk_tlb_install_vpn_o (install_vpn),
      .walk_tlb_install_asid_o(install_asid),
      .walk_tlb_install_size_o(install_size),
      .walk_tlb_install_ppn_o (install_ppn),
      .walk_tlb_install_perm_o(install_perm)
  );

  assign tlb_lp_miss_lm_o = miss_rsp[LP_N-1:0];
  assign tlb_sp_miss_sm_o = miss_rsp[LOOKUP_N-1:LP_N];

  // --------------------------------------------------------------------------
  // Install
  // --------------------------------------------------------------------------

  entry_vec_t overlap;
  entry_vec_t fenced;
  entry_t     install_entry;
  tlb_idx_t   install_index;
  logic       use_victim;

  assign install_entry = '{
          vpn: install_vpn,
          size: install_size,
          asid: install_asid,
          ppn: install_ppn,
          perm: install_perm
      };

  // Any two entries that could both hit one lookup overlap
  for (genvar entry = 0; entry < TLB_N; entry++) begin : g_overlap
    page_size_e larger;
    assign larger = (entry_q[entry].size > install_size) ? entry_q[entry].size : install_size;
    assign overlap[entry] = valid_q[entry] && page_covers(
        entry_q[entry].vpn, larger, install_vpn
    ) && (entry_q[entry].perm.g || install_perm.g || entry_q[entry].asid == install_asid);
  end

  // Reuse an overlapped entry, then a free one, then the rotating victim
  always_comb begin
    use_victim    = 1'b0;
    install_index = first_entry(overlap);
    if (!(|overlap)) begin
      install_index = first_entry(~valid_q);
      if (&valid_q) begin
        use_victim    = 1'b1;
        install_index = victim_q;
      end
    end
  end

  // --------------------------------------------------------------------------
  // SFENCE.VMA
  // --------------------------------------------------------------------------

  // Global entries are kept when an ASID is given
  for (genvar entry = 0; entry < TLB_N; entry++) begin : g_fence
    assign fenced[entry] = valid_q[entry] && (sq_tlb_sfence_i.all_va || page_covers(
        entry_q[entry].vpn, entry_q[entry].size, sq_tlb_sfence_i.vpn
    )) && (sq_tlb_sfence_i.all_asid ||
           (!entry_q[entry].perm.g && entry_q[entry].asid == sq_tlb_sfence_i.asid));
  end

  // --------------------------------------------------------------------------
  // Entry update
  // --------------------------------------------------------------------------

  entry_vec_t valid_d;

  always_comb begin
    valid_d = valid_q;
    if (sq_tlb_sfence_i.valid) valid_d &= ~fenced;
    if (install) begin
      valid_d &= ~overlap;
      valid_d[install_index] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= '0;
      victim_q      <= '0;
      sfence_done_q <= 1'b0;
    end else begin
      valid_q       <= valid_d;
      sfence_done_q <= sq_tlb_sfence_i.valid;
      if (install && use_victim) begin
        victim_q <= (victim_q == tlb_idx_t'(TLB_N - 1)) ? '0 : victim_q + tlb_idx_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (install) begin
      entry_q[install_index] <= install_entry;
      span_q[install_index]  <= '{middle: install_size != PAGE_1G, lower: install_size == PAGE_4K};
    end
  end

  assign tlb_sq_sfence_done_o = sfence_done_q;

endmodule
