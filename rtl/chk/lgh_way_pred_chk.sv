// ----------------------------------------------------------------------------
// lgh_way_pred_chk.sv
// Way predictor assertions
// ----------------------------------------------------------------------------

// Assertions read single fields of wide structs and sample the reset
// synchronously in disable iff, which lint would otherwise report.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module lgh_way_pred_chk
  import lgh_pkg::*;
#(
    parameter int unsigned SET_N = SETS
) (
    input logic                                               clk_i,
    input logic                                               rst_ni,
    input logic        [         LP_N-1:0][$clog2(SET_N)-1:0] lp_wp_set_la_i,
    input set_utags_t  [         LP_N-1:0]                    wp_lp_utags_la_o,
    input wp_fix_t     [         LP_N-1:0]                    lp_wp_fix_lw_i,
    input wp_install_t                                        up_wp_install_u4_i,
    input logic        [        SET_N-1:0][         WAYS-1:0] valid_q,
    input utag_hash_t  [        SET_N-1:0][         WAYS-1:0] hash_q,
    input logic                                               wr_valid,
    input logic        [$clog2(SET_N)-1:0]                    wr_set,
    input way_idx_t                                           wr_way,
    input utag_t                                              wr_utag
);

  localparam int unsigned SET_IDX_W = $clog2(SET_N);

  typedef logic [SET_IDX_W-1:0] chk_set_t;

  // --------------------------------------------------------------------------
  // Reference write
  // --------------------------------------------------------------------------

  logic     install;
  logic     any_fix;
  logic     both_fix;
  logic     fix_0_older;
  logic     fix_0_taken;
  wp_fix_t  older_fix;
  logic     expect_valid;
  chk_set_t expect_set;
  way_idx_t expect_way;
  utag_t    expect_utag;

  // Pipe 0 is taken on an equal position, which a_fix_distinct rules out
  assign install     = up_wp_install_u4_i.valid;
  assign any_fix     = lp_wp_fix_lw_i[0].valid || lp_wp_fix_lw_i[1].valid;
  assign both_fix    = lp_wp_fix_lw_i[0].valid && lp_wp_fix_lw_i[1].valid;
  assign fix_0_older = lq_older(lp_wp_fix_lw_i[0].lq, lp_wp_fix_lw_i[1].lq);
  assign fix_0_taken = lp_wp_fix_lw_i[0].valid && (!lp_wp_fix_lw_i[1].valid || fix_0_older);
  assign older_fix   = fix_0_taken ? lp_wp_fix_lw_i[0] : lp_wp_fix_lw_i[1];

  always_comb begin
    expect_valid = install || any_fix;
    if (install) begin
      expect_set  = chk_set_t'(up_wp_install_u4_i.set);
      expect_way  = up_wp_install_u4_i.way;
      expect_utag = up_wp_install_u4_i.utag;
    end else begin
      expect_set  = chk_set_t'(older_fix.set);
      expect_way  = older_fix.way;
      expect_utag = '{valid: 1'b1, hash: older_fix.hash};
    end
  end

  // --------------------------------------------------------------------------
  // Reference µtags
  // --------------------------------------------------------------------------

  // Updated from the inputs alone, so the read ports are compared with the
  // µtags as they stood before the write of the same cycle
  logic       [SET_N-1:0][WAYS-1:0] model_valid_q;
  utag_hash_t [SET_N-1:0][WAYS-1:0] model_hash_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_valid_q <= '0;
    end else if (expect_valid) begin
      for (int unsigned way = 0; way < WAYS; way++) begin
        if (way_idx_t'(way) == expect_way) begin
          model_valid_q[expect_set][way] <= expect_utag.valid;
        end else if (expect_utag.valid && model_valid_q[expect_set][way] &&
                     model_hash_q[expect_set][way] == expect_utag.hash) begin
          model_valid_q[expect_set][way] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (expect_valid) begin
      model_hash_q[expect_set][expect_way] <= expect_utag.hash;
    end
  end

  // --------------------------------------------------------------------------
  // Derived checks
  // --------------------------------------------------------------------------

  logic [SET_N-1:0] set_duplicate;
  logic [ LP_N-1:0] read_match;
  logic [ LP_N-1:0] read_written_set;
  logic             duplicate_cleared;

  always_comb begin
    for (int unsigned set = 0; set < SET_N; set++) begin
      set_duplicate[set] = 1'b0;
      for (int unsigned first = 0; first < WAYS; first++) begin
        for (int unsigned second = first + 1; second < WAYS; second++) begin
          if (valid_q[set][first] && valid_q[set][second] &&
              hash_q[set][first] == hash_q[set][second]) begin
            set_duplicate[set] = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned pipe = 0; pipe < LP_N; pipe++) begin
      read_match[pipe] = 1'b1;
      read_written_set[pipe] = wr_valid && lp_wp_set_la_i[pipe] == wr_set;
      for (int unsigned way = 0; way < WAYS; way++) begin
        if (wp_lp_utags_la_o[pipe][way].valid != model_valid_q[lp_wp_set_la_i[pipe]][way]) begin
          read_match[pipe] = 1'b0;
        end
        if (model_valid_q[lp_wp_set_la_i[pipe]][way] &&
            wp_lp_utags_la_o[pipe][way].hash != model_hash_q[lp_wp_set_la_i[pipe]][way]) begin
          read_match[pipe] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    duplicate_cleared = 1'b0;
    for (int unsigned way = 0; way < WAYS; way++) begin
      if (wr_valid && wr_utag.valid && way_idx_t'(way) != wr_way && valid_q[wr_set][way] &&
          hash_q[wr_set][way] == wr_utag.hash) begin
        duplicate_cleared = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------

  a_no_equal_utags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) set_duplicate == '0);

  // A read in the cycle of a write to its set sees the µtags before the write
  a_read_matches_model :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_match == '1);

  // --------------------------------------------------------------------------
  // Write select
  // --------------------------------------------------------------------------

  a_write_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid == expect_valid);

  a_write_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   expect_valid |-> wr_set == expect_set && wr_way == expect_way &&
                   wr_utag == expect_utag);

  // Two corrections of one cycle come from two loads in the LQ
  a_fix_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   both_fix |-> lp_wp_fix_lw_i[0].lq.idx != lp_wp_fix_lw_i[1].lq.idx);

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------

  c_wp_fix_dropped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (install && any_fix) || both_fix);

  c_wp_duplicate_cleared :
  cover property (@(posedge clk_i) disable iff (!rst_ni) duplicate_cleared);

  c_wp_fix_both_pipes :
  cover property (@(posedge clk_i) disable iff (!rst_ni) both_fix);

  c_wp_fix_pipe_1_older :
  cover property (@(posedge clk_i) disable iff (!rst_ni) both_fix && !fix_0_taken);

  c_wp_install_and_fix :
  cover property (@(posedge clk_i) disable iff (!rst_ni) install && any_fix);

  c_wp_read_written_set :
  cover property (@(posedge clk_i) disable iff (!rst_ni) read_written_set != '0);

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind lgh_way_pred lgh_way_pred_chk #(.SET_N(SET_N)) u_lgh_way_pred_chk (.*);
