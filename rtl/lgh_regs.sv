// ----------------------------------------------------------------------------
// lgh_regs.sv
// Feature, control and ECC status registers
// ----------------------------------------------------------------------------

module lgh_regs
  import lgh_pkg::*;
#(
    parameter bit STORE_SET_EN = 1'b1,
    parameter bit PREFETCH_EN  = 1'b1,
    parameter bit ECC_EN       = 1'b1,
    parameter bit MISALIGN_EN  = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic     reg_regs_valid_i,
    input  reg_req_t reg_regs_req_i,
    output logic     regs_reg_ready_o,
    output logic     regs_reg_rsp_valid_o,
    output reg_rsp_t regs_reg_rsp_o,

    output ctrl_t       regs_ctrl_o,
    input  ecc_event_t  ecc_regs_event_i,
    output ecc_inject_t regs_ecc_inject_o,
    output logic        regs_irq_error_o
);

  // --------------------------------------------------------------------------
  // Built options
  // --------------------------------------------------------------------------

  // An option counts as built only once its unit exists; none of the optional
  // units is present yet, so every FEATURE bit reads 0.
  localparam bit STORE_SET_BUILT = 1'b0;
  localparam bit PREFETCH_BUILT  = 1'b0;
  localparam bit ECC_BUILT       = 1'b0;
  localparam bit MISALIGN_BUILT  = 1'b0;

  localparam bit HAS_STORE_SET = STORE_SET_EN & STORE_SET_BUILT;
  localparam bit HAS_PREFETCH  = PREFETCH_EN & PREFETCH_BUILT;
  localparam bit HAS_ECC       = ECC_EN & ECC_BUILT;
  localparam bit HAS_MISALIGN  = MISALIGN_EN & MISALIGN_BUILT;

  localparam xlen_t FEATURE_VALUE = {
    FEATURE_ID, 28'd0, HAS_MISALIGN, HAS_ECC, HAS_PREFETCH, HAS_STORE_SET
  };

  localparam ctrl_t CTRL_WRITABLE = '{
      irq_en: 1'b1,
      scrub_en: HAS_ECC,
      predictor_en: HAS_STORE_SET,
      prefetch_en: HAS_PREFETCH
  };

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------

  logic access;
  logic write;
  logic aligned;
  logic hit_feature;
  logic hit_control;
  logic hit_status;
  logic hit_addr;
  logic hit_inject;
  logic hit_count;
  logic decode_error;

  assign access       = reg_regs_valid_i & regs_reg_ready_o;
  assign write        = access & reg_regs_req_i.write;
  assign aligned      = reg_regs_req_i.addr[2:0] == 3'd0;
  assign hit_feature  = aligned & (reg_regs_req_i.addr == REG_FEATURE);
  assign hit_control  = aligned & (reg_regs_req_i.addr == REG_CONTROL);
  assign hit_status   = aligned & (reg_regs_req_i.addr == REG_ECC_STATUS);
  assign hit_addr     = aligned & (reg_regs_req_i.addr == REG_ECC_ADDR);
  assign hit_inject   = aligned & (reg_regs_req_i.addr == REG_ECC_INJECT);
  assign hit_count    = aligned & (reg_regs_req_i.addr == REG_ECC_COUNT);
  assign decode_error = ~(hit_feature | hit_control | hit_status | hit_addr |
                          hit_inject | hit_count);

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
  // Control
  // --------------------------------------------------------------------------

  ctrl_t ctrl_q;
  ctrl_t ctrl_d;
  logic  ctrl_en;

  assign ctrl_en = write & hit_control;
  assign ctrl_d  = ctrl_t'(reg_regs_req_i.wdata[3:0]) & CTRL_WRITABLE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ctrl_q <= CTRL_WRITABLE;
    else if (ctrl_en) ctrl_q <= ctrl_d;
  end

  assign regs_ctrl_o = ctrl_q;

  // --------------------------------------------------------------------------
  // ECC status, address, count and injection
  // --------------------------------------------------------------------------

  logic [3:0]  status_q;
  logic [3:0]  status_d;
  logic        status_en;
  paddr_t      err_addr_q;
  logic        err_addr_en;
  logic [31:0] count_q;
  logic [31:0] count_d;
  logic        count_en;
  ecc_inject_t inject_q;
  ecc_inject_t inject_d;
  logic        inject_en;
  logic        event_any;
  logic [3:0]  event_bits;

  assign event_bits = {
    ecc_regs_event_i.poisoned,
    ecc_regs_event_i.tag,
    ecc_regs_event_i.uncorrectable,
    ecc_regs_event_i.corrected
  };
  assign event_any = HAS_ECC & (|event_bits);

  always_comb begin
    status_d = status_q;
    if (write && hit_status) status_d = status_d & ~reg_regs_req_i.wdata[3:0];
    if (event_any) status_d = status_d | event_bits;
  end

  assign status_en   = HAS_ECC & ((write & hit_status) | event_any);
  assign err_addr_en = event_any;

  always_comb begin
    count_d = count_q;
    if (write && hit_count) count_d = count_d & ~reg_regs_req_i.wdata[31:0];
    if (HAS_ECC && ecc_regs_event_i.corrected && count_d != '1) count_d = count_d + 32'd1;
  end

  assign count_en  = HAS_ECC & ((write & hit_count) | ecc_regs_event_i.corrected);
  assign inject_d  = ecc_inject_t'(reg_regs_req_i.wdata[3:0]);
  assign inject_en = HAS_ECC & write & hit_inject;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) status_q <= '0;
    else if (status_en) status_q <= status_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) err_addr_q <= '0;
    else if (err_addr_en) err_addr_q <= ecc_regs_event_i.addr;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) count_q <= '0;
    else if (count_en) count_q <= count_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) inject_q <= '0;
    else if (inject_en) inject_q <= inject_d;
  end

  assign regs_ecc_inject_o = inject_q;
  assign regs_irq_error_o  = ctrl_q.irq_en & (status_q[1] | status_q[2]);

  // --------------------------------------------------------------------------
  // Read response
  // --------------------------------------------------------------------------

  xlen_t rdata_d;
  logic  rsp_valid_q;
  logic  rsp_en;
  reg_rsp_t rsp_q;
  reg_rsp_t rsp_d;

  always_comb begin
    rdata_d = '0;
    case (1'b1)
      hit_feature: rdata_d = FEATURE_VALUE;
      hit_control: rdata_d = xlen_t'(ctrl_q);
      hit_status:  rdata_d = xlen_t'(status_q);
      hit_addr:    rdata_d = xlen_t'(err_addr_q);
      hit_inject:  rdata_d = xlen_t'(inject_q);
      hit_count:   rdata_d = xlen_t'(count_q);
      default:     rdata_d = '0;
    endcase
  end

  assign rsp_d.rdata = (access & ~reg_regs_req_i.write & ~decode_error) ? rdata_d : '0;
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
