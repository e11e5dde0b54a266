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

  // verilog_format: off
  localparam int unsigned HELD_N    = MSHR_N + 2;
  localparam int unsigned HELD_HEAD = MSHR_N;
  localparam int unsigned HELD_AMO  = MSHR_N + 1;
  localparam int unsigned CW_PAD    = 1 << $clog2(ECC_TAG_CW_W);
  // verilog_format: on

  set_idx_t                            set;
  tag_t                                tag;
  logic       [  WAYS-1:0]             way_valid;
  logic       [  WAYS-1:0]             way_hit;
  logic       [  WAYS-1:0]             way_barred;
  logic       [  WAYS-1:0]             way_head;
  logic       [  WAYS-1:0]             first_choice;
  logic       [  WAYS-1:0]             second_choice;
  way_idx_t                            first_way;
  way_idx_t                            second_way;
  way_idx_t                            any_way;
  logic       [  WAYS-1:0]             way_usable;
  logic       [  WAYS-1:0]             tag_correctable;
  logic       [  WAYS-1:0]             tag_uncorrectable;

  // Lines kept out of the victim choice
  line_addr_t [HELD_N-1:0]             held_line;
  logic       [HELD_N-1:0]             held_valid;
  logic       [HELD_N-1:0]             held_in_set;
  logic       [  WAYS-1:0][HELD_N-1:0] way_held;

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
  // Held lines
  // --------------------------------------------------------------------------

  always_comb begin
    for (int entry = 0; entry < MSHR_N; entry++) begin
      held_valid[entry] = mshr_up_barred_i.valid[entry];
      held_line[entry]  = mshr_up_barred_i.line[entry];
    end
    held_valid[HELD_HEAD] = sb_up_head_valid_i;
    held_line[HELD_HEAD]  = sb_up_head_line_i;
    held_valid[HELD_AMO]  = amo_up_hold_i.valid;
    held_line[HELD_AMO]   = amo_up_hold_i.line;
    for (int entry = 0; entry < HELD_N; entry++) begin
      held_in_set[entry] = held_valid[entry] && (held_line[entry][SET_W-1:0] == set);
    end
  end

  // --------------------------------------------------------------------------
  // Tag check and way compare
  // --------------------------------------------------------------------------

  // A stored codeword within one bit of an encoded tag names that tag. The
  // bits are counted up to two in a pairwise tree rather than by the usual
  // decrement, which would put a carry chain on the victim choice.
  function automatic logic near(logic [ECC_TAG_CW_W-1:0] diff);
    logic [CW_PAD-1:0] any;
    logic [CW_PAD-1:0] many;
    any  = CW_PAD'(diff);
    many = '0;
    for (int width = CW_PAD / 2; width >= 1; width /= 2) begin
      for (int node = 0; node < width; node++) begin
        many[node] = many[2*node] || many[2*node+1] || (any[2*node] && any[2*node+1]);
        any[node]  = any[2*node] || any[2*node+1];
      end
    end
    return !many[0];
  endfunction

  // Held lines are matched on the stored codeword like the looked-up tag,
  // so the victim choice does not wait for the tag correction
  if (ECC_EN) begin : g_ecc
    tag_check_t              tag_check;
    tag_check_t [HELD_N-1:0] held_check;

    lgh_ecc_enc #(
        .DATA_W(TAG_W)
    ) u_enc (
        .data_i (tag),
        .check_o(tag_check)
    );

    for (genvar entry = 0; entry < HELD_N; entry++) begin : g_held_enc
      lgh_ecc_enc #(
          .DATA_W(TAG_W)
      ) u_held_enc (
          .data_i (held_line[entry][LINE_W-1:SET_W]),
          .check_o(held_check[entry])
      );
    end

    for (genvar way = 0; way < WAYS; way++) begin : g_way
      logic [ECC_TAG_CW_W-1:0] word;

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

      assign word = {dc_up_tag_u1_i.tag[way], dc_up_tag_u1_i.check[way]};
      assign way_hit[way] = way_valid[way] && near(word ^ {tag, tag_check});

      for (genvar entry = 0; entry < HELD_N; entry++) begin : g_held
        assign way_held[way][entry] = held_in_set[entry] && near(
            word ^ {held_line[entry][LINE_W-1:SET_W], held_check[entry]}
        );
      end
    end
  end else begin : g_plain
    assign tag_fixed_o       = dc_up_tag_u1_i.tag;
    assign tag_syndrome_o    = '0;
    assign tag_correctable   = '0;
    assign tag_uncorrectable = '0;

    for (genvar way = 0; way < WAYS; way++) begin : g_way
      assign way_hit[way] = way_valid[way] && (dc_up_tag_u1_i.tag[way] == tag);

      for (genvar entry = 0; entry < HELD_N; entry++) begin : g_held
        assign way_held[way][entry] = held_in_set[entry] &&
            (dc_up_tag_u1_i.tag[way] == held_line[entry][LINE_W-1:SET_W]);
      end
    end
  end

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      way_valid[way] = coh_state_e'(dc_up_tag_u1_i.state[way]) != COH_I;
      tag_error_o[way] = way_valid[way] && (tag_correctable[way] || tag_uncorrectable[way]);
      tag_bad_o[way] = way_valid[way] && tag_uncorrectable[way];
      way_usable[way] = way_valid[way] && !tag_bad_o[way];
      way_head[way] = way_held[way][HELD_HEAD];
      way_barred[way] = |{way_held[way][HELD_AMO], way_held[way][MSHR_N-1:0]};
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
