// ----------------------------------------------------------------------------
// lgh_wmo_tb.sv
// Flat-port wrapper of the RVWMO squash decision
// ----------------------------------------------------------------------------

module lgh_wmo_tb
  import lgh_pkg::*;
#(
    localparam int unsigned HALVES = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Load queue
    input logic                              rvwmo_i,
    input logic [LQ_IDX_W-1:0]               lq_head_i,
    input logic [    LQ_N-1:0]               valid_i,
    input logic [    LQ_N-1:0]               commit_i,
    input logic [    LQ_N-1:0][  HALVES-1:0] armed_i,
    input logic [    LQ_N-1:0]               value_i,
    input logic [    LQ_N-1:0]               pa_known_i,
    input logic [    LQ_N-1:0][SQ_IDX_W : 0] sq_older_i,
    input logic [    LQ_N-1:0][  HALVES-1:0] line_hit_i,
    input logic [    LQ_N-1:0][  HALVES-1:0] set_hit_i,

    // Store queue
    input logic [    SQ_N-1:0]                 sq_valid_i,
    input logic [    SQ_N-1:0]                 sq_wrap_i,
    input logic [    SQ_N-1:0]                 sq_incomplete_i,
    input logic [    SQ_N-1:0][           2:0] sq_op_i,
    input logic [    SQ_N-1:0]                 sq_succ_r_i,
    input logic [    SQ_N-1:0][FENCE_FM_W-1:0] sq_fm_i,
    input logic [    SQ_N-1:0]                 sq_aq_i,
    input logic [SQ_IDX_W-1:0]                 sq_head_i,

    output logic [    LQ_N-1:0] squash_o,
    output logic                order_valid_o,
    output logic [SQ_IDX_W : 0] order_sq_o
);

  sq_pos_t      [LQ_N-1:0] older_pos;
  logic         [SQ_N-1:0] reads;
  sq_rd_order_t            rd_order;

  always_comb begin
    for (int entry = 0; entry < LQ_N; entry++) begin
      older_pos[entry] = sq_older_i[entry];
    end
    for (int entry = 0; entry < SQ_N; entry++) begin
      reads[entry] = orders_reads(mem_op_e'(sq_op_i[entry]), sq_succ_r_i[entry], sq_fm_i[entry],
                                  sq_aq_i[entry]);
    end
  end

  lgh_sq_rd_order u_sq_rd_order (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .sq_order_valid_i     (sq_valid_i),
      .sq_order_wrap_i      (sq_wrap_i),
      .sq_order_incomplete_i(sq_incomplete_i),
      .sq_order_reads_i     (reads),
      .sq_order_head_i      (sq_head_i),
      .order_lq_rd_order_o  (rd_order)
  );

  lgh_lq_wmo u_lq_wmo (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .lq_wmo_rvwmo_i      (rvwmo_i),
      .lq_wmo_head_i       (lq_head_i),
      .lq_wmo_valid_i      (valid_i),
      .lq_wmo_commit_i     (commit_i),
      .lq_wmo_armed_i      (armed_i),
      .lq_wmo_value_i      (value_i),
      .lq_wmo_pa_known_i   (pa_known_i),
      .lq_wmo_sq_older_i   (older_pos),
      .lq_wmo_line_hit_u4_i(line_hit_i),
      .lq_wmo_set_hit_u4_i (set_hit_i),
      .sq_wmo_rd_order_i   (rd_order),
      .wmo_lq_squash_u4_o  (squash_o)
  );

  assign order_valid_o = rd_order.valid;
  assign order_sq_o    = rd_order.sq;

endmodule
