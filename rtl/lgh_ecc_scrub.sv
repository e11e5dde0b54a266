// ----------------------------------------------------------------------------
// lgh_ecc_scrub.sv
// Scrub request queue with merging by set and way
// ----------------------------------------------------------------------------

module lgh_ecc_scrub
  import lgh_pkg::*;
#(
    parameter int unsigned REQ_N    = LP_N + 1,
    parameter int unsigned FLIGHT_N = 6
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
  localparam int unsigned PTR_W   = $clog2(SCRUB_N);
  localparam int unsigned COUNT_W = $clog2(SCRUB_N + 1);
  // verilog_format: on

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;

  logic       [  REQ_N-1:0] request_new;
  count_t     [  REQ_N-1:0] request_rank;
  logic       [  REQ_N-1:0] request_fits;
  logic       [  REQ_N-1:0] request_fits_pop;
  logic       [  REQ_N-1:0] request_push;
  logic                     merged;
  count_t                   rank;
  count_t                   free_count;
  logic                     pop;
  ptr_t                     offset;
  scrub_req_t [SCRUB_N-1:0] entry_q;
  scrub_req_t [SCRUB_N-1:0] entry_d;
  ptr_t                     head_q;
  ptr_t                     head_d;
  ptr_t                     tail_q;
  ptr_t                     tail_d;

  // Only the set and way are compared
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic same_way(scrub_req_t left, scrub_req_t right);
    return (left.set == right.set) && (left.way == right.way);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Merge and rank
  // --------------------------------------------------------------------------

  // A request that names a queued entry, the head being popped or an earlier
  // request of the same cycle is merged. One that names a scrub still in
  // flight is merged as well, because its load read the way before that scrub
  // wrote it back.
  always_comb begin
    rank = '0;
    for (int req = 0; req < REQ_N; req++) begin
      merged = 1'b0;
      for (int slot = 0; slot < SCRUB_N; slot++) begin
        if (entry_q[slot].valid && same_way(entry_q[slot], scrub_req_i[req])) begin
          merged = 1'b1;
        end
      end
      for (int stage = 0; stage < FLIGHT_N; stage++) begin
        if (scrub_flight_i[stage].valid && same_way(scrub_flight_i[stage], scrub_req_i[req])) begin
          merged = 1'b1;
        end
      end
      for (int earlier = 0; earlier < req; earlier++) begin
        if (scrub_req_i[earlier].valid && same_way(scrub_req_i[earlier], scrub_req_i[req])) begin
          merged = 1'b1;
        end
      end
      request_new[req]  = scrub_req_i[req].valid && !merged;
      request_rank[req] = rank;
      rank              = rank + count_t'(request_new[req]);
    end
  end

  // Room is counted before the pop, which arrives late and only selects
  always_comb begin
    free_count = '0;
    for (int slot = 0; slot < SCRUB_N; slot++) begin
      free_count = free_count + count_t'(!entry_q[slot].valid);
    end
    for (int req = 0; req < REQ_N; req++) begin
      request_fits[req]     = request_new[req] && (request_rank[req] < free_count);
      request_fits_pop[req] = request_new[req] && (request_rank[req] <= free_count);
    end
  end

  // --------------------------------------------------------------------------
  // Queue
  // --------------------------------------------------------------------------

  assign pop          = scrub_pop_i && entry_q[head_q].valid;
  assign request_push = pop ? request_fits_pop : request_fits;

  always_comb begin
    entry_d = entry_q;
    head_d  = head_q;
    tail_d  = tail_q;

    if (pop) begin
      entry_d[head_q].valid = 1'b0;
      head_d                = head_q + 1'b1;
    end

    for (int slot = 0; slot < SCRUB_N; slot++) begin
      offset = ptr_t'(slot) - tail_q;
      for (int req = 0; req < REQ_N; req++) begin
        if (request_push[req] && (request_rank[req] == count_t'(offset))) begin
          entry_d[slot] = scrub_req_i[req];
        end
      end
    end

    for (int req = 0; req < REQ_N; req++) begin
      tail_d = tail_d + ptr_t'(request_push[req]);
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
