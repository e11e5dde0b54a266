// ----------------------------------------------------------------------------
// lgh_ecc_scrub.sv
// Scrub request queue with merging by set and way
// ----------------------------------------------------------------------------

module lgh_ecc_scrub
  import lgh_pkg::*;
#(
    parameter int unsigned REQ_N    = LP_N + 1,
    parameter int unsigned FLIGHT_N = 5
) (
    input logic clk_i,
    input logic rst_ni,

    input  scrub_req_t [   REQ_N-1:0] scrub_req_i,
    input  scrub_req_t [FLIGHT_N-1:0] scrub_flight_i,
    output logic                      scrub_valid_o,
    output scrub_req_t                scrub_head_o,
    input  logic                      scrub_pop_i
);

  // verilog_format: off
  localparam int unsigned PTR_W = $clog2(SCRUB_N);
  // verilog_format: on

  typedef logic [PTR_W-1:0] ptr_t;

  scrub_req_t [SCRUB_N-1:0] entry_q;
  scrub_req_t [SCRUB_N-1:0] entry_d;
  ptr_t                     head_q;
  ptr_t                     head_d;
  ptr_t                     tail_q;
  ptr_t                     tail_d;
  logic                     merged;

  // Pop, then push each request that names no queued set and way. A request
  // that names the head being popped or a scrub still in flight is merged as
  // well, because its load read the way before that scrub wrote it back.
  always_comb begin
    entry_d = entry_q;
    head_d  = head_q;
    tail_d  = tail_q;

    if (scrub_pop_i && entry_q[head_q].valid) begin
      entry_d[head_q].valid = 1'b0;
      head_d                = head_q + 1'b1;
    end

    for (int req = 0; req < REQ_N; req++) begin
      merged = 1'b0;
      for (int slot = 0; slot < SCRUB_N; slot++) begin
        if ((entry_d[slot].valid || entry_q[slot].valid) &&
            (entry_d[slot].set == scrub_req_i[req].set) &&
            (entry_d[slot].way == scrub_req_i[req].way)) begin
          merged = 1'b1;
        end
      end
      for (int stage = 0; stage < FLIGHT_N; stage++) begin
        if (scrub_flight_i[stage].valid && (scrub_flight_i[stage].set == scrub_req_i[req].set) &&
            (scrub_flight_i[stage].way == scrub_req_i[req].way)) begin
          merged = 1'b1;
        end
      end
      if (scrub_req_i[req].valid && !merged && !entry_d[tail_d].valid) begin
        entry_d[tail_d] = scrub_req_i[req];
        tail_d          = tail_d + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
    end else begin
      entry_q <= entry_d;
      head_q  <= head_d;
      tail_q  <= tail_d;
    end
  end

  assign scrub_valid_o = entry_q[head_q].valid;
  assign scrub_head_o  = entry_q[head_q];

endmodule
