// ----------------------------------------------------------------------------
// lgh_way_pred_fv.sv
// Way predictor µtag uniqueness proof harness
// ----------------------------------------------------------------------------

module lgh_way_pred_fv
  import lgh_pkg::*;
#(
    parameter  int unsigned SET_N     = 4,
    localparam int unsigned SET_IDX_W = $clog2(SET_N)
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic        [LP_N-1:0][SET_IDX_W-1:0] lp_wp_set_la_i,
    input wp_fix_t     [LP_N-1:0]                lp_wp_fix_lw_i,
    input wp_install_t                           up_wp_install_u4_i
);

  set_utags_t [ LP_N-1:0] utags;
  logic       [SET_N-1:0] set_duplicate;
  logic                   duplicate_cleared;
  logic                   set_full;
  logic                   reset_seen_q;

  // --------------------------------------------------------------------------
  // Reset in the first cycle only
  // --------------------------------------------------------------------------

  initial reset_seen_q = 1'b0;

  always_ff @(posedge clk_i) reset_seen_q <= 1'b1;

  always_comb begin
    if (!reset_seen_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // --------------------------------------------------------------------------
  // Unit under proof
  // --------------------------------------------------------------------------

  // Every write input is free, so installs and corrections of any set, way
  // and hash meet in any cycle
  lgh_way_pred #(
      .SET_N(SET_N)
  ) u_wp (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .lp_wp_set_la_i    (lp_wp_set_la_i),
      .wp_lp_utags_la_o  (utags),
      .lp_wp_fix_lw_i    (lp_wp_fix_lw_i),
      .up_wp_install_u4_i(up_wp_install_u4_i)
  );

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  // Only valid ways take part, so the hash flops, which have no reset, may
  // hold anything behind a clear valid bit. The property is then inductive
  // on its own.
  always_comb begin
    for (int set = 0; set < SET_N; set++) begin
      set_duplicate[set] = 1'b0;
      for (int first = 0; first < WAYS; first++) begin
        for (int second = first + 1; second < WAYS; second++) begin
          if (u_wp.valid_q[set][first] && u_wp.valid_q[set][second] &&
              u_wp.hash_q[set][first] == u_wp.hash_q[set][second]) begin
            set_duplicate[set] = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      p_no_equal_utags : assert (set_duplicate == '0);
    end
  end

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------

  always_comb begin
    duplicate_cleared = 1'b0;
    for (int way = 0; way < WAYS; way++) begin
      if (u_wp.wr_valid && u_wp.wr_utag.valid && way_idx_t'(way) != u_wp.wr_way &&
          u_wp.valid_q[u_wp.wr_set][way] &&
          u_wp.hash_q[u_wp.wr_set][way] == u_wp.wr_utag.hash) begin
        duplicate_cleared = 1'b1;
      end
    end
    set_full = u_wp.valid_q[0] == '1;
  end

  always_comb begin
    if (rst_ni) begin
      c_install_written : cover (up_wp_install_u4_i.valid && up_wp_install_u4_i.utag.valid);
      c_install_invalid : cover (up_wp_install_u4_i.valid && !up_wp_install_u4_i.utag.valid);
      c_fix_written : cover (!up_wp_install_u4_i.valid && u_wp.wr_valid);
      c_fix_both_pipes : cover (lp_wp_fix_lw_i[0].valid && lp_wp_fix_lw_i[1].valid);
      c_install_clears_duplicate : cover (duplicate_cleared && up_wp_install_u4_i.valid);
      c_fix_clears_duplicate : cover (duplicate_cleared && !up_wp_install_u4_i.valid);
      c_set_full : cover (set_full);
      c_read_written :
      cover (u_wp.wr_valid && lp_wp_set_la_i[0] == u_wp.wr_set && utags[0][u_wp.wr_way].valid);
    end
  end

endmodule
