// ----------------------------------------------------------------------------
// lgh_dtlb_tb.sv
// Flat-port wrapper of the DTLB for the unit test
// ----------------------------------------------------------------------------

module lgh_dtlb_tb
  import lgh_pkg::*;
#(
    parameter int unsigned SP_N = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Context
    input logic [       1:0] ctx_priv_i,
    input logic              ctx_sum_i,
    input logic              ctx_mxr_i,
    input logic              ctx_sv48_i,
    input logic [ASID_W-1:0] ctx_asid_i,

    // Lookups, ports 2 and 3 are the store pipes. Port 3 is idle with one
    // store pipe.
    input  logic [     3:0] lookup_valid_i,
    input  logic [     3:0] lookup_store_i,
    input  logic [XLEN-1:0] lookup_va0_i,
    input  logic [XLEN-1:0] lookup_va1_i,
    input  logic [XLEN-1:0] lookup_va2_i,
    input  logic [XLEN-1:0] lookup_va3_i,
    output logic [     3:0] result_hit_o,
    output logic [     3:0] result_miss_o,
    output logic [PA_W-1:0] result_pa0_o,
    output logic [PA_W-1:0] result_pa1_o,
    output logic [PA_W-1:0] result_pa2_o,
    output logic [PA_W-1:0] result_pa3_o,
    output logic [     3:0] result_exc_o,
    output logic [    15:0] result_cause_o,
    output logic [XLEN-1:0] result_tval0_o,
    output logic [XLEN-1:0] result_tval1_o,
    output logic [XLEN-1:0] result_tval2_o,
    output logic [XLEN-1:0] result_tval3_o,

    // Misses
    input  logic [      3:0] miss_valid_i,
    input  logic [VPN_W-1:0] miss_vpn0_i,
    input  logic [VPN_W-1:0] miss_vpn1_i,
    input  logic [VPN_W-1:0] miss_vpn2_i,
    input  logic [VPN_W-1:0] miss_vpn3_i,
    output logic [      3:0] miss_granted_o,
    output logic [     11:0] miss_slot_o,

    // Walker
    output logic              req_valid_o,
    input  logic              req_ready_i,
    output logic [       2:0] req_slot_o,
    output logic [ VPN_W-1:0] req_vpn_o,
    output logic [ASID_W-1:0] req_asid_o,
    input  logic              rsp_valid_i,
    input  logic [       2:0] rsp_slot_i,
    input  logic [       1:0] rsp_result_i,
    input  logic [       1:0] rsp_size_i,
    input  logic [ PPN_W-1:0] rsp_ppn_i,
    input  logic [       6:0] rsp_perm_i,

    // Wake-up
    output logic             wake_valid_o,
    output logic [      2:0] wake_slot_o,
    output logic             wake_xlat_valid_o,
    output logic [      1:0] wake_result_o,
    output logic [      1:0] wake_size_o,
    output logic [PPN_W-1:0] wake_ppn_o,
    output logic [      6:0] wake_perm_o,

    // SFENCE.VMA
    input  logic              sfence_valid_i,
    input  logic              sfence_all_va_i,
    input  logic              sfence_all_asid_i,
    input  logic [ VPN_W-1:0] sfence_vpn_i,
    input  logic [ASID_W-1:0] sfence_asid_i,
    output logic              sfence_done_o
);

  localparam int unsigned PORT_N = LP_N + SP_N;

  ctx_t                     ctx;
  tlb_lookup_t   [LP_N-1:0] lp_lookup;
  tlb_result_t   [LP_N-1:0] lp_result;
  tlb_miss_t     [LP_N-1:0] lp_miss;
  tlb_miss_rsp_t [LP_N-1:0] lp_miss_rsp;
  tlb_lookup_t   [SP_N-1:0] sp_lookup;
  tlb_result_t   [SP_N-1:0] sp_result;
  tlb_miss_t     [SP_N-1:0] sp_miss;
  tlb_miss_rsp_t [SP_N-1:0] sp_miss_rsp;
  ptw_req_t                 req;
  ptw_rsp_t                 rsp;
  tlb_wake_t                wake;
  sfence_req_t              sfence;
  tlb_result_t   [     3:0] result;
  tlb_miss_rsp_t [     3:0] miss_rsp;
  tlb_lookup_t   [     3:0] lookup;
  tlb_miss_t     [     3:0] miss;

  assign ctx = '{
          rvwmo: 1'b0,
          priv: priv_e'(ctx_priv_i),
          sum: ctx_sum_i,
          mxr: ctx_mxr_i,
          sv48: ctx_sv48_i,
          asid: ctx_asid_i
      };

  assign lookup[0] = '{valid: lookup_valid_i[0], va: lookup_va0_i, store: lookup_store_i[0]};
  assign lookup[1] = '{valid: lookup_valid_i[1], va: lookup_va1_i, store: lookup_store_i[1]};
  assign lookup[2] = '{valid: lookup_valid_i[2], va: lookup_va2_i, store: lookup_store_i[2]};
  assign lookup[3] = '{valid: lookup_valid_i[3], va: lookup_va3_i, store: lookup_store_i[3]};
  assign miss[0] = '{valid: miss_valid_i[0], vpn: miss_vpn0_i};
  assign miss[1] = '{valid: miss_valid_i[1], vpn: miss_vpn1_i};
  assign miss[2] = '{valid: miss_valid_i[2], vpn: miss_vpn2_i};
  assign miss[3] = '{valid: miss_valid_i[3], vpn: miss_vpn3_i};

  assign lp_lookup = lookup[LP_N-1:0];
  assign lp_miss = miss[LP_N-1:0];
  assign sp_lookup = lookup[PORT_N-1:LP_N];
  assign sp_miss = miss[PORT_N-1:LP_N];

  assign rsp = '{
          slot: rsp_slot_i,
          result: ptw_result_e'(rsp_result_i),
          size: page_size_e'(rsp_size_i),
          ppn: rsp_ppn_i,
          perm: rsp_perm_i
      };

  assign sfence = '{
          valid: sfence_valid_i,
          all_va: sfence_all_va_i,
          all_asid: sfence_all_asid_i,
          vpn: sfence_vpn_i,
          asid: sfence_asid_i
      };

  lgh_dtlb #(
      .SP_N(SP_N)
  ) u_dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .core_tlb_ctx_i      (ctx),
      .lp_tlb_lookup_lt_i  (lp_lookup),
      .tlb_lp_result_lt_o  (lp_result),
      .lp_tlb_miss_lm_i    (lp_miss),
      .tlb_lp_miss_lm_o    (lp_miss_rsp),
      .sp_tlb_lookup_st_i  (sp_lookup),
      .tlb_sp_result_st_o  (sp_result),
      .sp_tlb_miss_sm_i    (sp_miss),
      .tlb_sp_miss_sm_o    (sp_miss_rsp),
      .tlb_ptw_req_valid_o (req_valid_o),
      .ptw_tlb_req_ready_i (req_ready_i),
      .tlb_ptw_req_o       (req),
      .ptw_tlb_rsp_valid_i (rsp_valid_i),
      .ptw_tlb_rsp_i       (rsp),
      .tlb_wake_o          (wake),
      .sq_tlb_sfence_i     (sfence),
      .tlb_sq_sfence_done_o(sfence_done_o)
  );

  // Flatten
  assign result   = (4 * $bits(tlb_result_t))'({sp_result, lp_result});
  assign miss_rsp = (4 * $bits(tlb_miss_rsp_t))'({sp_miss_rsp, lp_miss_rsp});

  for (genvar port = 0; port < 4; port++) begin : g_result
    assign result_hit_o[port]        = result[port].hit;
    assign result_miss_o[port]       = result[port].miss;
    assign result_exc_o[port]        = result[port].exc.valid;
    assign result_cause_o[port*4+:4] = result[port].exc.cause;
    assign miss_granted_o[port]      = miss_rsp[port].granted;
    assign miss_slot_o[port*3+:3]    = miss_rsp[port].slot;
  end

  assign result_pa0_o      = result[0].pa;
  assign result_pa1_o      = result[1].pa;
  assign result_pa2_o      = result[2].pa;
  assign result_pa3_o      = result[3].pa;
  assign result_tval0_o    = result[0].exc.tval;
  assign result_tval1_o    = result[1].exc.tval;
  assign result_tval2_o    = result[2].exc.tval;
  assign result_tval3_o    = result[3].exc.tval;

  assign req_slot_o        = req.slot;
  assign req_vpn_o         = req.vpn;
  assign req_asid_o        = req.asid;

  assign wake_valid_o      = wake.valid;
  assign wake_slot_o       = wake.slot;
  assign wake_xlat_valid_o = wake.xlat.valid;
  assign wake_result_o     = wake.xlat.result;
  assign wake_size_o       = wake.xlat.size;
  assign wake_ppn_o        = wake.xlat.ppn;
  assign wake_perm_o       = wake.xlat.perm;

endmodule
