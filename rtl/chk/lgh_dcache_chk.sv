// ----------------------------------------------------------------------------
// lgh_dcache_chk.sv
// Cache array and bank arbitration assertions
// ----------------------------------------------------------------------------

// Assertions read single fields of wide structs and sample the reset
// synchronously in disable iff, which lint would otherwise report.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module lgh_dcache_chk
  import lgh_pkg::*;
#(
    parameter bit ECC_EN = 1'b1
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input lp_dc_req_t   [ LP_N-1:0]           lp_dc_req_la_i,
    input logic         [ LP_N-1:0]           dc_lp_gnt_la_o,
    input dc_lp_rd_t    [ LP_N-1:0]           dc_lp_rd_lt_o,
    input up_tag_rd_t                         up_dc_tag_rd_u0_i,
    input dc_up_tag_t                         dc_up_tag_u1_o,
    input up_dc_rd_t                          up_dc_data_rd_u1_i,
    input up_dc_wr_t                          up_dc_wr_u3_i,
    input ecc_inject_t                        regs_dc_inject_i,
    input logic                               dc_regs_inject_used_o,
    input dc_bank_wr_t  [BANKS-1:0]           bank_wr_q,
    input dc_tag_wr_t   [   LP_N:0]           tag_wr_q,
    input dc_tag_mask_t [   LP_N:0]           tag_mask_q,
    input logic         [BANKS-1:0][WAYS-1:0] bank_rd_en,
    input set_idx_t     [BANKS-1:0]           bank_set
);

  up_dc_wr_t            wr_u4_q;

  logic      [LP_N-1:0] up_blocks;
  logic      [LP_N-1:0] write_overlaps;
  logic                 same_bank;
  logic                 tag_write_lp;
  logic                 tag_write_up;
  logic      [WAYS-1:0] valid_way;
  logic      [WAYS-1:0] load_copies_match;
  logic      [WAYS-1:0] update_copy_match;
  logic      [LP_N-1:0] unique_tags;

  typedef logic [ECC_TAG_CHK_W-2:0][TAG_W-1:0] tag_matrix_t;

  function automatic tag_matrix_t build_matrix();
    tag_matrix_t matrix;
    matrix = '0;
    for (int unsigned data_bit = 0; data_bit < TAG_W; data_bit++) begin
      for (int unsigned check_bit = 0; check_bit < ECC_TAG_CHK_W - 1; check_bit++) begin
        matrix[check_bit][data_bit] = ((ecc_position(data_bit) >> check_bit) & 1) != 0;
      end
    end
    return matrix;
  endfunction

  localparam tag_matrix_t TAG_MATRIX = build_matrix();

  typedef logic [TAG_W-1:0][ECC_TAG_CHK_W-2:0] position_table_t;

  function automatic position_table_t build_positions();
    position_table_t positions;
    for (int unsigned data_bit = 0; data_bit < TAG_W; data_bit++) begin
      positions[data_bit] = (ECC_TAG_CHK_W - 1)'(ecc_position(data_bit));
    end
    return positions;
  endfunction

  localparam position_table_t TAG_POSITIONS = build_positions();

  // With ECC, a copy holding an injected error may differ from the others
  function automatic logic tag_clean(tag_t tag, tag_check_t check);
    tag_check_t computed;
    for (int unsigned check_bit = 0; check_bit < ECC_TAG_CHK_W - 1; check_bit++) begin
      computed[check_bit] = ^(tag & TAG_MATRIX[check_bit]);
    end
    computed[ECC_TAG_CHK_W-1] = ^{tag, computed[ECC_TAG_CHK_W-2:0]};
    return !ECC_EN || (computed == check);
  endfunction

  // Decoded tag of a way that some lookup can match within one bit. An
  // uncorrectable codeword is at least two bits from every tag, so it matches
  // none.
  function automatic logic tag_near(tag_t tag, tag_check_t check, output tag_t fixed);
    tag_check_t computed;
    int unsigned position;
    logic parity_fail;
    fixed = tag;
    if (!ECC_EN) return 1'b1;
    for (int unsigned check_bit = 0; check_bit < ECC_TAG_CHK_W - 1; check_bit++) begin
      computed[check_bit] = ^(tag & TAG_MATRIX[check_bit]);
    end
    position = 32'(computed[ECC_TAG_CHK_W-2:0] ^ check[ECC_TAG_CHK_W-2:0]);
    parity_fail = ^{tag, check};
    if (!parity_fail) return position == 0;
    for (int unsigned data_bit = 0; data_bit < TAG_W; data_bit++) begin
      if (32'(TAG_POSITIONS[data_bit]) == position) fixed[data_bit] = !tag[data_bit];
    end
    return position <= TAG_W + ECC_TAG_CHK_W - 1;
  endfunction

  // --------------------------------------------------------------------------
  // Reference U4 write
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_u4_q <= '0;
    end else begin
      wr_u4_q <= up_dc_wr_u3_i;
    end
  end

  // --------------------------------------------------------------------------
  // Bank grant
  // --------------------------------------------------------------------------

  always_comb begin
    for (int pipe = 0; pipe < LP_N; pipe++) begin
      up_blocks[pipe] = up_dc_data_rd_u1_i.valid &&
          up_dc_data_rd_u1_i.banks[lp_dc_req_la_i[pipe].bank] &&
          (up_dc_data_rd_u1_i.set != lp_dc_req_la_i[pipe].set);
      write_overlaps[pipe] = wr_u4_q.valid &&
          (wr_u4_q.set == lp_dc_req_la_i[pipe].set) &&
          (wr_u4_q.tag_we || wr_u4_q.state_we ||
           (|wr_u4_q.data_we[lp_dc_req_la_i[pipe].bank*WORD_BYTES+:WORD_BYTES]));
    end
    same_bank = lp_dc_req_la_i[0].bank == lp_dc_req_la_i[1].bank;
  end

  for (genvar pipe = 0; pipe < LP_N; pipe++) begin : g_pipe
    a_grant_needs_request :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     dc_lp_gnt_la_o[pipe] |-> lp_dc_req_la_i[pipe].valid);

    a_update_pipe_first :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     up_blocks[pipe] |-> !dc_lp_gnt_la_o[pipe]);

    a_free_bank_granted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     lp_dc_req_la_i[pipe].valid && !up_blocks[pipe] &&
                     !(lp_dc_req_la_i[1-pipe].valid && same_bank &&
                       lp_dc_req_la_i[0].set != lp_dc_req_la_i[1].set) |->
                     dc_lp_gnt_la_o[pipe]);

    a_collide_in_la :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     lp_dc_req_la_i[pipe].valid && write_overlaps[pipe] |=>
                     dc_lp_rd_lt_o[pipe].collide);
  end

  // Bank reads
  for (genvar pipe = 0; pipe < LP_N; pipe++) begin : g_pipe_read
    a_granted_bank_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     dc_lp_gnt_la_o[pipe] |->
                     (&bank_rd_en[lp_dc_req_la_i[pipe].bank]) &&
                     (bank_set[lp_dc_req_la_i[pipe].bank] == lp_dc_req_la_i[pipe].set));
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_read
    logic            update_reads;
    logic [LP_N-1:0] load_asks;

    always_comb begin
      update_reads = up_dc_data_rd_u1_i.valid && up_dc_data_rd_u1_i.banks[bank];
      for (int pipe = 0; pipe < LP_N; pipe++) begin
        load_asks[pipe] = lp_dc_req_la_i[pipe].valid &&
            (lp_dc_req_la_i[pipe].bank == bank_idx_t'(bank));
      end
    end

    a_update_bank_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     update_reads |->
                     (&bank_rd_en[bank]) && (bank_set[bank] == up_dc_data_rd_u1_i.set));

    a_bank_read_asked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (|bank_rd_en[bank]) |-> update_reads || (|load_asks));
  end

  a_shared_read_same_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   &dc_lp_gnt_la_o && same_bank |->
                   lp_dc_req_la_i[0].set == lp_dc_req_la_i[1].set);

  a_older_load_wins :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lp_dc_req_la_i[0].valid && lp_dc_req_la_i[1].valid && same_bank &&
                   lp_dc_req_la_i[0].set != lp_dc_req_la_i[1].set && !(|up_blocks) |->
                   dc_lp_gnt_la_o[lq_older(
      lp_dc_req_la_i[1].lq, lp_dc_req_la_i[0].lq
  )]);

  // --------------------------------------------------------------------------
  // Tag copies agree
  // --------------------------------------------------------------------------

  assign tag_write_lp = wr_u4_q.valid && wr_u4_q.tag_we && (wr_u4_q.set == lp_dc_req_la_i[0].set);
  assign tag_write_up = wr_u4_q.valid && wr_u4_q.tag_we && (wr_u4_q.set == up_dc_tag_rd_u0_i.set);

  // Only valid ways are compared, because never-written rows differ per copy
  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      valid_way[way] = (coh_state_e'(dc_lp_rd_lt_o[0].state[way]) != COH_I) &&
          tag_clean(dc_lp_rd_lt_o[0].tag[way], dc_lp_rd_lt_o[0].tag_check[way]) &&
          tag_clean(dc_lp_rd_lt_o[1].tag[way], dc_lp_rd_lt_o[1].tag_check[way]) &&
          tag_clean(dc_up_tag_u1_o.tag[way], dc_up_tag_u1_o.check[way]);
      load_copies_match[way] = !valid_way[way] ||
          (dc_lp_rd_lt_o[0].tag[way] == dc_lp_rd_lt_o[1].tag[way]);
      update_copy_match[way] = !valid_way[way] ||
          (dc_lp_rd_lt_o[0].tag[way] == dc_up_tag_u1_o.tag[way]);
    end
  end

  a_load_copies_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lp_dc_req_la_i[0].valid && lp_dc_req_la_i[1].valid &&
                   lp_dc_req_la_i[0].set == lp_dc_req_la_i[1].set && !tag_write_lp |=>
                   &load_copies_match);

  a_update_copy_agrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lp_dc_req_la_i[0].valid && up_dc_tag_rd_u0_i.valid &&
                   lp_dc_req_la_i[0].set == up_dc_tag_rd_u0_i.set && !tag_write_up |=>
                   &update_copy_match);

  // A line is held in at most one way of its set
  always_comb begin
    for (int pipe = 0; pipe < LP_N; pipe++) begin
      unique_tags[pipe] = 1'b1;
      for (int first = 0; first < WAYS; first++) begin
        for (int second = first + 1; second < WAYS; second++) begin
          if (coh_state_e'(dc_lp_rd_lt_o[pipe].state[first]) != COH_I &&
              coh_state_e'(dc_lp_rd_lt_o[pipe].state[second]) != COH_I &&
              tag_clean(
                  dc_lp_rd_lt_o[pipe].tag[first], dc_lp_rd_lt_o[pipe].tag_check[first]
              ) && tag_clean(
                  dc_lp_rd_lt_o[pipe].tag[second], dc_lp_rd_lt_o[pipe].tag_check[second]
              ) && dc_lp_rd_lt_o[pipe].tag[first] == dc_lp_rd_lt_o[pipe].tag[second]) begin
            unique_tags[pipe] = 1'b0;
          end
        end
      end
    end
  end

  // No two valid ways that one lookup could both match
  logic [LP_N-1:0]           unique_near;
  logic [LP_N-1:0][WAYS-1:0] way_near;
  tag_t [LP_N-1:0][WAYS-1:0] near_tag;

  always_comb begin
    for (int pipe = 0; pipe < LP_N; pipe++) begin
      for (int way = 0; way < WAYS; way++) begin
        way_near[pipe][way] = tag_near(dc_lp_rd_lt_o[pipe].tag[way],
                                       dc_lp_rd_lt_o[pipe].tag_check[way], near_tag[pipe][way]) &&
            (coh_state_e'(dc_lp_rd_lt_o[pipe].state[way]) != COH_I);
      end
      unique_near[pipe] = 1'b1;
      for (int first = 0; first < WAYS; first++) begin
        for (int second = first + 1; second < WAYS; second++) begin
          if (way_near[pipe][first] && way_near[pipe][second] &&
              near_tag[pipe][first] == near_tag[pipe][second]) begin
            unique_near[pipe] = 1'b0;
          end
        end
      end
    end
  end

  for (genvar pipe = 0; pipe < LP_N; pipe++) begin : g_unique
    a_one_way_per_line :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
        lp_dc_req_la_i[pipe].valid
    ) && !dc_lp_rd_lt_o[pipe].collide |-> unique_tags[pipe]);

    a_one_near_way :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
        lp_dc_req_la_i[pipe].valid
    ) && !dc_lp_rd_lt_o[pipe].collide |-> unique_near[pipe]);
  end

  // --------------------------------------------------------------------------
  // Write copies
  // --------------------------------------------------------------------------

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_wr
    logic written;

    assign written = wr_u4_q.valid && (|wr_u4_q.data_we[bank*WORD_BYTES+:WORD_BYTES]);

    a_bank_enables :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     bank_wr_q[bank].way_we == (written ? WAYS'(1) << wr_u4_q.way : '0));

    a_bank_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     written |-> bank_wr_q[bank].set == wr_u4_q.set &&
                     bank_wr_q[bank].byte_we[wr_u4_q.way] ==
                         wr_u4_q.data_we[bank*WORD_BYTES+:WORD_BYTES]);

    a_bank_data :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     written && !dc_regs_inject_used_o |->
                     bank_wr_q[bank].data == wr_u4_q.data[bank*XLEN+:XLEN]);
  end

  for (genvar copy = 0; copy <= LP_N; copy++) begin : g_tag_wr
    a_tag_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     tag_wr_q[copy].we == (wr_u4_q.valid && wr_u4_q.tag_we) &&
                     (!tag_wr_q[copy].we || tag_wr_q[copy].set == wr_u4_q.set) &&
                     tag_mask_q[copy] == {DC_TAG_MASK_GROUPS{
                       tag_wr_q[copy].we ? WAYS'(1) << wr_u4_q.way : WAYS'(0)
                     }});

    a_tag_data :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     tag_wr_q[copy].we && !dc_regs_inject_used_o |->
                     tag_wr_q[copy].tag == wr_u4_q.tag &&
                     tag_clean(
        tag_wr_q[copy].tag, tag_wr_q[copy].check
    ));
  end

  // An armed injection is taken by one write only
  a_inject_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dc_regs_inject_used_o |=> !dc_regs_inject_used_o);

  a_inject_on_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dc_regs_inject_used_o |-> $past(
      regs_dc_inject_i.arm
  ) && wr_u4_q.valid && (wr_u4_q.tag_we || (|wr_u4_q.data_we)));

  c_shared_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) &dc_lp_gnt_la_o && same_bank);

  c_update_blocks_load :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |(up_blocks & {
                  lp_dc_req_la_i[1].valid, lp_dc_req_la_i[0].valid}));

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind lgh_dcache lgh_dcache_chk #(.ECC_EN(ECC_EN)) u_lgh_dcache_chk (.*);
