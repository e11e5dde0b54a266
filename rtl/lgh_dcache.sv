// ----------------------------------------------------------------------------
// lgh_dcache.sv
// L1 data, tag, state and pseudo-LRU arrays
// ----------------------------------------------------------------------------

module lgh_dcache
  import lgh_pkg::*;
#(
    parameter bit ECC_EN = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Load pipes
    input  lp_dc_req_t  [LP_N-1:0] lp_dc_req_la_i,
    output logic        [LP_N-1:0] dc_lp_gnt_la_o,
    output dc_lp_rd_t   [LP_N-1:0] dc_lp_rd_lt_o,
    input  plru_touch_t [LP_N-1:0] lp_dc_touch_lm_i,

    // Update pipe
    input  up_tag_rd_t  up_dc_tag_rd_u0_i,
    output dc_up_tag_t  dc_up_tag_u1_o,
    input  up_dc_rd_t   up_dc_data_rd_u1_i,
    input  way_idx_t    up_dc_data_way_u2_i,
    output line_data_t  dc_up_data_u2_o,
    output line_check_t dc_up_check_u2_o,
    input  up_dc_wr_t   up_dc_wr_u3_i,
    input  plru_touch_t up_dc_touch_u4_i,

    // Error injection
    input  ecc_inject_t regs_dc_inject_i,
    output logic        dc_regs_inject_used_o
);

  // verilog_format: off
  localparam int unsigned TAG_COPIES = LP_N + 1;
  localparam int unsigned UP_COPY    = LP_N;
  localparam int unsigned TAG_CHK_W  = ECC_EN ? ECC_TAG_CHK_W : 0;
  localparam int unsigned TAG_ENTRY_W = TAG_W + TAG_CHK_W;
  localparam int unsigned TAG_ROW_W  = WAYS * TAG_ENTRY_W;
  localparam int unsigned CHECK_ROW_W = WAYS * ECC_DATA_CHK_W;
  // verilog_format: on

  typedef logic [TAG_ROW_W-1:0] tag_row_t;
  typedef logic [TAG_ENTRY_W-1:0] tag_entry_t;
  typedef logic [PLRU_W-1:0] plru_t;

  // Bank arbitration
  logic            [     BANKS-1:0]                      up_claim;
  logic            [      LP_N-1:0]                      lp_eligible;
  logic            [      LP_N-1:0]                      lp_gnt;
  logic                                                  lp_conflict;
  logic                                                  lp1_older;
  logic            [      LP_N-1:0][BANKS-1:0]           lp_on_bank;
  logic            [     BANKS-1:0]                      lp0_reads;
  set_idx_t        [     BANKS-1:0]                      bank_set;
  logic            [     BANKS-1:0][ WAYS-1:0]           bank_rd_en;
  logic            [     BANKS-1:0][ WAYS-1:0][XLEN-1:0] bank_rd_data;
  way_data_check_t [     BANKS-1:0]                      bank_rd_check;

  // Tag copies
  logic            [TAG_COPIES-1:0]                      tag_rd_en;
  set_idx_t        [TAG_COPIES-1:0]                      tag_rd_set;
  tag_row_t        [TAG_COPIES-1:0]                      tag_rd_row;

  // Write copies
  dc_bank_wr_t     [     BANKS-1:0]                      bank_wr_d;
  dc_bank_wr_t     [     BANKS-1:0]                      bank_wr_q;
  dc_tag_wr_t      [TAG_COPIES-1:0]                      tag_wr_d;
  dc_tag_wr_t      [TAG_COPIES-1:0]                      tag_wr_q;
  logic            [      WAYS-1:0]                      tag_way_we;
  dc_tag_mask_t    [TAG_COPIES-1:0]                      tag_mask_q;
  dc_state_wr_t    [      WAYS-1:0]                      state_wr_d;
  dc_state_wr_t    [      WAYS-1:0]                      state_wr_q;
  dc_wr_row_t                                            wr_row_d;
  dc_wr_row_t      [      LP_N-1:0]                      wr_row_q;

  // Check bits and injection
  logic            [     BANKS-1:0]                      bank_written;
  logic                                                  tag_written;
  tag_check_t                                            wr_tag_check;
  logic                                                  inject_arm;
  logic            [     BANKS-1:0]                      inject_bank;
  logic                                                  inject_data;
  logic            [TAG_COPIES-1:0]                      inject_tag;
  logic                                                  inject_used_q;
  xlen_t                                                 data_flip;
  tag_t                                                  tag_flip;

  // Read registers
  set_idx_t        [      LP_N-1:0]                      lp_set_q;
  bank_idx_t       [      LP_N-1:0]                      lp_bank_q;
  logic            [      LP_N-1:0]                      lp_collide_q;
  set_idx_t                                              up_tag_set_q;

  // State and pseudo-LRU flops
  coh_state_e      [      SETS-1:0][ WAYS-1:0]           state_q;
  logic            [      SETS-1:0][ WAYS-1:0]           poison_q;
  plru_t           [      SETS-1:0]                      plru_q;
  plru_t           [      SETS-1:0]                      plru_d;
  logic            [      SETS-1:0]                      plru_en;

  // --------------------------------------------------------------------------
  // Write overlap
  // --------------------------------------------------------------------------

  function automatic logic write_hits(dc_wr_row_t row, set_idx_t set, bank_idx_t bank);
    return row.banks[bank] && (row.set == set);
  endfunction

  // --------------------------------------------------------------------------
  // Bank arbitration
  // --------------------------------------------------------------------------

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      up_claim[bank] = up_dc_data_rd_u1_i.valid && up_dc_data_rd_u1_i.banks[bank];
    end

    // An update-pipe read owns its banks, and a load shares one only on the same set
    for (int pipe = 0; pipe < LP_N; pipe++) begin
      lp_eligible[pipe] = lp_dc_req_la_i[pipe].valid &&
          !(up_claim[lp_dc_req_la_i[pipe].bank] &&
            (up_dc_data_rd_u1_i.set != lp_dc_req_la_i[pipe].set));
    end

    lp_conflict = (lp_dc_req_la_i[0].bank == lp_dc_req_la_i[1].bank) &&
        (lp_dc_req_la_i[0].set != lp_dc_req_la_i[1].set);
    lp1_older = lq_older(lp_dc_req_la_i[1].lq, lp_dc_req_la_i[0].lq);

    lp_gnt[0] = lp_eligible[0] && !(lp_conflict && lp_eligible[1] && lp1_older);
    lp_gnt[1] = lp_eligible[1] && !(lp_conflict && lp_eligible[0] && !lp1_older);
  end

  assign dc_lp_gnt_la_o = lp_gnt;

  // The address and read enable of a bank follow the requests rather than the
  // grants, so that the set compares of the arbitration stay off the path from
  // the issue port to the macros. The RAM inputs do not change, because a
  // denied load's bank is read for the update pipe or for the older load.
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int pipe = 0; pipe < LP_N; pipe++) begin
        lp_on_bank[pipe][bank] = lp_dc_req_la_i[pipe].valid &&
            (lp_dc_req_la_i[pipe].bank == bank_idx_t'(bank));
      end
      lp0_reads[bank] = lp_on_bank[0][bank] && !(lp_on_bank[1][bank] && lp1_older);

      if (up_claim[bank]) begin
        bank_set[bank] = up_dc_data_rd_u1_i.set;
      end else if (lp0_reads[bank]) begin
        bank_set[bank] = lp_dc_req_la_i[0].set;
      end else begin
        bank_set[bank] = lp_dc_req_la_i[1].set;
      end

      // An update-pipe read enables every way of its banks, because its way
      // is settled only at the end of U1 and is used to select in U2
      for (int way = 0; way < WAYS; way++) begin
        bank_rd_en[bank][way] = up_claim[bank] || lp_on_bank[0][bank] || lp_on_bank[1][bank];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Write encode and injection in U3
  // --------------------------------------------------------------------------

  // The armed flips go to the lowest word of the first data write, or to one
  // tag copy of the first tag write, after encoding.
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_written[bank] = up_dc_wr_u3_i.valid &&
          (|up_dc_wr_u3_i.data_we[bank*WORD_BYTES+:WORD_BYTES]);
    end
    tag_written = up_dc_wr_u3_i.valid && up_dc_wr_u3_i.tag_we;

    // The register clears the armed flag only at the end of the U4 cycle that
    // reports the injection, so the flag is ignored in that cycle.
    inject_arm  = ECC_EN && regs_dc_inject_i.arm && !inject_used_q;

    inject_data = inject_arm && (regs_dc_inject_i.array == ECC_ARR_DATA) && (|bank_written);
    inject_bank = '0;
    for (int bank = BANKS - 1; bank >= 0; bank--) begin
      if (bank_written[bank]) begin
        inject_bank = '0;
        inject_bank[bank] = inject_data;
      end
    end

    inject_tag = '0;
    if (inject_arm && tag_written) begin
      case (regs_dc_inject_i.array)
        ECC_ARR_TAG_UP:  inject_tag[UP_COPY] = 1'b1;
        ECC_ARR_TAG_LP0: inject_tag[0] = 1'b1;
        ECC_ARR_TAG_LP1: inject_tag[1] = 1'b1;
        default:         inject_tag = '0;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_used_q <= 1'b0;
    end else begin
      inject_used_q <= inject_data || (|inject_tag);
    end
  end

  assign dc_regs_inject_used_o = inject_used_q;

  // With both masks zero, bit 0 of the data or tag is flipped
  always_comb begin
    data_flip = regs_dc_inject_i.flip;
    if ((regs_dc_inject_i.flip == '0) && (regs_dc_inject_i.check_flip == '0)) begin
      data_flip = xlen_t'(1);
    end
    tag_flip = regs_dc_inject_i.flip[TAG_W-1:0];
    if ((tag_flip == '0) && (regs_dc_inject_i.check_flip[ECC_TAG_CHK_W-1:0] == '0)) begin
      tag_flip = tag_t'(1);
    end
  end

  // Data words
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_encode
    xlen_t       word;
    word_check_t word_check;

    assign word = up_dc_wr_u3_i.data[bank*XLEN+:XLEN];

    if (ECC_EN) begin : g_ecc
      lgh_ecc_enc #(
          .DATA_W(XLEN)
      ) u_enc (
          .data_i (word),
          .check_o(word_check)
      );
    end else begin : g_plain
      assign word_check = '0;
    end

    always_comb begin
      for (int way = 0; way < WAYS; way++) begin
        bank_wr_d[bank].way_we[way]  = bank_written[bank] && (up_dc_wr_u3_i.way == way_idx_t'(way));
        bank_wr_d[bank].byte_we[way] = up_dc_wr_u3_i.data_we[bank*WORD_BYTES+:WORD_BYTES];
      end
      bank_wr_d[bank].set   = up_dc_wr_u3_i.set;
      bank_wr_d[bank].data  = word ^ (inject_bank[bank] ? data_flip : '0);
      bank_wr_d[bank].check = word_check ^ (inject_bank[bank] ? regs_dc_inject_i.check_flip : '0);
    end
  end

  // Tags
  if (ECC_EN) begin : g_tag_encode
    lgh_ecc_enc #(
        .DATA_W(TAG_W)
    ) u_enc (
        .data_i (up_dc_wr_u3_i.tag),
        .check_o(wr_tag_check)
    );
  end else begin : g_tag_plain
    assign wr_tag_check = '0;
  end

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      tag_way_we[way] = tag_written && (up_dc_wr_u3_i.way == way_idx_t'(way));
    end

    for (int copy = 0; copy < TAG_COPIES; copy++) begin
      tag_wr_d[copy].we = tag_written;
      tag_wr_d[copy].set = up_dc_wr_u3_i.set;
      tag_wr_d[copy].tag = up_dc_wr_u3_i.tag ^ (inject_tag[copy] ? tag_flip : '0);
      tag_wr_d[copy].check = wr_tag_check ^
          (inject_tag[copy] ? regs_dc_inject_i.check_flip[ECC_TAG_CHK_W-1:0] : '0);
    end
  end

  // State, poison and rows written
  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      state_wr_d[way].state_we = (up_dc_wr_u3_i.valid && up_dc_wr_u3_i.state_we &&
          (up_dc_wr_u3_i.way == way_idx_t'(way))) || up_dc_wr_u3_i.lost[way];
      state_wr_d[way].poison_we = up_dc_wr_u3_i.valid && up_dc_wr_u3_i.poison_we &&
          (up_dc_wr_u3_i.way == way_idx_t'(way));
      state_wr_d[way].set = up_dc_wr_u3_i.set;
      state_wr_d[way].state = up_dc_wr_u3_i.lost[way] ? COH_I : up_dc_wr_u3_i.state;
      state_wr_d[way].poison = up_dc_wr_u3_i.poison;
    end

    for (int bank = 0; bank < BANKS; bank++) begin
      wr_row_d.banks[bank] = (up_dc_wr_u3_i.valid && (up_dc_wr_u3_i.tag_we ||
          up_dc_wr_u3_i.state_we || (|up_dc_wr_u3_i.data_we[bank*WORD_BYTES+:WORD_BYTES]))) ||
          (|up_dc_wr_u3_i.lost);
    end
    wr_row_d.set = up_dc_wr_u3_i.set;
  end

  // --------------------------------------------------------------------------
  // Write registers for U4
  // --------------------------------------------------------------------------

  // Each bank, tag copy, way of the state and load pipe has its own copy of
  // the write, so no flop drives the pins of more than one group. The keep
  // attribute stops synthesis from merging the copies again.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_wr
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_wr_q[bank] <= '0;
      end else begin
        bank_wr_q[bank].way_we <= bank_wr_d[bank].way_we;
        if (bank_written[bank]) begin
          bank_wr_q[bank].byte_we <= bank_wr_d[bank].byte_we;
          bank_wr_q[bank].set     <= bank_wr_d[bank].set;
          bank_wr_q[bank].data    <= bank_wr_d[bank].data;
          bank_wr_q[bank].check   <= bank_wr_d[bank].check;
        end
      end
    end
  end

  for (genvar copy = 0; copy < TAG_COPIES; copy++) begin : g_tag_wr
    for (genvar group = 0; group < DC_TAG_MASK_GROUPS; group++) begin : g_group
      (* keep *)
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          tag_mask_q[copy][group] <= '0;
        end else begin
          tag_mask_q[copy][group] <= tag_way_we;
        end
      end
    end

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tag_wr_q[copy] <= '0;
      end else begin
        tag_wr_q[copy].we <= tag_wr_d[copy].we;
        if (tag_written) begin
          tag_wr_q[copy].set   <= tag_wr_d[copy].set;
          tag_wr_q[copy].tag   <= tag_wr_d[copy].tag;
          tag_wr_q[copy].check <= tag_wr_d[copy].check;
        end
      end
    end
  end

  for (genvar way = 0; way < WAYS; way++) begin : g_state_wr
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_wr_q[way] <= '0;
      end else begin
        state_wr_q[way].state_we  <= state_wr_d[way].state_we;
        state_wr_q[way].poison_we <= state_wr_d[way].poison_we;
        if (state_wr_d[way].state_we || state_wr_d[way].poison_we) begin
          state_wr_q[way].set    <= state_wr_d[way].set;
          state_wr_q[way].state  <= state_wr_d[way].state;
          state_wr_q[way].poison <= state_wr_d[way].poison;
        end
      end
    end
  end

  for (genvar pipe = 0; pipe < LP_N; pipe++) begin : g_row_wr
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_row_q[pipe] <= '0;
      end else begin
        wr_row_q[pipe] <= wr_row_d;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Data banks
  // --------------------------------------------------------------------------

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    for (genvar way = 0; way < WAYS; way++) begin : g_way
      logic [XLEN-1:0] wr_mask;

      always_comb begin
        for (int byte_idx = 0; byte_idx < WORD_BYTES; byte_idx++) begin
          wr_mask[byte_idx*8+:8] = {8{bank_wr_q[bank].byte_we[way][byte_idx]}};
        end
      end

      lgh_ram_1r1w #(
          .DEPTH(SETS),
          .WIDTH(XLEN)
      ) u_data (
          .clk_i    (clk_i),
          .rd_en_i  (bank_rd_en[bank][way]),
          .rd_addr_i(bank_set[bank]),
          .rd_data_o(bank_rd_data[bank][way]),
          .wr_en_i  (bank_wr_q[bank].way_we[way]),
          .wr_addr_i(bank_wr_q[bank].set),
          .wr_mask_i(wr_mask),
          .wr_data_i(bank_wr_q[bank].data)
      );
    end

    if (ECC_EN) begin : g_check
      logic [CHECK_ROW_W-1:0] check_wr_mask;

      always_comb begin
        for (int way = 0; way < WAYS; way++) begin
          check_wr_mask[way*ECC_DATA_CHK_W+:ECC_DATA_CHK_W] = {
            ECC_DATA_CHK_W{bank_wr_q[bank].way_we[way]}
          };
        end
      end

      lgh_ram_1r1w #(
          .DEPTH(SETS),
          .WIDTH(CHECK_ROW_W)
      ) u_check (
          .clk_i    (clk_i),
          .rd_en_i  (|bank_rd_en[bank]),
          .rd_addr_i(bank_set[bank]),
          .rd_data_o(bank_rd_check[bank]),
          .wr_en_i  (|bank_wr_q[bank].way_we),
          .wr_addr_i(bank_wr_q[bank].set),
          .wr_mask_i(check_wr_mask),
          .wr_data_i({WAYS{bank_wr_q[bank].check}})
      );
    end else begin : g_no_check
      assign bank_rd_check[bank] = '0;

      // Without ECC the check bits have no RAM to go to
      /* verilator lint_off UNUSEDSIGNAL */
      logic unused_check;
      assign unused_check = ^bank_wr_q[bank].check;
      /* verilator lint_on UNUSEDSIGNAL */
    end
  end

  // --------------------------------------------------------------------------
  // Tag copies
  // --------------------------------------------------------------------------

  always_comb begin
    for (int pipe = 0; pipe < LP_N; pipe++) begin
      tag_rd_en[pipe]  = lp_dc_req_la_i[pipe].valid;
      tag_rd_set[pipe] = lp_dc_req_la_i[pipe].set;
    end
    tag_rd_en[UP_COPY]  = up_dc_tag_rd_u0_i.valid;
    tag_rd_set[UP_COPY] = up_dc_tag_rd_u0_i.set;
  end

  for (genvar copy = 0; copy < TAG_COPIES; copy++) begin : g_tag
    tag_row_t   wr_mask;
    tag_entry_t wr_entry;

    // Each mask group covers an equal share of the entry bits
    always_comb begin
      for (int way = 0; way < WAYS; way++) begin
        for (int entry_bit = 0; entry_bit < TAG_ENTRY_W; entry_bit++) begin
          wr_mask[way*TAG_ENTRY_W+entry_bit] =
              tag_mask_q[copy][entry_bit*DC_TAG_MASK_GROUPS/TAG_ENTRY_W][way];
        end
      end
    end

    if (ECC_EN) begin : g_ecc
      assign wr_entry = tag_entry_t'({tag_wr_q[copy].tag, tag_wr_q[copy].check});
    end else begin : g_plain
      assign wr_entry = tag_entry_t'(tag_wr_q[copy].tag);

      // Without ECC the check bits have no RAM to go to
      /* verilator lint_off UNUSEDSIGNAL */
      logic unused_check;
      assign unused_check = ^tag_wr_q[copy].check;
      /* verilator lint_on UNUSEDSIGNAL */
    end

    lgh_ram_1r1w #(
        .DEPTH(SETS),
        .WIDTH(TAG_ROW_W)
    ) u_tag (
        .clk_i    (clk_i),
        .rd_en_i  (tag_rd_en[copy]),
        .rd_addr_i(tag_rd_set[copy]),
        .rd_data_o(tag_rd_row[copy]),
        .wr_en_i  (tag_wr_q[copy].we),
        .wr_addr_i(tag_wr_q[copy].set),
        .wr_mask_i(wr_mask),
        .wr_data_i({WAYS{wr_entry}})
    );
  end

  // --------------------------------------------------------------------------
  // Read registers
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lp_set_q     <= '0;
      lp_bank_q    <= '0;
      lp_collide_q <= '0;
    end else begin
      for (int pipe = 0; pipe < LP_N; pipe++) begin
        if (lp_dc_req_la_i[pipe].valid) begin
          lp_set_q[pipe] <= lp_dc_req_la_i[pipe].set;
          lp_bank_q[pipe] <= lp_dc_req_la_i[pipe].bank;
          lp_collide_q[pipe] <= write_hits(
              wr_row_q[pipe], lp_dc_req_la_i[pipe].set, lp_dc_req_la_i[pipe].bank
          );
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_tag_set_q <= '0;
    end else if (up_dc_tag_rd_u0_i.valid) begin
      up_tag_set_q <= up_dc_tag_rd_u0_i.set;
    end
  end

  // --------------------------------------------------------------------------
  // Load read data
  // --------------------------------------------------------------------------

  // A write in the LA cycle corrupts the RAM read. One in the LT cycle is
  // flagged as well, so every load that overlaps a U4 write on its set replays.
  always_comb begin
    for (int pipe = 0; pipe < LP_N; pipe++) begin
      for (int way = 0; way < WAYS; way++) begin
        dc_lp_rd_lt_o[pipe].tag[way] = tag_rd_row[pipe][way*TAG_ENTRY_W+TAG_CHK_W+:TAG_W];
        dc_lp_rd_lt_o[pipe].state[way] = state_q[lp_set_q[pipe]][way];
        dc_lp_rd_lt_o[pipe].data[way] = bank_rd_data[lp_bank_q[pipe]][way];
        dc_lp_rd_lt_o[pipe].tag_check[way] = '0;
        if (ECC_EN) begin
          dc_lp_rd_lt_o[pipe].tag_check[way] =
              tag_check_t'(tag_rd_row[pipe][way*TAG_ENTRY_W+:TAG_ENTRY_W]);
        end
        dc_lp_rd_lt_o[pipe].data_check[way] = bank_rd_check[lp_bank_q[pipe]][way];
        dc_lp_rd_lt_o[pipe].poison[way] = poison_q[lp_set_q[pipe]][way];
      end
      dc_lp_rd_lt_o[pipe].collide = lp_collide_q[pipe] ||
          write_hits(wr_row_q[pipe], lp_set_q[pipe], lp_bank_q[pipe]);
    end
  end

  // --------------------------------------------------------------------------
  // Update-pipe read data
  // --------------------------------------------------------------------------

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      dc_up_tag_u1_o.tag[way]   = tag_rd_row[UP_COPY][way*TAG_ENTRY_W+TAG_CHK_W+:TAG_W];
      dc_up_tag_u1_o.state[way] = state_q[up_tag_set_q][way];
      dc_up_tag_u1_o.check[way] = '0;
      if (ECC_EN) begin
        dc_up_tag_u1_o.check[way] = tag_check_t'(tag_rd_row[UP_COPY][way*TAG_ENTRY_W+:TAG_ENTRY_W]);
      end
      dc_up_tag_u1_o.poison[way] = poison_q[up_tag_set_q][way];
    end
    dc_up_tag_u1_o.plru = plru_q[up_tag_set_q];

    for (int bank = 0; bank < BANKS; bank++) begin
      dc_up_data_u2_o[bank*XLEN+:XLEN] = bank_rd_data[bank][up_dc_data_way_u2_i];
      dc_up_check_u2_o[bank] = bank_rd_check[bank][up_dc_data_way_u2_i];
    end
  end

  // --------------------------------------------------------------------------
  // Coherence state
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {(SETS * WAYS) {COH_I}};
    end else begin
      for (int way = 0; way < WAYS; way++) begin
        if (state_wr_q[way].state_we) begin
          state_q[state_wr_q[way].set][way] <= state_wr_q[way].state;
        end
      end
    end
  end

  // Poison, kept in both builds
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poison_q <= '0;
    end else begin
      for (int way = 0; way < WAYS; way++) begin
        if (state_wr_q[way].poison_we) begin
          poison_q[state_wr_q[way].set][way] <= state_wr_q[way].poison;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Pseudo-LRU
  // --------------------------------------------------------------------------

  // Each node points to the half that holds the next victim
  function automatic plru_t plru_touch(plru_t tree, way_idx_t way);
    plru_t next;
    next                     = tree;
    next[0]                  = ~way[2];
    next[1+way[2]]           = ~way[1];
    next[3+{1'b0, way[2:1]}] = ~way[0];
    return next;
  endfunction

  // Touches on one set apply in the order update pipe, LP0, LP1
  always_comb begin
    for (int set = 0; set < SETS; set++) begin
      plru_d[set]  = plru_q[set];
      plru_en[set] = 1'b0;
      if (up_dc_touch_u4_i.valid && (up_dc_touch_u4_i.set == set_idx_t'(set))) begin
        plru_d[set]  = plru_touch(plru_d[set], up_dc_touch_u4_i.way);
        plru_en[set] = 1'b1;
      end
      for (int pipe = 0; pipe < LP_N; pipe++) begin
        if (lp_dc_touch_lm_i[pipe].valid && (lp_dc_touch_lm_i[pipe].set == set_idx_t'(set))) begin
          plru_d[set]  = plru_touch(plru_d[set], lp_dc_touch_lm_i[pipe].way);
          plru_en[set] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plru_q <= '0;
    end else begin
      for (int set = 0; set < SETS; set++) begin
        if (plru_en[set]) begin
          plru_q[set] <= plru_d[set];
        end
      end
    end
  end

endmodule
