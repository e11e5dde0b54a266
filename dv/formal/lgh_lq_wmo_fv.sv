// ----------------------------------------------------------------------------
// lgh_lq_wmo_fv.sv
// RVWMO squash decision proof harness
// ----------------------------------------------------------------------------

module lgh_lq_wmo_fv
  import lgh_pkg::*;
#(
    parameter  int unsigned LQ_ENTRIES = 8,
    parameter  int unsigned SQ_ENTRIES = 6,
    localparam int unsigned LQ_W       = $clog2(LQ_ENTRIES),
    localparam int unsigned SQ_W       = $clog2(SQ_ENTRIES),
    localparam int unsigned HALVES     = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Load queue
    input logic                                      rvwmo_i,
    input logic         [      LQ_W-1:0]             lq_head_i,
    input logic         [LQ_ENTRIES-1:0]             valid_i,
    input logic         [LQ_ENTRIES-1:0]             commit_i,
    input logic         [LQ_ENTRIES-1:0][HALVES-1:0] armed_i,
    input logic         [LQ_ENTRIES-1:0]             value_i,
    input logic         [LQ_ENTRIES-1:0]             pa_known_i,
    input sq_pos_t      [LQ_ENTRIES-1:0]             sq_older_i,
    input logic         [LQ_ENTRIES-1:0][HALVES-1:0] line_hit_i,
    input logic         [LQ_ENTRIES-1:0][HALVES-1:0] set_hit_i,
    input sq_rd_order_t                              rd_order_i,

    // Store queue
    input logic [SQ_ENTRIES-1:0] sq_valid_i,
    input logic [SQ_ENTRIES-1:0] sq_wrap_i,
    input logic [SQ_ENTRIES-1:0] sq_incomplete_i,
    input logic [SQ_ENTRIES-1:0] sq_reads_i,
    input logic [      SQ_W-1:0] sq_head_i
);

  logic         [LQ_ENTRIES-1:0] squash;
  sq_rd_order_t                  rd_order;
  logic                          reset_seen_q;

  // --------------------------------------------------------------------------
  // Reset in the first cycle only
  // --------------------------------------------------------------------------

  initial reset_seen_q = 1'b0;

  always_ff @(posedge clk_i) reset_seen_q <= 1'b1;

  always_comb begin
    if (!reset_seen_q)
      assume (!rst_ni);
      else assume (rst_ni);
    assume (int'(sq_head_i) < int'(SQ_ENTRIES));
  end

  // --------------------------------------------------------------------------
  // Units
  // --------------------------------------------------------------------------

  lgh_lq_wmo #(
      .ENTRIES(LQ_ENTRIES)
  ) u_lq_wmo (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .lq_wmo_rvwmo_i      (rvwmo_i),
      .lq_wmo_head_i       (lq_head_i),
      .lq_wmo_valid_i      (valid_i),
      .lq_wmo_commit_i     (commit_i),
      .lq_wmo_armed_i      (armed_i),
      .lq_wmo_value_i      (value_i),
      .lq_wmo_pa_known_i   (pa_known_i),
      .lq_wmo_sq_older_i   (sq_older_i),
      .lq_wmo_line_hit_u4_i(line_hit_i),
      .lq_wmo_set_hit_u4_i (set_hit_i),
      .sq_wmo_rd_order_i   (rd_order_i),
      .wmo_lq_squash_u4_o  (squash)
  );

  lgh_sq_rd_order #(
      .ENTRIES(SQ_ENTRIES)
  ) u_sq_rd_order (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .sq_order_valid_i     (sq_valid_i),
      .sq_order_wrap_i      (sq_wrap_i),
      .sq_order_incomplete_i(sq_incomplete_i),
      .sq_order_reads_i     (sq_reads_i),
      .sq_order_head_i      (sq_head_i),
      .order_lq_rd_order_o  (rd_order)
  );

  // --------------------------------------------------------------------------
  // Pairwise rule
  // --------------------------------------------------------------------------

  // Entry a is older than entry b when the index order and the sides of the
  // head disagree an odd number of times
  function automatic logic lq_before(int a, int b);
    return (a < b) ^ (a < int'(lq_head_i)) ^ (b < int'(lq_head_i));
  endfunction

  logic [LQ_ENTRIES-1:0] rule;
  logic [LQ_ENTRIES-1:0] tso_mark;

  always_comb begin
    for (int load = 0; load < LQ_ENTRIES; load++) begin
      logic live;
      logic on_line;
      logic in_set;
      logic order;
      logic blocked;
      logic prior_live;
      live = valid_i[load] && !commit_i[load];
      on_line = |(armed_i[load] & line_hit_i[load]);
      in_set = |(armed_i[load] & set_hit_i[load]);
      order = rd_order_i.valid && sq_older(rd_order_i.sq, sq_older_i[load]);
      blocked = (on_line || in_set) && order;
      prior_live = 1'b0;
      for (int other = 0; other < LQ_ENTRIES; other++) begin
        if (other != load && lq_before(other, load) && valid_i[other] && !commit_i[other]) begin
          prior_live = 1'b1;
          if (!value_i[other] &&
              ((on_line && (!pa_known_i[other] || |line_hit_i[other])) ||
               (in_set && (!pa_known_i[other] || |set_hit_i[other])))) begin
            blocked = 1'b1;
          end
        end
      end
      rule[load] = rvwmo_i && live && blocked;
      tso_mark[load] = live && (on_line || in_set) && (prior_live || order);
    end
  end

  // --------------------------------------------------------------------------
  // Oldest operation of the previous cycle
  // --------------------------------------------------------------------------

  logic         [SQ_ENTRIES-1:0] sq_live_q;
  logic         [SQ_ENTRIES-1:0] sq_wrap_q;
  logic         [      SQ_W-1:0] sq_head_q;
  sq_rd_order_t                  oldest;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_live_q <= '0;
      sq_wrap_q <= '0;
      sq_head_q <= '0;
    end else begin
      sq_live_q <= sq_valid_i & sq_incomplete_i & sq_reads_i;
      sq_wrap_q <= sq_wrap_i;
      sq_head_q <= sq_head_i;
    end
  end

  always_comb begin
    oldest = '0;
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      logic first;
      first = sq_live_q[entry];
      for (int other = 0; other < SQ_ENTRIES; other++) begin
        if (sq_live_q[other] && ((other < entry) ^ (other < int'(sq_head_q)) ^
                                 (entry < int'(sq_head_q)))) begin
          first = 1'b0;
        end
      end
      if (first) oldest = '{valid: 1'b1, sq: '{wrap: sq_wrap_q[entry], idx: SQ_IDX_W'(entry)}};
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  always_comb begin
    if (rst_ni) begin
      p_rule : assert (squash == rule);
      p_subset : assert ((squash & ~tso_mark) == '0);
      p_tso_mode : assert (rvwmo_i || squash == '0);
      p_oldest : assert (rd_order == oldest);
    end
  end

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------

  logic set_only;

  always_comb begin
    set_only = 1'b0;
    for (int load = 0; load < LQ_ENTRIES; load++) begin
      if (squash[load] && !(|(armed_i[load] & line_hit_i[load]))) set_only = 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      c_squash : cover (squash != '0);
      c_squash_unordered : cover (squash != '0 && !rd_order_i.valid);
      c_squash_ordered : cover (squash != '0 && rd_order_i.valid);
      c_squash_set_only : cover (set_only);
      c_wmo_kept : cover (rvwmo_i && (tso_mark & ~squash) != '0);
      c_oldest_found : cover (rd_order.valid);
      c_oldest_wrapped : cover (rd_order.valid && int'(rd_order.sq.idx) < int'(sq_head_q));
    end
  end

endmodule
