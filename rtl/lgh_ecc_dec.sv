// ----------------------------------------------------------------------------
// lgh_ecc_dec.sv
// SECDED syndrome, classification and correction
// ----------------------------------------------------------------------------

module lgh_ecc_dec
  import lgh_pkg::*;
#(
    parameter  int unsigned DATA_W = 64,
    localparam int unsigned HAM_W  = ecc_hamming_w(DATA_W),
    localparam int unsigned CHK_W  = HAM_W + 1
) (
    input  logic [   DATA_W-1:0] data_i,
    input  logic [    CHK_W-1:0] check_i,
    output logic [   DATA_W-1:0] data_o,
    output logic [ECC_SYN_W-1:0] syndrome_o,
    output logic                 correctable_o,
    output logic                 uncorrectable_o
);

  typedef logic [DATA_W-1:0][HAM_W-1:0] position_table_t;

  function automatic position_table_t build_positions();
    position_table_t table_value;
    for (int unsigned data_bit = 0; data_bit < DATA_W; data_bit++) begin
      table_value[data_bit] = HAM_W'(ecc_position(data_bit));
    end
    return table_value;
  endfunction

  // verilog_format: off
  localparam int unsigned     LAST_POS  = DATA_W + HAM_W;
  localparam position_table_t POSITIONS = build_positions();
  // verilog_format: on

  logic [HAM_W-1:0] computed;
  logic [HAM_W-1:0] position;
  logic             parity_fail;

  // Only the Hamming part of the recomputed check is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic             parity_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  lgh_ecc_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data_i (data_i),
      .check_o({parity_unused, computed})
  );

  assign position    = computed ^ check_i[HAM_W-1:0];
  assign parity_fail = ^{data_i, check_i};

  always_comb begin
    syndrome_o              = '0;
    syndrome_o[HAM_W-1:0]   = position;
    syndrome_o[ECC_SYN_W-1] = parity_fail;
    uncorrectable_o         = ecc_uncorrectable(syndrome_o, LAST_POS);
    correctable_o           = parity_fail && !uncorrectable_o;
    for (int unsigned data_bit = 0; data_bit < DATA_W; data_bit++) begin
      data_o[data_bit] = data_i[data_bit] ^ (parity_fail && (position == POSITIONS[data_bit]));
    end
  end

endmodule
