// ----------------------------------------------------------------------------
// lgh_way_pred.sv
// Way predictor micro-tags
// ----------------------------------------------------------------------------

module lgh_way_pred
  import lgh_pkg::*;
#(
    parameter int unsigned SET_N = SETS
) (
    input logic clk_i,
    input logic rst_ni,

    // Reads in LA
    input  logic       [LP_N-1:0][$clog2(SET_N)-1:0] lp_wp_set_la_i,
    output set_utags_t [LP_N-1:0]                    wp_lp_utags_la_o,

    // Writes
    input wp_fix_t     [LP_N-1:0] lp_wp_fix_lw_i,
    input wp_install_t            up_wp_install_u4_i
);

  localparam int unsigned SET_IDX_W = $clog2(SET_N);

  typedef logic [SET_IDX_W-1:0] wp_set_t;

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------

  logic       [SET_N-1:0][WAYS-1:0] valid_q;
  utag_hash_t [SET_N-1:0][WAYS-1:0] hash_q;

  // --------------------------------------------------------------------------
  // Read ports
  // --------------------------------------------------------------------------

  always_comb begin
    for (int unsigned pipe = 0; pipe < LP_N; pipe++) begin
      for (int unsigned way = 0; way < WAYS; way++) begin
        wp_lp_utags_la_o[pipe][way] = '{
            valid: valid_q[lp_wp_set_la_i[pipe]][way],
            hash: hash_q[lp_wp_set_la_i[pipe]][way]
        };
      end
    end
  end

  // --------------------------------------------------------------------------
  // Write select
  // --------------------------------------------------------------------------

  logic     fix_1_older;
  logic     fix_from_1;
  // The chosen correction's LQ position has served the age compare
  /* verilator lint_off UNUSEDSIGNAL */
  wp_fix_t  fix;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     wr_valid;
  wp_set_t  wr_set;
  way_idx_t wr_way;
  utag_t    wr_utag;

  // Pipe 1's correction wins only when pipe 0 has none or a younger load
  assign fix_1_older = lq_older(lp_wp_fix_lw_i[1].lq, lp_wp_fix_lw_i[0].lq);
  assign fix_from_1  = lp_wp_fix_lw_i[1].valid && (!lp_wp_fix_lw_i[0].valid || fix_1_older);
  assign fix         = fix_from_1 ? lp_wp_fix_lw_i[1] : lp_wp_fix_lw_i[0];

  always_comb begin
    if (up_wp_install_u4_i.valid) begin
      wr_valid = 1'b1;
      wr_set   = wp_set_t'(up_wp_install_u4_i.set);
      wr_way   = up_wp_install_u4_i.way;
      wr_utag  = up_wp_install_u4_i.utag;
    end else begin
      wr_valid = fix.valid;
      wr_set   = wp_set_t'(fix.set);
      wr_way   = fix.way;
      wr_utag  = '{valid: 1'b1, hash: fix.hash};
    end
  end

  // --------------------------------------------------------------------------
  // Write, clearing the ways of the set that hold the same hash
  // --------------------------------------------------------------------------

  logic [WAYS-1:0] same_hash;

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      same_hash[way] = valid_q[wr_set][way] && (hash_q[wr_set][way] == wr_utag.hash) &&
          wr_utag.valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (wr_valid) begin
      for (int unsigned way = 0; way < WAYS; way++) begin
        if (way_idx_t'(way) == wr_way) begin
          valid_q[wr_set][way] <= wr_utag.valid;
        end else if (same_hash[way]) begin
          valid_q[wr_set][way] <= 1'b0;
        end
      end
    end
  end

  // The hashes are payload behind the valid bits
  always_ff @(posedge clk_i) begin
    if (wr_valid) begin
      hash_q[wr_set][wr_way] <= wr_utag.hash;
    end
  end

endmodule
