// ----------------------------------------------------------------------------
// lgh_lq_wmo.sv
// RVWMO squash decision for executed loads
// ----------------------------------------------------------------------------

module lgh_lq_wmo
  import lgh_pkg::*;
#(
    parameter  int unsigned ENTRIES = LQ_N,
    localparam int unsigned IDX_W   = $clog2(ENTRIES),
    localparam int unsigned HALVES  = 2
) (
    // The decision is combinational. The clock and reset serve the bound
    // checker alone.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    input logic rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */

    // Mode and queue head
    input logic             lq_wmo_rvwmo_i,
    input logic [IDX_W-1:0] lq_wmo_head_i,

    // Entry state
    input logic    [ENTRIES-1:0]             lq_wmo_valid_i,
    input logic    [ENTRIES-1:0]             lq_wmo_commit_i,
    input logic    [ENTRIES-1:0][HALVES-1:0] lq_wmo_armed_i,
    input logic    [ENTRIES-1:0]             lq_wmo_value_i,
    input logic    [ENTRIES-1:0]             lq_wmo_pa_known_i,
    input sq_pos_t [ENTRIES-1:0]             lq_wmo_sq_older_i,

    // Halves on the invalidated line and in the lost set
    input logic [ENTRIES-1:0][HALVES-1:0] lq_wmo_line_hit_u4_i,
    input logic [ENTRIES-1:0][HALVES-1:0] lq_wmo_set_hit_u4_i,

    // Oldest incomplete operation that orders reads
    input sq_rd_order_t sq_wmo_rd_order_i,

    output logic [ENTRIES-1:0] wmo_lq_squash_u4_o
);

  logic [ENTRIES-1:0] live;
  logic [ENTRIES-1:0] armed_line;
  logic [ENTRIES-1:0] armed_set;
  logic [ENTRIES-1:0] block_line;
  logic [ENTRIES-1:0] block_set;
  logic [ENTRIES-1:0] older_line;
  logic [ENTRIES-1:0] older_set;
  logic [ENTRIES-1:0] older_order;

  // --------------------------------------------------------------------------
  // Hit and blocking loads
  // --------------------------------------------------------------------------

  // A load without its value blocks younger loads of the line or set when its
  // address is unknown or one of its halves is there. A load that commits in
  // this cycle has its value and is left out, so the oldest uncommitted load
  // can be squashed only for an ordering operation, as in TSO mode.
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      live[entry] = lq_wmo_valid_i[entry] && !lq_wmo_commit_i[entry];
      armed_line[entry] = |(lq_wmo_armed_i[entry] & lq_wmo_line_hit_u4_i[entry]);
      armed_set[entry] = |(lq_wmo_armed_i[entry] & lq_wmo_set_hit_u4_i[entry]);
      block_line[entry] = live[entry] && !lq_wmo_value_i[entry] &&
          (!lq_wmo_pa_known_i[entry] || |lq_wmo_line_hit_u4_i[entry]);
      block_set[entry] = live[entry] && !lq_wmo_value_i[entry] &&
          (!lq_wmo_pa_known_i[entry] || |lq_wmo_set_hit_u4_i[entry]);
      older_order[entry] = sq_wmo_rd_order_i.valid &&
          sq_older(sq_wmo_rd_order_i.sq, lq_wmo_sq_older_i[entry]);
    end
  end

  // --------------------------------------------------------------------------
  // Older blocking loads
  // --------------------------------------------------------------------------

  lgh_age_prefix #(
      .ENTRIES(ENTRIES)
  ) u_older_line (
      .flag_i (block_line),
      .head_i (lq_wmo_head_i),
      .older_o(older_line)
  );

  lgh_age_prefix #(
      .ENTRIES(ENTRIES)
  ) u_older_set (
      .flag_i (block_set),
      .head_i (lq_wmo_head_i),
      .older_o(older_set)
  );

  // --------------------------------------------------------------------------
  // Decision
  // --------------------------------------------------------------------------

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      wmo_lq_squash_u4_o[entry] = lq_wmo_rvwmo_i && live[entry] &&
          ((armed_line[entry] && (older_line[entry] || older_order[entry])) ||
           (armed_set[entry] && (older_set[entry] || older_order[entry])));
    end
  end

endmodule
