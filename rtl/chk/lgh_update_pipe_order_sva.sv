// ----------------------------------------------------------------------------
// lgh_update_pipe_order_sva.sv
// Update pipe set interlock and snoop wait assertions
// ----------------------------------------------------------------------------

// Assertions read single fields of wide structs and sample the reset
// synchronously in disable iff, which lint would otherwise report.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module lgh_update_pipe_order_sva
  import lgh_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         coh_up_snp_valid_i,
    input coh_snp_t     coh_up_snp_i,
    input logic         up_coh_snp_ready_o,
    input logic         up_sb_drain_ready_o,
    input up_sb_fail_t  up_sb_fail_u2_o,
    input up_reserve_t  up_coh_reserve_u0_o,
    input coh_reserve_t coh_up_reserve_u0_i,
    input up_tag_rd_t   up_dc_tag_rd_u0_o
);

  // verilog_format: off
  localparam int unsigned WRITE_STAGE = 4;
  localparam int unsigned SNOOP_WAIT  = 4;
  localparam int unsigned WAIT_W      = 4;
  // verilog_format: on

  typedef struct packed {
    logic     valid;
    logic     drain;
    set_idx_t set;
  } stage_t;

  // --------------------------------------------------------------------------
  // Operations between admission and array write
  // --------------------------------------------------------------------------

  // A drain dropped in U1 behind a failing drain writes nothing
  logic                   admit;
  stage_t [WRITE_STAGE:1] stage_q;
  logic                   set_conflict;

  assign admit = up_dc_tag_rd_u0_o.valid &&
      (!(|up_coh_reserve_u0_o) || coh_up_reserve_u0_i.granted);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q[1] <= '{valid: admit, drain: up_sb_drain_ready_o, set: up_dc_tag_rd_u0_o.set};
      stage_q[2] <= stage_q[1];
      if (stage_q[1].drain && up_sb_fail_u2_o.valid) stage_q[2].valid <= 1'b0;
      for (int stage = 3; stage <= WRITE_STAGE; stage++) stage_q[stage] <= stage_q[stage-1];
    end
  end

  always_comb begin
    set_conflict = 1'b0;
    for (int stage = 1; stage <= WRITE_STAGE; stage++) begin
      if (stage_q[stage].valid && stage_q[stage].set == up_dc_tag_rd_u0_o.set) begin
        set_conflict = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Snoop wait
  // --------------------------------------------------------------------------

  logic                  snoop_waits;
  logic                  snoop_same;
  logic     [WAIT_W-1:0] snoop_wait_q;
  coh_snp_t              snoop_q;

  assign snoop_waits = coh_up_snp_valid_i && !up_coh_snp_ready_o;
  assign snoop_same  = snoop_wait_q != '0 && coh_up_snp_i == snoop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_wait_q <= '0;
      snoop_q      <= '0;
    end else begin
      snoop_q <= coh_up_snp_i;
      if (!snoop_waits) snoop_wait_q <= '0;
      else if (!snoop_same) snoop_wait_q <= WAIT_W'(1);
      else if (snoop_wait_q != '1) snoop_wait_q <= snoop_wait_q + WAIT_W'(1);
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  a_set_interlock :
  assert property (@(posedge clk_i) disable iff (!rst_ni) admit |-> !set_conflict);

  a_snoop_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   snoop_waits && snoop_same |-> snoop_wait_q < WAIT_W'(SNOOP_WAIT));

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind lgh_update_pipe lgh_update_pipe_order_sva u_lgh_update_pipe_order_sva (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .coh_up_snp_valid_i (coh_up_snp_valid_i),
    .coh_up_snp_i       (coh_up_snp_i),
    .up_coh_snp_ready_o (up_coh_snp_ready_o),
    .up_sb_drain_ready_o(up_sb_drain_ready_o),
    .up_sb_fail_u2_o    (up_sb_fail_u2_o),
    .up_coh_reserve_u0_o(up_coh_reserve_u0_o),
    .coh_up_reserve_u0_i(coh_up_reserve_u0_i),
    .up_dc_tag_rd_u0_o  (up_dc_tag_rd_u0_o)
);
