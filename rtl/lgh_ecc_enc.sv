// ----------------------------------------------------------------------------
// lgh_ecc_enc.sv
// SECDED check-bit encoder
// ----------------------------------------------------------------------------

module lgh_ecc_enc
  import lgh_pkg::*;
#(
    parameter  int unsigned DATA_W = 64,
    localparam int unsigned HAM_W  = ecc_hamming_w(DATA_W),
    localparam int unsigned CHK_W  = HAM_W + 1
) (
    input  logic [DATA_W-1:0] data_i,
    output logic [ CHK_W-1:0] check_o
);

  typedef logic [HAM_W-1:0][DATA_W-1:0] matrix_t;

  // Row k selects the data bits whose codeword position has bit k set
  function automatic matrix_t build_matrix();
    matrix_t matrix;
    matrix = '0;
    for (int unsigned data_bit = 0; data_bit < DATA_W; data_bit++) begin
      for (int unsigned check = 0; check < HAM_W; check++) begin
        matrix[check][data_bit] = ((ecc_position(data_bit) >> check) & 1) != 0;
      end
    end
    return matrix;
  endfunction

  // The overall parity covers the data bits that fall in an even number of
  // Hamming rows, which keeps it one XOR tree deep instead of two in series.
  function automatic logic [DATA_W-1:0] build_parity();
    logic [DATA_W-1:0] parity;
    for (int unsigned data_bit = 0; data_bit < DATA_W; data_bit++) begin
      parity[data_bit] = !(^ecc_position(data_bit));
    end
    return parity;
  endfunction

  localparam matrix_t MATRIX = build_matrix();
  localparam logic [DATA_W-1:0] PARITY = build_parity();

  logic [HAM_W-1:0] hamming;

  always_comb begin
    for (int unsigned check = 0; check < HAM_W; check++) begin
      hamming[check] = ^(data_i & MATRIX[check]);
    end
  end

  assign check_o = {^(data_i & PARITY), hamming};

endmodule
