// ----------------------------------------------------------------------------
// lgh_update_pipe_lookup.sv
// U1 tag compare, free way and victim choice
// ----------------------------------------------------------------------------

module lgh_update_pipe_lookup
  import lgh_pkg::*;
#(
    parameter bit ECC_EN = 1'b1
) (
    // The poison flags are read by the update pipe itself
    /* verilator lint_off UNUSEDSIGNAL */
    input  dc_up_tag_t   dc_up_tag_u1_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  line_addr_t   line_i,
    input  mshr_barred_t mshr_up_barred_i,
    input  logic         sb_up_head_valid_i,
    input  line_addr_t   sb_up_head_line_i,
    // An AMO hold and an LR reservation bar the line alike
    /* verilator lint_off UNUSEDSIGNAL */
    input  amo_hold_t    amo_up_hold_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         hit_o,
    output way_idx_t     hit_way_o,
    output coh_state_e   hit_state_o,
    output logic         free_o,
    output way_idx_t     free_way_o,
    output way_idx_t     victim_way_o,
    output logic         victim_ok_o,

    // Tag check of every way
    output tag_t [WAYS-1:0]                tag_fixed_o,
    output logic [WAYS-1:0]                tag_error_o,
    output logic [WAYS-1:0]                tag_bad_o,
    output logic [WAYS-1:0][ECC_SYN_W-1:0] tag_syndrome_o
);

  set_idx_t              set;
  tag_t                  tag;
  logic       [WAYS-1:0] way_valid;
  logic       [WAYS-1:0] way_hit;
  logic       [WAYS-1:0] way_barred;
  logic       [WAYS-1:0] way_head;
  logic       [WAYS-1:0] first_choice;
  logic       [WAYS-1:0] second_choice;
  way_idx_t              first_way;
  way_idx_t              second_way;
  way_idx_t              any_way;
  line_addr_t [WAYS-1:0] way_line;
  logic       [WAYS-1:0] way_usable;
  tag_check_t            tag_check;
  logic       [WAYS-1:0] tag_correctable;
  logic       [WAYS-1:0] tag_uncorrectable;

  assign set = line_i[SET_W-1:0];
  assign tag = line_i[LINE_W-1:SET_W];

  // --------------------------------------------------------------------------
  // Masked pseudo-LRU
  // --------------------------------------------------------------------------

  // Follows the tree but turns away from a half that holds no candidate.
  // Every node decision is formed at once and the path is selected last,
  // because the choice arrives late from the tag compare.
  function automatic way_idx_t plru_pick(logic [PLRU_W-1:0] tree, logic [WAYS-1:0] choice);
    logic       upper;
    logic [1:0] upper_pair;
    logic [3:0] odd;
    upper = tree[0] ? (|choice[7:4]) : !(|choice[3:0]);
    for (int half = 0; half < 2; half++) begin
      upper_pair[half] = tree[1+half] ? (|choice[half*4+2+:2]) : !(|choice[half*4+:2]);
    end
    for (int pair = 0; pair < 4; pair++) begin
      odd[pair] = tree[3+pair] ? choice[pair*2+1] : !choice[pair*2];
    end
    return {upper, upper_pair[upper], odd[{upper, upper_pair[upper]}]};
  endfunction

  // --------------------------------------------------------------------------
  // Tag check
  // --------------------------------------------------------------------------

  if (ECC_EN) begin : g_ecc
    lgh_ecc_enc #(
        .DATA_W(TAG_W)
    ) u_enc (
        .data_i (tag),
        .check_o(tag_check)
    );

    for (genvar way = 0; way < WAYS; way++) begin : g_way
      lgh_ecc_dec #(
          .DATA_W(TAG_W)
      ) u_dec (
          .data_i         (dc_up_tag_u1_i.tag[way]),
          .check_i        (dc_up_tag_u1_i.check[way]),
          .data_o         (tag_fixed_o[way]),
          .syndrome_o     (tag_syndrome_o[way]),
          .correctable_o  (tag_correctable[way]),
          .uncorrectable_o(tag_uncorrectable[way])
      );
    end
  end else begin : g_plain
    assign tag_check         = '0;
    assign tag_fixed_o       = dc_up_tag_u1_i.tag;
    assign tag_syndrome_o    = '0;
    assign tag_correctable   = '0;
    assign tag_uncorrectable = '0;
  end

  // A stored codeword within one bit of the encoded tag is a hit
  function automatic logic near(logic [ECC_TAG_CW_W-1:0] diff);
    logic [ECC_TAG_CW_W-1:0] below;
    below = diff - 1'b1;
    return (diff & below) == '0;
  endfunction

  // --------------------------------------------------------------------------
  // Way compare
  // --------------------------------------------------------------------------

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      way_line[way] = {tag_fixed_o[way], set};
      way_valid[way] = coh_state_e'(dc_up_tag_u1_i.state[way]) != COH_I;
      tag_error_o[way] = way_valid[way] && (tag_correctable[way] || tag_uncorrectable[way]);
      tag_bad_o[way] = way_valid[way] && tag_uncorrectable[way];
      way_usable[way] = way_valid[way] && !tag_bad_o[way];
      if (ECC_EN) begin
        way_hit[way] = way_valid[way] &&
            near({dc_up_tag_u1_i.tag[way], dc_up_tag_u1_i.check[way]} ^ {tag, tag_check});
      end else begin
        way_hit[way] = way_valid[way] && (dc_up_tag_u1_i.tag[way] == tag);
      end
      way_head[way]   = sb_up_head_valid_i && (sb_up_head_line_i == way_line[way]);
      way_barred[way] = amo_up_hold_i.valid && (amo_up_hold_i.line == way_line[way]);
      for (int entry = 0; entry < MSHR_N; entry++) begin
        if (mshr_up_barred_i.valid[entry] && (mshr_up_barred_i.line[entry] == way_line[way])) begin
          way_barred[way] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    hit_o     = |way_hit;
    hit_way_o = '0;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (way_hit[way]) begin
        hit_way_o = way_idx_t'(way);
      end
    end
    hit_state_o = coh_state_e'(dc_up_tag_u1_i.state[hit_way_o]);
  end

  // --------------------------------------------------------------------------
  // Free way and victim
  // --------------------------------------------------------------------------

  // A way whose tag cannot be corrected counts as free
  always_comb begin
    free_o     = !(&way_usable);
    free_way_o = plru_pick(dc_up_tag_u1_i.plru, ~way_usable);
  end

  // The SB head's line is given up before a set runs out of victims
  always_comb begin
    first_choice  = way_usable & ~way_barred & ~way_head;
    second_choice = way_usable & ~way_barred;
    victim_ok_o   = |second_choice;
    first_way     = plru_pick(dc_up_tag_u1_i.plru, first_choice);
    second_way    = plru_pick(dc_up_tag_u1_i.plru, second_choice);
    any_way       = plru_pick(dc_up_tag_u1_i.plru, '1);
    if (|first_choice) begin
      victim_way_o = first_way;
    end else if (|second_choice) begin
      victim_way_o = second_way;
    end else begin
      victim_way_o = any_way;
    end
  end

endmodule
