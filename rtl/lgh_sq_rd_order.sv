// ----------------------------------------------------------------------------
// lgh_sq_rd_order.sv
// Oldest incomplete operation that orders reads
// ----------------------------------------------------------------------------

module lgh_sq_rd_order
  import lgh_pkg::*;
#(
    parameter  int unsigned ENTRIES = SQ_N,
    localparam int unsigned IDX_W   = $clog2(ENTRIES)
) (
    input logic clk_i,
    input logic rst_ni,

    // Entry state. An operation that completes or is flushed in this cycle
    // is no longer incomplete, so the register holds no operation that has
    // left the queue.
    input logic [ENTRIES-1:0] sq_order_valid_i,
    input logic [ENTRIES-1:0] sq_order_wrap_i,
    input logic [ENTRIES-1:0] sq_order_incomplete_i,
    input logic [ENTRIES-1:0] sq_order_reads_i,
    input logic [  IDX_W-1:0] sq_order_head_i,

    output sq_rd_order_t order_lq_rd_order_o
);

  logic         [ENTRIES-1:0] live;
  logic         [ENTRIES-1:0] older;
  logic         [ENTRIES-1:0] oldest;
  sq_rd_order_t               order_d;
  sq_rd_order_t               order_q;

  // --------------------------------------------------------------------------
  // Oldest live entry
  // --------------------------------------------------------------------------

  assign live = sq_order_valid_i & sq_order_incomplete_i & sq_order_reads_i;

  lgh_age_prefix #(
      .ENTRIES(ENTRIES)
  ) u_older (
      .flag_i (live),
      .head_i (sq_order_head_i),
      .older_o(older)
  );

  assign oldest = live & ~older;

  // One-hot encode
  always_comb begin
    order_d       = '0;
    order_d.valid = |live;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (oldest[entry]) begin
        order_d.sq.wrap = order_d.sq.wrap | sq_order_wrap_i[entry];
        order_d.sq.idx  = order_d.sq.idx | SQ_IDX_W'(entry);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Register
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_q <= '0;
    end else begin
      order_q <= order_d;
    end
  end

  assign order_lq_rd_order_o = order_q;

endmodule
