// ----------------------------------------------------------------------------
// lgh_regs.sv
// Feature, control, ECC, predictor and prefetcher registers
// ----------------------------------------------------------------------------

module lgh_regs
  import lgh_pkg::*;
#(
    parameter bit STORE_SET_EN = 1'b1,
    parameter bit PREFETCH_EN  = 1'b1,
    parameter bit ECC_EN       = 1'b1,
    parameter bit MISALIGN_EN  = 1'b1,
    parameter bit STORE_PIPE2_EN = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic core_regs_rvwmo_i,

    input  logic     reg_regs_valid_i,
    input  reg_req_t reg_regs_req_i,
    output logic     regs_reg_ready_o,
    output logic     regs_reg_rsp_valid_o,
    output reg_rsp_t regs_reg_rsp_o,

    output ctrl_t                       regs_ctrl_o,
    input  ecc_event_t [ECC_SRC_N-1:0]  ecc_regs_event_i,
    output ecc_inject_t                 regs_ecc_inject_o,
    input  logic                        ecc_regs_inject_used_i,
    output ssp_cfg_t                    regs_ssp_cfg_o,
    input  ssp_stat_t                   ssp_regs_stat_i,
    output pf_cfg_t                     regs_pf_cfg_o,
    input  pf_stat_t                    pf_regs_stat_i,
    input  logic       [LP_N-1:0]       lp_regs_slow_hit_i,
    output logic                        regs_irq_error_o
);

  // --------------------------------------------------------------------------
  // Built options
  // --------------------------------------------------------------------------

  // An option counts as built only once its unit exists
  localparam bit STORE_SET_BUILT = 1'b1;
  localparam bit PREFETCH_BUILT  = 1'b1;
  localparam bit ECC_BUILT       = 1'b1;
  localparam bit MISALIGN_BUILT  = 1'b1;

  localparam bit HAS_STORE_SET = STORE_SET_EN & STORE_SET_BUILT;
  localparam bit HAS_PREFETCH  = PREFETCH_EN & PREFETCH_BUILT;
  localparam bit HAS_ECC       = ECC_EN & ECC_BUILT;
  localparam bit HAS_MISALIGN  = MISALIGN_EN & MISALIGN_BUILT;

  // Zacas, Zabha, RVWMO mode and way prediction are in every build
  localparam bit HAS_ZACAS    = 1'b1;
  localparam bit HAS_ZABHA    = 1'b1;
  localparam bit HAS_RVWMO    = 1'b1;
  localparam bit HAS_WAY_PRED = 1'b1;

  localparam xlen_t FEATURE_VALUE = {
    FEATURE_ID,
    23'd0,
    HAS_WAY_PRED,
    STORE_PIPE2_EN,
    HAS_ZACAS,
    HAS_ZABHA,
    HAS_RVWMO,
    HAS_MISALIGN,
    HAS_ECC,
    HAS_PREFETCH,
    HAS_STORE_SET
  };

  localparam ctrl_t CTRL_WRITABLE = '{
      wp_off: HAS_WAY_PRED,
      irq_en: 1'b1,
      scrub_en: HAS_ECC,
      predictor_en: HAS_STORE_SET,
      prefetch_en: HAS_PREFETCH
  };

  // The fast path is on out of reset, and every built enable is set
  localparam ctrl_t CTRL_RESET = '{
      wp_off: 1'b0,
      irq_en: 1'b1,
      scrub_en: HAS_ECC,
      predictor_en: HAS_STORE_SET,
      prefetch_en: HAS_PREFETCH
  };

  // Counters, in register order
  localparam int unsigned CNT_ECC_CORR  = 0;
  localparam int unsigned CNT_ECC_UNCOR = 1;
  localparam int unsigned CNT_SSP_WAITS = 2;
  localparam int unsigned CNT_SSP_VIOL  = 3;
  localparam int unsigned CNT_PF_ISSUED = 4;
  localparam int unsigned CNT_PF_DROP   = 5;
  localparam int unsigned CNT_PF_USEFUL = 6;
  localparam int unsigned CNT_WP_SLOW   = 7;
  localparam int unsigned CNT_N         = 8;

  localparam logic [CNT_N-1:0] CNT_BUILT = {
    HAS_WAY_PRED,
    HAS_PREFETCH,
    HAS_PREFETCH,
    HAS_PREFETCH,
    HAS_STORE_SET,
    HAS_STORE_SET,
    HAS_ECC,
    HAS_ECC
  };

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------

  logic             access;
  logic             write;
  logic             aligned;
  logic             hit_feature;
  logic             hit_control;
  logic             hit_status;
  logic             hit_addr;
  logic             hit_inject;
  logic             hit_info;
  logic             hit_flip;
  logic             hit_interval;
  logic             hit_pf_config;
  logic             hit_model;
  logic [CNT_N-1:0] hit_count;
  logic             decode_error;

  assign access        = reg_regs_valid_i & regs_reg_ready_o;
  assign write         = access & reg_regs_req_i.write;
  assign aligned       = reg_regs_req_i.addr[2:0] == 3'd0;
  assign hit_feature   = aligned & (reg_regs_req_i.addr == REG_FEATURE);
  assign hit_control   = aligned & (reg_regs_req_i.addr == REG_CONTROL);
  assign hit_status    = aligned & (reg_regs_req_i.addr == REG_ECC_STATUS);
  assign hit_addr      = aligned & (reg_regs_req_i.addr == REG_ECC_ADDR);
  assign hit_inject    = aligned & (reg_regs_req_i.addr == REG_ECC_INJECT);
  assign hit_info      = aligned & (reg_regs_req_i.addr == REG_ECC_INFO);
  assign hit_flip      = aligned & (reg_regs_req_i.addr == REG_ECC_FLIP);
  assign hit_interval  = aligned & (reg_regs_req_i.addr == REG_SSP_INTERVAL);
  assign hit_pf_config = aligned & (reg_regs_req_i.addr == REG_PF_CONFIG);
  assign hit_model     = aligned & (reg_regs_req_i.addr == REG_MODEL);

  assign hit_count[CNT_ECC_CORR]  = aligned & (reg_regs_req_i.addr == REG_ECC_COUNT);
  assign hit_count[CNT_ECC_UNCOR] = aligned & (reg_regs_req_i.addr == REG_ECC_UCOUNT);
  assign hit_count[CNT_SSP_WAITS] = aligned & (reg_regs_req_i.addr == REG_SSP_WAITS);
  assign hit_count[CNT_SSP_VIOL]  = aligned & (reg_regs_req_i.addr == REG_SSP_VIOL);
  assign hit_count[CNT_PF_ISSUED] = aligned & (reg_regs_req_i.addr == REG_PF_ISSUED);
  assign hit_count[CNT_PF_DROP]   = aligned & (reg_regs_req_i.addr == REG_PF_DROPPED);
  assign hit_count[CNT_PF_USEFUL] = aligned & (reg_regs_req_i.addr == REG_PF_USEFUL);
  assign hit_count[CNT_WP_SLOW]   = aligned & (reg_regs_req_i.addr == REG_WP_SLOW);

  assign decode_error = ~(hit_feature | hit_control | hit_status | hit_addr | hit_inject |
                          hit_info | hit_flip | hit_interval | hit_pf_config | hit_model |
                          (|hit_count));

  // --------------------------------------------------------------------------
  // Ready
  // --------------------------------------------------------------------------

  logic ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ready_q <= 1'b1;
    else ready_q <= 1'b1;
  end

  assign regs_reg_ready_o = ready_q & rst_ni;

  // --------------------------------------------------------------------------
  // Memory model
  // --------------------------------------------------------------------------

  logic model_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) model_q <= 1'b0;
    else model_q <= core_regs_rvwmo_i;
  end

  // --------------------------------------------------------------------------
  // Control
  // --------------------------------------------------------------------------

  ctrl_t ctrl_q;
  ctrl_t ctrl_d;
  logic  ctrl_en;

  assign ctrl_en = write & hit_control;
  assign ctrl_d  = ctrl_t'(reg_regs_req_i.wdata[4:0]) & CTRL_WRITABLE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ctrl_q <= CTRL_RESET;
    else if (ctrl_en) ctrl_q <= ctrl_d;
  end

  assign regs_ctrl_o = ctrl_q;

  // --------------------------------------------------------------------------
  // ECC status and first error
  // --------------------------------------------------------------------------

  logic       [          3:0] event_bits;
  logic       [          3:0] status_q;
  logic       [          3:0] status_d;
  logic                       status_en;
  logic                       event_any;
  logic       [ECC_SRC_N-1:0] source_any;
  // The flags of the first event are logged in ECC_STATUS, not here
  /* verilator lint_off UNUSEDSIGNAL */
  ecc_event_t                 first_event;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       first_en;
  paddr_t                     err_addr_q;
  logic       [         15:0] err_info_q;
  logic       [         15:0] err_info_d;

  always_comb begin
    event_bits  = '0;
    source_any  = '0;
    first_event = ecc_regs_event_i[0];
    for (int source = ECC_SRC_N - 1; source >= 0; source--) begin
      source_any[source] = ecc_regs_event_i[source].corrected |
                           ecc_regs_event_i[source].uncorrectable |
                           ecc_regs_event_i[source].poisoned;
      event_bits |= {
        ecc_regs_event_i[source].poisoned,
        ecc_regs_event_i[source].tag & source_any[source],
        ecc_regs_event_i[source].uncorrectable,
        ecc_regs_event_i[source].corrected
      };
      if (source_any[source]) first_event = ecc_regs_event_i[source];
    end
  end

  assign event_any = HAS_ECC & (|source_any);

  always_comb begin
    status_d = status_q;
    if (write && hit_status) status_d = status_d & ~reg_regs_req_i.wdata[3:0];
    if (event_any) status_d = status_d | event_bits;
  end

  // The first error after the status was cleared is kept
  assign status_en  = HAS_ECC & ((write & hit_status) | event_any);
  assign first_en   = event_any & (status_q == '0);
  assign err_info_d = {first_event.syndrome, 1'b0, first_event.way, 2'b00, first_event.array};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) status_q <= '0;
    else if (status_en) status_q <= status_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) err_addr_q <= '0;
    else if (first_en) err_addr_q <= first_event.addr;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) err_info_q <= '0;
    else if (first_en) err_info_q <= err_info_d;
  end

  // --------------------------------------------------------------------------
  // ECC injection
  // --------------------------------------------------------------------------

  ecc_inject_t inject_q;
  ecc_inject_t inject_d;
  logic        inject_en;

  always_comb begin
    inject_d = inject_q;
    if (ecc_regs_inject_used_i) inject_d.arm = 1'b0;
    if (write && hit_flip) inject_d.flip = reg_regs_req_i.wdata;
    if (write && hit_inject) begin
      inject_d.arm        = reg_regs_req_i.wdata[0];
      inject_d.array      = ecc_array_e'(reg_regs_req_i.wdata[2:1]);
      inject_d.check_flip = reg_regs_req_i.wdata[15:8];
    end
  end

  assign inject_en = HAS_ECC & ((write & (hit_inject | hit_flip)) | ecc_regs_inject_used_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) inject_q <= '0;
    else if (inject_en) inject_q <= inject_d;
  end

  assign regs_ecc_inject_o = inject_q;
  assign regs_irq_error_o  = ctrl_q.irq_en & (status_q[1] | status_q[2]);

  // --------------------------------------------------------------------------
  // Predictor and prefetcher configuration
  // --------------------------------------------------------------------------

  ssp_cfg_t ssp_cfg_q;
  logic     ssp_cfg_en;
  pf_cfg_t  pf_cfg_q;
  pf_cfg_t  pf_cfg_d;
  logic     pf_cfg_en;

  assign ssp_cfg_en = HAS_STORE_SET & write & hit_interval;
  assign pf_cfg_en  = HAS_PREFETCH & write & hit_pf_config;
  assign pf_cfg_d   = '{distance: reg_regs_req_i.wdata[3:0], degree: reg_regs_req_i.wdata[10:8]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ssp_cfg_q <= '{interval: SSP_INTERVAL_RESET};
    else if (ssp_cfg_en) ssp_cfg_q <= '{interval: reg_regs_req_i.wdata[REG_COUNT_W-1:0]};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pf_cfg_q <= '{distance: PF_DISTANCE_RESET, degree: PF_DEGREE_RESET};
    else if (pf_cfg_en) pf_cfg_q <= pf_cfg_d;
  end

  assign regs_ssp_cfg_o = ssp_cfg_q;
  assign regs_pf_cfg_o  = pf_cfg_q;

  // --------------------------------------------------------------------------
  // Event counters
  // --------------------------------------------------------------------------

  logic   [CNT_N-1:0][2:0] count_inc;
  count_t [CNT_N-1:0]      count_q;
  count_t [CNT_N-1:0]      count_d;
  logic   [CNT_N-1:0]      count_en;

  always_comb begin
    count_inc = '0;
    for (int source = 0; source < ECC_SRC_N; source++) begin
      count_inc[CNT_ECC_CORR]  += 3'(ecc_regs_event_i[source].corrected);
      count_inc[CNT_ECC_UNCOR] += 3'(ecc_regs_event_i[source].uncorrectable);
    end
    count_inc[CNT_SSP_WAITS] = 3'(ssp_regs_stat_i.waits);
    count_inc[CNT_SSP_VIOL]  = 3'(ssp_regs_stat_i.violations);
    count_inc[CNT_PF_ISSUED] = 3'(pf_regs_stat_i.issued);
    count_inc[CNT_PF_DROP]   = 3'(pf_regs_stat_i.dropped);
    count_inc[CNT_PF_USEFUL] = pf_regs_stat_i.useful;
    for (int pipe = 0; pipe < LP_N; pipe++) begin
      count_inc[CNT_WP_SLOW] += 3'(lp_regs_slow_hit_i[pipe]);
    end
  end

  // Counters saturate, and a write clears the bits set in its data
  for (genvar counter = 0; counter < CNT_N; counter++) begin : g_count
    count_t count_sum;

    always_comb begin
      count_d[counter] = count_q[counter];
      if (write && hit_count[counter]) begin
        count_d[counter] = count_d[counter] & ~reg_regs_req_i.wdata[REG_COUNT_W-1:0];
      end
      count_sum = count_d[counter] + count_t'(count_inc[counter]);
      if (count_sum >= count_d[counter]) count_d[counter] = count_sum;
      else count_d[counter] = '1;
    end

    assign count_en[counter] = CNT_BUILT[counter] &
                               ((write & hit_count[counter]) | (|count_inc[counter]));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) count_q[counter] <= '0;
      else if (count_en[counter]) count_q[counter] <= count_d[counter];
    end
  end

  // --------------------------------------------------------------------------
  // Read response
  // --------------------------------------------------------------------------

  xlen_t    rdata_d;
  logic     rsp_valid_q;
  logic     rsp_en;
  reg_rsp_t rsp_q;
  reg_rsp_t rsp_d;

  always_comb begin
    rdata_d = '0;
    if (hit_feature) rdata_d = FEATURE_VALUE;
    if (hit_control) rdata_d = xlen_t'(ctrl_q);
    if (hit_status) rdata_d = xlen_t'(status_q);
    if (hit_addr) rdata_d = xlen_t'(err_addr_q);
    if (hit_info) rdata_d = xlen_t'(err_info_q);
    if (hit_flip) rdata_d = inject_q.flip;
    if (hit_inject) begin
      rdata_d = xlen_t'({inject_q.check_flip, 5'd0, inject_q.array, inject_q.arm});
    end
    if (hit_interval) rdata_d = xlen_t'(ssp_cfg_q.interval);
    if (hit_pf_config) rdata_d = xlen_t'({pf_cfg_q.degree, 4'd0, pf_cfg_q.distance});
    if (hit_model) rdata_d = xlen_t'(model_q);
    for (int counter = 0; counter < CNT_N; counter++) begin
      if (hit_count[counter]) rdata_d = xlen_t'(count_q[counter]);
    end
  end

  // Registers of an option that is not built read 0
  logic option_off;

  assign option_off = ((hit_status | hit_addr | hit_info | hit_flip | hit_inject) & ~HAS_ECC) |
                      (hit_interval & ~HAS_STORE_SET) | (hit_pf_config & ~HAS_PREFETCH) |
                      (|(hit_count & ~CNT_BUILT));

  assign rsp_d.rdata = (access & ~reg_regs_req_i.write & ~decode_error & ~option_off) ?
                       rdata_d : '0;
  assign rsp_d.error = decode_error;
  assign rsp_en      = access;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rsp_valid_q <= 1'b0;
    else rsp_valid_q <= access;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rsp_q <= '0;
    else if (rsp_en) rsp_q <= rsp_d;
  end

  assign regs_reg_rsp_valid_o = rsp_valid_q;
  assign regs_reg_rsp_o       = rsp_q;

endmodule
