// ----------------------------------------------------------------------------
// lgh_lq_wmo_sva.sv
// RVWMO squash decision assertions
// ----------------------------------------------------------------------------

// Assertions sample the reset synchronously in disable iff, which lint would
// otherwise report.
/* verilator lint_off SYNCASYNCNET */
module lgh_lq_wmo_sva
  import lgh_pkg::*;
#(
    parameter  int unsigned ENTRIES = LQ_N,
    localparam int unsigned IDX_W   = $clog2(ENTRIES),
    localparam int unsigned HALVES  = 2
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   lq_wmo_rvwmo_i,
    input logic         [  IDX_W-1:0]             lq_wmo_head_i,
    input logic         [ENTRIES-1:0]             lq_wmo_valid_i,
    input logic         [ENTRIES-1:0]             lq_wmo_commit_i,
    input logic         [ENTRIES-1:0][HALVES-1:0] lq_wmo_armed_i,
    input logic         [ENTRIES-1:0]             lq_wmo_value_i,
    input logic         [ENTRIES-1:0]             lq_wmo_pa_known_i,
    input sq_pos_t      [ENTRIES-1:0]             lq_wmo_sq_older_i,
    input logic         [ENTRIES-1:0][HALVES-1:0] lq_wmo_line_hit_u4_i,
    input logic         [ENTRIES-1:0][HALVES-1:0] lq_wmo_set_hit_u4_i,
    input sq_rd_order_t                           sq_wmo_rd_order_i,
    input logic         [ENTRIES-1:0]             wmo_lq_squash_u4_o
);

  // Distance from the head
  function automatic int age(int entry, logic [IDX_W-1:0] head);
    return (entry >= int'(head)) ? entry - int'(head) : entry + int'(ENTRIES) - int'(head);
  endfunction

  // Program order of an SQ operation against a limit, with the wrap bits
  // deciding whether the index order holds or flips
  function automatic logic op_before(sq_pos_t operation, sq_pos_t limit);
    return (operation.wrap != limit.wrap) ^ (operation.idx < limit.idx);
  endfunction

  // --------------------------------------------------------------------------
  // Rule over every pair of entries
  // --------------------------------------------------------------------------

  logic [ENTRIES-1:0] hit;
  logic [ENTRIES-1:0] live;
  logic [ENTRIES-1:0] order;
  logic [ENTRIES-1:0] prior_live;
  logic [ENTRIES-1:0] prior_unknown;
  logic [ENTRIES-1:0] prior_line;
  logic [ENTRIES-1:0] prior_set;
  logic [ENTRIES-1:0] expect_squash;
  logic [ENTRIES-1:0] tso_mark;
  logic [ENTRIES-1:0] kept;
  logic [ENTRIES-1:0] by_unknown;
  logic [ENTRIES-1:0] by_line;
  logic [ENTRIES-1:0] by_set;
  logic [ENTRIES-1:0] by_order;

  always_comb begin
    for (int load = 0; load < ENTRIES; load++) begin
      logic on_line;
      logic in_set;
      on_line = |(lq_wmo_armed_i[load] & lq_wmo_line_hit_u4_i[load]);
      in_set = |(lq_wmo_armed_i[load] & lq_wmo_set_hit_u4_i[load]);
      hit[load] = on_line || in_set;
      live[load] = lq_wmo_valid_i[load] && !lq_wmo_commit_i[load];
      order[load] = sq_wmo_rd_order_i.valid &&
          op_before(sq_wmo_rd_order_i.sq, lq_wmo_sq_older_i[load]);

      prior_live[load] = 1'b0;
      prior_unknown[load] = 1'b0;
      prior_line[load] = 1'b0;
      prior_set[load] = 1'b0;
      for (int other = 0; other < ENTRIES; other++) begin
        if (age(
                other, lq_wmo_head_i
            ) < age(
                load, lq_wmo_head_i
            ) && lq_wmo_valid_i[other] && !lq_wmo_commit_i[other]) begin
          prior_live[load] = 1'b1;
          if (!lq_wmo_value_i[other]) begin
            if (!lq_wmo_pa_known_i[other]) prior_unknown[load] = 1'b1;
            if (lq_wmo_pa_known_i[other] && on_line && |lq_wmo_line_hit_u4_i[other]) begin
              prior_line[load] = 1'b1;
            end
            if (lq_wmo_pa_known_i[other] && in_set && |lq_wmo_set_hit_u4_i[other]) begin
              prior_set[load] = 1'b1;
            end
          end
        end
      end

      expect_squash[load] = lq_wmo_rvwmo_i && live[load] && hit[load] &&
          (order[load] || prior_unknown[load] || prior_line[load] || prior_set[load]);

      // Rules 1 and 2 with the same ordering operation
      tso_mark[load] = live[load] && hit[load] && (prior_live[load] || order[load]);

      kept[load] = lq_wmo_rvwmo_i && live[load] && hit[load] && !wmo_lq_squash_u4_o[load];
      by_unknown[load] = wmo_lq_squash_u4_o[load] && prior_unknown[load] && !prior_line[load] &&
          !prior_set[load] && !order[load];
      by_line[load] = wmo_lq_squash_u4_o[load] && prior_line[load] && !prior_unknown[load] &&
          !prior_set[load] && !order[load];
      by_set[load] = wmo_lq_squash_u4_o[load] && prior_set[load] && !prior_unknown[load] &&
          !prior_line[load] && !order[load];
      by_order[load] = wmo_lq_squash_u4_o[load] && order[load] && !prior_unknown[load] &&
          !prior_line[load] && !prior_set[load];
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  a_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wmo_lq_squash_u4_o == expect_squash);

  a_subset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wmo_lq_squash_u4_o & ~tso_mark) == '0);

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------

  c_kept :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |kept);

  c_by_unknown :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |by_unknown);

  c_by_line :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |by_line);

  c_by_set :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |by_set);

  c_by_order :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |by_order);

endmodule
/* verilator lint_on SYNCASYNCNET */

bind lgh_lq_wmo lgh_lq_wmo_sva #(
    .ENTRIES(ENTRIES)
) u_lgh_lq_wmo_sva (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .lq_wmo_rvwmo_i      (lq_wmo_rvwmo_i),
    .lq_wmo_head_i       (lq_wmo_head_i),
    .lq_wmo_valid_i      (lq_wmo_valid_i),
    .lq_wmo_commit_i     (lq_wmo_commit_i),
    .lq_wmo_armed_i      (lq_wmo_armed_i),
    .lq_wmo_value_i      (lq_wmo_value_i),
    .lq_wmo_pa_known_i   (lq_wmo_pa_known_i),
    .lq_wmo_sq_older_i   (lq_wmo_sq_older_i),
    .lq_wmo_line_hit_u4_i(lq_wmo_line_hit_u4_i),
    .lq_wmo_set_hit_u4_i (lq_wmo_set_hit_u4_i),
    .sq_wmo_rd_order_i   (sq_wmo_rd_order_i),
    .wmo_lq_squash_u4_o  (wmo_lq_squash_u4_o)
);
