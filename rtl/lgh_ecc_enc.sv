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

  logic [HAM_W-1:0] hamming;

  always_comb begin
    hamming = '0;
    for (int unsigned data_bit = 0; data_bit < DATA_W; data_bit++) begin
      for (int unsigned check = 0; check < HAM_W; check++) begin
        if (((ecc_position(data_bit) >> check) & 1) != 0) begin
          hamming[check] = hamming[check] ^ data_i[data_bit];
        end
      end
    end
  end

  assign check_o = {^{data_i, hamming}, hamming};

endmodule
