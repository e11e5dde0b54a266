// ----------------------------------------------------------------------------
// lgh_coh_rspo_credit_sva.sv
// CompAck credit and queue assertions for simulation
// ----------------------------------------------------------------------------

// Assertions sample the reset synchronously in disable iff, which lint would
// otherwise report.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module lgh_coh_rspo_credit_sva
  import lgh_pkg::*;
#(
    // CompAck buffer depth the home grants
    parameter int unsigned GRANT = 4
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       credit_i,
    input logic                       compack_reserve_i,
    input mshr_event_t                up_coh_compack_u5_i,
    input logic        [CREDIT_W-1:0] credit_q,
    input logic                       coh_home_rspo_valid_o,
    input home_rspo_t                 coh_home_rspo_o
);

  // verilog_format: off
  localparam int unsigned COMPACK_N = 8;
  localparam int unsigned COUNT_W   = 8;
  localparam int unsigned ORDER_N   = 16;
  // verilog_format: on

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [$clog2(ORDER_N)-1:0] order_t;

  count_t    received_q;
  count_t    reserved_q;
  count_t    spent_q;
  order_t    push_q;
  order_t    send_q;
  mshr_idx_t order_q     [ORDER_N];
  logic      compack_out;

  assign compack_out = coh_home_rspo_valid_o && coh_home_rspo_o.msg == RSPO_COMP_ACK;

  // --------------------------------------------------------------------------
  // Shadow counts and order
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      received_q <= '0;
      spent_q    <= '0;
      reserved_q <= '0;
      push_q     <= '0;
      send_q     <= '0;
    end else begin
      received_q <= received_q + count_t'(credit_i);
      spent_q    <= spent_q + count_t'(compack_reserve_i);
      reserved_q <= reserved_q + count_t'(compack_reserve_i) - count_t'(compack_out);
      if (up_coh_compack_u5_i.valid) push_q <= push_q + order_t'(1);
      if (compack_out) send_q <= send_q + order_t'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (up_coh_compack_u5_i.valid) order_q[push_q] <= up_coh_compack_u5_i.mshr;
  end

  // --------------------------------------------------------------------------
  // Credits
  // --------------------------------------------------------------------------

  a_credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q <= CREDIT_W'(GRANT));

  a_credit_spent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) compack_reserve_i |-> credit_q != '0);

  a_credit_total :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   count_t'(credit_q) == received_q - spent_q);

  // --------------------------------------------------------------------------
  // CompAck queue
  // --------------------------------------------------------------------------

  a_queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reserved_q <= count_t'(COMPACK_N));

  a_compack_sent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) compack_out |-> reserved_q != '0);

  a_compack_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   compack_out |-> coh_home_rspo_o.tag == home_tag_t'(order_q[send_q]));

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind lgh_coh_rspo lgh_coh_rspo_credit_sva u_lgh_coh_rspo_credit_sva (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .credit_i             (credit_i),
    .compack_reserve_i    (compack_reserve_i),
    .up_coh_compack_u5_i  (up_coh_compack_u5_i),
    .credit_q             (credit_q),
    .coh_home_rspo_valid_o(coh_home_rspo_valid_o),
    .coh_home_rspo_o      (coh_home_rspo_o)
);
